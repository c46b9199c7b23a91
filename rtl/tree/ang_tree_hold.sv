`include "ang_assert.svh"

module ang_tree_hold
  import ang_pkg::*;
  import ang_tree_pkg::*;
#(
  parameter int unsigned Sets = 32,
  parameter int unsigned NumTreePorts = 3,
  parameter int unsigned NumMacPorts = 2,
  localparam int unsigned SetWidth = (Sets > 1) ? $clog2(Sets) : 1
) (
  input logic clk_i,
  input logic rst_ni,

  // counter blocks held by walks
  input logic [NumWalkSlots-1:0]                   walk_hold_i,
  input logic [NumWalkSlots-1:0][PageRelWidth-1:0] walk_page_i,
  input logic [NumWalkSlots-1:0][    WayWidth-1:0] walk_way_i,

  // counter blocks of mac-line fills, and the mac lines that fills install
  input  logic                    fill_block_i,
  input  logic                    fill_block_kept_i,
  input  logic [MshrIdxWidth-1:0] fill_block_mshr_i,
  input  logic [    SetWidth-1:0] fill_block_set_i,
  input  logic [    WayWidth-1:0] fill_block_way_i,
  input  logic                    fill_install_i,
  input  logic [MshrIdxWidth-1:0] fill_mshr_i,
  input  logic [    SetWidth-1:0] fill_set_i,
  input  logic [    WayWidth-1:0] fill_way_i,
  input  logic [    NumMshrs-1:0] mshr_valid_i,
  input  logic [    NumMshrs-1:0] mshr_blocked_i,
  output logic [    NumMshrs-1:0] mshr_hold_o,

  // the install token holder waits for a way
  input  logic install_wait_i,

  // held ways of the sets being looked up
  input  logic [NumTreePorts-1:0][SetWidth-1:0] tree_set_i,
  output logic [NumTreePorts-1:0][    Ways-1:0] tree_held_o,
  input  logic [ NumMacPorts-1:0][SetWidth-1:0] mac_set_i,
  output logic [ NumMacPorts-1:0][    Ways-1:0] mac_held_o
);

  logic [NumMshrs-1:0] mac_valid_q, mac_active, block_valid_q, block_active;
  logic [NumMshrs-1:0][SetWidth-1:0] mac_set_q, block_set_q;
  logic [NumMshrs-1:0][WayWidth-1:0] mac_way_q, block_way_q;

  // an mshr's lines stay held while the mshr is busy or an operation it woke
  // has not replayed, and the mshr is not given out again before that
  assign mac_active   = mac_valid_q & (mshr_valid_i | mshr_blocked_i);
  assign block_active = block_valid_q & (mshr_valid_i | mshr_blocked_i);

  always_comb begin
    mshr_hold_o = mac_valid_q;
    if (fill_install_i) mshr_hold_o[fill_mshr_i] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mac_valid_q <= '0;
      mac_set_q <= '0;
      mac_way_q <= '0;
      block_valid_q <= '0;
      block_set_q <= '0;
      block_way_q <= '0;
    end else begin
      mac_valid_q   <= mac_active;
      block_valid_q <= block_active;
      if (fill_block_i) begin
        block_valid_q[fill_block_mshr_i] <= 1'b1;
        block_set_q[fill_block_mshr_i]   <= fill_block_set_i;
        block_way_q[fill_block_mshr_i]   <= fill_block_way_i;
      end
      if (fill_install_i) begin
        mac_valid_q[fill_mshr_i] <= 1'b1;
        mac_set_q[fill_mshr_i]   <= fill_set_i;
        mac_way_q[fill_mshr_i]   <= fill_way_i;
      end
    end
  end

  // held ways
  always_comb begin
    tree_held_o = '0;
    mac_held_o  = '0;
    for (int unsigned p = 0; p < NumTreePorts; p++) begin
      for (int unsigned w = 0; w < NumWalkSlots; w++) begin
        if (walk_hold_i[w] && ((Sets == 1) || (SetWidth'(walk_page_i[w]) == tree_set_i[p]))) begin
          tree_held_o[p][walk_way_i[w]] = 1'b1;
        end
      end
      for (int unsigned m = 0; m < NumMshrs; m++) begin
        if (block_active[m] && (block_set_q[m] == tree_set_i[p]))
          tree_held_o[p][block_way_q[m]] = 1'b1;
      end
    end
    for (int unsigned p = 0; p < NumMacPorts; p++) begin
      for (int unsigned m = 0; m < NumMshrs; m++) begin
        if (mac_active[m] && (mac_set_q[m] == mac_set_i[p])) mac_held_o[p][mac_way_q[m]] = 1'b1;
      end
    end
  end

  `ANG_ASSERT(hold_fill_mshr_busy, fill_install_i |-> mshr_valid_i[fill_mshr_i])

`ifndef ANG_SYNTHESIS
  // while the install token holder waits for a way, no hold starts, other
  // than a kept walk hold that moves to its read's fill and the fill of the
  // mshr reservation owner
  logic [NumWalkSlots-1:0] walk_hold_q;
  logic wait_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_hold_q <= '0;
      wait_q <= 1'b0;
    end else begin
      walk_hold_q <= walk_hold_i;
      wait_q <= install_wait_i;
    end
  end
  `ANG_ASSERT(hold_install_wait_fill,
              install_wait_i && wait_q && fill_block_i |-> fill_block_kept_i)
  for (genvar w = 0; w < NumWalkSlots; w++) begin : gen_check_wait
    `ANG_ASSERT(hold_install_wait_walk,
                install_wait_i && wait_q |-> !walk_hold_i[w] || walk_hold_q[w])
  end
`endif

endmodule
