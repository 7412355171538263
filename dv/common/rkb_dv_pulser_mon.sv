module rkb_dv_pulser_mon
  import rkb_pkg::*;
  import rkb_dv_pkg::*;
(
  input logic                   clk_i,
  input logic                   rst_ni,
  input longint unsigned        cycle_i,
  input logic [NumChannels-1:0] tx_pos_i,
  input logic [NumChannels-1:0] tx_neg_i,
  input logic                   tr_i,
  input logic                   tgc_start_i,
  input logic                   trig_i
);

  typedef struct packed {
    longint unsigned cycle;
    logic [1:0] state;
  } state_change_t;

  // per channel, cleared by clear(); -1 means not seen
  longint first_pos[NumChannels];
  longint first_neg[NumChannels];
  state_change_t changes[NumChannels][$];

  longint trig_cycles[$];
  longint tgc_cycles[$];
  longint tr_rise_cycles[$];
  longint tr_fall_cycles[$];
  int unsigned both_high_errors = 0;

  logic [NumChannels-1:0] pos_q;
  logic [NumChannels-1:0] neg_q;
  logic tr_q;

  function automatic void clear();
    for (int c = 0; c < NumChannels; c++) begin
      first_pos[c] = -1;
      first_neg[c] = -1;
      changes[c].delete();
    end
    trig_cycles.delete();
    tgc_cycles.delete();
    tr_rise_cycles.delete();
    tr_fall_cycles.delete();
  endfunction

  initial begin
    clear();
    pos_q = '0;
    neg_q = '0;
    tr_q = 1'b0;
  end

  // sampled values belong to cycle_i
  always @(posedge clk_i) begin
    for (int c = 0; c < NumChannels; c++) begin
      if (tx_pos_i[c] && !pos_q[c] && first_pos[c] < 0) first_pos[c] = longint'(cycle_i);
      if (tx_neg_i[c] && !neg_q[c] && first_neg[c] < 0) first_neg[c] = longint'(cycle_i);
      if (tx_pos_i[c] !== pos_q[c] || tx_neg_i[c] !== neg_q[c])
        changes[c].push_back('{cycle: cycle_i, state: {tx_neg_i[c], tx_pos_i[c]}});
      if (tx_pos_i[c] === 1'b1 && tx_neg_i[c] === 1'b1) both_high_errors++;
    end
    if (trig_i) trig_cycles.push_back(longint'(cycle_i));
    if (tgc_start_i) tgc_cycles.push_back(longint'(cycle_i));
    if (tr_i && !tr_q) tr_rise_cycles.push_back(longint'(cycle_i));
    if (!tr_i && tr_q) tr_fall_cycles.push_back(longint'(cycle_i));
    pos_q <= tx_pos_i;
    neg_q <= tx_neg_i;
    tr_q <= tr_i;
  end

  pulser_never_both: assert property (@(posedge clk_i) (tx_pos_i & tx_neg_i) == '0)
  else $error("pulser: tx_pos_o and tx_neg_o both high");

  // the first edges are skipped because flops behind the reset synchronizer start
  // random in simulation and take the reset at the first clock edge
  pulser_low_in_reset: assert property (@(posedge clk_i)
    !rst_ni && cycle_i > 1 |-> (tx_pos_i == '0 && tx_neg_i == '0 && !tr_i && !trig_i && !tgc_start_i))
  else $error("pulser: outputs not low in core reset: pos %0h neg %0h tr %b trig %b tgc %b", tx_pos_i,
               tx_neg_i, tr_i, trig_i, tgc_start_i);

  pulser_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({tx_pos_i, tx_neg_i, tr_i, tgc_start_i, trig_i}))
  else $error("pulser: unknown output");

endmodule
