`include "rkb_assert.svh"

module rkb_event_table
  import rkb_pkg::*;
#(
    localparam int unsigned TableAddrW = $clog2(NumEvents * EventWords)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  table_req_t                  table_req_i,
    output table_rsp_t                  table_rsp_o,
    input  logic                        active_bank_i,
    input  logic                        shadow_locked_i,
    input  logic                        read_req_i,
    input  logic       [TableAddrW-1:0] read_addr_i,
    output logic                        read_grant_o,
    output logic       [  ApbDataW-1:0] read_data_o,
    output logic                        cleared_o,
    output logic                        reject_o
);

  localparam int unsigned NumBanks = 2;
  localparam int unsigned WordSelW = $clog2(EventWords);

  // defined bits of each entry word, reserved fields are stored as zero
  function automatic event_entry_t defined_fields();
    event_entry_t fields;
    fields                 = '1;
    fields.ctrl.reserved30 = '0;
    fields.reserved1       = '0;
    fields.reserved13      = '0;
    fields.reserved13b     = '0;
    fields.reserved14      = '0;
    fields.reserved15      = '0;
    return fields;
  endfunction

  localparam event_entry_t DefinedFields = defined_fields();

  // clear sweep after reset
  logic [TableAddrW:0] clear_ptr_q;
  logic                clearing;

  assign clearing  = !clear_ptr_q[TableAddrW];
  assign cleared_o = !clearing;

  // APB side
  logic                  own;
  logic                  rsp_ready_q;
  logic                  rsp_error_q;
  logic                  rsp_read_q;
  logic                  rsp_bank_q;
  logic                  apb_go;
  logic                  apb_bank;
  logic                  apb_write_ok;
  logic                  apb_ram;
  logic [TableAddrW-1:0] apb_addr;
  logic [  ApbDataW-1:0] apb_wdata;

  assign own = table_req_i.valid
            && ((table_req_i.table_id == TableEvent) || (table_req_i.table_id == TableEventActive))
            && !rsp_ready_q;
  assign apb_addr = table_req_i.index[TableAddrW-1:0];
  assign apb_wdata = table_req_i.wdata & DefinedFields[ApbDataW*apb_addr[WordSelW-1:0]+:ApbDataW];

  // APB waits for the whole clear. Letting it take bank cycles during the sweep
  // would stretch the clear past the specification's bound under bus traffic.
  assign apb_go = own && !clearing;

  assign apb_bank = (table_req_i.table_id == TableEventActive) ? active_bank_i : !active_bank_i;
  assign apb_write_ok = (table_req_i.table_id == TableEvent) && !shadow_locked_i
                     && ((apb_addr[WordSelW-1:0] != '0)
                         || capacity_ok(
      event_ctrl_t'(table_req_i.wdata)
  ));
  assign apb_ram = apb_go && (!table_req_i.write || apb_write_ok);

  assign reject_o = apb_go && table_req_i.write && (table_req_i.table_id == TableEvent)
                 && !shadow_locked_i && !apb_write_ok;

  // preparation reads of the active bank yield to APB on that bank
  assign read_grant_o = read_req_i && !clearing && !(apb_ram && (apb_bank == active_bank_i));

  // banks
  logic [NumBanks-1:0]                 ram_req;
  logic [NumBanks-1:0]                 ram_we;
  logic [NumBanks-1:0][TableAddrW-1:0] ram_addr;
  logic [NumBanks-1:0][  ApbDataW-1:0] ram_wdata;
  logic [NumBanks-1:0][  ApbDataW-1:0] ram_rdata;
  logic                                read_bank_q;

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    always_comb begin
      ram_req[b]   = 1'b0;
      ram_we[b]    = 1'b0;
      ram_addr[b]  = '0;
      ram_wdata[b] = '0;
      if (clearing) begin
        ram_req[b]  = 1'b1;
        ram_we[b]   = 1'b1;
        ram_addr[b] = clear_ptr_q[TableAddrW-1:0];
      end
      if (apb_ram && (apb_bank == 1'(b))) begin
        ram_req[b]   = 1'b1;
        ram_we[b]    = table_req_i.write;
        ram_addr[b]  = apb_addr;
        ram_wdata[b] = apb_wdata;
      end else if (read_grant_o && (active_bank_i == 1'(b))) begin
        ram_req[b]  = 1'b1;
        ram_addr[b] = read_addr_i;
      end
    end

    rkb_ram_sp #(
        .Depth(NumEvents * EventWords),
        .Width(ApbDataW)
    ) u_bank (
        .clk_i  (clk_i),
        .req_i  (ram_req[b]),
        .we_i   (ram_we[b]),
        .addr_i (ram_addr[b]),
        .wdata_i(ram_wdata[b]),
        .rdata_o(ram_rdata[b])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_ptr_q <= '0;
      rsp_ready_q <= 1'b0;
      rsp_error_q <= 1'b0;
      rsp_read_q  <= 1'b0;
      rsp_bank_q  <= 1'b0;
      read_bank_q <= 1'b0;
    end else begin
      if (clearing) begin
        clear_ptr_q <= clear_ptr_q + 1'b1;
      end

      rsp_ready_q <= apb_go;
      rsp_error_q <= apb_go && table_req_i.write && !apb_write_ok;
      rsp_read_q  <= apb_go && !table_req_i.write;
      if (apb_go) begin
        rsp_bank_q <= apb_bank;
      end

      if (read_grant_o) begin
        read_bank_q <= active_bank_i;
      end
    end
  end

  assign table_rsp_o.ready = rsp_ready_q;
  assign table_rsp_o.error = rsp_error_q;
  assign table_rsp_o.rdata = rsp_read_q ? ram_rdata[rsp_bank_q] : '0;
  assign read_data_o       = ram_rdata[read_bank_q];

  `RKB_ASSERT(TableRspOneCycle, table_rsp_o.ready |=> !table_rsp_o.ready)
  `RKB_ASSERT(NoActiveWrite, apb_ram && table_req_i.write |-> (apb_bank != active_bank_i))
  `RKB_ASSERT(OneUserPerBank, !(apb_ram && read_grant_o && (apb_bank == active_bank_i)))
  `RKB_ASSERT(NoAccessWhileClearing, clearing |-> (!apb_ram && !read_grant_o))

endmodule
