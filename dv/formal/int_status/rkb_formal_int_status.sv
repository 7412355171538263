`include "rkb_assert.svh"

module rkb_formal_int_status
  import rkb_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               psel_i,
    input  logic                               penable_i,
    input  logic                               pwrite_i,
    input  logic       [   ApbAddrW-1:0]       paddr_i,
    input  logic       [   ApbDataW-1:0]       pwdata_i,
    input  logic       [            3:0]       pstrb_i,
    input  logic       [            2:0]       pprot_i,
    input  table_rsp_t                         table_rsp_i,
    input  logic                               tables_locked_i,
    input  logic                               shadow_locked_i,
    input  status_t                            status_i,
    input  logic                               dma_busy_i,
    input  logic       [EventCountW-1:0]       active_length_i,
    input  count_t                             count_i,
    input  logic       [NumAfeLanes-1:0][15:0] pattern_errors_i,
    input  irq_src_t                           irq_src_i,
    output logic       [   ApbDataW-1:0]       prdata_o,
    output logic                               pready_o,
    output logic                               pslverr_o,
    output cfg_t                               cfg_o,
    output cmd_t                               cmd_o,
    output logic                               ring_restart_o,
    output table_req_t                         table_req_o,
    output logic                               irq_o
);

  rkb_regfile u_regfile (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .prdata_o        (prdata_o),
      .pready_o        (pready_o),
      .pslverr_o       (pslverr_o),
      .cfg_o           (cfg_o),
      .cmd_o           (cmd_o),
      .ring_restart_o  (ring_restart_o),
      .table_req_o     (table_req_o),
      .table_rsp_i     (table_rsp_i),
      .tables_locked_i (tables_locked_i),
      .shadow_locked_i (shadow_locked_i),
      .status_i        (status_i),
      .dma_busy_i      (dma_busy_i),
      .active_length_i (active_length_i),
      .count_i         (count_i),
      .pattern_errors_i(pattern_errors_i),
      .irq_src_i       (irq_src_i),
      .irq_o           (irq_o)
  );

  // reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // simulation sees the reset level only from the first clock edge
`ifdef FORMAL
  always_comb begin
    if (!started_q) begin
      FormalW1cStartInReset : assume (!rst_ni);
    end
  end
`else
  FormalW1cStartInReset :
  assume property (@(posedge clk_i) !(!started_q) || (!rst_ni));
`endif

  // interrupt sources in INT_STATUS bit order
  logic [NumIrq-1:0] event_bits;

  assign event_bits = {
    irq_src_i.group_invalid,
    irq_src_i.commit_done,
    irq_src_i.missed_trigger,
    irq_src_i.arm_refused,
    irq_src_i.cascade_error,
    irq_src_i.afe_error,
    irq_src_i.axi_error,
    irq_src_i.overflow,
    irq_src_i.drop,
    irq_src_i.event_done,
    irq_src_i.frame_done
  };

  // INT_STATUS accesses
  logic              access;
  logic              status_write;
  logic              status_read;
  logic              write_accepted;
  logic [NumIrq-1:0] clear_bits;
  logic [NumIrq-1:0] int_status;
  logic [NumIrq-1:0] int_enable;

  assign access = psel_i && penable_i;
  assign status_write = access && pwrite_i && paddr_i == RegIntStatus;
  assign status_read = access && !pwrite_i && paddr_i == RegIntStatus;
  assign write_accepted = status_write && pready_o && !pslverr_o;
  assign clear_bits = write_accepted ? pwdata_i[NumIrq-1:0] : '0;
  assign int_status = u_regfile.int_status_q;
  assign int_enable = u_regfile.int_enable_q;

  // previous cycle
  logic                past_valid_q;
  logic                past_psel_q;
  logic                past_penable_q;
  logic                past_pready_q;
  logic                past_pwrite_q;
  logic [ApbAddrW-1:0] past_paddr_q;
  logic [ApbDataW-1:0] past_pwdata_q;
  logic [  NumIrq-1:0] past_status_q;
  logic [  NumIrq-1:0] past_event_q;
  logic [  NumIrq-1:0] past_clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    past_psel_q    <= psel_i;
    past_penable_q <= penable_i;
    past_pready_q  <= pready_o;
    past_pwrite_q  <= pwrite_i;
    past_paddr_q   <= paddr_i;
    past_pwdata_q  <= pwdata_i;
    past_status_q  <= int_status;
    past_event_q   <= event_bits;
    past_clear_q   <= clear_bits;
  end

  // APB4 host, word addresses only
  FormalW1cApbAligned :
  assume property (@(posedge clk_i) paddr_i[1:0] == 2'b00);
  FormalW1cApbEnable :
  assume property (@(posedge clk_i) !penable_i || psel_i);
  FormalW1cApbIdleInReset :
  assume property (@(posedge clk_i) rst_ni || !psel_i);
  FormalW1cApbSetup :
  assume property (@(posedge clk_i)
      !access || (past_valid_q && past_psel_q && (!past_penable_q || !past_pready_q)));
  FormalW1cApbHold :
  assume property (@(posedge clk_i)
      !past_valid_q || !past_psel_q || (past_penable_q && past_pready_q) || (access
      && pwrite_i == past_pwrite_q && paddr_i == past_paddr_q && pwdata_i == past_pwdata_q));

  // a table answers only a request, so its read data is zero otherwise
  FormalW1cTableAsked :
  assume property (@(posedge clk_i) !table_rsp_i.ready || table_req_o.valid);

  // properties
  FormalW1cEventSets :
  assert property (@(posedge clk_i)
      !rst_ni || !past_valid_q || (int_status & past_event_q) == past_event_q);
  FormalW1cSameCycle :
  assert property (@(posedge clk_i)
      !rst_ni || !past_valid_q
      || (int_status & past_event_q & past_clear_q) == (past_event_q & past_clear_q));
  FormalW1cCleared :
  assert property (@(posedge clk_i)
      !rst_ni || !past_valid_q || (int_status & past_clear_q & ~past_event_q) == '0);
  FormalW1cHeld :
  assert property (@(posedge clk_i)
      !rst_ni || !past_valid_q
      || ((int_status ^ past_status_q) & ~past_event_q & ~past_clear_q) == '0);
  FormalW1cAccepted :
  assert property (@(posedge clk_i) !rst_ni || !status_write || (pready_o && !pslverr_o));
  FormalW1cRead :
  assert property (@(posedge clk_i)
      !rst_ni || !(status_read && pready_o)
      || (!pslverr_o && prdata_o == ApbDataW'(past_status_q)));
  FormalW1cIrq :
  assert property (@(posedge clk_i)
      !rst_ni || !past_valid_q || irq_o == |(int_status & int_enable));
  FormalW1cReset :
  assert property (@(posedge clk_i) rst_ni || (int_status == '0 && !irq_o));

endmodule
