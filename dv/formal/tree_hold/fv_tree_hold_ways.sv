module fv_tree_hold_ways
  import ang_pkg::*;
  import ang_tree_pkg::*;
#(
    localparam int unsigned Sets = 2,
    localparam int unsigned SetWidth = 1,
    localparam int unsigned NumTreePorts = 3,
    localparam int unsigned NumMacPorts = 2
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic [NumWalkSlots-1:0]                   walk_hold_i,
    input logic [NumWalkSlots-1:0][PageRelWidth-1:0] walk_page_i,
    input logic [NumWalkSlots-1:0][    WayWidth-1:0] walk_way_i,
    input logic                                      fill_block_i,
    input logic [MshrIdxWidth-1:0]                   fill_block_mshr_i,
    input logic [    SetWidth-1:0]                   fill_block_set_i,
    input logic [    WayWidth-1:0]                   fill_block_way_i,
    input logic                                      fill_install_i,
    input logic [MshrIdxWidth-1:0]                   fill_mshr_i,
    input logic [    SetWidth-1:0]                   fill_set_i,
    input logic [    WayWidth-1:0]                   fill_way_i,
    input logic [    NumMshrs-1:0]                   mshr_valid_i,
    input logic [    NumMshrs-1:0]                   mshr_blocked_i,
    input logic [NumTreePorts-1:0][    SetWidth-1:0] tree_set_i,
    input logic [ NumMacPorts-1:0][    SetWidth-1:0] mac_set_i,
    input logic [MshrIdxWidth-1:0]                   watch_i
);

  logic [NumMshrs-1:0] mshr_hold;
  logic [NumTreePorts-1:0][Ways-1:0] tree_held;
  logic [NumMacPorts-1:0][Ways-1:0] mac_held;

  ang_tree_hold #(
      .Sets(Sets)
  ) u_hold (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .walk_hold_i      (walk_hold_i),
      .walk_page_i      (walk_page_i),
      .walk_way_i       (walk_way_i),
      .fill_block_i     (fill_block_i),
      .fill_block_kept_i(1'b0),
      .fill_block_mshr_i(fill_block_mshr_i),
      .fill_block_set_i (fill_block_set_i),
      .fill_block_way_i (fill_block_way_i),
      .fill_install_i   (fill_install_i),
      .fill_mshr_i      (fill_mshr_i),
      .fill_set_i       (fill_set_i),
      .fill_way_i       (fill_way_i),
      .mshr_valid_i     (mshr_valid_i),
      .mshr_blocked_i   (mshr_blocked_i),
      .mshr_hold_o      (mshr_hold),
      .install_wait_i   (1'b0),
      .tree_set_i       (tree_set_i),
      .tree_held_o      (tree_held),
      .mac_set_i        (mac_set_i),
      .mac_held_o       (mac_held)
  );

  // reset in the first cycle
  logic initial_q = 1'b1;
  always_ff @(posedge clk_i) initial_q <= 1'b0;
  always_comb if (initial_q) assume (!rst_ni);

  // a fill installs its mac line only while its mshr is busy
  always_comb if (rst_ni && fill_install_i) assume (mshr_valid_i[fill_mshr_i]);

  // the lines of one watched mshr, held from the fill's allocation and
  // install for as long as the mshr stays busy or blocked
  logic [MshrIdxWidth-1:0] watch_q;
  logic block_q, mac_q;
  logic [SetWidth-1:0] block_set_q, mac_set_q;
  logic [WayWidth-1:0] block_way_q, mac_way_q;
  logic keep;

  always_ff @(posedge clk_i) watch_q <= watch_i;
  always_comb if (!initial_q) assume (watch_i == watch_q);
  assign keep = mshr_valid_i[watch_i] || mshr_blocked_i[watch_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_q <= 1'b0;
      mac_q <= 1'b0;
      block_set_q <= '0;
      mac_set_q <= '0;
      block_way_q <= '0;
      mac_way_q <= '0;
    end else begin
      block_q <= block_q && keep;
      mac_q   <= mac_q && keep;
      if (fill_block_i && fill_block_mshr_i == watch_i) begin
        block_q <= 1'b1;
        block_set_q <= fill_block_set_i;
        block_way_q <= fill_block_way_i;
      end
      if (fill_install_i && fill_mshr_i == watch_i) begin
        mac_q <= 1'b1;
        mac_set_q <= fill_set_i;
        mac_way_q <= fill_way_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && !initial_q) begin
      for (int p = 0; p < NumTreePorts; p++) begin
        // a walk's block is held in its set while the walk holds it
        for (int w = 0; w < NumWalkSlots; w++) begin
          if (walk_hold_i[w] && SetWidth'(walk_page_i[w]) == tree_set_i[p]) begin
            assert (tree_held[p][walk_way_i[w]]);
          end
        end

        // a fill's block while its mshr is busy or blocked
        if (block_q && keep && block_set_q == tree_set_i[p]) assert (tree_held[p][block_way_q]);
      end

      // a fill's mac line in the same way, and the park is told of it
      for (int p = 0; p < NumMacPorts; p++) begin
        if (mac_q && keep && mac_set_q == mac_set_i[p]) assert (mac_held[p][mac_way_q]);
      end
      if (mac_q && keep) assert (mshr_hold[watch_i]);
      if (fill_install_i) assert (mshr_hold[fill_mshr_i]);

      cover (block_q && mac_q && !mshr_valid_i[watch_i] && mshr_blocked_i[watch_i]);
    end
  end

endmodule
