`include "ang_assert.svh"

module ang_tracker_alloc #(
    parameter int unsigned Num = 64,
    parameter int unsigned NumRelease = 1,
    localparam int unsigned IdxWidth = (Num > 1) ? $clog2(Num) : 1
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    output logic                                head_valid_o,
    output logic [  IdxWidth-1:0]               head_idx_o,
    input  logic                                alloc_i,
    input  logic [NumRelease-1:0]               release_valid_i,
    input  logic [NumRelease-1:0][IdxWidth-1:0] release_idx_i,
    output logic [       Num-1:0]               free_o
);

  logic [Num-1:0] free_d, free_q;
  logic head_valid_d, head_valid_q;
  logic [IdxWidth-1:0] head_idx_d, head_idx_q;

  assign free_o = free_q;

  // releases take effect a cycle late, which keeps the release logic of the
  // trackers out of the head search
  logic [NumRelease-1:0] release_valid_q;
  logic [NumRelease-1:0][IdxWidth-1:0] release_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= '0;
      release_idx_q   <= '0;
    end else begin
      release_valid_q <= release_valid_i;
      release_idx_q   <= release_idx_i;
    end
  end

  // with no tracker free, one released in the last cycle is the head at once,
  // so a pool that runs full refills a cycle sooner. the head still comes
  // from registers alone
  logic [IdxWidth-1:0] bypass_idx;

  always_comb begin
    bypass_idx = '0;
    for (int port = NumRelease - 1; port >= 0; port--) begin
      if (release_valid_q[port]) bypass_idx = release_idx_q[port];
    end
  end

  assign head_valid_o = head_valid_q || (release_valid_q != '0);
  assign head_idx_o   = head_valid_q ? head_idx_q : bypass_idx;

  // head search, lowest free index, found in groups of eight
  localparam int unsigned GroupSize = 8;
  localparam int unsigned NumGroups = (Num + GroupSize - 1) / GroupSize;

  function automatic logic [IdxWidth:0] first_free(input logic [Num-1:0] free);
    logic [NumGroups*GroupSize-1:0] padded;
    logic found;
    logic [IdxWidth-1:0] idx;
    padded = (NumGroups * GroupSize)'(free);
    found = 1'b0;
    idx = '0;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      if (!found && padded[g*GroupSize+:GroupSize] != '0) begin
        found = 1'b1;
        for (int b = GroupSize - 1; b >= 0; b--) begin
          if (padded[g*GroupSize+b]) idx = IdxWidth'(g * GroupSize + b);
        end
      end
    end
    return {found, idx};
  endfunction

  // the next head is searched both with and without this cycle's allocation,
  // so alloc_i, which arrives late from the intake arbiter, only selects
  logic [Num-1:0] free_kept, free_taken;
  logic [IdxWidth:0] head_kept, head_taken;

  always_comb begin
    free_kept = free_q;
    for (int unsigned port = 0; port < NumRelease; port++) begin
      if (release_valid_q[port]) free_kept[release_idx_q[port]] = 1'b1;
    end
    free_taken = free_kept;
    if (head_valid_o) free_taken[head_idx_o] = 1'b0;
  end

  assign head_kept = first_free(free_kept);
  assign head_taken = first_free(free_taken);
  assign free_d = (alloc_i && head_valid_o) ? free_taken : free_kept;
  assign {head_valid_d, head_idx_d} = (alloc_i && head_valid_o) ? head_taken : head_kept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      head_valid_q <= 1'b1;
      head_idx_q <= '0;
    end else begin
      free_q <= free_d;
      head_valid_q <= head_valid_d;
      head_idx_q <= head_idx_d;
    end
  end

  for (genvar port = 0; port < NumRelease; port++) begin : gen_release_check
    `ANG_ASSERT(alloc_release_of_used, release_valid_q[port] |-> !free_q[release_idx_q[port]])
    `ANG_ASSERT(alloc_release_in_range, release_valid_i[port] |-> (32'(release_idx_i[port]) < Num))
  end
  `ANG_ASSERT(alloc_only_when_free, alloc_i |-> head_valid_o)
  `ANG_ASSERT(alloc_no_head_none_free, !head_valid_q |-> free_q == '0)
  `ANG_ASSERT(alloc_head_is_free, head_valid_q |-> free_q[head_idx_q])
  `ANG_ASSERT_KNOWN(alloc_known, alloc_i)

endmodule
