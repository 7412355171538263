`include "rkb_assert.svh"

module rkb_geo_loader
  import rkb_pkg::*;
#(
    parameter int unsigned Copies = 1
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [ScaleW-1:0] sound_scale_i,

    // element table access
    input  table_req_t table_req_i,
    output table_rsp_t table_rsp_o,

    // geometry load
    input  logic      [NumChannels-1:0][ElementW-1:0] element_map_i,
    input  logic                                      load_start_i,
    output logic                                      load_done_o,
    output geo_beat_t                                 geo_o,

    // registered like geo_o, without the normals
    output geo_beat_t [Copies-1:0] geo_copy_o
);

  localparam int unsigned EntryWords = 4;
  localparam int unsigned TableWords = NumChannels * EntryWords;
  localparam int unsigned AddrW = $clog2(TableWords);
  localparam int unsigned WordW = $clog2(EntryWords);
  localparam logic [WordW-1:0] WordX = 2'd0;
  localparam logic [WordW-1:0] WordZ = 2'd1;
  localparam logic [WordW-1:0] WordNormal = 2'd2;
  localparam logic [WordW-1:0] WordReserved = 2'd3;
  localparam int unsigned ConvTagW = 1 + ChannelW + ElementW + ApbDataW;

  // table port
  // A request is taken when neither its answer nor the cycle after it is
  // pending, so a request still held in the answer cycle is not served twice.
  logic table_hit;
  logic table_take;
  logic table_pending_q;
  logic table_guard_q;
  logic table_error_q;
  logic table_zero_q;
  logic [AddrW-1:0] table_addr;
  logic table_mapped;
  logic table_reserved;

  assign table_hit = table_req_i.valid && (table_req_i.table_id == TableElement);
  assign table_take = table_hit && !table_pending_q && !table_guard_q;
  assign table_mapped = table_req_i.index < 12'(TableWords);
  assign table_addr = table_req_i.index[AddrW-1:0];
  assign table_reserved = table_addr[WordW-1:0] == WordReserved;

  // written words read back, unwritten words read as their reset value
  logic [TableWords-1:0] written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_pending_q <= 1'b0;
      table_guard_q <= 1'b0;
      table_error_q <= 1'b0;
      table_zero_q <= 1'b0;
      written_q <= '0;
    end else begin
      table_pending_q <= table_take;
      table_guard_q   <= table_pending_q;
      if (table_take) begin
        table_error_q <= !table_mapped;
        table_zero_q  <= table_reserved || !written_q[table_addr];
        if (table_req_i.write && table_mapped && !table_reserved) begin
          written_q[table_addr] <= 1'b1;
        end
      end
    end
  end

  // loader sequence: normal, x, z of each channel
  logic load_active_q;
  logic [ChannelW-1:0] load_channel_q;
  logic [WordW-1:0] load_word_q;
  logic load_issue;
  logic load_last_issue;
  logic [ElementW-1:0] load_element;

  assign load_element = element_map_i[load_channel_q];
  assign load_issue = load_active_q && !table_take;
  assign load_last_issue = load_issue && (load_word_q == WordZ) && (load_channel_q == '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_active_q <= 1'b0;
      load_channel_q <= '0;
      load_word_q <= WordNormal;
    end else if (load_start_i) begin
      load_active_q <= 1'b1;
      load_channel_q <= '0;
      load_word_q <= WordNormal;
    end else if (load_issue) begin
      case (load_word_q)
        WordNormal: load_word_q <= WordX;
        WordX: load_word_q <= WordZ;
        default: begin
          load_word_q <= WordNormal;
          load_channel_q <= load_channel_q + ChannelW'(1);
          load_active_q <= !load_last_issue;
        end
      endcase
    end
  end

  // element RAM
  logic ram_req;
  logic ram_we;
  logic [AddrW-1:0] ram_addr;
  logic [ApbDataW-1:0] ram_rdata;
  logic [AddrW-1:0] load_addr;

  assign load_addr = {load_element, load_word_q};
  assign ram_req = (table_take && table_mapped && !table_reserved) || load_issue;
  assign ram_we = table_take && table_req_i.write;
  assign ram_addr = table_take ? table_addr : load_addr;

  rkb_ram_sp #(
      .Depth(TableWords),
      .Width(ApbDataW)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(table_req_i.wdata),
      .rdata_o(ram_rdata)
  );

  // table answer
  always_comb begin
    table_rsp_o = '0;
    if (table_pending_q) begin
      table_rsp_o.ready = 1'b1;
      table_rsp_o.error = table_error_q;
      table_rsp_o.rdata = (table_error_q || table_zero_q) ? '0 : ram_rdata;
    end
  end

  // loader read data
  logic read_valid_q;
  logic read_written_q;
  logic [WordW-1:0] read_word_q;
  logic [ChannelW-1:0] read_channel_q;
  logic [ElementW-1:0] read_element_q;
  logic [ApbDataW-1:0] read_data;
  logic [ApbDataW-1:0] normal_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= load_issue && !load_start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    read_written_q <= written_q[load_addr];
    read_word_q <= load_word_q;
    read_channel_q <= load_channel_q;
    read_element_q <= load_element;
  end

  assign read_data = read_written_q ? ram_rdata : '0;

  always_ff @(posedge clk_i) begin
    if (read_valid_q && (read_word_q == WordNormal)) begin
      normal_q <= read_data;
    end
  end

  // conversion of x and z
  logic conv_valid;
  logic conv_in_valid;
  logic [ConvTagW-1:0] conv_in_tag;
  logic [ConvTagW-1:0] conv_tag;
  logic signed [GeoW-1:0] conv_geo;
  logic signed [GeoW-1:0] x_q;

  assign conv_in_valid = read_valid_q && (read_word_q != WordNormal);
  assign conv_in_tag   = {read_word_q == WordZ, read_channel_q, read_element_q, normal_q};

  rkb_delay_convert #(
      .TagW(ConvTagW)
  ) u_convert (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(conv_in_valid),
      .value_i({read_data[ApbDataW-1], read_data}),
      .scale_i(sound_scale_i),
      .tag_i  (conv_in_tag),
      .valid_o(conv_valid),
      .geo_o  (conv_geo),
      .tag_o  (conv_tag)
  );

  // beat assembly
  logic conv_is_z;
  logic [ChannelW-1:0] conv_channel;
  logic [ElementW-1:0] conv_element;
  logic [ApbDataW-1:0] conv_normal;

  assign {conv_is_z, conv_channel, conv_element, conv_normal} = conv_tag;

  always_ff @(posedge clk_i) begin
    if (conv_valid && !conv_is_z) begin
      x_q <= conv_geo;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      geo_o <= '0;
      load_done_o <= 1'b0;
    end else begin
      geo_o <= '0;
      if (conv_valid && conv_is_z) begin
        geo_o.valid <= 1'b1;
        geo_o.channel <= conv_channel;
        geo_o.element <= conv_element;
        geo_o.x <= x_q;
        geo_o.z <= conv_geo;
        geo_o.normal_x <= conv_normal[15:0];
        geo_o.normal_z <= conv_normal[31:16];
      end
      load_done_o <= geo_o.valid && (geo_o.channel == '1);
    end
  end

  // position copies
  logic [Copies-1:0] copy_valid_q;
  logic [Copies-1:0][ChannelW-1:0] copy_channel_q;
  logic [Copies-1:0][ElementW-1:0] copy_element_q;
  logic [Copies-1:0][GeoW-1:0] copy_x_q;
  logic [Copies-1:0][GeoW-1:0] copy_z_q;

  // keep stops synthesis from merging the identical copies into one register
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_valid_q <= '0;
      copy_channel_q <= '0;
      copy_element_q <= '0;
      copy_x_q <= '0;
      copy_z_q <= '0;
    end else begin
      copy_valid_q <= '0;
      copy_channel_q <= '0;
      copy_element_q <= '0;
      copy_x_q <= '0;
      copy_z_q <= '0;
      if (conv_valid && conv_is_z) begin
        copy_valid_q <= '1;
        copy_channel_q <= {Copies{conv_channel}};
        copy_element_q <= {Copies{conv_element}};
        copy_x_q <= {Copies{x_q}};
        copy_z_q <= {Copies{conv_geo}};
      end
    end
  end

  always_comb begin
    geo_copy_o = '0;
    for (int c = 0; c < Copies; c++) begin
      geo_copy_o[c].valid   = copy_valid_q[c];
      geo_copy_o[c].channel = copy_channel_q[c];
      geo_copy_o[c].element = copy_element_q[c];
      geo_copy_o[c].x       = copy_x_q[c];
      geo_copy_o[c].z       = copy_z_q[c];
    end
  end

  `RKB_ASSERT(TableAnswerOneCycle, table_pending_q |=> !table_pending_q)
  `RKB_ASSERT(TableWriteOnlyIdle, table_take && table_req_i.write |-> !load_active_q)
  `RKB_ASSERT(LoadStartWhenIdle, load_start_i |-> !(load_active_q || read_valid_q))
  `RKB_ASSERT(LoadStartWhenDrained, load_start_i |-> !((|u_convert.valid_q) || conv_valid))
  `RKB_ASSERT(LoadStartAfterLastBeat, load_start_i |-> !geo_o.valid)
  `RKB_ASSERT_KNOWN(GeoValidKnown, geo_o.valid)
  `RKB_ASSERT_KNOWN(LoadDoneKnown, load_done_o)

endmodule
