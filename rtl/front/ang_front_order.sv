`include "ang_assert.svh"

// one entry per id with responses outstanding, holding the path they take
module ang_front_order
  import ang_pkg::*;
  import ang_front_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          check_valid_i,
  input  logic        [SIdMaxWidth-1:0] check_id_i,
  input  front_path_e                   check_path_i,
  output logic                          check_ok_o,
  input  logic                          commit_i,
  input  logic                          release_valid_i,
  input  logic        [SIdMaxWidth-1:0] release_id_i
);

  localparam logic [OrderCountWidth-1:0] CountMax = '1;

  logic [OrderEntries-1:0] valid_d, valid_q;
  logic [SIdMaxWidth-1:0] id_q[OrderEntries];
  front_path_e path_q[OrderEntries];
  logic [OrderCountWidth-1:0] count_d[OrderEntries];
  logic [OrderCountWidth-1:0] count_q[OrderEntries];

  logic [OrderEntries-1:0] held, release_hits, release_q;
  logic [OrderEntries-1:0] free, free_first, target;
  logic release_valid_q, matched, held_full, any_free;
  front_path_e held_path;

  // id compares
  always_comb begin
    for (int i = 0; i < OrderEntries; i++) begin
      held[i] = valid_q[i] && (id_q[i] == check_id_i);
      release_hits[i] = valid_q[i] && (id_q[i] == release_id_i);
    end
  end

  assign matched = |held;

  // at most one entry holds an id, so an and-or picks its fields
  logic [1:0] held_path_bits;

  always_comb begin
    held_path_bits = '0;
    held_full = 1'b0;
    for (int i = 0; i < OrderEntries; i++) begin
      held_path_bits = held_path_bits | ({2{held[i]}} & path_q[i]);
      held_full = held_full | (held[i] && (count_q[i] == CountMax));
    end
  end

  assign held_path = front_path_e'(held_path_bits);

  assign free = ~valid_q;
  assign any_free = |free;
  assign free_first = free & (~free + 1'b1);
  assign target = matched ? held : free_first;

  assign check_ok_o = check_valid_i &&
      (matched ? (held_path == check_path_i) && !held_full : any_free);

  // counts
  // a release is matched in its own cycle and counted in the next, to keep
  // the response side off the request path. An entry therefore lives one
  // cycle longer than it needs to, never shorter.
  always_comb begin
    for (int i = 0; i < OrderEntries; i++) begin
      count_d[i] = count_q[i];
      valid_d[i] = valid_q[i];
      unique case ({
        commit_i && target[i], release_valid_q && release_q[i]
      })
        2'b10: begin
          count_d[i] = count_q[i] + 1'b1;
          valid_d[i] = 1'b1;
        end
        2'b01: begin
          count_d[i] = count_q[i] - 1'b1;
          valid_d[i] = (count_q[i] != OrderCountWidth'(1));
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      release_q <= '0;
      release_valid_q <= 1'b0;
      for (int i = 0; i < OrderEntries; i++) count_q[i] <= '0;
    end else begin
      valid_q <= valid_d;
      release_q <= release_valid_i ? release_hits : '0;
      release_valid_q <= release_valid_i;
      for (int i = 0; i < OrderEntries; i++) count_q[i] <= count_d[i];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < OrderEntries; i++) begin
      if (commit_i && target[i] && !valid_q[i]) begin
        id_q[i] <= check_id_i;
        path_q[i] <= check_path_i;
      end
    end
  end

  `ANG_ASSERT(order_commit_allowed, commit_i |-> check_ok_o)
  `ANG_ASSERT(order_no_overflow, commit_i && matched |-> !held_full)
  `ANG_ASSERT(order_release_hits_one, release_valid_i |-> $onehot(release_hits))
  `ANG_ASSERT(order_release_counted, release_valid_q |-> (release_q & ~valid_q) == '0)
  `ANG_ASSERT(order_single_entry_per_id, check_valid_i |-> $onehot0(held))
  `ANG_ASSERT_KNOWN(order_check_ok_known, check_ok_o)

  for (genvar i = 0; i < OrderEntries; i++) begin : g_entry_checks
    `ANG_ASSERT(order_valid_tracks_count, valid_q[i] == (count_q[i] != '0))
    `ANG_ASSERT(order_count_not_negative,
                release_valid_q && release_q[i] && !(commit_i && target[i]) |-> count_q[i] != '0)
    `ANG_ASSERT(
      order_count_not_wrapping,
      commit_i && target[i] && !(release_valid_q && release_q[i]) |-> count_q[i] != CountMax)
  end

endmodule
