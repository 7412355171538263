expect_error = frame_entry && previous_entry >= 0 && (cycle - previous_entry) < MinFramePeriod;
if (rate_error !== expect_error || count.afe_error !== expect_error) begin
  $error("rate error %0b, count %0b, expected %0b at cycle %0d", rate_error, count.afe_error,
         expect_error, cycle);
  errors++;
end
if (rate_error) rate_errors_seen++;
begin
  count_t others;
  others = count;
  others.afe_error = 1'b0;
  if (others != '0) begin
    $error("count fields other than afe_error set");
    errors++;
  end
end
