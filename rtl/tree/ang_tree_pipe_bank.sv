`include "ang_assert.svh"

module ang_tree_pipe_bank
  import ang_pkg::*;
  import ang_tree_pkg::*;
#(
  parameter int unsigned Sets = 32,
  localparam int unsigned SetWidth = (Sets > 1) ? $clog2(Sets) : 1
) (
  input logic clk_i,
  input logic rst_ni,

  // stage 3 writes
  input logic                                  write_i,
  input logic                                  tag_write_i,
  input logic [ SetWidth-1:0]                  set3_i,
  input logic [ WayWidth-1:0]                  write_way_i,
  input logic [DataWidth-1:0]                  write_data_i,
  input logic [     Ways-1:0][MetaIdWidth-1:0] tag_row_i,

  // stage 1 read
  input  logic                read1_i,
  input  logic                use1_i,
  input  logic [SetWidth-1:0] set1_i,
  input  logic [    Ways-1:0] match1_i,
  output logic                skip1_o,
  output logic                busy_o,

  // stage 2 and 3 lines
  input  logic [ SetWidth-1:0] set2_i,
  input  logic [ WayWidth-1:0] read_way2_i,
  input  logic [DataWidth-1:0] data2_i,
  input  logic [ WayWidth-1:0] read_way3_i,
  output logic [DataWidth-1:0] data3_o,

  // bank writes
  output logic                                  tag_write_o,
  output logic [ SetWidth-1:0]                  tag_write_set_o,
  output logic [     Ways-1:0][MetaIdWidth-1:0] tag_write_row_o,
  output logic                                  data_write_o,
  output logic [ SetWidth-1:0]                  data_write_set_o,
  output logic [ WayWidth-1:0]                  data_write_way_o,
  output logic [DataWidth-1:0]                  data_write_data_o
);

  // stage 4 writes, forwarded to the reads they overtake
  logic write4_q, tag_write4_q;
  logic [SetWidth-1:0] set4_q;
  logic [WayWidth-1:0] write_way4_q;
  logic [DataWidth-1:0] write_data4_q, data2, data3_q;
  logic [Ways-1:0][MetaIdWidth-1:0] tag_row4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write4_q <= 1'b0;
      tag_write4_q <= 1'b0;
      set4_q <= '0;
      write_way4_q <= '0;
    end else begin
      write4_q <= write_i;
      tag_write4_q <= tag_write_i;
      set4_q <= set3_i;
      write_way4_q <= write_way_i;
    end
  end

  // wide payloads without reset
  always_ff @(posedge clk_i) begin
    data3_q <= data2;
    write_data4_q <= write_data_i;
    tag_row4_q <= tag_row_i;
  end

  // write buffer in front of the bank
  ang_tree_pipe_wbuf #(
    .Sets(Sets)
  ) u_wbuf (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .write_i(write4_q),
    .write_set_i(set4_q),
    .write_way_i(write_way4_q),
    .write_data_i(write_data4_q),
    .read_i(read1_i),
    .stage1_use_i(use1_i),
    .stage1_set_i(set1_i),
    .stage1_match_i(match1_i),
    .skip_o(skip1_o),
    .busy_o(busy_o),
    .stage2_set_i(set2_i),
    .stage2_way_i(read_way2_i),
    .stage2_data_i(data2_i),
    .stage2_data_o(data2),
    .stage3_set_i(set3_i),
    .stage3_way_i(read_way3_i),
    .stage3_data_i(data3_q),
    .stage3_data_o(data3_o),
    .bank_write_o(data_write_o),
    .bank_set_o(data_write_set_o),
    .bank_way_o(data_write_way_o),
    .bank_data_o(data_write_data_o)
  );

  assign tag_write_o = tag_write4_q;
  assign tag_write_set_o = set4_q;
  assign tag_write_row_o = tag_row4_q;

  `ANG_ASSERT_KNOWN(bank_write_known, {write_i, tag_write_i})

endmodule
