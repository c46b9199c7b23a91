module tb_tree_hold;

  import ang_pkg::*;
  import ang_tree_pkg::*;

  localparam int unsigned Sets = 2;
  localparam int unsigned SetWidth = 1;
  localparam int unsigned NumTreePorts = 3;
  localparam int unsigned NumMacPorts = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycles;

  always #5 clk = ~clk;

  function automatic logic [4095:0] random_bits();
    logic [4095:0] bits;
    for (int w = 0; w < 128; w++) bits[w*32+:32] = $urandom;
    return bits;
  endfunction

  // stage-3 decisions on random inputs
  logic exec_valid;
  pipe_op_t exec_op;
  logic [LevelWidth-1:0] exec_top_level;
  logic exec_tree_hit;
  logic [WayWidth-1:0] exec_tree_way;
  logic [WayWidth-1:0] exec_tree_victim;
  logic [Ways-1:0][MetaIdWidth-1:0] exec_tree_tags;
  logic [DataWidth-1:0] exec_tree_data;
  tree_state_t [Sets-1:0][Ways-1:0] exec_tree_state;
  logic exec_mac_hit;
  logic [WayWidth-1:0] exec_mac_way;
  logic [WayWidth-1:0] exec_mac_victim;
  logic [Ways-1:0][MetaIdWidth-1:0] exec_mac_tags;
  logic [DataWidth-1:0] exec_mac_data;
  mac_state_t [Sets-1:0][Ways-1:0] exec_mac_state;
  logic [Ways-1:0] exec_tree_held;
  logic [Ways-1:0] exec_mac_held;
  logic exec_fill_install;
  logic [WayWidth-1:0] exec_fill_way;
  logic exec_fill_block;
  logic [MshrIdxWidth-1:0] exec_fill_block_mshr;
  logic [WayWidth-1:0] exec_fill_block_way;
  logic [DataWidth-1:0] exec_mshr_data;
  logic [DataWidth-1:0] exec_restore_data;
  logic exec_tree_mshr_hit;
  logic exec_tree_mshr_walk;
  logic [WalkIdxWidth-1:0] exec_tree_mshr_owner;
  logic exec_mac_mshr_hit;
  logic [MshrIdxWidth-1:0] exec_mac_mshr_idx;
  logic exec_tree_in_wb;
  logic exec_victim_mshr_hit;
  logic exec_victim_held;
  logic exec_fwb_hit;
  logic [FwbIdxWidth-1:0] exec_fwb_idx;
  logic [DataWidth-1:0] exec_fwb_data;
  logic [NumFields-1:0] exec_fwb_fields;
  logic exec_fwb_free;
  logic [FwbIdxWidth-1:0] exec_fwb_free_idx;
  logic exec_fwb_mac_push;
  logic exec_stale;
  logic exec_mac_in_wb;
  logic exec_fill_ready;
  logic [MshrIdxWidth-1:0] exec_fill_idx;
  logic exec_fill_open, exec_fill_room;
  logic [ParkIdxWidth-1:0] exec_reserve_park;
  turns_t exec_turns;
  logic exec_walk_page_hit;
  logic [WalkIdxWidth-1:0] exec_walk_page_idx;
  logic exec_walk_free;
  logic [WalkIdxWidth-1:0] exec_walk_free_idx;
  logic exec_tree_wb_free;
  logic exec_mac_wb_free;
  logic exec_advance_pending;
  logic exec_store_line_hit;
  logic exec_store_field_hit;
  logic [MacWidth-1:0] exec_store_value;
  logic exec_store_full;
  sweep_ctx_t [NumSweepCtx-1:0] exec_ctx;
  logic exec_init_wait;
  logic [PageRelWidth-SlotWidth-1:0] exec_init_group;
  logic [MajorWidth-1:0] exec_source;
  logic [NumRoot-1:0][NodeCounterWidth-1:0] exec_root;
  logic exec_rsp_valid;
  ctr_rsp_t exec_rsp;
  park_update_t exec_park;
  pipe_result_t exec_result;
  logic exec_parent_result;
  logic exec_store_pop;
  logic exec_store_push;
  logic exec_tree_write;
  logic [DataWidth-1:0] exec_tree_write_data;
  logic [WayWidth-1:0] exec_tree_write_way;
  logic exec_tree_tag_write;
  logic [Ways-1:0][MetaIdWidth-1:0] exec_tree_tag_row;
  logic exec_tree_line_write;
  logic [WayWidth-1:0] exec_tree_line_way;
  tree_state_t exec_tree_line_state;
  logic exec_tree_line_children;
  logic exec_tree_line_install;
  logic exec_child_inc;
  logic [SetWidth-1:0] exec_child_inc_set;
  logic [WayWidth-1:0] exec_child_inc_way;
  logic exec_child_dec;
  logic [SetWidth-1:0] exec_child_dec_set;
  logic [WayWidth-1:0] exec_child_dec_way;
  logic exec_mac_write;
  logic [DataWidth-1:0] exec_mac_write_data;
  logic [WayWidth-1:0] exec_mac_write_way;
  logic exec_mac_tag_write;
  logic [Ways-1:0][MetaIdWidth-1:0] exec_mac_tag_row;
  logic exec_mac_line_write;
  logic [WayWidth-1:0] exec_mac_line_way;
  mac_state_t exec_mac_line_state;
  logic exec_mac_line_install;
  wb_alloc_t exec_wb_alloc;
  logic [DataWidth-1:0] exec_wb_data;
  logic exec_fill_alloc;
  logic exec_walk_alloc;
  walk_kind_e exec_walk_kind;
  logic exec_advance_push;
  advance_t exec_advance;
  logic exec_source_take;
  logic exec_root_write;
  logic [SlotWidth-1:0] exec_root_idx;
  logic exec_ctx_alloc;
  logic [SweepCtxWidth-1:0] exec_ctx_idx;
  sweep_ctx_t exec_ctx_new;
  logic exec_ctx_mark;
  logic exec_init_first;
  logic exec_init_park;
  logic exec_pressure;
  logic exec_block_changed;

  ang_tree_exec #(
      .Sets(Sets)
  ) u_exec (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .valid_i             (exec_valid),
      .op_i                (exec_op),
      .top_level_i         (exec_top_level),
      .tree_hit_i          (exec_tree_hit),
      .tree_way_i          (exec_tree_way),
      .tree_victim_i       (exec_tree_victim),
      .tree_tags_i         (exec_tree_tags),
      .tree_data_i         (exec_tree_data),
      .tree_state_i        (exec_tree_state),
      .mac_hit_i           (exec_mac_hit),
      .mac_way_i           (exec_mac_way),
      .mac_victim_i        (exec_mac_victim),
      .mac_tags_i          (exec_mac_tags),
      .mac_data_i          (exec_mac_data),
      .mac_state_i         (exec_mac_state),
      .tree_held_i         (exec_tree_held),
      .mac_held_i          (exec_mac_held),
      .fill_install_o      (exec_fill_install),
      .fill_way_o          (exec_fill_way),
      .fill_block_o        (exec_fill_block),
      .fill_block_mshr_o   (exec_fill_block_mshr),
      .fill_block_way_o    (exec_fill_block_way),
      .fill_block_kept_o   (),
      .mshr_data_i         (exec_mshr_data),
      .restore_data_i      (exec_restore_data),
      .tree_mshr_hit_i     (exec_tree_mshr_hit),
      .tree_mshr_walk_i    (exec_tree_mshr_walk),
      .tree_mshr_owner_i   (exec_tree_mshr_owner),
      .mac_mshr_hit_i      (exec_mac_mshr_hit),
      .mac_mshr_idx_i      (exec_mac_mshr_idx),
      .tree_in_wb_i        (exec_tree_in_wb),
      .victim_mshr_hit_i   (exec_victim_mshr_hit),
      .mac_victim_fetch_i  (1'b0),
      .walk_mac_stale_i    ('0),
      .install_wait_i      (1'b0),
      .victim_held_i       (exec_victim_held),
      .fwb_hit_i           (exec_fwb_hit),
      .fwb_idx_i           (exec_fwb_idx),
      .fwb_data_i          (exec_fwb_data),
      .fwb_fields_i        (exec_fwb_fields),
      .fwb_free_o          (exec_fwb_free),
      .fwb_free_idx_o      (exec_fwb_free_idx),
      .fwb_mac_push_o      (exec_fwb_mac_push),
      .stale_o             (exec_stale),
      .mac_in_wb_i         (exec_mac_in_wb),
      .fill_ready_i        (exec_fill_ready),
      .fill_idx_i          (exec_fill_idx),
      .fill_open_i         (exec_fill_open),
      .fill_room_i         (exec_fill_room),
      .reserve_park_i      (exec_reserve_park),
      .turns_i             (exec_turns),
      .walk_page_hit_i     (exec_walk_page_hit),
      .walk_page_idx_i     (exec_walk_page_idx),
      .walk_free_i         (exec_walk_free),
      .walk_free_idx_i     (exec_walk_free_idx),
      .tree_wb_free_i      (exec_tree_wb_free),
      .mac_wb_free_i       (exec_mac_wb_free),
      .mac_room_i          ('0),
      .mac_try_o           (),
      .advance_pending_i   (exec_advance_pending),
      .store_line_hit_i    (exec_store_line_hit),
      .store_field_hit_i   (exec_store_field_hit),
      .store_value_i       (exec_store_value),
      .store_full_i        (exec_store_full),
      .ctx_i               (exec_ctx),
      .init_wait_i         (exec_init_wait),
      .init_group_i        (exec_init_group),
      .source_i            (exec_source),
      .root_i              (exec_root),
      .rsp_valid_o         (exec_rsp_valid),
      .rsp_o               (exec_rsp),
      .park_o              (exec_park),
      .result_o            (exec_result),
      .parent_result_o     (exec_parent_result),
      .store_pop_o         (exec_store_pop),
      .store_push_o        (exec_store_push),
      .tree_write_o        (exec_tree_write),
      .tree_write_data_o   (exec_tree_write_data),
      .tree_write_way_o    (exec_tree_write_way),
      .tree_tag_write_o    (exec_tree_tag_write),
      .tree_tag_row_o      (exec_tree_tag_row),
      .tree_line_write_o   (exec_tree_line_write),
      .tree_line_way_o     (exec_tree_line_way),
      .tree_line_state_o   (exec_tree_line_state),
      .tree_line_children_o(exec_tree_line_children),
      .tree_line_install_o (exec_tree_line_install),
      .child_inc_o         (exec_child_inc),
      .child_inc_set_o     (exec_child_inc_set),
      .child_inc_way_o     (exec_child_inc_way),
      .child_dec_o         (exec_child_dec),
      .child_dec_set_o     (exec_child_dec_set),
      .child_dec_way_o     (exec_child_dec_way),
      .mac_write_o         (exec_mac_write),
      .mac_write_data_o    (exec_mac_write_data),
      .mac_write_way_o     (exec_mac_write_way),
      .mac_tag_write_o     (exec_mac_tag_write),
      .mac_tag_row_o       (exec_mac_tag_row),
      .mac_line_write_o    (exec_mac_line_write),
      .mac_line_way_o      (exec_mac_line_way),
      .mac_line_state_o    (exec_mac_line_state),
      .mac_line_install_o  (exec_mac_line_install),
      .wb_alloc_o          (exec_wb_alloc),
      .wb_data_o           (exec_wb_data),
      .fill_alloc_o        (exec_fill_alloc),
      .walk_alloc_o        (exec_walk_alloc),
      .walk_kind_o         (exec_walk_kind),
      .advance_push_o      (exec_advance_push),
      .advance_o           (exec_advance),
      .source_take_o       (exec_source_take),
      .root_write_o        (exec_root_write),
      .root_idx_o          (exec_root_idx),
      .ctx_alloc_o         (exec_ctx_alloc),
      .ctx_idx_o           (exec_ctx_idx),
      .ctx_new_o           (exec_ctx_new),
      .ctx_mark_o          (exec_ctx_mark),
      .init_first_o        (exec_init_first),
      .init_park_o         (exec_init_park),
      .pressure_o          (exec_pressure),
      .block_changed_o     (exec_block_changed)
  );

  always @(negedge clk) begin
    exec_valid = $bits(exec_valid)'(random_bits());
    exec_op = $bits(exec_op)'(random_bits());
    exec_top_level = $bits(exec_top_level)'(random_bits());
    exec_tree_hit = $bits(exec_tree_hit)'(random_bits());
    exec_tree_way = $bits(exec_tree_way)'(random_bits());
    exec_tree_victim = $bits(exec_tree_victim)'(random_bits());
    exec_tree_tags = $bits(exec_tree_tags)'(random_bits());
    exec_tree_data = $bits(exec_tree_data)'(random_bits());
    exec_tree_state = $bits(exec_tree_state)'(random_bits());
    exec_mac_hit = $bits(exec_mac_hit)'(random_bits());
    exec_mac_way = $bits(exec_mac_way)'(random_bits());
    exec_mac_victim = $bits(exec_mac_victim)'(random_bits());
    exec_mac_tags = $bits(exec_mac_tags)'(random_bits());
    exec_mac_data = $bits(exec_mac_data)'(random_bits());
    exec_mac_state = $bits(exec_mac_state)'(random_bits());
    exec_tree_held = $bits(exec_tree_held)'(random_bits());
    exec_mac_held = $bits(exec_mac_held)'(random_bits());
    exec_mshr_data = $bits(exec_mshr_data)'(random_bits());
    exec_restore_data = $bits(exec_restore_data)'(random_bits());
    exec_tree_mshr_hit = $bits(exec_tree_mshr_hit)'(random_bits());
    exec_tree_mshr_walk = $bits(exec_tree_mshr_walk)'(random_bits());
    exec_tree_mshr_owner = $bits(exec_tree_mshr_owner)'(random_bits());
    exec_mac_mshr_hit = $bits(exec_mac_mshr_hit)'(random_bits());
    exec_mac_mshr_idx = $bits(exec_mac_mshr_idx)'(random_bits());
    exec_tree_in_wb = $bits(exec_tree_in_wb)'(random_bits());
    exec_victim_mshr_hit = $bits(exec_victim_mshr_hit)'(random_bits());
    exec_victim_held = $bits(exec_victim_held)'(random_bits());
    exec_fwb_hit = $bits(exec_fwb_hit)'(random_bits());
    exec_fwb_idx = $bits(exec_fwb_idx)'(random_bits());
    exec_fwb_data = $bits(exec_fwb_data)'(random_bits());
    exec_fwb_fields = $bits(exec_fwb_fields)'(random_bits());
    exec_mac_in_wb = $bits(exec_mac_in_wb)'(random_bits());
    exec_fill_ready = $bits(exec_fill_ready)'(random_bits());
    exec_fill_idx = $bits(exec_fill_idx)'(random_bits());
    exec_fill_open = $bits(exec_fill_open)'(random_bits());
    exec_fill_room = $bits(exec_fill_room)'(random_bits());
    exec_reserve_park = $bits(exec_reserve_park)'(random_bits());
    exec_turns = $bits(exec_turns)'(random_bits());
    exec_walk_page_hit = $bits(exec_walk_page_hit)'(random_bits());
    exec_walk_page_idx = $bits(exec_walk_page_idx)'(random_bits());
    exec_walk_free = $bits(exec_walk_free)'(random_bits());
    exec_walk_free_idx = $bits(exec_walk_free_idx)'(random_bits());
    exec_tree_wb_free = $bits(exec_tree_wb_free)'(random_bits());
    exec_mac_wb_free = $bits(exec_mac_wb_free)'(random_bits());
    exec_advance_pending = $bits(exec_advance_pending)'(random_bits());
    exec_store_line_hit = $bits(exec_store_line_hit)'(random_bits());
    exec_store_field_hit = $bits(exec_store_field_hit)'(random_bits());
    exec_store_value = $bits(exec_store_value)'(random_bits());
    exec_store_full = $bits(exec_store_full)'(random_bits());
    exec_ctx = $bits(exec_ctx)'(random_bits());
    exec_init_wait = $bits(exec_init_wait)'(random_bits());
    exec_init_group = $bits(exec_init_group)'(random_bits());
    exec_source = $bits(exec_source)'(random_bits());
    exec_root = $bits(exec_root)'(random_bits());
    exec_valid = ($urandom_range(99, 0) < 90);
    exec_op.fault = ($urandom_range(99, 0) < 90) ? ErrNone : ErrTree;
    exec_op.hold_tree = 1'b0;
    exec_op.hold_mac = 1'b0;
    exec_op.ctr_op = ctr_op_e'($urandom_range(5, 0));
    case ($urandom_range(
        9, 0
    ))
      0, 1, 2: exec_op.kind = PipeInstall;
      3: exec_op.kind = PipeEvict;
      4: exec_op.kind = PipeDrop;
      5, 6: exec_op.kind = PipeMacFill;
      7: exec_op.kind = PipeStore;
      8: exec_op.kind = PipeMacWrite;
      default: exec_op.kind = PipeUser;
    endcase
    for (int set = 0; set < Sets; set++) begin
      for (int way = 0; way < Ways; way++) begin
        exec_tree_state[set][way].valid = ($urandom_range(99, 0) < 85);
        exec_tree_state[set][way].children = ($urandom_range(99, 0) < 70) ? '0 : ChildWidth'(1);
        exec_mac_state[set][way].valid = ($urandom_range(99, 0) < 85);
        exec_mac_state[set][way].filling = ($urandom_range(99, 0) < 10);
        if ($urandom_range(99, 0) < 60) exec_mac_state[set][way].dirty = '0;
      end
    end
    for (int way = 0; way < Ways; way++) begin
      exec_tree_held[way] = ($urandom_range(99, 0) < 30);
      exec_mac_held[way]  = ($urandom_range(99, 0) < 30);
    end

    // the stage-1 choice never offers a held way, but a hold can start while
    // the operation moves on to stage 3, so held victims are offered often
    exec_victim_held = ($urandom_range(99, 0) < 10);
    if ($urandom_range(99, 0) < 50) exec_tree_held[exec_tree_victim] = 1'b1;
    if ($urandom_range(99, 0) < 50) exec_mac_held[exec_mac_victim] = 1'b1;
  end

  // the exec unit is driven outside its pipeline contract, so its own
  // assertions are off and only the held-way properties below are checked.
  // the same goes for the lookup below
  initial $assertoff(0, u_exec);

  tree_state_t [Ways-1:0] exec_tree_set_state;
  mac_state_t  [Ways-1:0] exec_mac_set_state;
  assign exec_tree_set_state = exec_tree_state[u_exec.tree_set];
  assign exec_mac_set_state  = exec_mac_state[u_exec.mac_set];

  for (genvar way = 0; way < Ways; way++) begin : gen_exec_way
    hold_tree_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
      exec_tree_held[way] && exec_tree_set_state[way].valid
      |-> !(exec_tree_line_write && exec_tree_line_way == way
            && (exec_tree_line_install || !exec_tree_line_state.valid))
          && !(exec_tree_tag_write && exec_tree_tag_row[way] != exec_tree_tags[way]));

    hold_mac_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
      exec_mac_held[way] && exec_mac_set_state[way].valid
      |-> !(exec_mac_line_write && exec_mac_line_way == way
            && (exec_mac_line_install || !exec_mac_line_state.valid))
          && !(exec_mac_tag_write && exec_mac_tag_row[way] != exec_mac_tags[way]));
  end

  // stage-1 victim choice on random inputs
  logic lookup_valid;
  pipe_op_t lookup_op;
  logic lookup_tree_tag;
  logic lookup_mac_tag;
  logic [SetWidth-1:0] lookup_tree_set;
  logic [SetWidth-1:0] lookup_mac_set;
  logic [Ways-1:0][MetaIdWidth-1:0] lookup_tree_tags;
  tree_state_t [Sets-1:0][Ways-1:0] lookup_tree_state;
  logic [Sets-1:0][WayWidth-1:0] lookup_tree_victim_ptr;
  logic [Ways-1:0][MetaIdWidth-1:0] lookup_mac_tags;
  mac_state_t [Sets-1:0][Ways-1:0] lookup_mac_state;
  logic [Sets-1:0][WayWidth-1:0] lookup_mac_victim_ptr;
  logic [Ways-1:0] lookup_tree_held;
  logic [Ways-1:0] lookup_mac_held;
  logic lookup_tree_skip;
  logic lookup_mac_skip;
  logic [Ways-1:0] lookup_tree_match;
  logic lookup_tree_hit;
  logic [WayWidth-1:0] lookup_tree_way;
  logic [WayWidth-1:0] lookup_tree_victim;
  logic lookup_tree_read;
  logic [WayWidth-1:0] lookup_tree_read_way;
  logic [Ways-1:0] lookup_mac_match;
  logic lookup_mac_hit;
  logic [WayWidth-1:0] lookup_mac_way;
  logic [WayWidth-1:0] lookup_mac_victim;
  logic lookup_mac_read;
  logic [WayWidth-1:0] lookup_mac_read_way;

  ang_tree_pipe_lookup #(
      .Sets(Sets)
  ) u_lookup (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .valid_i          (lookup_valid),
      .op_i             (lookup_op),
      .tree_tag_i       (lookup_tree_tag),
      .mac_tag_i        (lookup_mac_tag),
      .tree_set_i       (lookup_tree_set),
      .mac_set_i        (lookup_mac_set),
      .tree_tags_i      (lookup_tree_tags),
      .tree_state_i     (lookup_tree_state),
      .tree_victim_ptr_i(lookup_tree_victim_ptr),
      .mac_tags_i       (lookup_mac_tags),
      .mac_state_i      (lookup_mac_state),
      .mac_victim_ptr_i (lookup_mac_victim_ptr),
      .tree_held_i      (lookup_tree_held),
      .mac_held_i       (lookup_mac_held),
      .tree_skip_i      (lookup_tree_skip),
      .mac_skip_i       (lookup_mac_skip),
      .tree_match_o     (lookup_tree_match),
      .tree_hit_o       (lookup_tree_hit),
      .tree_way_o       (lookup_tree_way),
      .tree_victim_o    (lookup_tree_victim),
      .tree_read_o      (lookup_tree_read),
      .tree_read_way_o  (lookup_tree_read_way),
      .mac_match_o      (lookup_mac_match),
      .mac_hit_o        (lookup_mac_hit),
      .mac_way_o        (lookup_mac_way),
      .mac_victim_o     (lookup_mac_victim),
      .mac_read_o       (lookup_mac_read),
      .mac_read_way_o   (lookup_mac_read_way)
  );

  always @(negedge clk) begin
    lookup_valid = $bits(lookup_valid)'(random_bits());
    lookup_op = $bits(lookup_op)'(random_bits());
    lookup_tree_tag = $bits(lookup_tree_tag)'(random_bits());
    lookup_mac_tag = $bits(lookup_mac_tag)'(random_bits());
    lookup_tree_set = $bits(lookup_tree_set)'(random_bits());
    lookup_mac_set = $bits(lookup_mac_set)'(random_bits());
    lookup_tree_tags = $bits(lookup_tree_tags)'(random_bits());
    lookup_tree_state = $bits(lookup_tree_state)'(random_bits());
    lookup_tree_victim_ptr = $bits(lookup_tree_victim_ptr)'(random_bits());
    lookup_mac_tags = $bits(lookup_mac_tags)'(random_bits());
    lookup_mac_state = $bits(lookup_mac_state)'(random_bits());
    lookup_mac_victim_ptr = $bits(lookup_mac_victim_ptr)'(random_bits());
    lookup_tree_held = $bits(lookup_tree_held)'(random_bits());
    lookup_mac_held = $bits(lookup_mac_held)'(random_bits());
    lookup_tree_skip = $bits(lookup_tree_skip)'(random_bits());
    lookup_mac_skip = $bits(lookup_mac_skip)'(random_bits());
    lookup_op.kind = ($urandom_range(3, 0) == 0) ? PipeMacFill : PipeInstall;
    for (int set = 0; set < Sets; set++) begin
      for (int way = 0; way < Ways; way++) begin
        lookup_tree_state[set][way].valid = ($urandom_range(99, 0) < 90);
        lookup_tree_state[set][way].children = ($urandom_range(99, 0) < 60) ? '0 : ChildWidth'(1);
        lookup_mac_state[set][way].valid = ($urandom_range(99, 0) < 90);
        lookup_mac_state[set][way].filling = ($urandom_range(99, 0) < 20);
      end
    end
  end

  initial $assertoff(0, u_lookup);

  logic [Ways-1:0] lookup_tree_fit, lookup_tree_free, lookup_mac_fit, lookup_mac_free;
  always_comb begin
    for (int way = 0; way < Ways; way++) begin
      lookup_tree_free[way] = !lookup_tree_state[lookup_tree_set][way].valid;
      lookup_tree_fit[way] = lookup_tree_free[way] || (!lookup_tree_held[way]
          && lookup_tree_state[lookup_tree_set][way].children == '0);
      lookup_mac_free[way] = !lookup_mac_state[lookup_mac_set][way].valid;
      lookup_mac_fit[way] = lookup_mac_free[way] || (!lookup_mac_held[way]
          && !lookup_mac_state[lookup_mac_set][way].filling);
    end
  end

  hold_victim_tree :
  assert property (@(posedge clk) disable iff (!rst_n)
    (lookup_tree_fit != '0 |-> lookup_tree_fit[lookup_tree_victim])
    and (lookup_tree_free != '0 |-> lookup_tree_free[lookup_tree_victim]));

  hold_victim_mac :
  assert property (@(posedge clk) disable iff (!rst_n)
    (lookup_mac_fit != '0 |-> lookup_mac_fit[lookup_mac_victim])
    and (lookup_mac_free != '0 |-> lookup_mac_free[lookup_mac_victim]));

  // park: operations taken, updated and woken under the pipeline's contract
  logic park_free, park_take, park_replay_valid, park_replay_ready, park_busy;
  logic [ParkIdxWidth-1:0] park_free_idx;
  pipe_op_t park_take_op, park_replay;
  park_update_t park_update;
  logic [NumWalkSlots-1:0] walk_active, walk_done, walk_hold, walk_blocked;
  err_type_e [NumWalkSlots-1:0] walk_fault;
  logic [NumWalkSlots-1:0][PageRelWidth-1:0] walk_page;
  logic [NumMshrs-1:0] park_mshr_valid, park_mshr_hold, park_mshr_blocked, park_mshr_walk_owned;
  logic fill_done, ctx_free, any;
  logic park_mshr_avail, park_fill_open;
  logic [MshrIdxWidth:0] park_mshr_free_count;
  logic [ParkIdxWidth-1:0] park_reserve_park;
  turns_t park_turns;
  logic [MshrIdxWidth-1:0] fill_done_idx;
  err_type_e fill_fault;

  ang_tree_park u_park (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .free_o         (park_free),
      .free_idx_o     (park_free_idx),
      .take_i         (park_take),
      .take_op_i      (park_take_op),
      .update_i       (park_update),
      .walk_active_i  (walk_active),
      .walk_done_i    (walk_done),
      .walk_fault_i   (walk_fault),
      .mshr_valid_i   (park_mshr_valid),
      .mshr_walk_owned_i(park_mshr_walk_owned),
      .walk_page_i    (walk_page),
      .fill_done_i    (fill_done),
      .fill_done_idx_i(fill_done_idx),
      .fill_fault_i   (fill_fault),
      .ctx_free_i     (ctx_free),
      .any_i          (any),
      .mshr_avail_i   (park_mshr_avail),
      .mshr_free_count_i(park_mshr_free_count),
      .fill_open_o    (park_fill_open),
      .reserve_park_o (park_reserve_park),
      .turns_o        (park_turns),
      .walk_hold_i    (walk_hold),
      .mshr_hold_i    (park_mshr_hold),
      .walk_blocked_o (walk_blocked),
      .mshr_blocked_o (park_mshr_blocked),
      .hold_waits_o   (),
      .replay_valid_o (park_replay_valid),
      .replay_ready_i (park_replay_ready),
      .replay_o       (park_replay),
      .busy_o         (park_busy)
  );

  function automatic logic woken(input wait_e kind, input logic [MshrIdxWidth-1:0] id,
                                 input logic fresh);
    logic [WalkIdxWidth-1:0] walk;
    walk = id[WalkIdxWidth-1:0];
    unique case (kind)
      WaitWalk: return walk_done[walk] || (!fresh && !walk_active[walk]);
      WaitMshr: return (fill_done && fill_done_idx == id) || (!fresh && !park_mshr_valid[id]);
      WaitContext: return ctx_free;
      default: return any;
    endcase
  endfunction

  // every entry as the pipeline sees it
  logic [ParkDepth-1:0] held_q, flight_q, waiting_q, walk_mark_q, mshr_mark_q;
  wait_e [ParkDepth-1:0] wait_kind_q;
  logic [ParkDepth-1:0][MshrIdxWidth-1:0] wait_id_q, mshr_mark_id_q;
  logic [ParkDepth-1:0][WalkIdxWidth-1:0] walk_mark_id_q;
  logic [ParkDepth-1:0][1:0] miss_q;
  logic park_replay_take;
  assign park_replay_take = park_replay_valid && park_replay_ready;

  // the mshr reservation is read from the unit, and its owner is also woken
  // by a free mshr
  logic [ParkDepth-1:0] want_q, need_q, owner;
  logic [ParkDepth-1:0][ParkIdxWidth:0] passed_q;
  logic reserve_other_grant;
  always_comb begin
    for (int i = 0; i < ParkDepth; i++) begin
      owner[i] = u_park.reserve_valid_q && (u_park.reserve_idx_q == ParkIdxWidth'(i));
    end
  end
  assign reserve_other_grant = u_park.reserve_take;

  // an mshr that is available while the reservation is held stays so until
  // the owner replays, as the pipeline and the mshr file guarantee
  logic avail_keep_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) avail_keep_q <= 1'b0;
    else begin
      avail_keep_q <= u_park.reserve_valid_q && park_mshr_avail
          && !(park_update.valid && park_update.park == u_park.reserve_idx_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      flight_q <= '0;
      waiting_q <= '0;
      walk_mark_q <= '0;
      mshr_mark_q <= '0;
      wait_kind_q <= '0;
      wait_id_q <= '0;
      walk_mark_id_q <= '0;
      mshr_mark_id_q <= '0;
      miss_q <= '0;
      want_q <= '0;
      need_q <= '0;
      passed_q <= '0;
    end else begin
      for (int i = 0; i < ParkDepth; i++) begin
        logic [MshrIdxWidth-1:0] id;
        if (owner[i] || !want_q[i]) passed_q[i] <= '0;
        else if (reserve_other_grant && (u_park.reserve_grant_idx != ParkIdxWidth'(i))) begin
          passed_q[i] <= passed_q[i] + 1'b1;
        end
        if (park_replay_take && park_replay.park == ParkIdxWidth'(i)) flight_q[i] <= 1'b1;
        if (waiting_q[i] && (woken(wait_kind_q[i], wait_id_q[i], 1'b0)
            || (owner[i] && (wait_kind_q[i] == WaitAny) && need_q[i] && park_mshr_avail)
            || (u_park.walk_owner_wake && (u_park.walk_owner == ParkIdxWidth'(i))))) begin
          waiting_q[i] <= 1'b0;
          if (wait_kind_q[i] == WaitWalk && walk_hold[wait_id_q[i][WalkIdxWidth-1:0]]) begin
            walk_mark_q[i] <= 1'b1;
            walk_mark_id_q[i] <= wait_id_q[i][WalkIdxWidth-1:0];
          end
          if (wait_kind_q[i] == WaitMshr && park_mshr_hold[wait_id_q[i]]) begin
            mshr_mark_q[i] <= 1'b1;
            mshr_mark_id_q[i] <= wait_id_q[i];
          end
        end
        if (park_update.valid && park_update.park == ParkIdxWidth'(i)) begin
          id = park_update.wait_id;
          flight_q[i] <= 1'b0;
          walk_mark_q[i] <= walk_mark_q[i] && park_update.keep_hold
              && ((park_mshr_valid & park_mshr_walk_owned) != '1);
          mshr_mark_q[i] <= 1'b0;
          wait_kind_q[i] <= park_update.wait_kind;
          wait_id_q[i] <= id;
          want_q[i] <= !park_update.done && (park_update.want_mshr
              || (want_q[i] && park_update.wait_kind != WaitMshr));
          need_q[i] <= park_update.want_mshr;
          miss_q[i] <= (!park_update.done && park_update.wait_kind inside {WaitWalk, WaitMshr})
              ? miss_q[i] + 1'b1 : '0;
          if (park_update.done) begin
            held_q[i] <= 1'b0;
            waiting_q[i] <= 1'b0;
          end else if (woken(park_update.wait_kind, id, park_update.fresh)) begin
            waiting_q[i] <= 1'b0;
            if (park_update.wait_kind == WaitWalk && walk_hold[id[WalkIdxWidth-1:0]]) begin
              walk_mark_q[i] <= 1'b1;
              walk_mark_id_q[i] <= id[WalkIdxWidth-1:0];
            end
            if (park_update.wait_kind == WaitMshr && park_mshr_hold[id]) begin
              mshr_mark_q[i] <= 1'b1;
              mshr_mark_id_q[i] <= id;
            end
          end else begin
            waiting_q[i] <= 1'b1;
          end
        end
        if (park_take && park_free_idx == ParkIdxWidth'(i)) begin
          held_q[i] <= 1'b1;
          flight_q[i] <= 1'b1;
          waiting_q[i] <= 1'b0;
          walk_mark_q[i] <= 1'b0;
          mshr_mark_q[i] <= 1'b0;
          miss_q[i] <= '0;
          want_q[i] <= 1'b0;
          need_q[i] <= 1'b0;
        end
      end
    end
  end

  // stimulus. An operation waits for at most three walks and fills in a row,
  // as the pipeline guarantees
  always @(negedge clk) begin
    int unsigned pick;
    park_take = 1'b0;
    park_take_op = pipe_op_t'(random_bits());
    park_update = '0;
    park_replay_ready = ($urandom_range(99, 0) < 70);
    for (int w = 0; w < NumWalkSlots; w++) begin
      walk_active[w] = ($urandom_range(99, 0) < 60);
      walk_done[w]   = ($urandom_range(99, 0) < 8);
      walk_hold[w]   = ($urandom_range(99, 0) < 60);
      walk_fault[w]  = ($urandom_range(99, 0) < 90) ? ErrNone : ErrMetaRead;
      walk_page[w]   = PageRelWidth'($urandom_range(3, 0));
    end
    for (int m = 0; m < NumMshrs; m++) begin
      park_mshr_valid[m] = ($urandom_range(99, 0) < 70);
      park_mshr_walk_owned[m] = ($urandom_range(99, 0) < 80);
      park_mshr_hold[m]  = ($urandom_range(99, 0) < 60);
    end
    fill_done = ($urandom_range(99, 0) < 20);
    fill_done_idx = MshrIdxWidth'($urandom);
    fill_fault = ErrNone;
    ctx_free = ($urandom_range(99, 0) < 10);
    any = ($urandom_range(99, 0) < 5);
    park_mshr_avail = avail_keep_q || ($urandom_range(99, 0) < 10);
    park_mshr_free_count = (MshrIdxWidth + 1)'($urandom_range(NumMshrs, 0));
    if (rst_n) begin
      park_take = park_free && ($urandom_range(99, 0) < 30);
      if (flight_q != '0 && $urandom_range(99, 0) < 50) begin
        pick = $urandom_range(ParkDepth - 1, 0);
        while (!flight_q[pick]) pick = (pick + 1) % ParkDepth;
        park_update.valid = 1'b1;
        park_update.park = ParkIdxWidth'(pick);
        park_update.done = ($urandom_range(99, 0) < 25);
        park_update.fresh = ($urandom_range(99, 0) < 50);
        park_update.clear_retry = $urandom;
        park_update.set_second = $urandom;
        if (miss_q[pick] == 2'd3) begin
          park_update.wait_kind = ($urandom_range(1, 0) != 0) ? WaitContext : WaitAny;
        end else begin
          case ($urandom_range(
              5, 0
          ))
            0, 1, 2: park_update.wait_kind = WaitWalk;
            3, 4: park_update.wait_kind = WaitMshr;
            default: park_update.wait_kind = WaitContext;
          endcase
        end
        // an owner keeps the reservation over walks, so it comes back asking more often
        if (owner[pick] && (miss_q[pick] != 2'd3) && ($urandom_range(1, 0) != 0)) begin
          park_update.wait_kind = WaitAny;
        end
        park_update.wait_id = MshrIdxWidth
            '(park_update.wait_kind == WaitWalk ? $urandom_range(NumWalkSlots - 1, 0) : $urandom);
        park_update.keep_hold = !park_update.done && (park_update.wait_kind == WaitAny)
            && ($urandom_range(1, 0) != 0);
        park_update.want_mshr = !park_update.done && (park_update.wait_kind == WaitAny)
            && ($urandom_range(3, 0) != 0);
        park_update.want_walk = !park_update.done && (park_update.wait_kind == WaitAny)
            && ($urandom_range(1, 0) != 0);
        park_update.want_ctx = !park_update.done && (park_update.wait_kind == WaitContext)
            && ($urandom_range(3, 0) != 0);
      end
    end
  end

  for (genvar i = 0; i < ParkDepth; i++) begin : gen_park_entry
    hold_walk_blocked :
    assert property (@(posedge clk) disable iff (!rst_n)
      walk_mark_q[i] |-> walk_blocked[walk_mark_id_q[i]]);

    hold_mshr_blocked :
    assert property (@(posedge clk) disable iff (!rst_n)
      mshr_mark_q[i] |-> park_mshr_blocked[mshr_mark_id_q[i]]);

    hold_waited_mshr_blocked :
    assert property (@(posedge clk) disable iff (!rst_n)
      waiting_q[i] && wait_kind_q[i] == WaitMshr |-> park_mshr_blocked[wait_id_q[i]]);

    hold_replay_flags :
    assert property (@(posedge clk) disable iff (!rst_n)
      park_replay_valid && park_replay.park == i
      |-> park_replay.hold_mac == mshr_mark_q[i] && (!park_replay.hold_tree || walk_mark_q[i]));
  end

  // the mshr reservation: its owner is a parked read that asked for it and
  // keeps it until its own update, and a read that asks is granted it after at
  // most ParkDepth - 1 grants to others
  for (genvar i = 0; i < ParkDepth; i++) begin : gen_park_reserve
    park_reserve_owner_asked :
    assert property (@(posedge clk) disable iff (!rst_n) owner[i] |-> held_q[i] && want_q[i]);

    park_reserve_kept_to_update :
    assert property (@(posedge clk) disable iff (!rst_n)
      owner[i] && !(park_update.valid && park_update.park == i
                    && (park_update.done || park_update.wait_kind == WaitMshr)) |=> owner[i]);

    park_mshr_turn :
    assert property (@(posedge clk) disable iff (!rst_n)
      passed_q[i] <= (ParkIdxWidth + 1)'(ParkDepth - 1));

    park_owner_woken :
    assert property (@(posedge clk) disable iff (!rst_n)
      owner[i] && u_park.wait_q[i] == WaitAny && need_q[i] && park_mshr_avail
      && !(park_update.valid && park_update.park == i)
      |=> u_park.wait_q[i] == WaitNone && u_park.ready_q[i]);
  end

  park_fill_open_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    park_fill_open == (!u_park.reserve_valid_q || park_mshr_free_count >= 2)
    && (!u_park.reserve_valid_q || park_reserve_park == u_park.reserve_idx_q));

  hold_none_unparked :
  assert property (@(posedge clk) disable iff (!rst_n)
    held_q == '0 |-> walk_blocked == '0 && park_mshr_blocked == '0);

  // held ways of walks and fills
  logic [NumWalkSlots-1:0] hold_walk;
  logic [NumWalkSlots-1:0][PageRelWidth-1:0] hold_page;
  logic [NumWalkSlots-1:0][WayWidth-1:0] hold_way;
  logic fill_block, fill_install;
  logic [MshrIdxWidth-1:0] fill_block_mshr, fill_mshr;
  logic [SetWidth-1:0] fill_block_set, fill_set;
  logic [WayWidth-1:0] fill_block_way, fill_way;
  logic [NumMshrs-1:0] mshr_valid, mshr_blocked, mshr_hold;
  logic [NumTreePorts-1:0][SetWidth-1:0] tree_set;
  logic [NumTreePorts-1:0][Ways-1:0] tree_held;
  logic [NumMacPorts-1:0][SetWidth-1:0] mac_set;
  logic [NumMacPorts-1:0][Ways-1:0] mac_held;

  ang_tree_hold #(
      .Sets(Sets)
  ) u_hold (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .walk_hold_i      (hold_walk),
      .walk_page_i      (hold_page),
      .walk_way_i       (hold_way),
      .fill_block_i     (fill_block),
      .fill_block_kept_i(1'b0),
      .fill_block_mshr_i(fill_block_mshr),
      .fill_block_set_i (fill_block_set),
      .fill_block_way_i (fill_block_way),
      .fill_install_i   (fill_install),
      .fill_mshr_i      (fill_mshr),
      .fill_set_i       (fill_set),
      .fill_way_i       (fill_way),
      .mshr_valid_i     (mshr_valid),
      .mshr_blocked_i   (mshr_blocked),
      .mshr_hold_o      (mshr_hold),
      .install_wait_i   (1'b0),
      .tree_set_i       (tree_set),
      .tree_held_o      (tree_held),
      .mac_set_i        (mac_set),
      .mac_held_o       (mac_held)
  );

  always @(negedge clk) begin
    hold_walk = NumWalkSlots'($urandom);
    hold_page = $bits(hold_page)'(random_bits());
    hold_way = $bits(hold_way)'(random_bits());
    tree_set = $bits(tree_set)'(random_bits());
    mac_set = $bits(mac_set)'(random_bits());
    fill_block = ($urandom_range(99, 0) < 20);
    fill_block_mshr = MshrIdxWidth'($urandom);
    fill_block_set = SetWidth'($urandom);
    fill_block_way = WayWidth'($urandom);
    fill_mshr = MshrIdxWidth'($urandom);
    fill_set = SetWidth'($urandom);
    fill_way = WayWidth'($urandom);
    fill_install = rst_n && mshr_valid[fill_mshr] && ($urandom_range(99, 0) < 20);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_valid   <= '0;
      mshr_blocked <= '0;
    end else begin
      mshr_valid[$urandom_range(NumMshrs-1, 0)]   <= $urandom;
      mshr_blocked[$urandom_range(NumMshrs-1, 0)] <= ($urandom_range(99, 0) < 40);
    end
  end

  logic [NumMshrs-1:0] block_q, mac_q, keep;
  logic [NumMshrs-1:0][SetWidth-1:0] block_set_q, mac_set_q;
  logic [NumMshrs-1:0][WayWidth-1:0] block_way_q, mac_way_q;
  assign keep = mshr_valid | mshr_blocked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_q <= '0;
      mac_q <= '0;
      block_set_q <= '0;
      mac_set_q <= '0;
      block_way_q <= '0;
      mac_way_q <= '0;
    end else begin
      block_q <= block_q & keep;
      mac_q   <= mac_q & keep;
      if (fill_block) begin
        block_q[fill_block_mshr] <= 1'b1;
        block_set_q[fill_block_mshr] <= fill_block_set;
        block_way_q[fill_block_mshr] <= fill_block_way;
      end
      if (fill_install) begin
        mac_q[fill_mshr] <= 1'b1;
        mac_set_q[fill_mshr] <= fill_set;
        mac_way_q[fill_mshr] <= fill_way;
      end
    end
  end

  for (genvar p = 0; p < NumTreePorts; p++) begin : gen_tree_port
    for (genvar w = 0; w < NumWalkSlots; w++) begin : gen_walk
      hold_walk_way :
      assert property (@(posedge clk) disable iff (!rst_n)
        hold_walk[w] && SetWidth'(hold_page[w]) == tree_set[p] |-> tree_held[p][hold_way[w]]);
    end
    for (genvar m = 0; m < NumMshrs; m++) begin : gen_mshr
      hold_block_way :
      assert property (@(posedge clk) disable iff (!rst_n)
        block_q[m] && keep[m] && block_set_q[m] == tree_set[p] |-> tree_held[p][block_way_q[m]]);
    end
  end

  for (genvar p = 0; p < NumMacPorts; p++) begin : gen_mac_port
    for (genvar m = 0; m < NumMshrs; m++) begin : gen_mshr
      hold_mac_way :
      assert property (@(posedge clk) disable iff (!rst_n)
        mac_q[m] && keep[m] && mac_set_q[m] == mac_set[p] |-> mac_held[p][mac_way_q[m]]);
    end
  end

  for (genvar m = 0; m < NumMshrs; m++) begin : gen_mshr_hold
    hold_mac_told :
    assert property (@(posedge clk) disable iff (!rst_n) mac_q[m] && keep[m] |-> mshr_hold[m]);
  end

  hold_install_told :
  assert property (@(posedge clk) disable iff (!rst_n) fill_install |-> mshr_hold[fill_mshr]);

  // how far the stimulus got
  int unsigned exec_installs, exec_fills, walk_marks, mshr_marks, blocked_only, victims_held;
  int unsigned reserve_grants, owner_wakes, turns_full;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exec_installs <= 0;
      exec_fills <= 0;
      walk_marks <= 0;
      mshr_marks <= 0;
      blocked_only <= 0;
      victims_held <= 0;
      reserve_grants <= 0;
      owner_wakes <= 0;
      turns_full <= 0;
    end else begin
      reserve_grants <= reserve_grants + u_park.reserve_take;
      owner_wakes <= owner_wakes + (u_park.owner_wake && !any);
      for (int i = 0; i < ParkDepth; i++) begin
        turns_full <= turns_full + (passed_q[i] == (ParkIdxWidth + 1)'(ParkDepth - 1));
      end
      exec_installs <= exec_installs + (exec_tree_line_install && exec_tree_held[exec_tree_victim]);
      exec_fills <= exec_fills + (exec_mac_line_install && exec_mac_held[exec_mac_victim]);
      walk_marks <= walk_marks + $countones(walk_mark_q);
      mshr_marks <= mshr_marks + $countones(mshr_mark_q);
      blocked_only <= blocked_only + $countones((block_q | mac_q) & ~mshr_valid & mshr_blocked);
      victims_held <= victims_held + (lookup_tree_fit != '0 && lookup_tree_fit != '1);
    end
  end

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 50000;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (cycles) @(posedge clk);
    if (exec_installs < 200 || exec_fills < 200 || walk_marks < 1000 || mshr_marks < 1000
        || blocked_only < 1000 || victims_held < 1000 || reserve_grants < 100 || owner_wakes < 20) begin
      $display("installs %0d, fills %0d, walk marks %0d, mshr marks %0d, blocked only %0d",
               exec_installs, exec_fills, walk_marks, mshr_marks, blocked_only);
      $display("victim choices beside ways that do not fit %0d", victims_held);
      $display("reservations %0d, owners woken by a free mshr %0d", reserve_grants, owner_wakes);
      $error("stimulus too weak");
    end else begin
      $display("TEST PASSED tree_hold (%0d installs offered a held way, %0d marked cycles, %0d reservations, %0d at the full turn)",
               exec_installs, walk_marks + mshr_marks, reserve_grants, turns_full);
    end
    $finish;
  end

endmodule
