module rkb_dv_casc_bfm
  import rkb_pkg::*;
  import rkb_dv_pkg::*;
(
  input  logic       clk_i,
  input  logic       rst_ni,
  input  casc_sum_t  local_sum_i,
  input  casc_mark_t local_mark_i,
  output casc_sum_t  casc_sum_o,
  output casc_mark_t casc_mark_o
);

  localparam int unsigned MaxSkew = 64;

  // echo mode returns this chip's own traffic after the skew, as a partner on the same
  // frames and slots would; noise mode sends random sums and markers
  partner_e mode = PartnerQuiet;
  int unsigned sum_skew = 0;
  int unsigned mark_skew = 0;
  int unsigned noise_share = 10;
  int unsigned seed = 11;

  longint unsigned sums_sent = 0;
  longint unsigned marks_sent = 0;

  casc_sum_t next_sum;
  casc_mark_t next_mark;
  casc_sum_t sum_line[MaxSkew+1];
  casc_mark_t mark_line[MaxSkew+1];

  function automatic casc_sum_t noise_sum();
    casc_sum_t sum;
    sum = '0;
    if ($urandom(seed) % 100 < noise_share) begin
      sum.valid = 1'b1;
      sum.line = LineW'($urandom(seed));
      sum.depth = DepthW'($urandom(seed));
      sum.event_index = EventW'($urandom(seed));
      sum.firing = FiringW'($urandom(seed));
      sum.frame_tag = 8'($urandom(seed));
      sum.sum = {RawSumW'($urandom(seed)), RawSumW'($urandom(seed))};
    end
    seed = $urandom(seed);
    return sum;
  endfunction

  function automatic casc_mark_t noise_mark();
    casc_mark_t mark;
    mark = '0;
    if ($urandom(seed) % 100 < noise_share) begin
      mark.frame = 1'b1;
      mark.start = ($urandom(seed) % 8) == 0;
      mark.commit = ($urandom(seed) % 8) == 0;
      mark.frame_tag = 8'($urandom(seed));
      mark.event_index = EventW'($urandom(seed));
    end
    seed = $urandom(seed);
    return mark;
  endfunction

  initial begin
    casc_sum_o = '0;
    casc_mark_o = '0;
    for (int k = 0; k <= MaxSkew; k++) begin
      sum_line[k] = '0;
      mark_line[k] = '0;
    end
  end

  always @(posedge clk_i) begin
    for (int k = MaxSkew; k > 0; k--) begin
      sum_line[k] = sum_line[k-1];
      mark_line[k] = mark_line[k-1];
    end
    sum_line[0] = local_sum_i;
    mark_line[0] = local_mark_i;
    case (mode)
      PartnerEcho: begin
        casc_sum_o <= sum_line[sum_skew];
        casc_mark_o <= mark_line[mark_skew];
        if (sum_line[sum_skew].valid) sums_sent++;
        if (mark_line[mark_skew].frame) marks_sent++;
      end
      PartnerNoise: begin
        next_sum = noise_sum();
        next_mark = noise_mark();
        casc_sum_o <= next_sum;
        casc_mark_o <= next_mark;
        if (next_sum.valid) sums_sent++;
        if (next_mark.frame) marks_sent++;
      end
      default: begin
        casc_sum_o <= '0;
        casc_mark_o <= '0;
      end
    endcase
  end

  task automatic configure(partner_e new_mode, int unsigned new_sum_skew,
                           int unsigned new_mark_skew);
    mode = new_mode;
    sum_skew = new_sum_skew > MaxSkew ? MaxSkew : new_sum_skew;
    mark_skew = new_mark_skew > MaxSkew ? MaxSkew : new_mark_skew;
  endtask

endmodule
