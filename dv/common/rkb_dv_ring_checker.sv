module rkb_dv_ring_checker
  import rkb_pkg::*;
  import rkb_dv_pkg::*;
#(
  parameter int unsigned MemoryId = 0
) ();

  typedef struct {
    int event_index;
    int line;
    int firing;
    int flags;
    longint frame;
    int angle;
    int count;
    int first_sample;
  } record_t;

  localparam int unsigned ReferenceWordsPerSample = 4;
  localparam real ReferenceScale = 65536.0;
  localparam int unsigned FigureWords = 8;
  localparam int unsigned FigureAxial = 1;
  localparam int unsigned FigureLateral = 2;
  localparam real FigureStepScale = 65536.0;

  record_t expected_q[$];
  longint unsigned ring_base = 0;
  int unsigned ring_size = 0;
  int unsigned read_offset = 0;
  longint unsigned next_sequence = 0;
  int unsigned records = 0;
  int unsigned errors = 0;

  // model reference samples, consumed in record order
  logic [31:0] reference_words[$];
  int unsigned reference_index = 0;
  bit have_reference = 1'b0;
  real signal_power = 0.0;
  real error_power = 0.0;
  real worst_record_db = 1.0e9;
  longint unsigned compared_samples = 0;

  // bit-exact prediction and its per-sample tolerance, I then Q, consumed in record order
  logic [31:0] prediction_words[$];
  logic [31:0] tolerance_words[$];
  int unsigned prediction_index = 0;
  bit have_prediction = 1'b0;
  int unsigned exact_compared = 0;
  int unsigned exact_differing = 0;
  int unsigned exact_within = 0;
  int unsigned exact_beyond = 0;
  longint worst_difference = 0;
  longint worst_excess = 0;

  // envelopes of every compared record, for the point figures
  real output_envelope[$];
  real reference_envelope[$];
  int unsigned record_first[$];
  real output_peak = 0.0;

  // +ring_dump=<file> writes every checked sample as record, depth, I, Q for diagnosis
  int dump_fd = 0;
  string dump_path;

  initial begin
    if ($value$plusargs("ring_dump=%s", dump_path)) dump_fd = $fopen(dump_path, "w");
  end

  function automatic void fail(string message);
    errors++;
    dv_error({"ring: ", message});
  endfunction

  function automatic void configure(longint unsigned base, int unsigned size);
    ring_base = base;
    ring_size = size;
    read_offset = 0;
  endfunction

  function automatic void expect_record(int event_index, int line, int firing, int flags,
                                        longint frame, int angle, int count, int first_sample);
    expected_q.push_back('{event_index: event_index, line: line, firing: firing, flags: flags,
                           frame: frame, angle: angle, count: count,
                           first_sample: first_sample});
  endfunction

  function automatic int load_reference(string path);
    int words;
    words = read_hex_words(path, reference_words);
    have_reference = words > 0;
    reference_index = 0;
    return words;
  endfunction

  // returns the samples predicted, or 0 if the two files do not match in length
  function automatic int load_prediction(string quantized_path, string tolerance_path);
    int words;
    words = read_hex_words(quantized_path, prediction_words);
    if (read_hex_words(tolerance_path, tolerance_words) != words || words <= 0 || words % 2 != 0)
      return 0;
    have_prediction = 1'b1;
    prediction_index = 0;
    return words / 2;
  endfunction

  function automatic longint excess_of(logic [31:0] seen, logic [31:0] predicted,
                                       logic [31:0] tolerance, output longint difference);
    difference = longint'($signed(seen)) - longint'($signed(predicted));
    if (difference < 0) difference = -difference;
    return difference - longint'(tolerance);
  endfunction

  // one output sample against the prediction, a difference beyond its tolerance fails
  function automatic void compare_exact(string where, int record, int sample, logic [31:0] seen_i,
                                        logic [31:0] seen_q, logic [31:0] predicted_i,
                                        logic [31:0] predicted_q, logic [31:0] tolerance_i,
                                        logic [31:0] tolerance_q);
    longint difference_i;
    longint difference_q;
    longint excess;
    longint excess_q;
    exact_compared++;
    excess = excess_of(seen_i, predicted_i, tolerance_i, difference_i);
    excess_q = excess_of(seen_q, predicted_q, tolerance_q, difference_q);
    if (excess_q > excess) excess = excess_q;
    if (difference_i == 0 && difference_q == 0) return;
    exact_differing++;
    if (difference_i > worst_difference) worst_difference = difference_i;
    if (difference_q > worst_difference) worst_difference = difference_q;
    if (excess <= 0) begin
      exact_within++;
      return;
    end
    exact_beyond++;
    if (excess > worst_excess) worst_excess = excess;
    if (exact_beyond <= 8)
      fail($sformatf("%s record %0d sample %0d: I %0d Q %0d, bit-exact prediction I %0d Q %0d within %0d and %0d",
                     where, record, sample, $signed(seen_i), $signed(seen_q), $signed(predicted_i),
                     $signed(predicted_q), tolerance_i, tolerance_q));
  endfunction

  function automatic void report_exact(string where, int unsigned predicted);
    $display("%s: %0d of %0d samples differ from the bit-exact prediction, %0d within their tolerance, %0d beyond (largest difference %0d LSB, worst excess %0d LSB)",
             where, exact_differing, exact_compared, exact_within, exact_beyond, worst_difference,
             worst_excess);
    if (exact_beyond != 0)
      fail($sformatf("%s: %0d samples differ from the bit-exact prediction by more than their tolerance",
                     where, exact_beyond));
    if (exact_compared != predicted)
      fail($sformatf("%s: %0d samples compared with the bit-exact prediction, %0d predicted", where,
                     exact_compared, predicted));
  endfunction

  function automatic logic [31:0] ring_word(int unsigned offset);
    return memory_read_word(MemoryId, ring_base + longint'(offset) % longint'(ring_size));
  endfunction

  function automatic bit ring_written(int unsigned offset);
    return memory_written(MemoryId, ring_base + longint'(offset) % longint'(ring_size));
  endfunction

  function automatic real power_db(real signal, real noise);
    if (noise <= 0.0) return 999.0;
    if (signal <= 0.0) return -999.0;
    return 10.0 * $log10(signal / noise);
  endfunction

  function automatic real reference_value(int unsigned index);
    logic [63:0] fixed;
    fixed = {reference_words[index], reference_words[index+1]};
    return real'($signed(fixed)) / ReferenceScale;
  endfunction

  function automatic void check_samples(int unsigned offset, int count);
    real record_signal;
    real record_error;
    real ref_i;
    real ref_q;
    real out_i;
    real out_q;
    real db;
    record_signal = 0.0;
    record_error = 0.0;
    record_first.push_back(output_envelope.size());
    for (int s = 0; s < count; s++) begin
      if (!ring_written(offset + RecordHeaderBytes + 8 * s))
        fail($sformatf("record at 0x%0h: sample %0d never written", offset, s));
      if (dump_fd != 0)
        $fdisplay(dump_fd, "%0d %0d %0d %0d", records, s,
                  $signed(ring_word(offset + RecordHeaderBytes + 8 * s)),
                  $signed(ring_word(offset + RecordHeaderBytes + 8 * s + 4)));
      if (!have_reference) continue;
      if (reference_index + ReferenceWordsPerSample > reference_words.size()) begin
        fail("more samples than the reference holds");
        have_reference = 1'b0;
        continue;
      end
      ref_i = reference_value(reference_index);
      ref_q = reference_value(reference_index + 2);
      reference_index += ReferenceWordsPerSample;
      out_i = signed_word(ring_word(offset + RecordHeaderBytes + 8 * s));
      out_q = signed_word(ring_word(offset + RecordHeaderBytes + 8 * s + 4));
      record_signal += ref_i * ref_i + ref_q * ref_q;
      record_error += (out_i - ref_i) * (out_i - ref_i) + (out_q - ref_q) * (out_q - ref_q);
      compared_samples++;
      if (have_prediction) begin
        if (prediction_index + 2 > prediction_words.size()) begin
          fail("more samples than the bit-exact prediction holds");
          have_prediction = 1'b0;
        end else begin
          compare_exact("ring", records, s, ring_word(offset + RecordHeaderBytes + 8 * s),
                        ring_word(offset + RecordHeaderBytes + 8 * s + 4),
                        prediction_words[prediction_index], prediction_words[prediction_index+1],
                        tolerance_words[prediction_index], tolerance_words[prediction_index+1]);
          prediction_index += 2;
        end
      end
      output_envelope.push_back($sqrt(out_i * out_i + out_q * out_q));
      reference_envelope.push_back($sqrt(ref_i * ref_i + ref_q * ref_q));
      if (magnitude(out_i) > output_peak) output_peak = magnitude(out_i);
      if (magnitude(out_q) > output_peak) output_peak = magnitude(out_q);
    end
    if (have_reference) begin
      db = power_db(record_signal, record_error);
      if (db < worst_record_db) worst_record_db = db;
      signal_power += record_signal;
      error_power += record_error;
      $display("ring: record %0d error power %0.1f dB below signal", records, db);
    end
    if (dump_fd != 0) begin
      $fflush(dump_fd);
    end
  endfunction

  function automatic void check_record(int unsigned offset, logic [31:0] header[HeaderWords]);
    record_t want;
    int count;
    int units;
    if (expected_q.size() == 0) begin
      fail($sformatf("unexpected record at offset 0x%0h", offset));
      return;
    end
    want = expected_q.pop_front();
    count = int'(header[4][31:16]);
    units = int'(header[5][31:16]);
    if (header[0] != RecordMagic) fail($sformatf("offset 0x%0h: magic 0x%08h", offset, header[0]));
    if (int'(header[1][7:0]) != want.event_index || int'(header[1][15:8]) != want.line ||
        int'(header[1][23:16]) != want.firing || int'(header[1][31:24]) != want.flags)
      fail($sformatf("offset 0x%0h: word 1 0x%08h, expected event %0d line %0d firing %0d flags %0h",
                     offset, header[1], want.event_index, want.line, want.firing, want.flags));
    if (header[2] != 32'(next_sequence))
      fail($sformatf("offset 0x%0h: sequence %0d, expected %0d", offset, header[2],
                     next_sequence));
    if (longint'(header[3]) != want.frame)
      fail($sformatf("offset 0x%0h: frame %0d, expected %0d", offset, header[3], want.frame));
    if (int'($signed(header[4][15:0])) != want.angle || count != want.count)
      fail($sformatf("offset 0x%0h: word 4 0x%08h, expected angle %0d count %0d", offset,
                     header[4], want.angle, want.count));
    if (int'(header[5][15:0]) != want.first_sample || units != int'(record_units(want.count)))
      fail($sformatf("offset 0x%0h: word 5 0x%08h, expected d_0 %0d length %0d", offset,
                     header[5], want.first_sample, record_units(want.count)));
    for (int k = 6; k < HeaderWords; k++)
      if (header[k] != '0) fail($sformatf("offset 0x%0h: header word %0d 0x%08h", offset, k,
                                          header[k]));
    next_sequence++;
    check_samples(offset, want.count);
    for (int b = RecordHeaderBytes + 8 * want.count; b < RecordAlignBytes * units; b += 4)
      if (ring_word(offset + b) != '0) fail($sformatf("offset 0x%0h: padding at +%0d", offset, b));
  endfunction

  // parses every record from the last read offset up to ring_write, returns the records parsed
  function automatic int unsigned check_until(int unsigned ring_write);
    logic [31:0] header[HeaderWords];
    int unsigned parsed;
    int unsigned length;
    int unsigned span;
    parsed = 0;
    while (read_offset != ring_write) begin
      for (int k = 0; k < HeaderWords; k++) header[k] = ring_word(read_offset + 4 * k);
      if (!ring_written(read_offset)) fail($sformatf("offset 0x%0h: header never written",
                                                     read_offset));
      length = RecordAlignBytes * int'(header[5][31:16]);
      span = (ring_write + ring_size - read_offset) % ring_size;
      if (length == 0 || length > span) begin
        fail($sformatf("offset 0x%0h: record length %0d bytes, %0d left to the write offset",
                       read_offset, length, span));
        read_offset = ring_write;
        break;
      end
      check_record(read_offset, header);
      records++;
      parsed++;
      read_offset = (read_offset + length) % ring_size;
    end
    return parsed;
  endfunction

  function automatic real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  // explicit sign, four or two places
  function automatic string signed_text(real value, bit four_places);
    string sign;
    sign = value < 0.0 ? "-" : "+";
    return four_places ? $sformatf("%s%0.4f", sign, magnitude(value)) :
        $sformatf("%s%0.2f", sign, magnitude(value));
  endfunction

  function automatic real envelope_at(bit output_side, int unsigned index);
    return output_side ? output_envelope[index] : reference_envelope[index];
  endfunction

  // peak depth of one record, parabolic on the log envelope, found = 0 at the window edge
  function automatic real axial_peak(bit output_side, int record, int low, int high,
                                     output bit found);
    int unsigned base;
    int top;
    real best;
    real a;
    real b;
    real c;
    real curvature;
    base = record_first[record];
    top = low;
    best = envelope_at(output_side, base + low);
    for (int j = low + 1; j <= high; j++) begin
      if (envelope_at(output_side, base + j) > best) begin
        best = envelope_at(output_side, base + j);
        top = j;
      end
    end
    found = top != low && top != high;
    if (!found) return 0.0;
    a = envelope_at(output_side, base + top - 1);
    b = best;
    c = envelope_at(output_side, base + top + 1);
    if (a <= 0.0 || b <= 0.0 || c <= 0.0) return real'(top);
    a = $ln(a);
    b = $ln(b);
    c = $ln(c);
    curvature = a - 2.0 * b + c;
    return real'(top) + (curvature < 0.0 ? 0.5 * (a - c) / curvature : 0.0);
  endfunction

  // -6 dB width in line steps of the per-line peaks, found = 0 if it never falls to half
  function automatic real lateral_width(bit output_side, int first, int lines, int low, int high,
                                        output bit found);
    real profile[$];
    real best;
    real peak;
    int top;
    int left;
    int right;
    real low_cross;
    real high_cross;
    top = 0;
    best = 0.0;
    for (int l = 0; l < lines; l++) begin
      peak = 0.0;
      for (int j = low; j <= high; j++)
        if (envelope_at(output_side, record_first[first+l] + j) > peak)
          peak = envelope_at(output_side, record_first[first+l] + j);
      profile.push_back(peak);
      if (peak > best) begin
        best = peak;
        top = l;
      end
    end
    found = 1'b0;
    if (best <= 0.0) return 0.0;
    foreach (profile[l]) profile[l] = profile[l] / best;
    left = top;
    while (left >= 0 && profile[left] >= 0.5) left--;
    right = top;
    while (right < lines && profile[right] >= 0.5) right++;
    if (left < 0 || right >= lines) return 0.0;
    found = 1'b1;
    low_cross = real'(left) + (0.5 - profile[left]) / (profile[left+1] - profile[left]);
    high_cross = real'(right) - (0.5 - profile[right]) / (profile[right-1] - profile[right]);
    return high_cross - low_cross;
  endfunction

  // axial peaks and lateral widths of the output against the reference, from a case's figure list
  function automatic void measure_figures(const ref logic [31:0] words[$], input real axial_target,
                                          real lateral_target);
    int kind;
    int point;
    int first;
    int lines;
    int low;
    int high;
    real step;
    real model_value;
    real output_value;
    real deviation;
    real worst_axial;
    real worst_lateral;
    int axial_count;
    int lateral_count;
    bit reference_found;
    bit output_found;
    worst_axial = 0.0;
    worst_lateral = 0.0;
    axial_count = 0;
    lateral_count = 0;
    for (int f = 0; f + FigureWords <= words.size(); f += FigureWords) begin
      kind = int'(words[f]);
      point = int'(words[f+1]);
      first = int'(words[f+2]);
      lines = int'(words[f+3]);
      low = int'(words[f+4]);
      high = int'(words[f+5]);
      step = real'(words[f+6]) / FigureStepScale;
      if (lines < 1 || first + lines > record_first.size() || high <= low ||
          record_first[first+lines-1] + 32'(high) >= output_envelope.size()) begin
        fail($sformatf("figure %0d names records %0d to %0d, depths %0d to %0d, not all compared",
                       f / FigureWords, first, first + lines - 1, low, high));
        continue;
      end
      if (kind == FigureAxial) begin
        model_value = axial_peak(1'b0, first, low, high, reference_found) * step;
        output_value = axial_peak(1'b1, first, low, high, output_found) * step;
        if (!reference_found || !output_found) begin
          fail($sformatf("point %0d, record %0d: no axial peak inside depths %0d to %0d (%s)",
                         point, first, low, high, reference_found ? "output" : "model"));
          continue;
        end
        deviation = output_value - model_value;
        axial_count++;
        if (magnitude(deviation) > worst_axial) worst_axial = magnitude(deviation);
        $display("figure: point %0d, record %0d, axial peak %0.4f wavelengths, model %0.4f, error %s (target within %0.3f)",
                 point, first, output_value, model_value, signed_text(deviation, 1'b1),
                 axial_target);
        if (magnitude(deviation) > axial_target)
          fail($sformatf("point %0d, record %0d: axial peak %s wavelengths from the model",
                         point, first, signed_text(deviation, 1'b1)));
      end else if (kind == FigureLateral) begin
        model_value = lateral_width(1'b0, first, lines, low, high, reference_found) * step;
        output_value = lateral_width(1'b1, first, lines, low, high, output_found) * step;
        if (!reference_found || !output_found) begin
          fail($sformatf("point %0d, records %0d to %0d: the %s profile does not fall to -6 dB",
                         point, first, first + lines - 1, reference_found ? "output" : "model"));
          continue;
        end
        deviation = output_value / model_value - 1.0;
        lateral_count++;
        if (magnitude(deviation) > worst_lateral) worst_lateral = magnitude(deviation);
        $display("figure: point %0d, records %0d to %0d, lateral -6 dB width %0.4f mm, model %0.4f mm, %s %% (target within %0.1f %%)",
                 point, first, first + lines - 1, output_value, model_value,
                 signed_text(100.0 * deviation, 1'b0), 100.0 * lateral_target);
        if (magnitude(deviation) > lateral_target)
          fail($sformatf("point %0d, records %0d to %0d: lateral width %s %% from the model",
                         point, first, first + lines - 1, signed_text(100.0 * deviation, 1'b0)));
      end else begin
        fail($sformatf("figure %0d of unknown kind %0d", f / FigureWords, kind));
      end
    end
    $display("figures: %0d axial peaks, worst %0.4f wavelengths; %0d lateral widths, worst %0.2f %%",
             axial_count, worst_axial, lateral_count, 100.0 * worst_lateral);
  endfunction

  // returns the number of errors so far
  function automatic int unsigned report(real target_db = 66.0);
    real total_db;
    if (expected_q.size() != 0)
      fail($sformatf("%0d expected records never seen", expected_q.size()));
    $display("ring: %0d records checked, next sequence %0d", records, next_sequence);
    if (have_reference) begin
      total_db = power_db(signal_power, error_power);
      $display("ring: %0d samples compared, error power %0.1f dB below signal (worst record %0.1f dB, target %0.1f dB)",
               compared_samples, total_db, worst_record_db, target_db);
      if (total_db < target_db) fail("accuracy target missed");
      if (prediction_words.size() != 0) report_exact("ring", prediction_words.size() / 2);
    end else begin
      $display("ring: no model reference, samples not compared");
    end
    return errors;
  endfunction

endmodule
