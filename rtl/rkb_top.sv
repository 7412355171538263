`include "rkb_assert.svh"

module rkb_top
  import rkb_pkg::*;
(
  // core clock domain
  input  logic                         clk_i,
  input  logic                         rst_ni,

  // AFE deserializer
  input  logic                         afe_clk_i,
  input  logic                         afe_rst_ni,
  input  logic                         afe_valid_i,
  input  afe_frame_t                   afe_data_i,

  // APB4 slave
  input  logic                         psel_i,
  input  logic                         penable_i,
  input  logic                         pwrite_i,
  input  logic [ApbAddrW-1:0]          paddr_i,
  input  logic [ApbDataW-1:0]          pwdata_i,
  input  logic [3:0]                   pstrb_i,
  input  logic [2:0]                   pprot_i,
  output logic [ApbDataW-1:0]          prdata_o,
  output logic                         pready_o,
  output logic                         pslverr_o,

  // AXI4 write master
  output logic                         m_axi_awvalid_o,
  input  logic                         m_axi_awready_i,
  output logic [AxiIdW-1:0]            m_axi_awid_o,
  output logic [AxiAddrW-1:0]          m_axi_awaddr_o,
  output logic [7:0]                   m_axi_awlen_o,
  output logic [2:0]                   m_axi_awsize_o,
  output logic [1:0]                   m_axi_awburst_o,
  output logic [3:0]                   m_axi_awcache_o,
  output logic [2:0]                   m_axi_awprot_o,
  output logic                         m_axi_wvalid_o,
  input  logic                         m_axi_wready_i,
  output logic [AxiDataW-1:0]          m_axi_wdata_o,
  output logic [AxiStrbW-1:0]          m_axi_wstrb_o,
  output logic                         m_axi_wlast_o,
  input  logic                         m_axi_bvalid_i,
  output logic                         m_axi_bready_o,
  input  logic [AxiIdW-1:0]            m_axi_bid_i,
  input  logic [1:0]                   m_axi_bresp_i,

  // interrupt
  output logic                         irq_o,

  // trigger
  input  logic                         trig_i,
  output logic                         trig_o,

  // pulser
  output logic [NumChannels-1:0]       tx_pos_o,
  output logic [NumChannels-1:0]       tx_neg_o,
  output logic                         tr_o,
  output logic                         tgc_start_o,

  // cascade
  input  casc_sum_t                    casc_sum_i,
  output casc_sum_t                    casc_sum_o,
  input  casc_mark_t                   casc_mark_i,
  output casc_mark_t                   casc_mark_o
);

  // resets
  logic core_rst_n;
  logic afe_rst_n;

  rkb_reset_sync u_core_reset_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(core_rst_n)
  );

  rkb_reset_sync u_afe_reset_sync (
    .clk_i (afe_clk_i),
    .rst_ni(afe_rst_ni),
    .rst_no(afe_rst_n)
  );

  // register file outputs
  cfg_t       cfg;
  cmd_t       cmd;
  table_req_t table_req;
  table_rsp_t table_rsp;
  status_t    status;

  // per-unit table responses
  table_rsp_t ingress_table_rsp;
  table_rsp_t demod_table_rsp;
  table_rsp_t delay_table_rsp;
  table_rsp_t apod_table_rsp;
  table_rsp_t tx_table_rsp;
  table_rsp_t event_table_rsp;

  // per-unit counters and interrupts
  count_t   ingress_count;
  count_t   event_count;
  count_t   lane_count;
  count_t   sum_count;
  count_t   compound_count;
  count_t   dma_count;
  count_t   count;
  irq_src_t event_irq;
  irq_src_t sum_irq;
  irq_src_t compound_irq;
  irq_src_t dma_irq;
  irq_src_t irq_src;

  // ingress and demodulator
  logic                                       frame_entry;
  logic                                       frame_valid;
  frame_t                                     frame;
  logic                                       afe_in_reset;
  logic                                       frame_rate_error;
  logic [NumChannels-1:0][ElementW-1:0]       element_map;
  logic [NumAfeLanes-1:0][15:0]               pattern_errors;
  rx_tag_t                                    rx_tag;
  logic                                       iq_valid;
  iq_frame_t                                  iq;
  logic [SampleIdxW-1:0]                      iq_index;

  // sequencing
  event_t                                     next_event;
  logic                                       prepare;
  logic                                       tx_prep_done;
  logic                                       delay_prep_done;
  logic                                       apod_prep_done;
  logic                                       fire;
  logic                                       first_pulse;
  logic                                       tx_done;
  logic signed [TcW-1:0]                      tc;
  logic                                       tc_valid;
  logic                                       load_start;
  logic                                       load_done;
  logic                                       event_abort;
  logic                                       start_refused;
  logic [EventCountW-1:0]                     active_frame_length;
  logic                                       running;
  logic                                       shadow_locked;
  logic [31:0]                                frame_count;
  slot_t                                      slot;
  geo_beat_t                                  geo_beat;
  tx_ref_t                                    tx_ref;

  // beamforming datapath
  localparam int unsigned LaneGroups = 8;

  delay_vec_t                                 delay_word;
  lane_tag_t                                  delay_tag;
  lane_tag_t [LaneGroups-1:0]                 delay_tag_copy;
  weight_vec_t                                weight;
  gain_vec_t                                  line_gain;
  tap_set_t [NumLanes-1:0]                    taps;
  lane_vec_t                                  lane_out;
  lane_tag_t                                  lane_tag;
  out_vec_t                                   sum_out;
  slot_t                                      sum_slot;
  logic                                       cascade_error;
  logic [EventW-1:0]                          cascade_error_event;
  logic [FiringW-1:0]                         cascade_error_firing;
  out_vec_t                                   compound_out;
  slot_t                                      compound_slot;
  record_lines_t                              record_lines;
  logic [RingOffsetW-1:0]                     status_ring_write;
  logic [31:0]                                status_sequence;
  logic                                       status_dma_stopped;
  logic                                       dma_busy;
  logic                                       ring_restart;

  // register file
  rkb_regfile u_regfile (
    .clk_i           (clk_i),
    .rst_ni          (core_rst_n),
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
    .cfg_o           (cfg),
    .cmd_o           (cmd),
    .ring_restart_o  (ring_restart),
    .table_req_o     (table_req),
    .table_rsp_i     (table_rsp),
    .tables_locked_i (running),
    .shadow_locked_i (shadow_locked),
    .status_i        (status),
    .dma_busy_i      (dma_busy),
    .active_length_i (active_frame_length),
    .count_i         (count),
    .pattern_errors_i(pattern_errors),
    .irq_src_i       (irq_src),
    .irq_o           (irq_o)
  );

  assign table_rsp = ingress_table_rsp | demod_table_rsp | delay_table_rsp
                   | apod_table_rsp | tx_table_rsp | event_table_rsp;

  assign count = ingress_count | event_count | lane_count | sum_count
               | compound_count | dma_count;

  assign irq_src = event_irq | sum_irq | compound_irq | dma_irq;

  // AFE ingress
  rkb_afe_ingress u_afe_ingress (
    .clk_i           (clk_i),
    .rst_ni          (core_rst_n),
    .afe_clk_i       (afe_clk_i),
    .afe_rst_ni      (afe_rst_n),
    .afe_valid_i     (afe_valid_i),
    .afe_data_i      (afe_data_i),
    .test_pattern_i  (cfg.test_pattern),
    .table_req_i     (table_req),
    .table_rsp_o     (ingress_table_rsp),
    .frame_entry_o   (frame_entry),
    .frame_valid_o   (frame_valid),
    .frame_o         (frame),
    .afe_in_reset_o  (afe_in_reset),
    .rate_error_o    (frame_rate_error),
    .element_map_o   (element_map),
    .pattern_errors_o(pattern_errors),
    .count_o         (ingress_count)
  );

  // IQ demodulator
  rkb_iq_demod u_iq_demod (
    .clk_i          (clk_i),
    .rst_ni         (core_rst_n),
    .frame_valid_i  (frame_valid),
    .frame_i        (frame),
    .tag_i          (rx_tag),
    .nco_increment_i(cfg.nco_increment),
    .table_req_i    (table_req),
    .table_rsp_o    (demod_table_rsp),
    .iq_valid_o     (iq_valid),
    .iq_o           (iq),
    .iq_index_o     (iq_index)
  );

  // channel delay buffer
  rkb_chan_buffer u_chan_buffer (
    .clk_i     (clk_i),
    .rst_ni    (core_rst_n),
    .iq_valid_i(iq_valid),
    .iq_i      (iq),
    .iq_index_i(iq_index),
    .slot_i    (slot),
    .delay_i   (delay_word),
    .tag_i     (delay_tag),
    .taps_o    (taps)
  );

  // event sequencer
  rkb_event_seq u_event_seq (
    .clk_i                  (clk_i),
    .rst_ni                 (core_rst_n),
    .cfg_i                  (cfg),
    .cmd_i                  (cmd),
    .table_req_i            (table_req),
    .table_rsp_o            (event_table_rsp),
    .trig_i                 (trig_i),
    .frame_entry_i          (frame_entry),
    .afe_in_reset_i         (afe_in_reset),
    .frame_rate_error_i     (frame_rate_error),
    .cascade_error_i        (cascade_error),
    .cascade_error_event_i  (cascade_error_event),
    .cascade_error_firing_i (cascade_error_firing),
    .casc_mark_i            (casc_mark_i),
    .casc_mark_o            (casc_mark_o),
    .rx_tag_o               (rx_tag),
    .slot_o                 (slot),
    .event_o                (next_event),
    .prepare_o              (prepare),
    .tx_prep_done_i         (tx_prep_done),
    .delay_prep_done_i      (delay_prep_done),
    .apod_prep_done_i       (apod_prep_done),
    .fire_o                 (fire),
    .first_pulse_i          (first_pulse),
    .tx_done_i              (tx_done),
    .tc_o                   (tc),
    .tc_valid_o             (tc_valid),
    .load_start_o           (load_start),
    .load_done_i            (load_done),
    .abort_o                (event_abort),
    .refused_o              (start_refused),
    .running_o              (running),
    .shadow_locked_o        (shadow_locked),
    .active_length_o        (active_frame_length),
    .frame_count_o          (frame_count),
    .status_o               (status),
    .ring_write_i           (status_ring_write),
    .sequence_i             (status_sequence),
    .dma_stopped_i          (status_dma_stopped),
    .count_o                (event_count),
    .irq_o                  (event_irq)
  );

  // transmit sequencer
  rkb_tx_seq u_tx_seq (
    .clk_i         (clk_i),
    .rst_ni        (core_rst_n),
    .cfg_i         (cfg),
    .table_req_i   (table_req),
    .table_rsp_o   (tx_table_rsp),
    .geo_i         (geo_beat),
    .event_i       (next_event),
    .prepare_i     (prepare),
    .prep_done_o   (tx_prep_done),
    .tx_ref_o      (tx_ref),
    .fire_i        (fire),
    .first_pulse_o (first_pulse),
    .tx_done_o     (tx_done),
    .trig_o        (trig_o),
    .tx_pos_o      (tx_pos_o),
    .tx_neg_o      (tx_neg_o),
    .tr_o          (tr_o),
    .tgc_start_o   (tgc_start_o)
  );

  // focusing-delay generator
  rkb_delay_gen #(
    .SliceGroups(LaneGroups)
  ) u_delay_gen (
    .clk_i        (clk_i),
    .rst_ni       (core_rst_n),
    .cfg_i        (cfg),
    .table_req_i  (table_req),
    .table_rsp_o  (delay_table_rsp),
    .element_map_i(element_map),
    .load_start_i (load_start),
    .load_done_o  (load_done),
    .geo_o        (geo_beat),
    .event_i      (next_event),
    .prepare_i    (prepare),
    .prep_done_o  (delay_prep_done),
    .tx_ref_i     (tx_ref),
    .fire_i       (fire),
    .tc_i         (tc),
    .tc_valid_i   (tc_valid),
    .slot_i       (slot),
    .delay_o      (delay_word),
    .tag_o        (delay_tag),
    .tag_copy_o   (delay_tag_copy)
  );

  // apodization generator
  rkb_apod_gen u_apod_gen (
    .clk_i      (clk_i),
    .rst_ni     (core_rst_n),
    .cfg_i      (cfg),
    .table_req_i(table_req),
    .table_rsp_o(apod_table_rsp),
    .geo_i      (geo_beat),
    .event_i    (next_event),
    .prepare_i  (prepare),
    .prep_done_o(apod_prep_done),
    .fire_i     (fire),
    .slot_i     (slot),
    .weight_o   (weight),
    .gain_o     (line_gain)
  );

  // interpolate-and-rotate lanes
  rkb_lane_array #(
    .GroupSize(NumLanes / LaneGroups)
  ) u_lane_array (
    .clk_i     (clk_i),
    .rst_ni    (core_rst_n),
    .delay_i   (delay_word),
    .tag_i     (delay_tag),
    .tag_copy_i(delay_tag_copy),
    .weight_i  (weight),
    .taps_i    (taps),
    .lane_o    (lane_out),
    .tag_o     (lane_tag),
    .count_o   (lane_count)
  );

  // summation and cascade
  rkb_summation u_summation (
    .clk_i                  (clk_i),
    .rst_ni                 (core_rst_n),
    .role_i                 (cfg.role),
    .lane_i                 (lane_out),
    .tag_i                  (lane_tag),
    .slot_i                 (slot),
    .gain_i                 (line_gain),
    .casc_sum_i             (casc_sum_i),
    .casc_sum_o             (casc_sum_o),
    .sum_o                  (sum_out),
    .slot_o                 (sum_slot),
    .cascade_error_o        (cascade_error),
    .cascade_error_event_o  (cascade_error_event),
    .cascade_error_firing_o (cascade_error_firing),
    .count_o                (sum_count),
    .irq_o                  (sum_irq)
  );

  // compounding and ensemble buffer
  rkb_compound_buf u_compound_buf (
    .clk_i  (clk_i),
    .rst_ni (core_rst_n),
    .abort_i       (event_abort),
    .refused_i     (start_refused),
    .sum_i         (sum_out),
    .slot_i        (sum_slot),
    .out_o         (compound_out),
    .slot_o        (compound_slot),
    .record_lines_o(record_lines),
    .count_o       (compound_count),
    .irq_o         (compound_irq)
  );

  // output DMA
  rkb_out_dma u_out_dma (
    .clk_i          (clk_i),
    .rst_ni         (core_rst_n),
    .cfg_i          (cfg),
    .cmd_i          (cmd),
    .event_i        (next_event),
    .ring_restart_i (ring_restart),
    .fire_i         (fire),
    .frame_count_i  (frame_count),
    .abort_i        (event_abort),
    .data_i         (compound_out),
    .slot_i         (compound_slot),
    .record_lines_i (record_lines),
    .awvalid_o      (m_axi_awvalid_o),
    .awready_i      (m_axi_awready_i),
    .awid_o         (m_axi_awid_o),
    .awaddr_o       (m_axi_awaddr_o),
    .awlen_o        (m_axi_awlen_o),
    .awsize_o       (m_axi_awsize_o),
    .awburst_o      (m_axi_awburst_o),
    .awcache_o      (m_axi_awcache_o),
    .awprot_o       (m_axi_awprot_o),
    .wvalid_o       (m_axi_wvalid_o),
    .wready_i       (m_axi_wready_i),
    .wdata_o        (m_axi_wdata_o),
    .wstrb_o        (m_axi_wstrb_o),
    .wlast_o        (m_axi_wlast_o),
    .bvalid_i       (m_axi_bvalid_i),
    .bready_o       (m_axi_bready_o),
    .bid_i          (m_axi_bid_i),
    .bresp_i        (m_axi_bresp_i),
    .ring_write_o   (status_ring_write),
    .sequence_o     (status_sequence),
    .dma_stopped_o  (status_dma_stopped),
    .dma_busy_o     (dma_busy),
    .count_o        (dma_count),
    .irq_o          (dma_irq)
  );

endmodule
