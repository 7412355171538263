`include "rkb_assert.svh"

module rkb_dma_drain
  import rkb_pkg::*;
  import rkb_dma_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic         [   AxiAddrW-1:0]                  ring_base_i,
    input  logic         [RingOffsetW-1:0]                  ring_size_i,
    input  logic                                            stopped_i,
    input  logic         [    NumDesc-1:0]                  desc_killed_i,
    input  logic         [    NumDesc-1:0][ LineCountW-1:0] desc_allocated_i,
    input  header_info_t [    NumDesc-1:0]                  desc_info_i,
    input  logic         [    NumDesc-1:0][RingOffsetW-1:0] desc_start_i,
    input  logic         [    NumDesc-1:0][           31:0] desc_sequence_i,
    input  logic         [            1:0]                  bank_full_i,
    input  desc_t        [            1:0]                  bank_desc_i,
    input  logic         [            1:0]                  bank_first_i,
    input  logic         [            1:0]                  bank_last_i,
    output logic                                            drain_bank_o,
    output logic                                            drain_release_o,
    output logic         [      LineW-1:0]                  read_line_o,
    output logic         [      BeatW-1:0]                  read_beat_o,
    input  logic         [   AxiDataW-1:0]                  data_beat_i,
    input  logic                                            beat_space_i,
    input  logic                                            burst_space_i,
    output logic                                            beat_valid_o,
    output logic                                            beat_first_o,
    output logic                                            beat_last_o,
    output logic         [   AxiDataW-1:0]                  beat_data_o,
    output logic         [   AxiAddrW-1:0]                  beat_addr_o,
    output desc_t                                           beat_tag_o
);

  localparam logic [31:0] RecordMagic = 32'h524B_4231;

  // drain: line-major bursts from the full bank, headers after the last data
  typedef enum logic [1:0] {
    DrainIdle,
    DrainSetup,
    DrainRun
  } drain_state_e;

  drain_state_e                    drain_state_q;
  logic                            drain_bank_q;
  desc_t                           drain_desc;
  header_info_t                    drain_info;
  logic         [  LineCountW-1:0] drain_record_q;
  logic         [       LineW-1:0] drain_line_q;
  logic         [    MaxLines-1:0] drain_rest_q;
  logic         [       LineW-1:0] next_line;
  logic         [       BeatW-1:0] drain_beat_q;
  logic                            drain_header_q;
  logic         [ RingOffsetW-1:0] data_offset_q;
  logic         [ RingOffsetW-1:0] header_offset_q;
  logic         [ RingOffsetW-1:0] group_offset_q;
  logic         [ RingOffsetW-1:0] group_next_q;
  logic         [            31:0] line_sequence_q;
  logic                            drain_stop;
  logic                            drain_push;
  logic                            drain_release;
  logic                            burst_end;
  logic                            bank_end;
  logic         [    AxiDataW-1:0] header_beat;

  // increments less the ring size, for ring_add
  logic         [    OffsetSumW:0] burst_less_size_q;
  logic         [RecordBytesW-1:0] record_bytes_q;
  logic         [    OffsetSumW:0] record_less_size_q;

  assign drain_desc = bank_desc_i[drain_bank_q];
  assign drain_info = desc_info_i[drain_desc];
  assign drain_stop = desc_killed_i[drain_desc] || stopped_i;

  always_comb begin
    drain_push = 1'b0;
    if (drain_state_q == DrainRun && beat_space_i) begin
      drain_push = (drain_beat_q != '0) || (burst_space_i && !drain_stop);
    end
  end

  assign burst_end = drain_push && (drain_beat_q == BeatW'(BeatsPerBurst - 1));
  assign bank_end = burst_end && (drain_header_q || !bank_last_i[drain_bank_q])
                 && (drain_record_q + 1'b1 == desc_allocated_i[drain_desc]);
  assign drain_release = (drain_state_q == DrainIdle && bank_full_i[drain_bank_q] && drain_stop)
                      || (drain_state_q == DrainRun && drain_beat_q == '0 && drain_stop)
                      || bank_end;

  // kept lines of the firing, one record each, in line order
  assign next_line = lowest_line(drain_rest_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_state_q   <= DrainIdle;
      drain_bank_q    <= 1'b0;
      drain_record_q  <= '0;
      drain_line_q    <= '0;
      drain_rest_q    <= '0;
      drain_beat_q    <= '0;
      drain_header_q  <= 1'b0;
      data_offset_q   <= '0;
      header_offset_q <= '0;
      group_offset_q  <= '0;
      group_next_q    <= '0;
      line_sequence_q <= '0;
      burst_less_size_q <= '0;
      record_bytes_q <= '0;
      record_less_size_q <= '0;
    end else begin
      burst_less_size_q <= (OffsetSumW + 1)'(BurstBytes) - (OffsetSumW + 1)'(ring_size_i);
      group_next_q <= ring_add(group_offset_q, RecordBytesW'(BurstBytes), burst_less_size_q);

      case (drain_state_q)
        DrainIdle: begin
          if (bank_full_i[drain_bank_q]) begin
            if (drain_stop) begin
              drain_bank_q <= !drain_bank_q;
            end else begin
              drain_state_q <= DrainSetup;
            end
          end
        end

        DrainSetup: begin
          drain_record_q <= '0;
          drain_line_q <= lowest_line(drain_info.keep);
          drain_rest_q <= drain_info.keep & (drain_info.keep - 1'b1);
          drain_beat_q <= '0;
          drain_header_q <= 1'b0;
          header_offset_q <= desc_start_i[drain_desc];
          line_sequence_q <= desc_sequence_i[drain_desc];
          record_bytes_q <= drain_info.record_bytes;
          record_less_size_q <= (OffsetSumW + 1)'(drain_info.record_bytes)
                              - (OffsetSumW + 1)'(ring_size_i);
          if (bank_first_i[drain_bank_q]) begin
            group_offset_q <= ring_add(
                desc_start_i[drain_desc], RecordBytesW'(BurstBytes), burst_less_size_q
            );
            data_offset_q <= ring_add(
                desc_start_i[drain_desc], RecordBytesW'(BurstBytes), burst_less_size_q
            );
          end else begin
            group_offset_q <= group_next_q;
            data_offset_q  <= group_next_q;
          end
          drain_state_q <= DrainRun;
        end

        default: begin
          if (drain_release) begin
            drain_state_q <= DrainIdle;
            drain_bank_q  <= !drain_bank_q;
          end
          if (drain_push) drain_beat_q <= drain_beat_q + 1'b1;
          if (burst_end) begin
            if (bank_last_i[drain_bank_q] && !drain_header_q) begin
              drain_header_q <= 1'b1;
            end else begin
              drain_header_q <= 1'b0;
              drain_record_q <= drain_record_q + 1'b1;
              drain_line_q <= next_line;
              drain_rest_q <= drain_rest_q & (drain_rest_q - 1'b1);
              data_offset_q <= ring_add(data_offset_q, record_bytes_q, record_less_size_q);
              header_offset_q <= ring_add(header_offset_q, record_bytes_q, record_less_size_q);
              line_sequence_q <= line_sequence_q + 1'b1;
            end
          end
        end
      endcase
    end
  end

  // record header, two beats of fields and two of zeros
  always_comb begin
    logic [7:0] flags;
    flags = {5'b0, drain_info.cascade, drain_info.ensemble, drain_info.earlier[drain_line_q]};
    header_beat = '0;
    if (drain_beat_q == '0) begin
      header_beat = {
        drain_info.frame,
        line_sequence_q,
        flags,
        drain_info.firing,
        drain_info.line_base + ImageLineW'(drain_line_q),
        drain_info.event_index,
        RecordMagic
      };
    end else if (drain_beat_q == BeatW'(1)) begin
      header_beat[63:0] = {
        16'(drain_info.record_length),
        drain_info.first_sample,
        16'(drain_info.count),
        drain_info.angle
      };
    end
  end

  // the packing flag is only needed by the fill
  logic unused_info;
  assign unused_info = drain_info.pack;

  assign drain_bank_o = drain_bank_q;
  assign drain_release_o = drain_release;
  assign read_line_o = drain_line_q;
  assign read_beat_o = drain_beat_q;
  assign beat_valid_o = drain_push;
  assign beat_first_o = (drain_beat_q == '0);
  assign beat_last_o = burst_end;
  assign beat_data_o = drain_header_q ? header_beat : data_beat_i;
  assign beat_addr_o = ring_base_i + AxiAddrW'(drain_header_q ? header_offset_q : data_offset_q);
  assign beat_tag_o = drain_desc;

  `RKB_ASSERT(DrainOutstandingBound, drain_push |-> beat_space_i)
  `RKB_ASSERT(DrainRecordKept, (drain_state_q == DrainRun) |-> drain_info.keep[drain_line_q])
  `RKB_ASSERT(DrainBurstSpace, (drain_push && drain_beat_q == '0) |-> burst_space_i)

endmodule
