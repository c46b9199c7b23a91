`include "ang_assert.svh"

module ang_tree_walk_fill
  import ang_pkg::*;
  import ang_tree_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic     [NumMshrs-1:0] mshr_valid_i,
  input logic     [NumMshrs-1:0] mshr_done_i,
  input logic     [NumMshrs-1:0] mshr_failed_i,
  input logic     [NumMshrs-1:0] mshr_walk_owned_i,
  input meta_id_t [NumMshrs-1:0] mshr_line_i,

  // the install of a fetched mac line, one at a time
  output logic         op_valid_o,
  output pipe_op_t     op_o,
  input  logic         op_taken_i,
  // results carry fields for the walks and write-backs as well
  /* verilator lint_off UNUSEDSIGNAL */
  input  pipe_result_t result_i,
  /* verilator lint_on UNUSEDSIGNAL */

  output logic                         fill_done_o,
  output logic      [MshrIdxWidth-1:0] fill_done_idx_o,
  output err_type_e                    fill_fault_o,
  output logic                         free_o,
  output logic      [MshrIdxWidth-1:0] free_idx_o,

  output logic busy_o
);

  localparam logic [OwnerWidth-1:0] FillOwner = OwnerWidth'(NumWalkSlots);

  logic pending_q;
  logic [MshrIdxWidth-1:0] pending_idx_q;
  logic [NumMshrs-1:0] ready;
  logic [MshrIdxWidth-1:0] op_idx;

  for (genvar m = 0; m < NumMshrs; m++) begin : gen_ready
    assign ready[m] = mshr_valid_i[m] && !mshr_walk_owned_i[m] && (mshr_done_i[m] || mshr_failed_i[m]);
  end

  always_comb begin
    op_idx = '0;
    for (int m = NumMshrs - 1; m >= 0; m--) begin
      if (ready[m] && mshr_done_i[m]) op_idx = MshrIdxWidth'(m);
    end
  end
  assign op_valid_o = !pending_q && ((ready & mshr_done_i) != '0);

  always_comb begin
    op_o = '0;
    op_o.kind = PipeMacFill;
    op_o.fault = ErrNone;
    op_o.owner = FillOwner;
    op_o.mshr = op_idx;
    op_o.mac_id = MacIdWidth'(mshr_line_i[op_idx].id);
  end

  // a fill whose fetch failed twice is answered without an install
  logic failed;
  logic [MshrIdxWidth-1:0] failed_idx;
  always_comb begin
    failed = 1'b0;
    failed_idx = '0;
    for (int m = NumMshrs - 1; m >= 0; m--) begin
      if (ready[m] && mshr_failed_i[m]) begin
        failed = 1'b1;
        failed_idx = MshrIdxWidth'(m);
      end
    end
  end

  logic result;
  assign result = result_i.valid && (result_i.kind == PipeMacFill) && (result_i.owner == FillOwner);

  always_comb begin
    fill_done_o = 1'b0;
    fill_done_idx_o = pending_idx_q;
    fill_fault_o = ErrNone;
    free_o = 1'b0;
    free_idx_o = pending_idx_q;
    if (result && result_i.ok) begin
      fill_done_o = 1'b1;
      free_o = 1'b1;
    end else if (failed && !(pending_q && (pending_idx_q == failed_idx))) begin
      fill_done_o = 1'b1;
      fill_done_idx_o = failed_idx;
      fill_fault_o = ErrMetaRead;
      free_o = 1'b1;
      free_idx_o = failed_idx;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      pending_idx_q <= '0;
    end else if (op_taken_i) begin
      pending_q <= 1'b1;
      pending_idx_q <= op_idx;
    end else if (result) begin
      pending_q <= 1'b0;
    end
  end

  assign busy_o = pending_q;

  `ANG_ASSERT(walk_fill_taken_valid, op_taken_i |-> op_valid_o)
  `ANG_ASSERT(walk_fill_result_pending, result |-> pending_q)
  `ANG_ASSERT(walk_fill_free_held, free_o |-> mshr_valid_i[free_idx_o])

endmodule
