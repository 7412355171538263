`include "rkb_assert.svh"

module rkb_regfile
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
    output logic       [   ApbDataW-1:0]       prdata_o,
    output logic                               pready_o,
    output logic                               pslverr_o,
    output cfg_t                               cfg_o,
    output cmd_t                               cmd_o,
    output logic                               ring_restart_o,
    output table_req_t                         table_req_o,
    input  table_rsp_t                         table_rsp_i,
    input  logic                               tables_locked_i,
    input  logic                               shadow_locked_i,
    input  status_t                            status_i,
    input  logic                               dma_busy_i,
    input  logic       [EventCountW-1:0]       active_length_i,
    input  count_t                             count_i,
    input  logic       [NumAfeLanes-1:0][15:0] pattern_errors_i,
    input  irq_src_t                           irq_src_i,
    output logic                               irq_o
);

  localparam int unsigned WordAddrW = ApbAddrW - 2;
  localparam int unsigned NumDeadWords = NumChannels / 32;
  localparam int unsigned NumTables = 8;
  localparam int unsigned TableIndexW = 12;
  localparam int unsigned TableTimeout = NumEvents * EventWords + 64;
  localparam int unsigned TableWaitW = $clog2(TableTimeout + 1);
  localparam int unsigned MaxFrameLength = NumEvents;

  // counters in register order from FRAME_COUNT
  typedef enum logic [3:0] {
    CntFrame,
    CntDrop,
    CntOverflow,
    CntReject,
    CntMissedTrigger,
    CntOutOfWindow,
    CntSaturation,
    CntAfeError,
    CntCascadeError
  } counter_e;

  localparam int unsigned NumCounters = 9;

  // interrupt bit numbers
  localparam int unsigned IrqFrameDone = 0;
  localparam int unsigned IrqEventDone = 1;
  localparam int unsigned IrqDrop = 2;
  localparam int unsigned IrqOverflow = 3;
  localparam int unsigned IrqAxiError = 4;
  localparam int unsigned IrqAfeError = 5;
  localparam int unsigned IrqCascadeError = 6;
  localparam int unsigned IrqArmRefused = 7;
  localparam int unsigned IrqMissedTrigger = 8;
  localparam int unsigned IrqCommitDone = 9;
  localparam int unsigned IrqGroupInvalid = 10;

  // CMD bits
  localparam int unsigned CmdArm = 0;
  localparam int unsigned CmdStop = 1;
  localparam int unsigned CmdCommit = 2;
  localparam int unsigned CmdSoftTrigger = 3;
  localparam int unsigned CmdRingRearm = 4;

  // field positions
  localparam int unsigned RingBaseLoLsb = 12;
  localparam int unsigned RingBaseHiW = AxiAddrW - 32;
  localparam int unsigned RingSizeLsb = 12;
  localparam int unsigned RingReadLsb = 6;

  localparam logic [ApbAddrW-1:0] TableBase[NumTables] = '{
      TableElementBase,
      TableWindowBase,
      TablePatternBase,
      TableFirBase,
      TableChannelBase,
      TableMapBase,
      TableEventBase,
      TableEventActiveBase
  };

  localparam int unsigned TableWords[NumTables] = '{
      NumChannels * 4,
      NumWindows * WindowTaps,
      NumPatterns * PatternStates,
      Fir2Taps + Fir4Taps,
      NumChannels,
      NumChannels,
      NumEvents * EventWords,
      NumEvents * EventWords
  };

  localparam table_e TableIds[NumTables] = '{
      TableElement,
      TableWindow,
      TablePattern,
      TableFir,
      TableChannel,
      TableMap,
      TableEvent,
      TableEventActive
  };

  // register state
  logic   [             1:0]               trig_source_q;
  logic   [             1:0]               role_q;
  logic   [             8:0]               frame_length_q;
  logic   [            31:0]               prf_period_q;
  logic   [             5:0]               tr_lead_q;
  logic   [            15:0]               tr_lag_q;
  logic   [            15:0]               tgc_delay_q;
  logic   [             7:0]               state_length_q;
  logic   [      ScaleW-1:0]               sound_scale_q;
  logic   [       LensW-1:0]               lens_delay_q;
  logic   [        NcoW-1:0]               nco_increment_q;
  logic   [ GroupDelayW-1:0]               group_delay2_q;
  logic   [ GroupDelayW-1:0]               group_delay4_q;
  logic   [             1:0]               test_pattern_q;
  logic   [       GainW-1:0]               gain_max_q;
  logic   [            31:0]               probe_end0_x_q;
  logic   [            31:0]               probe_end0_z_q;
  logic   [            31:0]               probe_end1_x_q;
  logic   [            31:0]               probe_end1_z_q;
  logic   [NumDeadWords-1:0][        31:0] dead_mask_q;
  logic   [31:RingBaseLoLsb]               ring_base_lo_q;
  logic   [ RingBaseHiW-1:0]               ring_base_hi_q;
  logic   [  31:RingSizeLsb]               ring_size_q;
  logic   [  31:RingReadLsb]               ring_read_q;
  logic   [      NumIrq-1:0]               int_status_q;
  logic   [      NumIrq-1:0]               int_enable_q;
  logic   [ NumCounters-1:0][CounterW-1:0] counter_q;
  cmd_t                                    cmd_q;
  logic                                    ring_restart_q;
  logic                                    irq_q;
  logic   [  TableWaitW-1:0]               table_wait_q;

  // access decode
  logic                                    access;
  logic                                    write_access;
  logic   [   WordAddrW-1:0]               word_addr;
  logic                                    reg_hit;
  logic                                    reg_read_only;
  logic                                    reg_locked;
  logic                                    ring_locked;
  logic                                    reg_ring;
  logic                                    ring_write_done;
  logic   [    ApbDataW-1:0]               reg_rdata;
  logic                                    table_hit;
  table_e                                  table_id;
  logic   [    ApbAddrW-1:0]               table_offset;
  logic                                    table_blocked;
  logic                                    table_timeout;
  logic                                    reg_error;
  logic                                    write_done;
  logic                                    read_first;
  logic                                    read_ready_q;
  logic                                    read_error_q;
  logic   [    ApbDataW-1:0]               read_data_q;
  logic   [    ApbDataW-1:0]               table_rdata;

  assign access       = psel_i && penable_i;
  assign write_access = access && pwrite_i;
  assign word_addr    = paddr_i[ApbAddrW-1:2];

  function automatic logic hit(logic [WordAddrW-1:0] word, logic [ApbAddrW-1:0] addr);
    return word == WordAddrW'(addr >> 2);
  endfunction

  // table windows
  always_comb begin
    table_hit    = 1'b0;
    table_id     = TableNone;
    table_offset = '0;
    for (int t = 0; t < NumTables; t++) begin
      if ((paddr_i >= TableBase[t]) && (paddr_i < TableBase[t] + ApbAddrW'(4 * TableWords[t]))) begin
        table_hit    = 1'b1;
        table_id     = TableIds[t];
        table_offset = paddr_i - TableBase[t];
      end
    end
  end

  always_comb begin
    table_blocked = 1'b0;
    if (pwrite_i) begin
      unique case (table_id)
        TableEvent:       table_blocked = shadow_locked_i;
        TableEventActive: table_blocked = 1'b1;
        default:          table_blocked = tables_locked_i;
      endcase
    end
  end

  assign table_timeout = (table_wait_q == TableWaitW'(TableTimeout));

  // the ring registers also wait for the DMA to drain
  assign ring_locked   = tables_locked_i || dma_busy_i;

  // line weight table
  logic [MaxLines-1:0][LineWeightW-1:0] line_weight_q;

  // register read and access type
  always_comb begin
    reg_hit       = 1'b1;
    reg_read_only = 1'b0;
    reg_locked    = 1'b0;
    reg_ring      = 1'b0;
    reg_rdata     = '0;

    if (hit(word_addr, RegId)) begin
      reg_rdata     = BlockId;
      reg_read_only = 1'b1;
    end else if (hit(word_addr, RegVersion)) begin
      reg_rdata     = BlockVersion;
      reg_read_only = 1'b1;
    end else if (hit(word_addr, RegCtrl)) begin
      reg_rdata  = 32'({role_q, trig_source_q});
      reg_locked = tables_locked_i;
    end else if (hit(word_addr, RegCmd)) begin
      reg_rdata = '0;
    end else if (hit(word_addr, RegStatus)) begin
      reg_rdata[0]     = status_i.running;
      reg_rdata[1]     = status_i.commit_pending;
      reg_rdata[2]     = status_i.active_bank;
      reg_rdata[3]     = status_i.in_flight;
      reg_rdata[4]     = status_i.dma_stopped;
      reg_rdata[5]     = dma_busy_i;
      reg_rdata[15:8]  = 8'(status_i.event_index);
      reg_rdata[23:16] = status_i.firing;
      reg_read_only    = 1'b1;
    end else if (hit(word_addr, RegFrameLen)) begin
      reg_rdata  = 32'(frame_length_q);
      reg_locked = shadow_locked_i;
    end else if (hit(word_addr, RegFrameLenActive)) begin
      reg_rdata     = 32'(active_length_i);
      reg_read_only = 1'b1;
    end else if (hit(word_addr, RegPrfPeriod)) begin
      reg_rdata = prf_period_q;
    end else if (hit(word_addr, RegTrLead)) begin
      reg_rdata  = 32'(tr_lead_q);
      reg_locked = tables_locked_i;
    end else if (hit(word_addr, RegTrLag)) begin
      reg_rdata  = 32'(tr_lag_q);
      reg_locked = tables_locked_i;
    end else if (hit(word_addr, RegTgcDelay)) begin
      reg_rdata  = 32'(tgc_delay_q);
      reg_locked = tables_locked_i;
    end else if (hit(word_addr, RegStateLength)) begin
      reg_rdata  = 32'(state_length_q);
      reg_locked = tables_locked_i;
    end else if (hit(word_addr, RegSoundScale)) begin
      reg_rdata  = 32'(sound_scale_q);
      reg_locked = tables_locked_i;
    end else if (hit(word_addr, RegLensDelay)) begin
      reg_rdata  = 32'(lens_delay_q);
      reg_locked = tables_locked_i;
    end else if (hit(word_addr, RegNcoIncrement)) begin
      reg_rdata  = nco_increment_q;
      reg_locked = tables_locked_i;
    end else if (hit(word_addr, RegGroupDelay2)) begin
      reg_rdata  = 32'(group_delay2_q);
      reg_locked = tables_locked_i;
    end else if (hit(word_addr, RegGroupDelay4)) begin
      reg_rdata  = 32'(group_delay4_q);
      reg_locked = tables_locked_i;
    end else if (hit(word_addr, RegTestPattern)) begin
      reg_rdata = 32'(test_pattern_q);
    end else if (hit(word_addr, RegGainMax)) begin
      reg_rdata  = 32'(gain_max_q);
      reg_locked = tables_locked_i;
    end else if (hit(word_addr, RegProbeEnd0X)) begin
      reg_rdata  = probe_end0_x_q;
      reg_locked = tables_locked_i;
    end else if (hit(word_addr, RegProbeEnd0Z)) begin
      reg_rdata  = probe_end0_z_q;
      reg_locked = tables_locked_i;
    end else if (hit(word_addr, RegProbeEnd1X)) begin
      reg_rdata  = probe_end1_x_q;
      reg_locked = tables_locked_i;
    end else if (hit(word_addr, RegProbeEnd1Z)) begin
      reg_rdata  = probe_end1_z_q;
      reg_locked = tables_locked_i;
    end else if ((word_addr >= RegDeadMask0[ApbAddrW-1:2])
                 && (word_addr < RegDeadMask0[ApbAddrW-1:2] + WordAddrW'(NumDeadWords))) begin
      reg_rdata  = dead_mask_q[word_addr[$clog2(NumDeadWords)-1:0]];
      reg_locked = tables_locked_i;
    end else if (hit(word_addr, RegRingBaseLo)) begin
      reg_rdata  = {ring_base_lo_q, RingBaseLoLsb'(0)};
      reg_locked = ring_locked;
      reg_ring   = 1'b1;
    end else if (hit(word_addr, RegRingBaseHi)) begin
      reg_rdata  = 32'(ring_base_hi_q);
      reg_locked = ring_locked;
      reg_ring   = 1'b1;
    end else if (hit(word_addr, RegRingSize)) begin
      reg_rdata  = {ring_size_q, RingSizeLsb'(0)};
      reg_locked = ring_locked;
      reg_ring   = 1'b1;
    end else if (hit(word_addr, RegRingWrite)) begin
      reg_rdata     = status_i.ring_write;
      reg_read_only = 1'b1;
    end else if (hit(word_addr, RegRingRead)) begin
      reg_rdata = {ring_read_q, RingReadLsb'(0)};
    end else if (hit(word_addr, RegIntStatus)) begin
      reg_rdata = 32'(int_status_q);
    end else if (hit(word_addr, RegIntEnable)) begin
      reg_rdata = 32'(int_enable_q);
    end else if (hit(word_addr, RegSequence)) begin
      reg_rdata     = status_i.sequence_number;
      reg_read_only = 1'b1;
    end else if ((word_addr >= RegFrameCount[ApbAddrW-1:2])
                 && (word_addr < RegFrameCount[ApbAddrW-1:2] + WordAddrW'(NumCounters))) begin
      reg_rdata = counter_q[4'(word_addr-RegFrameCount[ApbAddrW-1:2])];
    end else if ((word_addr >= RegPatternError0[ApbAddrW-1:2])
                 && (word_addr < RegPatternError0[ApbAddrW-1:2] + WordAddrW'(NumAfeLanes))) begin
      reg_rdata     = 32'(pattern_errors_i[word_addr[AfeLaneW-1:0]]);
      reg_read_only = 1'b1;
    end else if ((word_addr >= TableLineWeightBase[ApbAddrW-1:2])
                 && (word_addr < TableLineWeightBase[ApbAddrW-1:2] + WordAddrW'(MaxLines))) begin
      reg_rdata  = 32'(line_weight_q[word_addr[LineW-1:0]]);
      reg_locked = tables_locked_i;
    end else begin
      reg_hit = 1'b0;
    end
  end

  assign reg_error  = !reg_hit || (pwrite_i && (reg_read_only || reg_locked));

  // APB response
  assign read_first = access && !pwrite_i && !table_hit && !read_ready_q;

  always_comb begin
    pready_o    = 1'b0;
    pslverr_o   = 1'b0;
    table_req_o = '0;

    if (access && rst_ni) begin
      if (table_hit && !table_blocked) begin
        table_req_o.valid    = !table_timeout;
        table_req_o.write    = pwrite_i;
        table_req_o.table_id = table_id;
        table_req_o.index    = TableIndexW'(table_offset >> 2);
        table_req_o.wdata    = pwdata_i;
        pready_o             = table_rsp_i.ready || table_timeout;
        pslverr_o            = table_rsp_i.error || table_timeout;
      end else if (table_hit) begin
        pready_o  = 1'b1;
        pslverr_o = 1'b1;
      end else if (pwrite_i) begin
        pready_o  = 1'b1;
        pslverr_o = reg_error;
      end else begin
        pready_o  = read_ready_q;
        pslverr_o = read_error_q;
      end
    end
  end

  // Register reads are answered from flops in the second access cycle, so
  // that no address decode reaches prdata_o.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ready_q <= 1'b0;
      read_error_q <= 1'b0;
      read_data_q  <= '0;
    end else begin
      read_ready_q <= read_first;
      if (read_first) begin
        read_error_q <= reg_error;
        read_data_q  <= reg_error ? '0 : reg_rdata;
      end else begin
        read_error_q <= 1'b0;
        read_data_q  <= '0;
      end
    end
  end

  // a table answers only when asked, so its data needs no address decode
  assign table_rdata = (table_rsp_i.ready && !pwrite_i) ? table_rsp_i.rdata : '0;
  assign prdata_o    = read_data_q | table_rdata;

  // A table unit that never answers would hang the bus, so the access is
  // ended with an error once the wait reaches the timeout. The timeout is
  // longer than the event table clear after reset, which holds early accesses.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_wait_q <= '0;
    end else if (table_req_o.valid && !table_rsp_i.ready) begin
      table_wait_q <= table_wait_q + 1'b1;
    end else begin
      table_wait_q <= '0;
    end
  end

  assign write_done = write_access && pready_o && !pslverr_o && !table_hit;
  assign ring_write_done = write_done && reg_ring;

  // configuration registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_source_q   <= '0;
      role_q          <= '0;
      frame_length_q  <= '0;
      prf_period_q    <= PrfPeriodReset;
      tr_lead_q       <= '0;
      tr_lag_q        <= '0;
      tgc_delay_q     <= '0;
      state_length_q  <= 8'd1;
      sound_scale_q   <= SoundScaleReset;
      lens_delay_q    <= '0;
      nco_increment_q <= NcoIncrementReset;
      group_delay2_q  <= GroupDelay2Reset;
      group_delay4_q  <= GroupDelay4Reset;
      test_pattern_q  <= '0;
      gain_max_q      <= GainMaxReset;
      probe_end0_x_q  <= '0;
      probe_end0_z_q  <= '0;
      probe_end1_x_q  <= '0;
      probe_end1_z_q  <= '0;
      dead_mask_q     <= '0;
      ring_base_lo_q  <= '0;
      ring_base_hi_q  <= '0;
      ring_size_q     <= '0;
      ring_read_q     <= '0;
      int_enable_q    <= '0;
    end else begin
      if (write_done && hit(word_addr, RegCtrl)) begin
        trig_source_q <= pwdata_i[1:0];
        role_q        <= pwdata_i[3:2];
      end

      // lengths past the table size are held at the table size
      if (write_done && hit(word_addr, RegFrameLen)) begin
        frame_length_q <= (pwdata_i[8:0] > 9'(MaxFrameLength)) ? 9'(MaxFrameLength) : pwdata_i[8:0];
      end

      if (write_done && hit(word_addr, RegPrfPeriod)) prf_period_q <= pwdata_i;
      if (write_done && hit(word_addr, RegTrLead)) tr_lead_q <= pwdata_i[5:0];
      if (write_done && hit(word_addr, RegTrLag)) tr_lag_q <= pwdata_i[15:0];
      if (write_done && hit(word_addr, RegTgcDelay)) tgc_delay_q <= pwdata_i[15:0];
      if (write_done && hit(word_addr, RegStateLength)) state_length_q <= pwdata_i[7:0];
      if (write_done && hit(word_addr, RegSoundScale)) sound_scale_q <= pwdata_i[ScaleW-1:0];
      if (write_done && hit(word_addr, RegLensDelay)) lens_delay_q <= pwdata_i[LensW-1:0];
      if (write_done && hit(word_addr, RegNcoIncrement)) nco_increment_q <= pwdata_i;
      if (write_done && hit(word_addr, RegGroupDelay2)) group_delay2_q <= pwdata_i[GroupDelayW-1:0];
      if (write_done && hit(word_addr, RegGroupDelay4)) group_delay4_q <= pwdata_i[GroupDelayW-1:0];
      if (write_done && hit(word_addr, RegTestPattern)) test_pattern_q <= pwdata_i[1:0];
      if (write_done && hit(word_addr, RegGainMax)) gain_max_q <= pwdata_i[GainW-1:0];
      if (write_done && hit(word_addr, RegProbeEnd0X)) probe_end0_x_q <= pwdata_i;
      if (write_done && hit(word_addr, RegProbeEnd0Z)) probe_end0_z_q <= pwdata_i;
      if (write_done && hit(word_addr, RegProbeEnd1X)) probe_end1_x_q <= pwdata_i;
      if (write_done && hit(word_addr, RegProbeEnd1Z)) probe_end1_z_q <= pwdata_i;

      for (int w = 0; w < NumDeadWords; w++) begin
        if (write_done && hit(word_addr, RegDeadMask0 + ApbAddrW'(4 * w)))
          dead_mask_q[w] <= pwdata_i;
      end

      if (write_done && hit(word_addr, RegRingBaseLo)) ring_base_lo_q <= pwdata_i[31:RingBaseLoLsb];
      if (write_done && hit(word_addr, RegRingBaseHi)) ring_base_hi_q <= pwdata_i[RingBaseHiW-1:0];
      if (write_done && hit(word_addr, RegRingSize)) ring_size_q <= pwdata_i[31:RingSizeLsb];

      // a new ring starts empty
      if (ring_write_done) begin
        ring_read_q <= '0;
      end else if (write_done && hit(word_addr, RegRingRead)) begin
        ring_read_q <= pwdata_i[31:RingReadLsb];
      end

      if (write_done && hit(word_addr, RegIntEnable)) int_enable_q <= pwdata_i[NumIrq-1:0];
    end
  end

  // line weights, a larger value is held at one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_weight_q <= {MaxLines{LineWeightOne}};
    end else begin
      for (int l = 0; l < MaxLines; l++) begin
        if (write_done && hit(word_addr, TableLineWeightBase + ApbAddrW'(4 * l))) begin
          line_weight_q[l] <= (pwdata_i[LineWeightW-1:0] > LineWeightOne)
                            ? LineWeightOne : pwdata_i[LineWeightW-1:0];
        end
      end
    end
  end

  // counters
  logic [NumCounters-1:0][CounterW-1:0] increment;

  always_comb begin
    increment                   = '0;
    increment[CntFrame]         = CounterW'(count_i.frame);
    increment[CntDrop]          = CounterW'(count_i.drop);
    increment[CntOverflow]      = CounterW'(count_i.overflow);
    increment[CntReject]        = CounterW'(count_i.reject);
    increment[CntMissedTrigger] = CounterW'(count_i.missed_trigger);
    increment[CntOutOfWindow]   = CounterW'(count_i.out_of_window);
    increment[CntSaturation]    = CounterW'(count_i.saturation);
    increment[CntAfeError]      = CounterW'(count_i.afe_error);
    increment[CntCascadeError]  = CounterW'(count_i.cascade_error);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_q <= '0;
    end else begin
      for (int c = 0; c < NumCounters; c++) begin
        if (write_done && hit(word_addr, RegFrameCount + ApbAddrW'(4 * c))) begin
          counter_q[c] <= pwdata_i + increment[c];
        end else begin
          counter_q[c] <= counter_q[c] + increment[c];
        end
      end
    end
  end

  // interrupts
  logic [NumIrq-1:0] irq_set;
  logic [NumIrq-1:0] irq_clear;
  logic [NumIrq-1:0] int_status_d;
  logic [NumIrq-1:0] int_enable_d;

  always_comb begin
    irq_set                   = '0;
    irq_set[IrqFrameDone]     = irq_src_i.frame_done;
    irq_set[IrqEventDone]     = irq_src_i.event_done;
    irq_set[IrqDrop]          = irq_src_i.drop;
    irq_set[IrqOverflow]      = irq_src_i.overflow;
    irq_set[IrqAxiError]      = irq_src_i.axi_error;
    irq_set[IrqAfeError]      = irq_src_i.afe_error;
    irq_set[IrqCascadeError]  = irq_src_i.cascade_error;
    irq_set[IrqArmRefused]    = irq_src_i.arm_refused;
    irq_set[IrqMissedTrigger] = irq_src_i.missed_trigger;
    irq_set[IrqCommitDone]    = irq_src_i.commit_done;
    irq_set[IrqGroupInvalid]  = irq_src_i.group_invalid;
  end

  assign irq_clear = write_done && hit(word_addr, RegIntStatus) ? pwdata_i[NumIrq-1:0] : '0;
  assign int_status_d = (int_status_q & ~irq_clear) | irq_set;
  assign int_enable_d = write_done && hit(
      word_addr, RegIntEnable
  ) ? pwdata_i[NumIrq-1:0] : int_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      int_status_q <= int_status_d;
      irq_q        <= |(int_status_d & int_enable_d);
    end
  end

  assign irq_o = irq_q;

  // command pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q <= '0;
    end else begin
      cmd_q <= '0;
      if (write_done && hit(word_addr, RegCmd)) begin
        cmd_q.arm          <= pwdata_i[CmdArm];
        cmd_q.stop         <= pwdata_i[CmdStop];
        cmd_q.commit       <= pwdata_i[CmdCommit];
        cmd_q.soft_trigger <= pwdata_i[CmdSoftTrigger];
        cmd_q.ring_rearm   <= pwdata_i[CmdRingRearm];
      end
    end
  end

  assign cmd_o = cmd_q;

  // ring restart, in the cycle in which the new ring reaches cfg_o
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_restart_q <= 1'b0;
    end else begin
      ring_restart_q <= ring_write_done;
    end
  end

  assign ring_restart_o = ring_restart_q;

  // configuration out
  always_comb begin
    cfg_o               = '0;
    cfg_o.trig_source   = trig_source_e'(trig_source_q);
    cfg_o.role          = cascade_role_e'(role_q);
    cfg_o.test_pattern  = test_pattern_e'(test_pattern_q);
    cfg_o.prf_period    = prf_period_q;
    cfg_o.tr_lead       = tr_lead_q;
    cfg_o.tr_lag        = tr_lag_q;
    cfg_o.tgc_delay     = tgc_delay_q;
    cfg_o.state_length  = state_length_q;
    cfg_o.sound_scale   = sound_scale_q;
    cfg_o.lens_delay    = lens_delay_q;
    cfg_o.nco_increment = nco_increment_q;
    cfg_o.group_delay2  = group_delay2_q;
    cfg_o.group_delay4  = group_delay4_q;
    cfg_o.gain_max      = gain_max_q;
    cfg_o.probe_end0_x  = probe_end0_x_q;
    cfg_o.probe_end0_z  = probe_end0_z_q;
    cfg_o.probe_end1_x  = probe_end1_x_q;
    cfg_o.probe_end1_z  = probe_end1_z_q;
    cfg_o.dead_mask     = dead_mask_q;
    cfg_o.ring_base     = {ring_base_hi_q, ring_base_lo_q, RingBaseLoLsb'(0)};
    cfg_o.ring_size     = {ring_size_q, RingSizeLsb'(0)};
    cfg_o.ring_read     = {ring_read_q, RingReadLsb'(0)};
    cfg_o.frame_length  = EventCountW'(frame_length_q);
    cfg_o.line_weight   = line_weight_q;
  end

  // write strobes and protection are not used, every write is a full word
  logic unused_apb;
  assign unused_apb = ^{pstrb_i, pprot_i, paddr_i[1:0]};

  `RKB_ASSERT_KNOWN(ApbSelectKnown, psel_i)
  `RKB_ASSERT(ApbEnableAfterSetup, (psel_i && !penable_i) |=> (psel_i && penable_i))
  `RKB_ASSERT(ApbStableInAccess, (access && !pready_o) |=> ($stable(paddr_i) && $stable(pwrite_i)))
  `RKB_ASSERT(TableRspOnlyWhenAsked, table_rsp_i.ready |-> table_req_o.valid)
  `RKB_ASSERT(ReadOneWait, read_first |=> (access && pready_o))
  `RKB_ASSERT(ReadDataIdle, !read_ready_q |-> (read_data_q == '0))
  `RKB_ASSERT(CmdAfterWrite, (|cmd_o) |-> $past(write_done && hit(word_addr, RegCmd)))
  `RKB_ASSERT(RingWriteDrained, ring_write_done |-> !tables_locked_i && !dma_busy_i)
  `RKB_ASSERT(LineWeightWriteStopped, !$stable(line_weight_q) |-> $past
                                      (!tables_locked_i && write_done))
  `RKB_ASSERT(LineWeightAtMostOne, line_weight_q[word_addr[LineW-1:0]] <= LineWeightOne)

endmodule
