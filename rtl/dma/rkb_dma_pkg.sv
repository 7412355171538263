package rkb_dma_pkg;
  import rkb_pkg::*;

  // record geometry
  localparam int unsigned BeatsPerBurst = 4;
  localparam int unsigned BurstBytes = BeatsPerBurst * AxiStrbW;
  localparam int unsigned SlotsPerBurst = BurstBytes / RecordSampleBytes;
  localparam int unsigned SlotW = $clog2(SlotsPerBurst);
  localparam int unsigned BeatW = $clog2(BeatsPerBurst);
  localparam int unsigned UnitsW = DepthCountW - SlotW + 1;
  localparam int unsigned RecordBytesW = UnitsW + $clog2(BurstBytes);
  localparam int unsigned OffsetSumW = RingOffsetW + 1;
  localparam int unsigned FifoCountW = $clog2(DmaFifoDepth) + 1;

  // A firing of at most HalfLines lines keeps two slots in one FIFO entry,
  // the even depth in the lower half.
  localparam int unsigned HalfLines = MaxLines / 2;

  // firing descriptors
  localparam int unsigned NumDesc = 8;
  localparam int unsigned DescW = $clog2(NumDesc);

  typedef logic [DescW-1:0] desc_t;

  typedef struct packed {
    logic [EventW-1:0]       event_index;
    logic [FiringW-1:0]      firing;
    logic [DepthCountW-1:0]  count;
    logic [SampleIdxW-1:0]   first_sample;
    logic [15:0]             angle;
    logic [ImageLineW-1:0]   line_base;
    logic [MaxLines-1:0]     keep;
    logic [MaxLines-1:0]     earlier;
    logic                    ensemble;
    logic                    cascade;
    logic [31:0]             frame;
    logic [UnitsW-1:0]       record_length;
    logic [RecordBytesW-1:0] record_bytes;
    logic                    pack;
  } header_info_t;

  // lowest set line of a record line mask, zero for an empty mask
  function automatic logic [LineW-1:0] lowest_line(logic [MaxLines-1:0] mask);
    logic [LineW-1:0] line;
    line = '0;
    for (int l = MaxLines - 1; l >= 0; l--) begin
      if (mask[l]) line = LineW'(l);
    end
    return line;
  endfunction

  function automatic logic [LineCountW-1:0] line_count(logic [MaxLines-1:0] mask);
    logic [LineCountW-1:0] count;
    count = '0;
    for (int l = 0; l < MaxLines; l++) count = count + LineCountW'(mask[l]);
    return count;
  endfunction

  // offset plus an increment below the ring size, wrapped at the ring end;
  // the increment less the ring size comes precomputed so that both sums run
  // side by side
  function automatic logic [RingOffsetW-1:0] ring_add(logic [RingOffsetW-1:0] offset,
                                                      logic [RecordBytesW-1:0] increment,
                                                      logic [OffsetSumW:0] increment_less_size);
    logic [RingOffsetW-1:0] sum;
    logic [   OffsetSumW:0] wrapped;
    sum = offset + RingOffsetW'(increment);
    wrapped = (OffsetSumW + 1)'(offset) + increment_less_size;
    return wrapped[OffsetSumW] ? sum : wrapped[RingOffsetW-1:0];
  endfunction

endpackage
