`include "ang_assert.svh"

module ang_mcache_bank
  import ang_pkg::*;
  import ang_tree_pkg::*;
#(
  parameter int unsigned Sets = 32,
  parameter int unsigned IdWidth = MetaIdWidth,
  localparam int unsigned SetWidth = (Sets > 1) ? $clog2(Sets) : 1
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic                             tag_read_i,
  input  logic [SetWidth-1:0]              tag_read_set_i,
  output logic [    Ways-1:0][IdWidth-1:0] tags_o,
  input  logic                             tag_write_i,
  input  logic [SetWidth-1:0]              tag_write_set_i,
  input  logic [    Ways-1:0][IdWidth-1:0] tag_write_row_i,

  input  logic                 data_read_i,
  input  logic [ SetWidth-1:0] data_read_set_i,
  input  logic [ WayWidth-1:0] data_read_way_i,
  output logic [DataWidth-1:0] data_o,
  input  logic                 data_write_i,
  input  logic [ SetWidth-1:0] data_write_set_i,
  input  logic [ WayWidth-1:0] data_write_way_i,
  input  logic [DataWidth-1:0] data_write_data_i
);

  localparam int unsigned TagRowWidth = Ways * IdWidth;
  localparam int unsigned DataDepth = Sets * Ways;
  localparam int unsigned DataAddrWidth = (DataDepth > 1) ? $clog2(DataDepth) : 1;

  // tags of one set in one word
  logic [TagRowWidth-1:0] tag_row;
  logic [SetWidth-1:0] tag_addr;

  assign tag_addr = tag_write_i ? tag_write_set_i : tag_read_set_i;

  ang_ram_1rw #(
    .Depth(Sets),
    .Width(TagRowWidth)
  ) u_tags (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .enable_i(tag_read_i || tag_write_i),
    .write_i(tag_write_i),
    .addr_i(tag_addr),
    .write_data_i(tag_write_row_i),
    .read_data_o(tag_row)
  );

  assign tags_o = tag_row;

  // lines, one way after another within a set
  logic [DataAddrWidth-1:0] data_addr;

  always_comb begin
    if (data_write_i) begin
      data_addr = DataAddrWidth'({data_write_set_i, data_write_way_i});
    end else begin
      data_addr = DataAddrWidth'({data_read_set_i, data_read_way_i});
    end
  end

  ang_ram_1rw #(
    .Depth(DataDepth),
    .Width(DataWidth)
  ) u_data (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .enable_i(data_read_i || data_write_i),
    .write_i(data_write_i),
    .addr_i(data_addr),
    .write_data_i(data_write_data_i),
    .read_data_o(data_o)
  );

  `ANG_ASSERT(bank_tag_port_single, !(tag_read_i && tag_write_i))
  `ANG_ASSERT(bank_data_port_single, !(data_read_i && data_write_i))
  `ANG_ASSERT_KNOWN(bank_enables_known, {tag_read_i, tag_write_i, data_read_i, data_write_i})

endmodule
