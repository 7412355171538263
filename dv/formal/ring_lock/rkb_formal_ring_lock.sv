`include "rkb_assert.svh"

module rkb_formal_ring_lock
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
      FormalRingStartInReset : assume (!rst_ni);
    end
  end
`else
  FormalRingStartInReset :
  assume property (@(posedge clk_i) !(!started_q) || (!rst_ni));
`endif

  // ring registers as the DMA sees them on cfg
  localparam int unsigned BaseLowW = 32;

  logic access;
  logic write_access;
  logic ring_word;
  logic idle;

  assign access = psel_i && penable_i;
  assign write_access = access && pwrite_i;
  assign ring_word = paddr_i == RegRingBaseLo || paddr_i == RegRingBaseHi || paddr_i == RegRingSize;
  assign idle = !tables_locked_i && !dma_busy_i;

  // previous cycle
  logic                past_valid_q;
  logic                past_psel_q;
  logic                past_penable_q;
  logic                past_pready_q;
  logic                past_pwrite_q;
  logic [ApbAddrW-1:0] past_paddr_q;
  logic [ApbDataW-1:0] past_pwdata_q;
  logic                past_idle_q;
  logic                past_ring_write_q;
  logic                past_accepted_q;
  logic                past_refused_q;
  cfg_t                past_cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    past_psel_q       <= psel_i;
    past_penable_q    <= penable_i;
    past_pready_q     <= pready_o;
    past_pwrite_q     <= pwrite_i;
    past_paddr_q      <= paddr_i;
    past_pwdata_q     <= pwdata_i;
    past_idle_q       <= idle;
    past_ring_write_q <= write_access && ring_word;
    past_accepted_q   <= write_access && ring_word && idle;
    past_refused_q    <= write_access && ring_word && !idle;
    past_cfg_q        <= cfg_o;
  end

  // APB4 host, word addresses only
  FormalRingApbAligned :
  assume property (@(posedge clk_i) paddr_i[1:0] == 2'b00);
  FormalRingApbEnable :
  assume property (@(posedge clk_i) !penable_i || psel_i);
  FormalRingApbIdleInReset :
  assume property (@(posedge clk_i) rst_ni || !psel_i);
  FormalRingApbSetup :
  assume property (@(posedge clk_i)
      !access || (past_valid_q && past_psel_q && (!past_penable_q || !past_pready_q)));
  FormalRingApbHold :
  assume property (@(posedge clk_i)
      !past_valid_q || !past_psel_q || (past_penable_q && past_pready_q) || (access
      && pwrite_i == past_pwrite_q && paddr_i == past_paddr_q && pwdata_i == past_pwdata_q));

  // the sequencer drives STATUS.running and the table lock from one flag
  FormalRingRunning :
  assume property (@(posedge clk_i) status_i.running == tables_locked_i);

  // properties
  logic ring_held;

  assign ring_held = cfg_o.ring_base == past_cfg_q.ring_base
      && cfg_o.ring_size == past_cfg_q.ring_size;

  FormalRingChangeIdle :
  assert property (@(posedge clk_i) !rst_ni || !past_valid_q || ring_held || past_idle_q);
  FormalRingChangeWrite :
  assert property (@(posedge clk_i) !rst_ni || !past_valid_q || ring_held || past_ring_write_q);
  FormalRingRefused :
  assert property (@(posedge clk_i)
      !rst_ni || !(write_access && ring_word && !idle) || (pready_o && pslverr_o));
  FormalRingAccepted :
  assert property (@(posedge clk_i)
      !rst_ni || !(write_access && ring_word && idle) || (pready_o && !pslverr_o));
  FormalRingRefusedHolds :
  assert property (@(posedge clk_i)
      !rst_ni || !past_valid_q || !past_refused_q
      || (cfg_o == past_cfg_q && !ring_restart_o && cmd_o == '0));
  FormalRingRestart :
  assert property (@(posedge clk_i) !rst_ni || !past_valid_q || ring_restart_o == past_accepted_q);
  FormalRingEmpty :
  assert property (@(posedge clk_i)
      !rst_ni || !past_valid_q || !past_accepted_q || cfg_o.ring_read == '0);

  // an accepted write sets its own field and keeps the others
  logic [AxiAddrW-1:0]    written_base;
  logic [RingOffsetW-1:0] written_size;

  always_comb begin
    written_base = past_cfg_q.ring_base;
    written_size = past_cfg_q.ring_size;
    case (past_paddr_q)
      RegRingBaseLo: written_base[BaseLowW-1:12] = past_pwdata_q[31:12];
      RegRingBaseHi: written_base[AxiAddrW-1:BaseLowW] = past_pwdata_q[AxiAddrW-BaseLowW-1:0];
      default:       written_size[RingOffsetW-1:12] = past_pwdata_q[RingOffsetW-1:12];
    endcase
  end

  FormalRingWritten :
  assert property (@(posedge clk_i)
      !rst_ni || !past_valid_q || !past_accepted_q
      || (cfg_o.ring_base == written_base && cfg_o.ring_size == written_size));
  FormalRingAligned :
  assert property (@(posedge clk_i) cfg_o.ring_base[11:0] == '0 && cfg_o.ring_size[11:0] == '0);
  FormalRingReset :
  assert property (@(posedge clk_i)
      rst_ni || (cfg_o.ring_base == '0 && cfg_o.ring_size == '0 && !ring_restart_o
      && !pready_o && !pslverr_o));

endmodule
