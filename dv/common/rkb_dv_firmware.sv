module rkb_dv_firmware
  import rkb_pkg::*;
  import rkb_dv_pkg::*;
  import rkb_dv_geometry_pkg::*;
(
  input  logic                clk_i,
  input  logic                rst_ni,
  input  longint unsigned     cycle_i,
  output logic                psel_o,
  output logic                penable_o,
  output logic                pwrite_o,
  output logic [ApbAddrW-1:0] paddr_o,
  output logic [ApbDataW-1:0] pwdata_o,
  output logic [3:0]          pstrb_o,
  output logic [2:0]          pprot_o,
  input  logic [ApbDataW-1:0] prdata_i,
  input  logic                pready_i,
  input  logic                pslverr_i
);

  int unsigned errors = 0;

  // register writes answer in their first access cycle and reads with at most one wait
  // state, tables within the specification's limit, except the event table while it is
  // cleared after a core reset
  bit timing_check = 1'b1;
  longint unsigned event_clear_end = 0;

  rkb_dv_apb_host u_host (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .cycle_i  (cycle_i),
    .psel_o   (psel_o),
    .penable_o(penable_o),
    .pwrite_o (pwrite_o),
    .paddr_o  (paddr_o),
    .pwdata_o (pwdata_o),
    .pstrb_o  (pstrb_o),
    .pprot_o  (pprot_o),
    .prdata_i (prdata_i),
    .pready_i (pready_i),
    .pslverr_i(pslverr_i)
  );

  function automatic void fail(string message);
    errors++;
    dv_error(message);
  endfunction

  function automatic void check_wait(logic [ApbAddrW-1:0] addr, bit read = 1'b0);
    int unsigned limit;
    if (!timing_check) return;
    limit = addr < TableElementBase ? (read ? RegReadWaitCycles : 0) : TableAccessMaxCycles;
    if (addr >= TableEventBase && u_host.last_done_edge <= event_clear_end + 64'(TableAccessMaxCycles))
      return;
    if (u_host.last_wait_cycles > limit)
      fail($sformatf("access to 0x%04h done at edge %0d took %0d wait cycles, limit %0d", addr,
                     u_host.last_done_edge, u_host.last_wait_cycles, limit));
  endfunction

  // plain accesses
  task automatic write_expect(input logic [ApbAddrW-1:0] addr, input logic [31:0] data,
                              input bit expect_error);
    logic err;
    u_host.apb_write(addr, data, err);
    check_wait(addr);
    if (err !== expect_error)
      fail($sformatf("write 0x%04h = 0x%08h: PSLVERR %0b, expected %0b", addr, data, err,
                     expect_error));
  endtask

  task automatic write_reg(input logic [ApbAddrW-1:0] addr, input logic [31:0] data);
    write_expect(addr, data, 1'b0);
  endtask

  task automatic read_reg(input logic [ApbAddrW-1:0] addr, output logic [31:0] data);
    logic err;
    u_host.apb_read(addr, data, err);
    check_wait(addr, 1'b1);
    if (err !== 1'b0) fail($sformatf("read 0x%04h: unexpected PSLVERR", addr));
  endtask

  task automatic read_expect(input logic [ApbAddrW-1:0] addr, input logic [31:0] expected,
                             input bit expect_error = 1'b0,
                             input logic [31:0] mask = 32'hFFFF_FFFF);
    logic err;
    logic [31:0] data;
    u_host.apb_read(addr, data, err);
    check_wait(addr, 1'b1);
    if (err !== expect_error)
      fail($sformatf("read 0x%04h: PSLVERR %0b, expected %0b", addr, err, expect_error));
    else if (!expect_error && ((data ^ expected) & mask) != 0)
      fail($sformatf("read 0x%04h = 0x%08h, expected 0x%08h (mask 0x%08h)", addr, data, expected,
                     mask));
  endtask

  // event table entry, word 0 answers PSLVERR when the capacity check fails
  task automatic seq_event(input int unsigned index, input event_words_t words,
                           input bit expect_locked = 1'b0);
    bit reject;
    reject = !capacity_accepts(words[EvCtrl]);
    for (int k = 0; k < EventWords; k++) begin
      write_expect(event_addr(index, k), words[k], expect_locked || (k == EvCtrl && reject));
    end
  endtask

  task automatic seq_commit();
    write_reg(RegCmd, CmdCommit);
  endtask

  // waits for the swap and clears COMMIT_DONE
  task automatic wait_commit(input int unsigned max_cycles = 100000);
    logic [31:0] status;
    int unsigned polls;
    polls = 0;
    do begin
      read_reg(RegStatus, status);
      polls++;
    end while (status[StatusCommitPending] && polls < max_cycles / 4);
    if (status[StatusCommitPending]) fail("commit still pending");
    write_reg(RegIntStatus, 32'(1) << IntCommitDone);
  endtask

  task automatic trig_arm(input int unsigned source, input int unsigned role = 0);
    write_reg(RegCtrl, {28'd0, 2'(role), 2'(source)});
    write_reg(RegCmd, CmdArm);
  endtask

  task automatic stop_and_wait(input int unsigned max_polls = 100000);
    logic [31:0] status;
    int unsigned polls;
    write_reg(RegCmd, CmdStop);
    polls = 0;
    do begin
      read_reg(RegStatus, status);
      polls++;
    end while (status[StatusRunning] && polls < max_polls);
    if (status[StatusRunning]) fail("sequencer still running after STOP");
  endtask

  // returns the edge that completed the CMD write
  task automatic soft_trigger(output longint unsigned done_edge,
                              input longint unsigned start_edge = 0);
    logic err;
    logic [31:0] unused_rdata;
    u_host.apb_transfer(1'b1, RegCmd, CmdSoftTrigger, unused_rdata, err, start_edge);
    done_edge = u_host.last_done_edge;
    if (err !== 1'b0) fail("soft trigger: PSLVERR");
  endtask

  task automatic probe_load(input probe_setup_t setup);
    for (int e = 0; e < NumChannels; e++) begin
      write_reg(element_addr(e, 0), setup.elem_x[e]);
      write_reg(element_addr(e, 1), setup.elem_z[e]);
      write_reg(element_addr(e, 2), normal_word(setup.normal_x[e], setup.normal_z[e]));
    end
    for (int w = 0; w < NumChannels / 32; w++) write_reg(RegDeadMask0 + 16'(4 * w), setup.dead[32*w+:32]);
    write_reg(RegLensDelay, setup.lens_delay);
    for (int c = 0; c < NumChannels; c++) write_reg(TableMapBase + 16'(4 * c), setup.map[c]);
  endtask

  task automatic window_load(input probe_setup_t setup, input int unsigned window);
    for (int k = 0; k < WindowTaps; k++) write_reg(window_addr(window, k), setup.window[window][k]);
  endtask

  task automatic pattern_load(input int unsigned pattern, input logic [1:0] states[$]);
    for (int s = 0; s < states.size() && s < PatternStates; s++)
      write_reg(pattern_addr(pattern, s), {30'd0, states[s]});
  endtask

  task automatic ring_setup(input longint unsigned base, input int unsigned size);
    write_reg(RegRingBaseLo, base[31:0] & 32'hFFFF_F000);
    write_reg(RegRingBaseHi, {24'd0, base[39:32]});
    write_reg(RegRingSize, size);
    write_reg(RegRingRead, 0);
  endtask

  task automatic status_read(output logic [31:0] frame_count, output logic [31:0] drop_count,
                             output logic [31:0] overflow_count, output logic [31:0] status);
    read_reg(RegFrameCount, frame_count);
    read_reg(RegDropCount, drop_count);
    read_reg(RegOverflowCount, overflow_count);
    read_reg(RegStatus, status);
  endtask

  // address and data pairs of a case's setup file
  // a control word that fails the capacity check answers PSLVERR
  task automatic replay_setup(input logic [31:0] pairs[$]);
    logic [ApbAddrW-1:0] addr;
    for (int k = 0; k + 1 < pairs.size(); k += 2) begin
      addr = pairs[k][ApbAddrW-1:0];
      write_expect(addr, pairs[k+1], is_event_ctrl(addr) && !capacity_accepts(pairs[k+1]));
    end
  endtask

endmodule
