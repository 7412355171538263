module tb_regfile;
  import rkb_pkg::*;

  localparam int MaxCycles = 200000;
  localparam int Seed = 7;

  typedef enum int {
    AccRW,
    AccRO,
    AccWO,
    AccRWL,
    AccRWD,
    AccW1C,
    AccCnt
  } access_e;

  typedef struct {
    int unsigned     addr;
    access_e access;
    logic [31:0]     reset;
    logic [31:0]     mask;
  } reg_desc_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) $fatal(1, "watchdog expired after %0d cycles", cycle);
  end

  // DUT
  logic                               psel;
  logic                               penable;
  logic                               pwrite;
  logic       [   ApbAddrW-1:0]       paddr;
  logic       [   ApbDataW-1:0]       pwdata;
  logic       [   ApbDataW-1:0]       prdata;
  logic                               pready;
  logic                               pslverr;
  cfg_t                               cfg;
  cmd_t                               cmd;
  table_req_t                         table_req;
  table_rsp_t                         table_rsp;
  logic                               tables_locked = 1'b0;
  logic                               shadow_locked = 1'b0;
  status_t                            status = '0;
  logic                               dma_busy = 1'b0;
  logic                               ring_restart;
  logic       [EventCountW-1:0]       active_length = '0;
  count_t                             count = '0;
  logic       [NumAfeLanes-1:0][15:0] pattern_errors = '0;
  irq_src_t                           irq_src = '0;
  logic                               irq;

  rkb_dv_apb_driver u_apb (
      .clk_i    (clk),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .paddr_o  (paddr),
      .pwdata_o (pwdata),
      .prdata_i (prdata),
      .pready_i (pready),
      .pslverr_i(pslverr)
  );

  rkb_regfile u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite),
      .paddr_i         (paddr),
      .pwdata_i        (pwdata),
      .pstrb_i         (4'hf),
      .pprot_i         (3'b000),
      .prdata_o        (prdata),
      .pready_o        (pready),
      .pslverr_o       (pslverr),
      .cfg_o           (cfg),
      .cmd_o           (cmd),
      .ring_restart_o  (ring_restart),
      .table_req_o     (table_req),
      .table_rsp_i     (table_rsp),
      .tables_locked_i (tables_locked),
      .shadow_locked_i (shadow_locked),
      .status_i        (status),
      .dma_busy_i      (dma_busy),
      .active_length_i (active_length),
      .count_i         (count),
      .pattern_errors_i(pattern_errors),
      .irq_src_i       (irq_src),
      .irq_o           (irq)
  );

  // table responder stub
  int          rsp_delay = 1;
  int          rsp_wait = 0;
  logic        rsp_busy = 1'b0;
  int unsigned table_requests = 0;
  table_req_t  last_req;

  function automatic logic [31:0] table_word(table_e id, logic [11:0] index);
    return {4'(id), 16'h5a00, index};
  endfunction

  always @(posedge clk) begin
    table_rsp <= '0;
    if (table_req.valid && !table_rsp.ready) begin
      if (!rsp_busy) begin
        rsp_busy <= 1'b1;
        rsp_wait <= rsp_delay;
        table_requests <= table_requests + 1;
        last_req <= table_req;
      end else if (rsp_wait > 1) begin
        rsp_wait <= rsp_wait - 1;
      end else begin
        table_rsp.ready <= 1'b1;
        table_rsp.error <= (table_req.index == 12'h0ee);
        table_rsp.rdata <= table_req.write ? '0 : table_word(table_req.table_id, table_req.index);
        rsp_busy <= 1'b0;
      end
    end
  end

  initial table_rsp = '0;

  task automatic check(bit condition, string what);
    if (!condition) begin
      errors++;
      $error("%s (cycle %0d)", what, cycle);
    end
  endtask

  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output bit err, output int wait_cycles);
    u_apb.transfer(write, addr, data, rdata, err, wait_cycles);
  endtask

  // table windows as written in the specification
  localparam int unsigned TableBases[8] = '{
      'h0800,
      'h1000,
      'h1400,
      'h1800,
      'h1900,
      'h1C00,
      'h4000,
      'h8000
  };
  localparam int unsigned TableSizes[8] = '{512, 256, 256, 48, 128, 128, 4096, 4096};

  function automatic bit in_table(logic [15:0] addr);
    foreach (TableBases[t]) begin
      if (addr >= TableBases[t] && addr < TableBases[t] + 4 * TableSizes[t]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // register writes complete in the first access cycle, reads in the second
  task automatic wr(input logic [15:0] addr, input logic [31:0] data, input bit expect_err);
    logic [31:0] rdata;
    bit err;
    int waits;
    apb(1'b1, addr, data, rdata, err, waits);
    check(err == expect_err, $sformatf(
          "write 0x%04h: pslverr %0d, expected %0d", addr, err, expect_err));
    if (!in_table(addr)) begin
      check(waits == 0, $sformatf("register write 0x%04h took %0d wait states", addr, waits));
    end
  endtask

  task automatic rd(input logic [15:0] addr, input logic [31:0] expected, input bit expect_err);
    logic [31:0] rdata;
    bit err;
    int waits;
    apb(1'b0, addr, '0, rdata, err, waits);
    check(err == expect_err, $sformatf(
          "read 0x%04h: pslverr %0d, expected %0d", addr, err, expect_err));
    if (!in_table(addr)) begin
      check(waits == 1, $sformatf("register read 0x%04h took %0d wait states", addr, waits));
    end
    if (!expect_err) begin
      check(rdata == expected, $sformatf(
            "read 0x%04h: 0x%08h, expected 0x%08h", addr, rdata, expected));
    end
  endtask

  // register map as written in the specification
  reg_desc_t regs[$];

  function automatic void add(int unsigned addr, access_e access, logic [31:0] reset,
                              logic [31:0] mask);
    regs.push_back('{addr, access, reset, mask});
  endfunction

  function automatic void build_map();
    add('h000, AccRO, 32'h524B4246, '1);
    add('h004, AccRO, 32'h00010000, '1);
    add('h008, AccRWL, 0, 32'hf);
    add('h00C, AccWO, 0, 32'h1f);
    add('h010, AccRO, 0, 32'h00ffff1f);
    add('h014, AccRW, 0, 32'h1ff);
    add('h018, AccRO, 0, 32'h1ff);
    add('h020, AccRW, 42500, '1);
    add('h024, AccRWL, 0, 32'h3f);
    add('h028, AccRWL, 0, 32'hffff);
    add('h02C, AccRWL, 0, 32'hffff);
    add('h030, AccRWL, 1, 32'hff);
    add('h034, AccRWL, 14468987, 32'h1ffffff);
    add('h038, AccRWL, 0, 32'hffff);
    add('h03C, AccRWL, 505290270, '1);
    add('h040, AccRWL, 208, 32'hfff);
    add('h044, AccRWL, 200, 32'hfff);
    add('h048, AccRW, 0, 32'h3);
    add('h04C, AccRWL, 65535, 32'hffff);
    for (int a = 'h050; a <= 'h06C; a += 4) add(a, AccRWL, 0, '1);
    add('h070, AccRWD, 0, 32'hfffff000);
    add('h074, AccRWD, 0, 32'hff);
    add('h078, AccRWD, 0, 32'hfffff000);
    add('h07C, AccRO, 0, '1);
    add('h080, AccRW, 0, 32'hffffffc0);
    add('h084, AccW1C, 0, 32'h7ff);
    add('h088, AccRW, 0, 32'h7ff);
    add('h08C, AccRO, 0, '1);
    for (int a = 'h090; a <= 'h0B0; a += 4) add(a, AccCnt, 0, '1);
    for (int a = 'h0C0; a <= 'h0FC; a += 4) add(a, AccRO, 0, 32'hffff);
  endfunction

  function automatic logic [31:0] random_word();
    return $urandom;
  endfunction

  // expected register contents, kept by the testbench
  logic [31:0] model[int unsigned];

  // LINE_WEIGHT table as the specification gives it: 16 words at 0x1E00 + 4l, [15:0]
  // stored, a value above one (32768) stored as one, reset to one
  localparam int unsigned LineWeightBase = 'h1E00;
  localparam int unsigned LineWeightWords = 16;
  localparam logic [31:0] WeightOne = 32'd32768;

  logic [31:0] weight_model[LineWeightWords];

  function automatic logic [31:0] weight_stored(logic [31:0] value);
    return (value[15:0] > WeightOne) ? WeightOne : 32'(value[15:0]);
  endfunction

  task automatic check_weights(string what);
    for (int l = 0; l < LineWeightWords; l++) begin
      rd(16'(LineWeightBase + 4 * l), weight_model[l], 1'b0);
      check(32'(cfg.line_weight[l]) == weight_model[l], $sformatf(
            "%s: cfg line weight %0d is %0d, expected %0d", what, l, cfg.line_weight[l],
            weight_model[l]));
    end
  endtask

  int unsigned unmapped[] = '{
      'h01C,
      'h0B4,
      'h0B8,
      'h0BC,
      'h100,
      'h200,
      'h7FC,
      'h18C0,
      'h18FC,
      'h1B00,
      'h1BFC,
      'h1E40,
      'h1E44,
      'h1F00,
      'h1FFC,
      'h3FFC,
      'hC000,
      'hFFFC
  };

  initial begin
    logic [31:0] value;
    logic [31:0] rdata;
    bit err;
    int waits;
    int unsigned requests_before;
    void'($urandom(Seed));
    build_map();

    // no transfer completes in reset
    repeat (3) @(negedge clk);
    u_apb.setup_phase(1'b0, 16'h0000, '0);
    @(negedge clk);
    u_apb.access_phase();
    repeat (3) begin
      @(negedge clk);
      check(!pready && !pslverr, "pready or pslverr high in reset");
    end

    // leave reset with the master in the setup phase, the access phase is the
    // first cycle after reset
    u_apb.setup_phase(1'b0, 16'h0000, '0);
    @(posedge clk);
    #1 rst_n = 1'b1;
    u_apb.access_phase();
    #1;
    check(!pready && !pslverr, "read ready in its first access cycle after reset");
    @(posedge clk);
    #1;
    check(pready && !pslverr && (prdata == BlockId), "read in the first cycle after reset");
    @(posedge clk);
    #1;
    u_apb.idle_phase();

    // a write in the first cycle after reset completes at once
    rst_n = 1'b0;
    @(negedge clk);
    u_apb.setup_phase(1'b1, 16'h0020, 32'd1234);
    @(posedge clk);
    #1 rst_n = 1'b1;
    u_apb.access_phase();
    #1;
    check(pready && !pslverr, "write in the first cycle after reset");
    @(posedge clk);
    #1;
    u_apb.idle_phase();
    check(cfg.prf_period == 32'd1234, "write in the first cycle after reset lost");
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;

    // reset values
    foreach (regs[i]) begin
      model[regs[i].addr] = regs[i].reset;
      rd(16'(regs[i].addr), (regs[i].access == AccWO) ? '0 : regs[i].reset, 1'b0);
    end
    for (int l = 0; l < LineWeightWords; l++) weight_model[l] = WeightOne;
    check_weights("LINE_WEIGHT reset");
    check(
        cfg.state_length == 8'd1 && cfg.sound_scale == 25'd14468987
          && cfg.nco_increment == 32'd505290270 && cfg.gain_max == 16'hffff
          && cfg.group_delay2 == 12'd208 && cfg.group_delay4 == 12'd200
          && cfg.prf_period == 32'd42500,
        "configuration reset values");

    // read and write every register with random data
    repeat (4) begin
      foreach (regs[i]) begin
        value = random_word();
        case (regs[i].access)
          AccRW, AccRWL, AccRWD, AccCnt: begin
            if (regs[i].addr == 'h014) value[8] = 1'b0;
            wr(16'(regs[i].addr), value, 1'b0);
            model[regs[i].addr] = value & regs[i].mask;
          end
          AccRO:   wr(16'(regs[i].addr), value, 1'b1);
          AccWO:   ;
          AccW1C:  ;
          default: ;
        endcase
      end
      foreach (regs[i]) begin
        if (regs[i].access inside {AccRW, AccRWL, AccRWD, AccCnt, AccRO}) begin
          rd(16'(regs[i].addr), model[regs[i].addr], 1'b0);
        end
      end
    end

    // frame length past the table size is held at the table size
    wr(16'h014, 32'h1ff, 1'b0);
    rd(16'h014, 32'd256, 1'b0);
    check(cfg.frame_length == 9'd256, "frame length held at 256");
    wr(16'h014, 32'd17, 1'b0);
    check(cfg.frame_length == 9'd17, "frame length on cfg");

    // configuration fields on cfg
    wr(16'h008, 32'h6, 1'b0);
    wr(16'h070, 32'h12345fff, 1'b0);
    wr(16'h074, 32'h1ab, 1'b0);
    wr(16'h078, 32'h00104321, 1'b0);
    wr(16'h080, 32'h0000107f, 1'b0);
    wr(16'h060, 32'h11111111, 1'b0);
    wr(16'h06C, 32'h80000001, 1'b0);
    model['h008] = 32'h6;
    model['h070] = 32'h12345000;
    model['h074] = 32'hab;
    model['h078] = 32'h00104000;
    model['h060] = 32'h11111111;
    model['h06C] = 32'h80000001;
    check(cfg.trig_source == TrigSoftware && cfg.role == RolePrimary, "CTRL fields");
    check(cfg.ring_base == 40'hab_1234_5000, "ring base");
    check(cfg.ring_size == 32'h0010_4000, "ring size");
    check(cfg.ring_read == 32'h0000_1040, "ring read");
    check(cfg.dead_mask[31:0] == 32'h11111111 && cfg.dead_mask[127:96] == 32'h80000001,
          "dead mask words");

    // status inputs
    status.running = 1'b1;
    status.commit_pending = 1'b0;
    status.active_bank = 1'b1;
    status.in_flight = 1'b1;
    status.dma_stopped = 1'b1;
    status.event_index = 8'hc3;
    status.firing = 8'h5a;
    status.ring_write = 32'h0000_1240;
    status.sequence_number = 32'd77;
    active_length = 9'd256;
    for (int k = 0; k < NumAfeLanes; k++) pattern_errors[k] = 16'(k * 1000 + 1);
    rd(16'h010, 32'h005a_c31d, 1'b0);
    status.commit_pending = 1'b1;
    rd(16'h010, 32'h005a_c31f, 1'b0);
    rd(16'h07C, 32'h0000_1240, 1'b0);
    rd(16'h08C, 32'd77, 1'b0);

    // read data is taken in the first access cycle and held in the second
    @(negedge clk);
    u_apb.setup_phase(1'b0, 16'h08C, '0);
    @(negedge clk);
    u_apb.access_phase();
    #1;
    check(!pready && prdata == '0, "register read answered in its first access cycle");
    @(posedge clk);
    #1;
    status.sequence_number = 32'd78;
    #1;
    check(pready && !pslverr && prdata == 32'd77, $sformatf(
          "read data 0x%08h not taken in the first access cycle", prdata));
    @(posedge clk);
    #1;
    u_apb.idle_phase();
    #1;
    check(prdata == '0, "read data held after the transfer");
    rd(16'h08C, 32'd78, 1'b0);
    rd(16'h018, 32'd256, 1'b0);
    for (int k = 0; k < NumAfeLanes; k++) rd(16'('h0C0 + 4 * k), 32'(k * 1000 + 1), 1'b0);
    status = '0;

    // unmapped addresses
    foreach (unmapped[i]) begin
      requests_before = table_requests;
      rd(16'(unmapped[i]), '0, 1'b1);
      wr(16'(unmapped[i]), 32'hdead_beef, 1'b1);
      check(table_requests == requests_before, "unmapped address reached a table");
    end

    // RWL registers and tables while the sequencer runs
    tables_locked = 1'b1;
    foreach (regs[i]) begin
      if (regs[i].access inside {AccRWL, AccRWD}) begin
        wr(16'(regs[i].addr), ~model[regs[i].addr], 1'b1);
        rd(16'(regs[i].addr), model[regs[i].addr], 1'b0);
      end
    end
    wr(16'h020, 32'd1000, 1'b0);
    requests_before = table_requests;
    wr(16'h0800, 32'h1, 1'b1);
    wr(16'h1000, 32'h1, 1'b1);
    wr(16'h1400, 32'h1, 1'b1);
    wr(16'h1800, 32'h1, 1'b1);
    wr(16'h1900, 32'h1, 1'b1);
    wr(16'h1C00, 32'h1, 1'b1);
    check(table_requests == requests_before, "locked table write forwarded");
    rd(16'h1C04, table_word(TableMap, 12'd1), 1'b0);
    wr(16'h4000, 32'h0, 1'b0);
    tables_locked = 1'b0;

    // LINE_WEIGHT: written while stopped, values above one held at one, upper bits
    // dropped, every write while running refused and nothing changed
    begin
      static logic [31:0] edges[8] = '{
          32'd0,
          32'd1,
          32'd32767,
          32'd32768,
          32'd32769,
          32'd65535,
          32'hFFFF_0005,
          32'h8000_8000
      };
      requests_before = table_requests;
      for (int l = 0; l < LineWeightWords; l++) begin
        value = (l < 8) ? edges[l] : random_word();
        if (l == 15) value[15:0] = 16'($urandom_range(32768));
        wr(16'(LineWeightBase + 4 * l), value, 1'b0);
        weight_model[l] = weight_stored(value);
      end
      check_weights("LINE_WEIGHT after writes");
      check(weight_model[4] == WeightOne && weight_model[5] == WeightOne
            && weight_model[6] == 32'd5 && weight_model[7] == WeightOne, "weight clamp cases");
      repeat (40) begin
        int l;
        l = $urandom_range(LineWeightWords - 1);
        value = random_word();
        if ($urandom_range(1)) value[15] = 1'b0;
        wr(16'(LineWeightBase + 4 * l), value, 1'b0);
        weight_model[l] = weight_stored(value);
        rd(16'(LineWeightBase + 4 * l), weight_model[l], 1'b0);
      end
      check_weights("LINE_WEIGHT after random writes");

      tables_locked = 1'b1;
      for (int l = 0; l < LineWeightWords; l++) begin
        wr(16'(LineWeightBase + 4 * l), weight_model[l] ^ 32'h0000_1234, 1'b1);
      end
      check_weights("LINE_WEIGHT after writes while running");
      tables_locked = 1'b0;
      check(table_requests == requests_before, "LINE_WEIGHT access reached a table unit");
    end

    // ring registers: stopped sequencer and idle DMA only, the restart one
    // cycle after the completing edge, RING_READ back to zero
    begin
      static int unsigned ring_regs[3] = '{'h070, 'h074, 'h078};
      static logic [31:0] ring_masks[3] = '{32'hfffff000, 32'h000000ff, 32'hfffff000};
      int restarts;
      fork
        begin
          restarts = 0;
          forever begin
            @(posedge clk);
            if (ring_restart) restarts++;
          end
        end
      join_none
      wr(16'h080, 32'h0000_0fc0, 1'b0);
      model['h080] = 32'h0000_0fc0;
      for (int c = 0; c < 9; c++) wr(16'('h090 + 4 * c), 32'd0, 1'b0);
      dma_busy = 1'b1;
      rd(16'h010, 32'h20, 1'b0);
      foreach (ring_regs[k]) begin
        wr(16'(ring_regs[k]), ~model[ring_regs[k]], 1'b1);
        rd(16'(ring_regs[k]), model[ring_regs[k]], 1'b0);
      end
      tables_locked = 1'b1;
      foreach (ring_regs[k]) wr(16'(ring_regs[k]), ~model[ring_regs[k]], 1'b1);
      dma_busy = 1'b0;
      foreach (ring_regs[k]) wr(16'(ring_regs[k]), ~model[ring_regs[k]], 1'b1);
      tables_locked = 1'b0;
      rd(16'h010, 32'h0, 1'b0);
      rd(16'h080, 32'h0000_0fc0, 1'b0);
      check(restarts == 0, "ring restart after a refused write");
      for (int c = 0; c < 9; c++) rd(16'('h090 + 4 * c), 32'd0, 1'b0);

      // accepted writes, each with one restart pulse in the cycle after
      foreach (ring_regs[k]) begin
        value = random_word();
        wr(16'(ring_regs[k]), value, 1'b0);
        check(ring_restart && cfg.ring_read == '0, "restart pulse with the new ring on cfg");
        model[ring_regs[k]] = value & ring_masks[k];
        @(posedge clk);
        #1;
        check(!ring_restart, "ring restart longer than one cycle");
        rd(16'(ring_regs[k]), model[ring_regs[k]], 1'b0);
        rd(16'h080, 32'h0, 1'b0);
        wr(16'h080, 32'h0000_1040, 1'b0);
      end
      model['h080] = 32'h0000_1040;
      check(restarts == 3, $sformatf("%0d ring restarts for 3 writes", restarts));
      check(cfg.ring_base == {model['h074][7:0], model['h070]} && cfg.ring_size == model['h078],
            "ring on cfg");

      // busy as it is in the access cycle decides
      fork
        wr(16'h078, 32'h0000_5000, 1'b0);
        begin
          dma_busy = 1'b1;
          @(negedge clk);
          @(negedge clk);
          dma_busy = 1'b0;
        end
      join
      model['h078] = 32'h0000_5000;
      model['h080] = 32'h0;
      fork
        wr(16'h078, 32'h0000_7000, 1'b1);
        begin
          @(negedge clk);
          @(negedge clk);
          dma_busy = 1'b1;
        end
      join
      dma_busy = 1'b0;
      rd(16'h078, 32'h0000_5000, 1'b0);
      rd(16'h080, 32'h0, 1'b0);
      check(restarts == 4, $sformatf("%0d ring restarts for 4 writes", restarts));
      for (int c = 0; c < 9; c++) rd(16'('h090 + 4 * c), 32'd0, 1'b0);
      disable fork;
    end

    // shadow lock
    shadow_locked   = 1'b1;
    requests_before = table_requests;
    wr(16'h014, 32'd3, 1'b1);
    rd(16'h014, 32'd17, 1'b0);
    wr(16'h4040, 32'h1, 1'b1);
    check(table_requests == requests_before, "locked shadow write forwarded");
    rd(16'h4040, table_word(TableEvent, 12'd16), 1'b0);
    shadow_locked = 1'b0;
    wr(16'h014, 32'd3, 1'b0);

    // the active event table is read only
    requests_before = table_requests;
    wr(16'h8000, 32'h1, 1'b1);
    check(table_requests == requests_before, "active table write forwarded");
    rd(16'hBFFC, table_word(TableEventActive, 12'hfff), 1'b0);

    // table windows, indices and wait states
    begin
      static
      table_e
      ids[8] = '{
          TableElement,
          TableWindow,
          TablePattern,
          TableFir,
          TableChannel,
          TableMap,
          TableEvent,
          TableEventActive
      };
      for (int t = 0; t < 8; t++) begin
        for (int n = 0; n < 6; n++) begin
          int unsigned index;
          index = (n == 0) ? 0 : (n == 1) ? TableSizes[t] - 1 : $urandom_range(TableSizes[t] - 1);
          if (index == 'hee) index = 1;
          rsp_delay = $urandom_range(1, 6);
          apb(1'b0, 16'(TableBases[t] + 4 * index), '0, rdata, err, waits);
          check(!err && rdata == table_word(ids[t], 12'(index)), $sformatf(
                "table %0d index %0d read 0x%08h", t, index, rdata));
          check(waits == rsp_delay + 1, $sformatf(
                "table read waited %0d, responder %0d", waits, rsp_delay));
          check(last_req.table_id == ids[t] && last_req.index == 12'(index) && !last_req.write,
                "table read request fields");
          if (ids[t] != TableEventActive) begin
            value = random_word();
            apb(1'b1, 16'(TableBases[t] + 4 * index), value, rdata, err, waits);
            check(!err, "table write error");
            check(last_req.write && last_req.wdata == value && last_req.index == 12'(index),
                  "table write request fields");
          end
        end
      end
      rsp_delay = 2;
      apb(1'b1, 16'(TableWindowBase + 4 * 'hee), 32'h1, rdata, err, waits);
      check(err, "table error not answered with pslverr");
    end

    // CMD pulses one cycle after the completing edge
    for (int b = 0; b < 5; b++) begin
      int seen;
      fork
        wr(16'h00C, 32'(1 << b), 1'b0);
        begin
          seen = 0;
          @(posedge clk iff (psel && penable && pready));
          @(negedge clk);
          case (b)
            0: check(cmd.arm && !cmd.stop && !cmd.commit, "ARM pulse");
            1: check(cmd.stop && !cmd.arm, "STOP pulse");
            2: check(cmd.commit, "COMMIT pulse");
            3: check(cmd.soft_trigger, "SOFT_TRIGGER pulse");
            default: check(cmd.ring_rearm, "RING_REARM pulse");
          endcase
          @(negedge clk);
          check(cmd == '0, $sformatf("command %0d longer than one cycle: %b", b, cmd));
        end
      join
    end

    // counter increments, alone and with a write in the same cycle
    for (int c = 0; c < 9; c++) wr(16'('h090 + 4 * c), 32'd0, 1'b0);
    @(negedge clk);
    count.frame = 1'b1;
    count.drop = 5'd17;
    count.overflow = 1'b1;
    count.reject = 1'b1;
    count.missed_trigger = 1'b1;
    count.out_of_window = 7'd64;
    count.saturation = 1'b1;
    count.afe_error = 1'b1;
    count.cascade_error = 1'b1;
    @(negedge clk);
    count = '0;
    rd(16'h090, 32'd1, 1'b0);
    rd(16'h094, 32'd17, 1'b0);
    rd(16'h098, 32'd1, 1'b0);
    rd(16'h09C, 32'd1, 1'b0);
    rd(16'h0A0, 32'd1, 1'b0);
    rd(16'h0A4, 32'd64, 1'b0);
    rd(16'h0A8, 32'd1, 1'b0);
    rd(16'h0AC, 32'd1, 1'b0);
    rd(16'h0B0, 32'd1, 1'b0);
    wr(16'h094, 32'hffff_fffe, 1'b0);
    fork
      wr(16'h094, 32'h0000_1000, 1'b0);
      begin
        @(posedge clk iff (psel && !penable));
        #2;
        count.drop = 5'd9;
        count.out_of_window = 7'd3;
        @(posedge clk);
        #2;
        count = '0;
      end
    join
    rd(16'h094, 32'h0000_1009, 1'b0);
    rd(16'h0A4, 32'd67, 1'b0);
    wr(16'h0A4, 32'hffff_ffff, 1'b0);
    @(negedge clk);
    count.out_of_window = 7'd2;
    @(negedge clk);
    count = '0;
    rd(16'h0A4, 32'd1, 1'b0);

    // interrupt bits by name, W1C, set wins over clear, irq level
    wr(16'h084, 32'h7ff, 1'b0);
    wr(16'h088, 32'h0, 1'b0);
    rd(16'h084, 32'h0, 1'b0);
    for (int b = 0; b < 11; b++) begin
      @(negedge clk);
      irq_src = '0;
      case (b)
        0: irq_src.frame_done = 1'b1;
        1: irq_src.event_done = 1'b1;
        2: irq_src.drop = 1'b1;
        3: irq_src.overflow = 1'b1;
        4: irq_src.axi_error = 1'b1;
        5: irq_src.afe_error = 1'b1;
        6: irq_src.cascade_error = 1'b1;
        7: irq_src.arm_refused = 1'b1;
        8: irq_src.missed_trigger = 1'b1;
        9: irq_src.commit_done = 1'b1;
        default: irq_src.group_invalid = 1'b1;
      endcase
      @(negedge clk);
      irq_src = '0;
      rd(16'h084, 32'(1 << b), 1'b0);
      check(!irq, "irq high with nothing enabled");
      wr(16'h088, 32'(1 << b), 1'b0);
      @(negedge clk);
      check(irq, "irq low with an enabled bit set");
      wr(16'h088, 32'h0, 1'b0);
      @(negedge clk);
      check(!irq, "irq high after disable");
      wr(16'h084, 32'(1 << b), 1'b0);
      rd(16'h084, 32'h0, 1'b0);
    end
    wr(16'h088, 32'h7ff, 1'b0);
    @(negedge clk);
    irq_src.missed_trigger = 1'b1;
    @(negedge clk);
    irq_src = '0;
    fork
      wr(16'h084, 32'h100, 1'b0);
      begin
        @(posedge clk iff (psel && !penable));
        #2;
        irq_src.missed_trigger = 1'b1;
        @(posedge clk);
        #2;
        irq_src = '0;
      end
    join
    rd(16'h084, 32'h100, 1'b0);
    @(negedge clk);
    check(irq, "irq low with a pending bit");
    wr(16'h084, 32'h100, 1'b0);
    rd(16'h084, 32'h0, 1'b0);
    @(negedge clk);
    check(!irq, "irq high after clear");

    repeat (4) @(negedge clk);
    if (errors != 0) $fatal(1, "%0d checks failed", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
