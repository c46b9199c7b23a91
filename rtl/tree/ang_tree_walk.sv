`include "ang_assert.svh"

module ang_tree_walk
  import ang_pkg::*;
  import ang_tree_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic         [LevelWidth-1:0]                       top_level_i,
  input level_bases_t                                        bases_i,
  input logic         [   NumRoot-1:0][NodeCounterWidth-1:0] root_i,

  // walks asked for by the pipeline
  input  logic                                            start_i,
  input  walk_kind_e                                      start_kind_i,
  input  logic       [PageRelWidth-1:0]                   start_page_i,
  input  logic                                            stale_i,
  input  logic       [WalkIdxWidth-1:0]                   stale_walk_i,
  output logic       [NumWalkSlots-1:0]                   active_o,
  output logic       [NumWalkSlots-1:0]                   init_first_o,
  output logic       [NumWalkSlots-1:0]                   init_drop_o,
  output logic       [NumWalkSlots-1:0][PageRelWidth-1:0] page_o,
  output logic       [NumWalkSlots-1:0]                   mac_fetch_o,
  output logic       [NumWalkSlots-1:0]                   mac_stale_o,
  output logic                                            install_wait_o,
  output logic                                            free_o,
  output logic       [WalkIdxWidth-1:0]                   free_idx_o,
  output logic       [NumWalkSlots-1:0]                   done_o,
  output err_type_e  [NumWalkSlots-1:0]                   fault_o,

  // counter blocks held for the operations woken by each walk
  input  logic [NumWalkSlots-1:0]               blocked_i,
  input  logic                                  hold_waits_i,
  output logic                                  fill_room_o,
  output logic [NumWalkSlots-1:0]               hold_o,
  output logic [NumWalkSlots-1:0]               hold_active_o,
  output logic [NumWalkSlots-1:0][WayWidth-1:0] hold_way_o,

  // pipeline operations and their results
  output logic         op_valid_o,
  input  logic         op_ready_i,
  output pipe_op_t     op_o,
  // results carry fields for the write-backs as well
  /* verilator lint_off UNUSEDSIGNAL */
  input  pipe_result_t result_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // mshrs
  input  logic     [  MshrIdxWidth:0]                   mshr_free_count_i,
  output logic                                          mshr_alloc_o,
  output logic     [WalkIdxWidth-1:0]                   mshr_alloc_walk_o,
  output logic     [   WalkLines-1:0]                   mshr_alloc_need_o,
  output logic     [   WalkLines-1:0]                   mshr_alloc_zero_o,
  output meta_id_t [   WalkLines-1:0]                   mshr_alloc_line_o,
  input  logic                                          mshr_alloc_ready_i,
  input  logic     [   WalkLines-1:0][MshrIdxWidth-1:0] mshr_alloc_idx_i,
  input  logic     [    NumMshrs-1:0]                   mshr_valid_i,
  input  logic     [    NumMshrs-1:0]                   mshr_done_i,
  input  logic     [    NumMshrs-1:0]                   mshr_failed_i,
  input  logic     [    NumMshrs-1:0]                   mshr_walk_owned_i,
  input  meta_id_t [    NumMshrs-1:0]                   mshr_line_i,
  input  logic                                          fill_valid_i,
  input  logic     [MshrIdxWidth-1:0]                   fill_idx_i,
  input  logic     [   DataWidth-1:0]                   fill_data_i,
  input  logic                                          fill_err_i,
  output logic                                          mshr_free_walk_o,
  output logic     [WalkIdxWidth-1:0]                   mshr_free_walk_idx_o,
  output logic                                          mshr_free_one_o,
  output logic     [MshrIdxWidth-1:0]                   mshr_free_one_idx_o,
  input  logic                                          mshr_read_busy_i,
  output logic                                          mshr_read_o,
  output logic     [MshrIdxWidth-1:0]                   mshr_read_idx_o,
  input  logic     [   DataWidth-1:0]                   mshr_read_data_i,

  // single mac-line fills finished
  output logic                         fill_done_o,
  output logic      [MshrIdxWidth-1:0] fill_done_idx_o,
  output err_type_e                    fill_fault_o,

  // lines being written back, and the write-back the pipeline starts
  input logic     [NumWb-1:0] wb_active_i,
  input meta_id_t [NumWb-1:0] wb_line_i,
  input logic                 wb_start_i,
  input meta_id_t             wb_start_line_i,

  // mac-line victims of the pipeline's allocations
  input logic     [1:0] mac_victim_valid_i,
  input meta_id_t [1:0] mac_victim_line_i,

  // verify tags
  output logic                  job_valid_o,
  input  logic                  job_ready_i,
  output logic [ DataWidth-1:0] job_data_o,
  output logic [BlockWidth-1:0] job_block_o,
  output logic [OwnerWidth-1:0] job_owner_o,
  output logic [LevelWidth-1:0] job_level_o,
  input  logic                  job_result_valid_i,
  input  logic [OwnerWidth-1:0] job_result_owner_i,
  input  logic [LevelWidth-1:0] job_result_level_i,
  input  logic [  MacWidth-1:0] job_result_tag_i,

  output logic retry_pass_o,

  output logic busy_o
);

  logic [NumWalkSlots-1:0] slot_idle;
  logic [NumWalkSlots-1:0] slot_drop;
  logic [NumWalkSlots-1:0] slot_admit;
  logic [NumWalkSlots-1:0] slot_pin;
  logic [NumWalkSlots-1:0] slot_verify;
  logic [NumWalkSlots-1:0] slot_finish;
  logic [NumWalkSlots-1:0] slot_restart;
  logic [NumWalkSlots-1:0] slot_restarted;
  logic [NumWalkSlots-1:0] slot_owns;
  logic [NumWalkSlots-1:0] init_token, init_pending, init_block;
  logic [NumWalkSlots-1:0] group_clear;
  // wide enough for a whole path plus the kept mshr at any mshr count
  localparam int unsigned AdmitWidth = (LevelWidth + 3 > MshrIdxWidth + 2) ?
      LevelWidth + 3 : MshrIdxWidth + 2;

  logic [NumWalkSlots-1:0] slot_mac_need;
  logic [NumWalkSlots-1:0] slot_retry_pass;
  logic [NumWalkSlots-1:0][LevelWidth-1:0] slot_first;
  logic [NumWalkSlots-1:0][LevelWidth-1:0] slot_top;
  logic [NumWalkSlots-1:0][NodeCounterWidth-1:0] slot_parent_counter;
  logic [NumWalkSlots-1:0][NumLevels-1:0] level_live;
  logic [NumWalkSlots-1:0][NumLevels-1:0] slot_issued;
  logic [NumWalkSlots-1:0][NumLevels-1:0][NodeCounterWidth-1:0] level_counter;
  logic [NumWalkSlots-1:0][WalkLines-1:0][MshrIdxWidth-1:0] slot_mshr;
  logic token_valid_q;
  logic [WalkIdxWidth-1:0] token_slot_q;
  logic [NumWalkSlots-1:0] token_ask, restart_admit;
  logic token_turn;
  logic [WalkIdxWidth-1:0] token_turn_slot;

  // slot bookkeeping seen by the pipeline. a slot whose woken operations
  // have not all replayed keeps its block held and starts no walk
  always_comb begin
    free_o = 1'b0;
    free_idx_o = '0;
    for (int w = NumWalkSlots - 1; w >= 0; w--) begin
      if (slot_idle[w] && !blocked_i[w]) begin
        free_o = 1'b1;
        free_idx_o = WalkIdxWidth'(w);
      end
    end
  end

  assign active_o = ~slot_idle;
  assign hold_active_o = hold_o & (~slot_idle | blocked_i);

  // admission, one walk a cycle, never over a line being written back
  logic [NumWalkSlots-1:0] admit_ok;
  logic admit;
  logic [WalkIdxWidth-1:0] admit_idx;
  logic [NumWalkSlots-1:0][WalkLines-1:0] want;
  logic [NumWalkSlots-1:0][WalkLines-1:0] want_zero;
  meta_id_t [NumWalkSlots-1:0][WalkLines-1:0] want_line;
  logic [NumWalkSlots-1:0][AdmitWidth-1:0] slot_need;
  logic [NumWalkSlots-1:0] slot_conflict;
  logic claim_valid_q;
  logic [WalkIdxWidth-1:0] claim_slot_q;
  logic [AdmitWidth-1:0] claim_keep;
  always_comb begin
    for (int w = NumWalkSlots - 1; w >= 0; w--) begin
      logic [LevelWidth+1:0] need;
      need = '0;
      slot_conflict[w] = 1'b0;
      want[w] = '0;
      want_zero[w] = '0;
      for (int unsigned l = 0; l < WalkLines; l++) begin
        want_line[w][l] = '{is_mac: 1'b0, id: path_id(page_o[w], LevelWidth'(l))};
      end
      want_line[w][NumLevels] = '{is_mac: 1'b1, id: page_mac_id(page_o[w])};
      for (int unsigned l = 0; l < NumLevels; l++) begin
        if ((LevelWidth'(l) >= slot_first[w]) && (LevelWidth'(l) <= slot_top[w])
            && (slot_top[w] >= slot_first[w])) begin
          want[w][l] = 1'b1;
          want_zero[w][l] = (slot_parent_counter[w] == '0);
        end
      end
      want[w][NumLevels] = slot_mac_need[w] && (slot_parent_counter[w] != '0);
      for (int unsigned l = 0; l < WalkLines; l++) begin
        need += (LevelWidth + 2)'(want[w][l]);
        for (int unsigned b = 0; b < NumWb; b++) begin
          if (want[w][l] && wb_active_i[b] && (wb_line_i[b] == want_line[w][l])) begin
            slot_conflict[w] = 1'b1;
          end
        end
        for (int unsigned m = 0; m < NumMshrs; m++) begin
          if (want[w][l] && mshr_valid_i[m] && (mshr_line_i[m] == want_line[w][l])) begin
            slot_conflict[w] = 1'b1;
          end
        end
      end
      for (int unsigned s = 0; s < 2; s++) begin
        if (want[w][NumLevels] && mac_victim_valid_i[s]
            && (mac_victim_line_i[s] == want_line[w][NumLevels])) begin
          slot_conflict[w] = 1'b1;
        end
      end
      slot_need[w] = AdmitWidth'(need);
    end
  end
  assign claim_keep = claim_valid_q ? slot_need[claim_slot_q] + AdmitWidth'(hold_waits_i) : '0;

  // while a woken read keeps its walk's hold for an mshr, walks leave one
  // mshr to fills, which never wait for a way of the tree bank. other walks
  // also leave what the walk with the admission claim needs
  always_comb begin
    for (int w = 0; w < NumWalkSlots; w++) begin
      logic claimant;
      claimant = claim_valid_q && (claim_slot_q == WalkIdxWidth'(w));
      admit_ok[w] = slot_admit[w] && !slot_conflict[w]
          && (!slot_restarted[w] || !token_valid_q || init_token[w]) && !init_block[w]
          && (slot_need[w] + AdmitWidth'(hold_waits_i)
              + ((claimant || init_token[w]) ? '0 : claim_keep) <= AdmitWidth'(mshr_free_count_i));
    end
  end

  always_comb begin
    admit = 1'b0;
    admit_idx = '0;
    for (int w = NumWalkSlots - 1; w >= 0; w--) begin
      if (admit_ok[w] && (!slot_restarted[w] || token_valid_q || (token_turn_slot == WalkIdxWidth'(w)))) begin
        admit = 1'b1;
        admit_idx = WalkIdxWidth'(w);
      end
    end
  end

  assign mshr_alloc_o = admit && mshr_alloc_ready_i;

  // Admission claim. A walk that has waited AdmitClaimWait cycles in
  // admission asks for the claim, held by one walk at a time until it is
  // admitted or leaves admission. Meanwhile other walks, and fills of reads
  // that neither own the mshr reservation nor keep a walk's hold, leave its
  // need free, so the MSHRs that free are kept for it. A walk held back for a
  // first initialization counts as out of admission, so that its claim never
  // keeps mshrs from the walks of that group.
  localparam int unsigned AdmitClaimWait = 64;
  logic [NumWalkSlots-1:0][6:0] admit_wait_q;
  logic [NumWalkSlots-1:0] claim_admit;
  assign claim_admit = slot_admit & ~init_block;
  logic claim_take, claim_end;
  logic [WalkIdxWidth-1:0] claim_take_slot;
  // the claim goes round robin, after the slot that held it last
  always_comb begin
    claim_take = 1'b0;
    claim_take_slot = '0;
    for (int step = NumWalkSlots; step >= 1; step--) begin
      logic [WalkIdxWidth-1:0] w;
      w = claim_slot_q + WalkIdxWidth'(step);
      if (claim_admit[w] && (admit_wait_q[w] >= 7'(AdmitClaimWait))) begin
        claim_take = !claim_valid_q;
        claim_take_slot = w;
      end
    end
  end
  assign claim_end = claim_valid_q && (!claim_admit[claim_slot_q]
      || (mshr_alloc_o && (admit_idx == claim_slot_q)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_wait_q  <= '0;
      claim_valid_q <= 1'b0;
      claim_slot_q  <= '0;
    end else begin
      for (int unsigned w = 0; w < NumWalkSlots; w++) begin
        if (!claim_admit[w] || (mshr_alloc_o && (admit_idx == WalkIdxWidth'(w)))) begin
          admit_wait_q[w] <= '0;
        end else if (admit_wait_q[w] != '1) begin
          admit_wait_q[w] <= admit_wait_q[w] + 1'b1;
        end
      end
      if (claim_end) begin
        claim_valid_q <= 1'b0;
      end else if (claim_take) begin
        claim_valid_q <= 1'b1;
        claim_slot_q  <= claim_take_slot;
      end
    end
  end

  assign fill_room_o = !claim_valid_q
      || (AdmitWidth'(mshr_free_count_i) >= claim_keep + AdmitWidth'(1));
  assign mshr_alloc_walk_o = admit_idx;
  assign mshr_alloc_need_o = want[admit_idx];
  assign mshr_alloc_zero_o = want_zero[admit_idx];
  assign mshr_alloc_line_o = want_line[admit_idx];

  // One walk installs at a time, so that reservations never hold every way.
  // A first initialization holds lines of its group and its level-2 node
  // against eviction, so it takes the token before its first drop and keeps
  // it to the end, restarts included. It takes it only when no other walk
  // holds mshrs and no line of its group is in flight, and from its first
  // drop request on only walks of its group are admitted (none while it holds
  // the token). The token holder therefore never waits for a line that a
  // walk waiting for the token holds.
  logic token_take;
  logic [WalkIdxWidth-1:0] token_take_slot;
  logic token_drop;
  always_comb begin
    for (int unsigned w = 0; w < NumWalkSlots; w++) begin
      init_token[w] = token_valid_q && (token_slot_q == WalkIdxWidth'(w)) && init_first_o[w];
      init_pending[w] = slot_drop[w] && !init_token[w];
    end
    // the token holder itself is never held back, or a first initialization
    // of another group that starts its drops would wait for it forever
    for (int unsigned w = 0; w < NumWalkSlots; w++) begin
      init_block[w] = 1'b0;
      for (int unsigned v = 0; v < NumWalkSlots; v++) begin
        if ((v != w) && !init_token[w] && (init_token[v]
            || (init_pending[v] && ((page_o[v] >> 3) != (page_o[w] >> 3))))) begin
          init_block[w] = 1'b1;
        end
      end
    end
  end

  // The token goes round robin, after the slot that held it last, among the
  // walks waiting to install and the restarted walks that can be admitted in
  // this cycle. A restarted walk that is passed over is not admitted.
  assign restart_admit = admit_ok & slot_restarted & {NumWalkSlots{mshr_alloc_ready_i}};
  assign token_ask = slot_pin | restart_admit;
  always_comb begin
    token_turn = 1'b0;
    token_turn_slot = '0;
    for (int step = NumWalkSlots; step >= 1; step--) begin
      logic [WalkIdxWidth-1:0] w;
      w = token_slot_q + WalkIdxWidth'(step);
      if (token_ask[w]) begin
        token_turn = !token_valid_q;
        token_turn_slot = w;
      end
    end
  end

  always_comb begin
    token_take = token_turn && slot_pin[token_turn_slot];
    token_take_slot = token_turn_slot;
    for (int w = NumWalkSlots - 1; w >= 0; w--) begin
      if (init_pending[w] && group_clear[w] && ((slot_owns & ~(NumWalkSlots'(1) << w)) == '0)) begin
        token_take = !token_valid_q;
        token_take_slot = WalkIdxWidth'(w);
      end
    end
    // a walk that had to start over takes the token when it is admitted and
    // keeps it to the end, so that no other install can push its lines out
    if (mshr_alloc_o && slot_restarted[admit_idx]) begin
      token_take = 1'b1;
      token_take_slot = admit_idx;
    end
  end

  assign token_drop = token_valid_q && (slot_idle[token_slot_q]
      || (slot_restart[token_slot_q] && !init_token[token_slot_q]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_valid_q <= 1'b0;
      token_slot_q  <= '0;
    end else if (token_take) begin
      token_valid_q <= 1'b1;
      token_slot_q  <= token_take_slot;
    end else if (token_drop) begin
      token_valid_q <= 1'b0;
    end
  end

  // a first initialization starts only when nothing else holds a line of its
  // level-1 node's group: no other walk of the group and no write-back of its
  // node or blocks
  always_comb begin
    for (int unsigned w = 0; w < NumWalkSlots; w++) begin
      logic [PageRelWidth-1:0] group;
      group = page_o[w] >> 3;
      group_clear[w] = 1'b1;
      for (int unsigned v = 0; v < NumWalkSlots; v++) begin
        if ((v != w) && !slot_idle[v] && ((page_o[v] >> 3) == group)) group_clear[w] = 1'b0;
      end
      for (int unsigned b = 0; b < NumWb; b++) begin
        tree_id_t line;
        line = wb_line_i[b].id;
        if (wb_active_i[b] && !wb_line_i[b].is_mac
            && (((line.level == 3'd0) && ((line.index >> 3) == group))
                || ((line.level == 3'd1) && (line.index == group)))) begin
          group_clear[w] = 1'b0;
        end
      end
    end
  end

  assign init_drop_o = init_token;

  // one slot a cycle returns its mshrs
  logic free_port;
  logic [WalkIdxWidth-1:0] free_slot;
  always_comb begin
    free_port = 1'b0;
    free_slot = '0;
    for (int w = NumWalkSlots - 1; w >= 0; w--) begin
      if (slot_finish[w]) begin
        free_port = 1'b1;
        free_slot = WalkIdxWidth'(w);
      end
    end
  end

  assign mshr_free_walk_o = free_port;
  assign mshr_free_walk_idx_o = free_slot;

  // pipeline operations, lowest slot first, then the single fills; a slot
  // with an operation in the output register or the pipeline waits for its result
  logic [NumWalkSlots-1:0] wants_op;
  logic [NumWalkSlots-1:0][$bits(pipe_op_t)-1:0] slot_op;
  logic fill_op_valid, fill_busy;
  pipe_op_t fill_op;
  logic [WalkIdxWidth-1:0] op_slot;
  logic op_from_slot;

  always_comb begin
    op_slot = '0;
    op_from_slot = 1'b0;
    for (int w = NumWalkSlots - 1; w >= 0; w--) begin
      if (wants_op[w]) begin
        op_slot = WalkIdxWidth'(w);
        op_from_slot = 1'b1;
      end
    end
  end

  // the chosen operation waits in a register until the pipeline takes it
  logic op_valid_q, load;
  pipe_op_t op_q, next_op;
  assign load = (!op_valid_q || op_ready_i) && (op_from_slot || fill_op_valid);

  always_comb begin
    if (op_from_slot) begin
      next_op = pipe_op_t'(slot_op[op_slot]);
    end else begin
      next_op = fill_op;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
      op_q <= '0;
    end else if (!op_valid_q || op_ready_i) begin
      op_valid_q <= load;
      if (load) op_q <= next_op;
    end
  end

  assign op_valid_o = op_valid_q;
  assign op_o = op_q;

  // mac-line fills that no walk owns are installed one at a time
  ang_tree_walk_fill u_fill (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .mshr_valid_i(mshr_valid_i),
    .mshr_done_i(mshr_done_i),
    .mshr_failed_i(mshr_failed_i),
    .mshr_walk_owned_i(mshr_walk_owned_i),
    .mshr_line_i(mshr_line_i),
    .op_valid_o(fill_op_valid),
    .op_o(fill_op),
    .op_taken_i(load && !op_from_slot),
    .result_i(result_i),
    .fill_done_o(fill_done_o),
    .fill_done_idx_o(fill_done_idx_o),
    .fill_fault_o(fill_fault_o),
    .free_o(mshr_free_one_o),
    .free_idx_o(mshr_free_one_idx_o),
    .busy_o(fill_busy)
  );

  // verify jobs: read the fetched line, then hand it to the tag unit
  logic job_valid_q;
  logic [OwnerWidth-1:0] job_owner_q;
  logic [LevelWidth-1:0] job_level_q;
  logic [BlockWidth-1:0] job_block_q;
  logic read_pending_q;
  logic [WalkIdxWidth-1:0] read_slot_q;
  logic [LevelWidth-1:0] read_level_q;
  logic read_pick;
  logic [WalkIdxWidth-1:0] read_slot;
  logic [LevelWidth-1:0] read_level;

  always_comb begin
    read_pick  = 1'b0;
    read_slot  = '0;
    read_level = '0;
    for (int w = NumWalkSlots - 1; w >= 0; w--) begin
      for (int l = NumLevels - 1; l >= 0; l--) begin
        if (slot_verify[w] && level_live[w][l] && !slot_issued[w][l] && !read_pick) begin
          read_pick  = 1'b1;
          read_slot  = WalkIdxWidth'(w);
          read_level = LevelWidth'(l);
        end
      end
    end
  end

  logic read_go;
  assign read_go = read_pick && !mshr_read_busy_i && !read_pending_q && !job_valid_q;
  assign mshr_read_o = read_go;
  assign mshr_read_idx_o = slot_mshr[read_slot][read_level];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
      read_slot_q <= '0;
      read_level_q <= '0;
      job_valid_q <= 1'b0;
      job_owner_q <= '0;
      job_level_q <= '0;
      job_block_q <= '0;
    end else begin
      read_pending_q <= read_go;
      if (read_go) begin
        read_slot_q  <= read_slot;
        read_level_q <= read_level;
      end
      if (read_pending_q) begin
        job_valid_q <= 1'b1;
        job_owner_q <= OwnerWidth'(read_slot_q);
        job_level_q <= read_level_q;
        job_block_q <= meta_pad_block(
            meta_line(
                '{is_mac: 1'b0, id: path_id(page_o[read_slot_q], read_level_q)}, bases_i
            ),
            level_counter[read_slot_q][read_level_q]
        );
      end else if (job_ready_i) begin
        job_valid_q <= 1'b0;
      end
    end
  end

  // the line waits in the mshr ram output until the tag unit takes it
  logic [DataWidth-1:0] job_data_q;
  always_ff @(posedge clk_i) begin
    if (read_pending_q) job_data_q <= mshr_read_data_i;
  end

  always_comb begin
    job_data_o = job_data_q;
    if (job_level_q != '0) job_data_o[MacWidth*BlockField+:MacWidth] = '0;
  end
  assign job_valid_o = job_valid_q;
  assign job_block_o = job_block_q;
  assign job_owner_o = job_owner_q;
  assign job_level_o = job_level_q;

  // the install token holder's install that found no way
  logic [NumWalkSlots-1:0] slot_install_wait;
  assign install_wait_o = (slot_install_wait != '0);

  // writes of each walk's mac line, from the eviction that starts one
  logic [NumWalkSlots-1:0] mac_written;
  always_comb begin
    for (int unsigned w = 0; w < NumWalkSlots; w++) begin
      mac_written[w] = wb_start_i && (wb_start_line_i == want_line[w][NumLevels]);
      for (int unsigned b = 0; b < NumWb; b++) begin
        if (wb_active_i[b] && (wb_line_i[b] == want_line[w][NumLevels])) mac_written[w] = 1'b1;
      end
    end
  end

  // A walk takes its parent counter at its probe. A line of its path that
  // another walk installs after that can turn dirty and go back to memory
  // under a newer counter before this walk fetches it, so a check that then
  // fails starts the walk over instead of counting as a fault.
  logic [NumWalkSlots-1:0] overtaken;
  always_comb begin
    tree_id_t line;
    overtaken = '0;
    line = path_id(page_o[result_i.owner[WalkIdxWidth-1:0]], result_i.level);
    if (result_i.valid && (result_i.kind == PipeInstall) && result_i.ok
        && (result_i.owner < OwnerWidth'(NumWalkSlots))) begin
      for (int unsigned w = 0; w < NumWalkSlots; w++) begin
        if ((result_i.owner != OwnerWidth'(w)) && (result_i.level >= slot_first[w])
            && (path_id(page_o[w], result_i.level) == line)) begin
          overtaken[w] = 1'b1;
        end
      end
    end
  end

  // walk slots
  logic op_taken;
  assign op_taken = load && op_from_slot;

  for (genvar w = 0; w < NumWalkSlots; w++) begin : gen_slot
    ang_tree_walk_slot #(
      .Index(w)
    ) u_slot (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .top_level_i(top_level_i),
      .root_i(root_i),
      .start_i(start_i && (free_idx_o == WalkIdxWidth'(w))),
      .start_kind_i(start_kind_i),
      .start_page_i(start_page_i),
      .stale_i(stale_i && (stale_walk_i == WalkIdxWidth'(w))),
      .overtaken_i(overtaken[w]),
      .mac_written_i(mac_written[w]),
      .idle_o(slot_idle[w]),
      .drop_o(slot_drop[w]),
      .admit_o(slot_admit[w]),
      .pin_o(slot_pin[w]),
      .verify_o(slot_verify[w]),
      .finish_o(slot_finish[w]),
      .restart_o(slot_restart[w]),
      .init_first_o(init_first_o[w]),
      .restarted_o(slot_restarted[w]),
      .owns_o(slot_owns[w]),
      .page_o(page_o[w]),
      .first_o(slot_first[w]),
      .top_o(slot_top[w]),
      .parent_counter_o(slot_parent_counter[w]),
      .mac_need_o(slot_mac_need[w]),
      .mac_fetch_o(mac_fetch_o[w]),
      .mac_stale_o(mac_stale_o[w]),
      .install_wait_o(slot_install_wait[w]),
      .live_o(level_live[w]),
      .issued_o(slot_issued[w]),
      .level_counter_o(level_counter[w]),
      .mshr_o(slot_mshr[w]),
      .hold_o(hold_o[w]),
      .hold_way_o(hold_way_o[w]),
      .alloc_i(mshr_alloc_o && (admit_idx == WalkIdxWidth'(w))),
      .alloc_idx_i(mshr_alloc_idx_i),
      .token_i(token_valid_q && (token_slot_q == WalkIdxWidth'(w))),
      .group_clear_i(group_clear[w]),
      .read_i(read_go && (read_slot == WalkIdxWidth'(w))),
      .read_level_i(read_level),
      .release_i(free_port && (free_slot == WalkIdxWidth'(w))),
      .op_valid_o(wants_op[w]),
      .op_o(slot_op[w]),
      .op_taken_i(op_taken && (op_slot == WalkIdxWidth'(w))),
      .result_i(result_i),
      .mshr_done_i(mshr_done_i),
      .mshr_failed_i(mshr_failed_i),
      .fill_valid_i(fill_valid_i),
      .fill_idx_i(fill_idx_i),
      .fill_data_i(fill_data_i),
      .fill_err_i(fill_err_i),
      .job_result_valid_i(job_result_valid_i),
      .job_result_owner_i(job_result_owner_i),
      .job_result_level_i(job_result_level_i),
      .job_result_tag_i(job_result_tag_i),
      .done_o(done_o[w]),
      .fault_o(fault_o[w]),
      .retry_pass_o(slot_retry_pass[w])
    );
  end

  assign retry_pass_o = (slot_retry_pass != '0);
  assign busy_o = (active_o != '0) || fill_busy;

  `ANG_ASSERT_HANDSHAKE(walk_op, op_valid_o, op_ready_i, op_o)
  `ANG_ASSERT_HANDSHAKE(walk_job, job_valid_o, job_ready_i, job_block_o)
  `ANG_ASSERT(walk_start_free, start_i |-> free_o)
  `ANG_ASSERT(walk_claim_admitting, claim_valid_q |-> claim_admit[claim_slot_q] || claim_end)
  // a walk that asks for the claim sees at most NumWalkSlots - 1 claims to others
`ifndef ANG_SYNTHESIS
  logic [NumWalkSlots-1:0][WalkIdxWidth:0] claims_passed_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claims_passed_q <= '0;
    end else begin
      for (int unsigned w = 0; w < NumWalkSlots; w++) begin
        if (!claim_admit[w] || (admit_wait_q[w] < 7'(AdmitClaimWait))
            || (claim_valid_q && (claim_slot_q == WalkIdxWidth'(w)))) begin
          claims_passed_q[w] <= '0;
        end else if (claim_take && (claim_take_slot != WalkIdxWidth'(w))) begin
          claims_passed_q[w] <= claims_passed_q[w] + 1'b1;
        end
      end
    end
  end
  for (genvar w = 0; w < NumWalkSlots; w++) begin : gen_check_claim
    `ANG_ASSERT(walk_claim_bound, claims_passed_q[w] <= (WalkIdxWidth + 1)'(NumWalkSlots - 1))
  end
`endif
  `ANG_ASSERT(walk_claim_room,
              mshr_alloc_o && claim_valid_q && (admit_idx != claim_slot_q) && !init_token[admit_idx]
              |-> slot_need[admit_idx] + AdmitWidth'(hold_waits_i) + claim_keep
                  <= AdmitWidth'(mshr_free_count_i))
  `ANG_ASSERT(walk_mshr_read_free, mshr_read_o |-> !mshr_read_busy_i)
  // only the token holder installs, so one install at most waits for a way
  `ANG_ASSERT(walk_install_wait_token,
              install_wait_o |-> $onehot(slot_install_wait) && token_valid_q
                  && slot_install_wait[token_slot_q])
  // a walk waiting to install sees at most NumWalkSlots - 1 token grants to
  // others. a restarted first initialization that takes the token again at
  // its admission keeps it and is no new grant
`ifndef ANG_SYNTHESIS
  logic [NumWalkSlots-1:0][WalkIdxWidth:0] tokens_passed_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tokens_passed_q <= '0;
    end else begin
      for (int unsigned w = 0; w < NumWalkSlots; w++) begin
        if (!slot_pin[w] || (token_valid_q && (token_slot_q == WalkIdxWidth'(w)))) begin
          tokens_passed_q[w] <= '0;
        end else if (token_take && (token_take_slot != WalkIdxWidth'(w))
                     && (!token_valid_q || (token_take_slot != token_slot_q))
                     && (tokens_passed_q[w] != '1)) begin
          tokens_passed_q[w] <= tokens_passed_q[w] + 1'b1;
        end
      end
    end
  end
  for (genvar w = 0; w < NumWalkSlots; w++) begin : gen_check_token
    `ANG_ASSERT(walk_token_turn_bound, tokens_passed_q[w] <= (WalkIdxWidth + 1)'(NumWalkSlots - 1))
  end
`endif
  `ANG_ASSERT(walk_token_turn_order, token_take && slot_pin[token_take_slot] && !token_valid_q
              |-> token_turn && (token_take_slot == token_turn_slot))
  // a first initialization with the token is the only walk that holds mshrs
  // or can be admitted, and it never gives the token up before it ends
  for (genvar w = 0; w < NumWalkSlots; w++) begin : gen_check_init
    `ANG_ASSERT(walk_init_token_alone,
                init_token[w] |-> ((slot_owns & ~(NumWalkSlots'(1) << w)) == '0)
                    && !(mshr_alloc_o && (admit_idx != WalkIdxWidth'(w))))
    `ANG_ASSERT(walk_init_token_kept, init_token[w] && !slot_idle[w] |=> init_token[w] || slot_idle[w])
    `ANG_ASSERT(walk_init_token_unblocked, init_token[w] |-> !init_block[w])
  end

endmodule
