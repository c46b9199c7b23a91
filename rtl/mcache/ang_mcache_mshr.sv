`include "ang_assert.svh"

module ang_mcache_mshr
  import ang_pkg::*;
  import ang_tree_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // single fill of a mac line
  input  logic                        fill_alloc_i,
  input  meta_id_t                    fill_alloc_line_i,
  output logic                        fill_alloc_ready_o,
  output logic     [MshrIdxWidth-1:0] fill_alloc_idx_o,

  // all lines of one verify walk at once
  input  logic                                          walk_alloc_i,
  input  logic     [WalkIdxWidth-1:0]                   walk_alloc_walk_i,
  input  logic     [   WalkLines-1:0]                   walk_alloc_need_i,
  input  logic     [   WalkLines-1:0]                   walk_alloc_zero_i,
  input  meta_id_t [   WalkLines-1:0]                   walk_alloc_line_i,
  output logic                                          walk_alloc_ready_o,
  output logic     [   WalkLines-1:0][MshrIdxWidth-1:0] walk_alloc_idx_o,
  output logic     [  MshrIdxWidth:0]                   free_count_o,
  // free entries whose line is still held for parked operations
  input  logic     [    NumMshrs-1:0]                   blocked_i,

  // lookups by line
  input  meta_id_t [NumFindPorts-1:0]                   find_line_i,
  output logic     [NumFindPorts-1:0]                   find_hit_o,
  output logic     [NumFindPorts-1:0][MshrIdxWidth-1:0] find_idx_o,

  // memory reads
  output logic                        issue_valid_o,
  input  logic                        issue_ready_i,
  output meta_id_t                    issue_line_o,
  output logic     [MshrIdxWidth-1:0] issue_idx_o,
  input  logic                        fill_valid_i,
  input  logic     [MshrIdxWidth-1:0] fill_idx_i,
  input  logic     [   DataWidth-1:0] fill_data_i,
  input  logic                        fill_err_i,

  // status and release
  output logic     [    NumMshrs-1:0]                   valid_o,
  output logic     [    NumMshrs-1:0]                   done_o,
  output logic     [    NumMshrs-1:0]                   failed_o,
  output logic     [    NumMshrs-1:0]                   walk_owned_o,
  output logic     [    NumMshrs-1:0][WalkIdxWidth-1:0] walk_o,
  output meta_id_t [    NumMshrs-1:0]                   line_o,
  input  logic                                          free_walk_i,
  input  logic     [WalkIdxWidth-1:0]                   free_walk_idx_i,
  input  logic                                          free_one_i,
  input  logic     [MshrIdxWidth-1:0]                   free_one_idx_i,

  // fetched lines
  input  logic                    read_i,
  input  logic [MshrIdxWidth-1:0] read_idx_i,
  output logic [   DataWidth-1:0] read_data_o,
  output logic                    retry_pass_o
);

  typedef enum logic [2:0] {
    EntryFree   = 3'd0,
    EntryZero   = 3'd1,
    EntryIssue  = 3'd2,
    EntrySent   = 3'd3,
    EntryDone   = 3'd4,
    EntryFailed = 3'd5
  } entry_state_e;

  entry_state_e state_d[NumMshrs], state_q[NumMshrs];
  meta_id_t [NumMshrs-1:0] line_q;
  logic [NumMshrs-1:0] walk_owned_q, retried_q;
  logic [NumMshrs-1:0][WalkIdxWidth-1:0] walk_q;

  logic [NumMshrs-1:0] free;
  for (genvar i = 0; i < NumMshrs; i++) begin : gen_status
    assign free[i] = (state_q[i] == EntryFree);
    assign valid_o[i] = !free[i];
    assign done_o[i] = (state_q[i] == EntryDone) || (state_q[i] == EntryZero);
    assign failed_o[i] = (state_q[i] == EntryFailed);
  end
  assign walk_owned_o = walk_owned_q;
  assign walk_o = walk_q;
  assign line_o = line_q;

  // free entries, lowest first
  logic [  NumMshrs-1:0] avail;
  logic [MshrIdxWidth:0] free_count;
  assign avail = free & ~blocked_i;
  always_comb begin
    free_count = '0;
    fill_alloc_idx_o = '0;
    for (int i = NumMshrs - 1; i >= 0; i--) begin
      if (avail[i]) fill_alloc_idx_o = MshrIdxWidth'(i);
    end
    for (int unsigned i = 0; i < NumMshrs; i++) free_count += (MshrIdxWidth + 1)'(avail[i]);
  end
  assign free_count_o = free_count;
  assign fill_alloc_ready_o = (avail != '0);
  assign walk_alloc_ready_o = !fill_alloc_i;

  // the walk takes the k-th free entry for its k-th needed line
  logic [NumMshrs-1:0] walk_take;
  logic [NumMshrs-1:0] walk_take_zero;
  meta_id_t [NumMshrs-1:0] walk_take_line;
  always_comb begin
    logic [LevelWidth+1:0] rank;
    logic [WalkLines-1:0][LevelWidth+1:0] want_rank;
    logic [LevelWidth+1:0] count;
    count = '0;
    for (int unsigned l = 0; l < WalkLines; l++) begin
      want_rank[l] = count;
      count += (LevelWidth + 2)'(walk_alloc_need_i[l]);
    end
    rank = '0;
    walk_take = '0;
    walk_take_line = '0;
    walk_take_zero = '0;
    walk_alloc_idx_o = '0;
    for (int unsigned i = 0; i < NumMshrs; i++) begin
      if (avail[i]) begin
        for (int unsigned l = 0; l < WalkLines; l++) begin
          if (walk_alloc_need_i[l] && (want_rank[l] == rank)) begin
            walk_take[i] = walk_alloc_i && walk_alloc_ready_o;
            walk_take_line[i] = walk_alloc_line_i[l];
            walk_take_zero[i] = walk_alloc_zero_i[l];
            walk_alloc_idx_o[l] = MshrIdxWidth'(i);
          end
        end
        rank += 1'b1;
      end
    end
  end

  // lookups
  for (genvar p = 0; p < NumFindPorts; p++) begin : gen_find
    always_comb begin
      find_hit_o[p] = 1'b0;
      find_idx_o[p] = '0;
      for (int unsigned i = 0; i < NumMshrs; i++) begin
        if (!free[i] && (line_q[i] == find_line_i[p])) begin
          find_hit_o[p] = 1'b1;
          find_idx_o[p] = MshrIdxWidth'(i);
        end
      end
    end
  end

  // read issue, lowest waiting entry first
  logic [NumMshrs-1:0] waiting;
  for (genvar i = 0; i < NumMshrs; i++) begin : gen_waiting
    assign waiting[i] = (state_q[i] == EntryIssue);
  end
  always_comb begin
    issue_idx_o = '0;
    for (int i = NumMshrs - 1; i >= 0; i--) begin
      if (waiting[i]) issue_idx_o = MshrIdxWidth'(i);
    end
  end
  assign issue_valid_o = (waiting != '0);
  assign issue_line_o  = line_q[issue_idx_o];

  always_comb begin
    for (int unsigned i = 0; i < NumMshrs; i++) begin
      state_d[i] = state_q[i];
      if (issue_valid_o && issue_ready_i && (issue_idx_o == MshrIdxWidth'(i))) begin
        state_d[i] = EntrySent;
      end
      if (fill_valid_i && (fill_idx_i == MshrIdxWidth'(i))) begin
        if (!fill_err_i) state_d[i] = EntryDone;
        else if (!retried_q[i]) state_d[i] = EntryIssue;
        else state_d[i] = EntryFailed;
      end
      if (fill_alloc_i && fill_alloc_ready_o && (fill_alloc_idx_o == MshrIdxWidth'(i))) begin
        state_d[i] = EntryIssue;
      end
      if (walk_take[i]) begin
        state_d[i] = walk_take_zero[i] ? EntryZero : EntryIssue;
      end
      // a free entry still names its last walk, so only held entries are released
      if (free_walk_i && !free[i] && walk_owned_q[i] && (walk_q[i] == free_walk_idx_i)) begin
        state_d[i] = EntryFree;
      end
      if (free_one_i && (free_one_idx_i == MshrIdxWidth'(i))) state_d[i] = EntryFree;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NumMshrs; i++) state_q[i] <= EntryFree;
      line_q <= '0;
      walk_owned_q <= '0;
      walk_q <= '0;
      retried_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NumMshrs; i++) begin
        state_q[i] <= state_d[i];
        if (fill_valid_i && (fill_idx_i == MshrIdxWidth'(i)) && fill_err_i) retried_q[i] <= 1'b1;
        if (fill_alloc_i && fill_alloc_ready_o && (fill_alloc_idx_o == MshrIdxWidth'(i))) begin
          line_q[i] <= fill_alloc_line_i;
          walk_owned_q[i] <= 1'b0;
          retried_q[i] <= 1'b0;
        end
        if (walk_take[i]) begin
          line_q[i] <= walk_take_line[i];
          walk_owned_q[i] <= 1'b1;
          walk_q[i] <= walk_alloc_walk_i;
          retried_q[i] <= 1'b0;
        end
      end
    end
  end

  // a read that passes after an error response counts as a retry that passed
  assign retry_pass_o = fill_valid_i && !fill_err_i && retried_q[fill_idx_i];

  // fetched data, written as it arrives
  ang_ram_1r1w #(
    .Depth(NumMshrs),
    .Width(DataWidth)
  ) u_data (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .read_en_i(read_i),
    .read_addr_i(read_idx_i),
    .read_data_o(read_data_o),
    .write_en_i(fill_valid_i && !fill_err_i),
    .write_addr_i(fill_idx_i),
    .write_data_i(fill_data_i),
    .write_mask_i('1)
  );

  // the issue choice may change while the read register is full
  `ANG_ASSERT_KNOWN(mshr_issue_known, issue_valid_o)
  `ANG_ASSERT(mshr_fill_expected, fill_valid_i |-> state_q[fill_idx_i] == EntrySent)
  `ANG_ASSERT(mshr_fill_alloc_free, fill_alloc_i |-> fill_alloc_ready_o)
  `ANG_ASSERT(mshr_walk_fits, walk_alloc_i && walk_alloc_ready_o |-> $countones(walk_alloc_need_i)
                              <= int'(free_count))

`ifndef ANG_SYNTHESIS
  // one fill a line
  logic fill_line_held;
  always_comb begin
    fill_line_held = 1'b0;
    for (int unsigned entry = 0; entry < NumMshrs; entry++) begin
      if (valid_o[entry] && (line_o[entry] == fill_alloc_line_i)) fill_line_held = 1'b1;
    end
  end
  `ANG_ASSERT(mshr_fill_line_unique, fill_alloc_i |-> !fill_line_held)
`endif

endmodule
