module rkb_dv_axi_mem
  import rkb_pkg::*;
  import rkb_dv_pkg::*;
#(
  parameter int unsigned MemoryId = 0
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  longint unsigned     cycle_i,
  input  logic                awvalid_i,
  output logic                awready_o,
  input  logic [AxiIdW-1:0]   awid_i,
  input  logic [AxiAddrW-1:0] awaddr_i,
  input  logic [7:0]          awlen_i,
  input  logic [2:0]          awsize_i,
  input  logic [1:0]          awburst_i,
  input  logic [3:0]          awcache_i,
  input  logic [2:0]          awprot_i,
  input  logic                wvalid_i,
  output logic                wready_o,
  input  logic [AxiDataW-1:0] wdata_i,
  input  logic [AxiStrbW-1:0] wstrb_i,
  input  logic                wlast_i,
  output logic                bvalid_o,
  input  logic                bready_i,
  output logic [AxiIdW-1:0]   bid_o,
  output logic [1:0]          bresp_o
);

  localparam int unsigned BurstBeats = 4;
  localparam int unsigned BeatBytes = AxiDataW / 8;
  localparam int unsigned BurstBytes = BurstBeats * BeatBytes;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheModifiable = 4'b0011;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;
  localparam int unsigned ChannelAw = 0;
  localparam int unsigned ChannelData = 1;
  localparam int unsigned ChannelB = 2;

  typedef struct {
    int unsigned share;
    int unsigned max_run;
    int unsigned remaining;
    bit stalled;
  } stall_t;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [AxiAddrW-1:0] addr;
    logic [7:0] len;
    longint unsigned index;
  } aw_entry_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic last;
  } w_entry_t;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [1:0] resp;
    longint unsigned index;
    longint unsigned due;
  } b_entry_t;

  stall_t stall[3];
  int unsigned seed = 7;

  // one stall sequence for all three channels, taken from the AW settings
  bit stall_shared = 1'b0;

  // AW, W and B stalled together for stall_on cycles, then free for
  // stall_off, from the first cycle out of reset; zero keeps the random runs
  int unsigned stall_on = 0;
  int unsigned stall_off = 0;
  longint unsigned stall_phase = 0;

  // write response latency, counted from the cycle in which the burst is
  // complete, drawn uniformly from its own seed; zero answers as before
  int unsigned latency_min = 0;
  int unsigned latency_max = 0;
  int unsigned latency_seed = 3;
  int unsigned latency_peak = 0;

  // bursts numbered in AW order from the last core reset, answered with error_resp
  longint error_bursts[$];
  logic [1:0] error_resp = RespSlvErr;
  longint unsigned aw_count = 0;
  longint unsigned bursts_written = 0;
  longint unsigned responses = 0;
  int unsigned outstanding = 0;
  int unsigned max_outstanding = 0;
  int unsigned beats_in_burst = 0;
  int unsigned errors = 0;
  longint unsigned stall_cycles[3];

  bit aw_stall;
  bit w_stall;
  bit b_stall;

  aw_entry_t aw_q[$];
  w_entry_t w_q[$];
  b_entry_t b_q[$];

  function automatic void fail(string message);
    errors++;
    dv_error({"axi: ", message});
  endfunction

  function automatic void set_stall(int unsigned channel, int unsigned share_percent,
                                    int unsigned max_run_cycles);
    stall[channel].share = share_percent;
    stall[channel].max_run = max_run_cycles == 0 ? 1 : max_run_cycles;
    stall[channel].remaining = 0;
    stall[channel].stalled = 1'b0;
  endfunction

  // alternating stall and free runs, the stall share set by the mean run lengths
  function automatic bit stall_step(int unsigned channel);
    int unsigned mean_stall_x2;
    int unsigned mean_free_x2;
    if (stall[channel].share == 0) return 1'b0;
    if (stall[channel].share >= 100) return 1'b1;
    if (stall[channel].remaining == 0) begin
      stall[channel].stalled = !stall[channel].stalled;
      mean_stall_x2 = stall[channel].max_run + 1;
      if (stall[channel].stalled) begin
        stall[channel].remaining = 1 + $urandom(seed) % stall[channel].max_run;
      end else begin
        mean_free_x2 = mean_stall_x2 * (100 - stall[channel].share) / stall[channel].share;
        stall[channel].remaining = 1 + $urandom(seed) % (mean_free_x2 > 1 ? mean_free_x2 - 1 : 1);
      end
      seed = $urandom(seed);
    end
    stall[channel].remaining--;
    return stall[channel].stalled;
  endfunction

  function automatic bit error_due(longint unsigned index);
    foreach (error_bursts[k]) if (error_bursts[k] == longint'(index)) return 1'b1;
    return 1'b0;
  endfunction

  initial begin
    for (int ch = 0; ch < 3; ch++) begin
      set_stall(ch, 0, 1);
      stall_cycles[ch] = 0;
    end
    void'($value$plusargs("axi_seed=%d", seed));
    void'($value$plusargs("axi_shared=%d", stall_shared));
    void'($value$plusargs("axi_stall_on=%d", stall_on));
    void'($value$plusargs("axi_stall_off=%d", stall_off));
    void'($value$plusargs("axi_latency_min=%d", latency_min));
    void'($value$plusargs("axi_latency_max=%d", latency_max));
    void'($value$plusargs("axi_latency_seed=%d", latency_seed));
    if (latency_max < latency_min) latency_max = latency_min;
    if (stall_on != 0 && stall_off == 0) stall_off = 1;
  end

  function automatic longint unsigned response_latency();
    int unsigned latency;
    if (latency_max == 0) return 0;
    latency = latency_min + $urandom(latency_seed) % (latency_max - latency_min + 1);
    latency_seed = $urandom(latency_seed);
    if (latency > latency_peak) latency_peak = latency;
    return longint'(latency);
  endfunction

  function automatic bit periodic_stall();
    bit stalled;
    stalled = stall_phase < longint'(stall_on);
    stall_phase++;
    if (stall_phase == longint'(stall_on + stall_off)) stall_phase = 0;
    return stalled;
  endfunction

  // write one complete burst, W data may have arrived before its address
  task automatic retire_bursts();
    aw_entry_t aw;
    longint unsigned byte_addr;
    int unsigned beats;
    bit complete;
    while (aw_q.size() != 0) begin
      complete = 1'b0;
      beats = 0;
      foreach (w_q[k]) begin
        beats++;
        if (w_q[k].last) begin
          complete = 1'b1;
          break;
        end
      end
      if (!complete) break;
      aw = aw_q.pop_front();
      for (int beat = 0; beat < int'(beats); beat++) begin
        w_entry_t w;
        w = w_q.pop_front();
        if (!error_due(aw.index)) begin
          for (int b = 0; b < int'(BeatBytes); b++) begin
            byte_addr = 64'(aw.addr) + 64'(beat * int'(BeatBytes) + b);
            memory_write_byte(MemoryId, byte_addr, w.data[8*b+:8]);
          end
        end
      end
      b_q.push_back('{id: aw.id, resp: error_due(aw.index) ? error_resp : RespOkay,
                      index: aw.index, due: cycle_i + response_latency()});
      bursts_written++;
    end
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      outstanding = 0;
      beats_in_burst = 0;
      aw_count = 0;
      stall_phase = 0;
      awready_o <= 1'b0;
      wready_o <= 1'b0;
      bvalid_o <= 1'b0;
      bid_o <= '0;
      bresp_o <= RespOkay;
    end else begin
      // address
      if (awvalid_i && awready_o) begin
        if (awlen_i != 8'(BurstBeats - 1)) fail($sformatf("awlen %0d", awlen_i));
        if (awsize_i != 3'($clog2(BeatBytes))) fail($sformatf("awsize %0d", awsize_i));
        if (awburst_i != BurstIncr) fail($sformatf("awburst %0d", awburst_i));
        if (awid_i != '0) fail($sformatf("awid %0d", awid_i));
        if (awcache_i != CacheModifiable) fail($sformatf("awcache 0x%0h", awcache_i));
        if (awprot_i != '0) fail($sformatf("awprot 0x%0h", awprot_i));
        if (awaddr_i[5:0] != '0) fail($sformatf("awaddr 0x%0h not 64-byte aligned", awaddr_i));
        if ((awaddr_i & 40'hFFF) + 40'(BurstBytes) > 40'h1000)
          fail($sformatf("burst at 0x%0h crosses a 4 KB boundary", awaddr_i));
        aw_q.push_back('{id: awid_i, addr: awaddr_i, len: awlen_i, index: aw_count});
        aw_count++;
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
        if (outstanding > AxiMaxOutstanding)
          fail($sformatf("%0d bursts outstanding", outstanding));
      end

      // data
      if (wvalid_i && wready_o) begin
        if (wstrb_i != '1) fail($sformatf("wstrb 0x%0h", wstrb_i));
        beats_in_burst++;
        if (wlast_i && beats_in_burst != BurstBeats)
          fail($sformatf("wlast on beat %0d", beats_in_burst));
        if (!wlast_i && beats_in_burst >= BurstBeats) begin
          fail("no wlast on the last beat");
          beats_in_burst = 0;
        end
        if (wlast_i) beats_in_burst = 0;
        w_q.push_back('{data: wdata_i, last: wlast_i});
      end

      // response
      if (bvalid_o && bready_i) begin
        outstanding--;
        responses++;
      end

      retire_bursts();

      if (stall_on != 0) begin
        aw_stall = periodic_stall();
        w_stall  = aw_stall;
        b_stall  = aw_stall;
      end else begin
        aw_stall = stall_step(ChannelAw);
        w_stall  = stall_shared ? aw_stall : stall_step(ChannelData);
        b_stall  = stall_shared ? aw_stall : stall_step(ChannelB);
      end
      awready_o <= !aw_stall;
      wready_o <= !w_stall;
      if (!(bvalid_o && !bready_i)) begin
        if (bvalid_o) void'(b_q.pop_front());
        if (b_q.size() != 0 && !b_stall && b_q[0].due <= cycle_i) begin
          bvalid_o <= 1'b1;
          bid_o <= b_q[0].id;
          bresp_o <= b_q[0].resp;
        end else begin
          bvalid_o <= 1'b0;
        end
      end
      if (aw_stall) stall_cycles[ChannelAw]++;
      if (w_stall) stall_cycles[ChannelData]++;
      if (b_stall) stall_cycles[ChannelB]++;
    end
  end

  // handshake rules
  axi_aw_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (awvalid_i && !awready_o) |=> (awvalid_i && $stable({awid_i, awaddr_i, awlen_i, awsize_i,
                                                         awburst_i, awcache_i, awprot_i})))
  else $error("axi: AW dropped or changed before AWREADY");

  axi_w_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wvalid_i && !wready_o) |=> (wvalid_i && $stable({wdata_i, wstrb_i, wlast_i})))
  else $error("axi: W dropped or changed before WREADY");

  axi_quiet_in_reset: assert property (@(posedge clk_i)
    !rst_ni && cycle_i > 1 |-> (!awvalid_i && !wvalid_i))
  else $error("axi: AWVALID or WVALID high in core reset");

  axi_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({awvalid_i, wvalid_i, bready_i}))
  else $error("axi: unknown valid or ready");

  axi_bready_high: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $past(rst_ni, 4) && $past(rst_ni, 3) && $past(rst_ni, 2) && $past(rst_ni, 1) |-> bready_i)
  else $error("axi: BREADY low out of reset");

  axi_outstanding: assert property (@(posedge clk_i) disable iff (!rst_ni)
    outstanding <= AxiMaxOutstanding)
  else $error("axi: more than %0d bursts outstanding", AxiMaxOutstanding);

endmodule
