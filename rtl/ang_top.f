-f rtl/common.f
rtl/front/ang_front_pkg.sv
rtl/front/ang_front_order.sv
rtl/front/ang_front_req.sv
rtl/front/ang_front_split.sv
rtl/front/ang_front_wroute.sv
rtl/front/ang_front_rmerge.sv
rtl/front/ang_front_bmerge.sv
rtl/front/ang_front.sv
rtl/aes/ang_aes_sbox.sv
rtl/aes/ang_aes_round.sv
rtl/aes/ang_aes_key_step.sv
rtl/aes/ang_aes_pipeline.sv
rtl/aes/ang_aes_keys.sv
rtl/aes/ang_aes.sv
rtl/mac/ang_mac.sv
rtl/mem/ang_mem_arb.sv
rtl/mem/ang_mem_id_pool.sv
rtl/mem/ang_mem_rsp_queue.sv
rtl/mem/ang_mem_ar_slice.sv
rtl/mem/ang_mem.sv
rtl/policy/ang_policy_pkg.sv
rtl/policy/ang_policy_page_cache.sv
rtl/policy/ang_policy_policy_cache.sv
rtl/policy/ang_policy_walker.sv
rtl/policy/ang_policy_pending.sv
rtl/policy/ang_policy.sv
rtl/regs/ang_regs_pkg.sv
rtl/regs/ang_regs_count.sv
rtl/regs/ang_regs_keys.sv
rtl/regs/ang_regs_cmd.sv
rtl/regs/ang_regs.sv
rtl/err/ang_err.sv
rtl/tracker/ang_tracker_pkg.sv
rtl/tracker/ang_tracker_alloc.sv
rtl/tracker/ang_tracker_arb.sv
rtl/tracker/ang_tracker_age.sv
rtl/tracker/ang_tracker_select.sv
rtl/tracker/ang_tracker_pick.sv
rtl/tracker/ang_tracker_lock.sv
rtl/tracker/ang_tracker_border.sv
rtl/tracker/ang_tracker_rob.sv
rtl/tracker/ang_tracker_lanes.sv
rtl/tracker/ang_tracker_ctr.sv
rtl/tracker/ang_tracker_entry_step.sv
rtl/tracker/ang_tracker_entry_next.sv
rtl/tracker/ang_tracker_entry.sv
rtl/tracker/ang_tracker_requests.sv
rtl/tracker/ang_tracker_launch.sv
rtl/tracker/ang_tracker_ops.sv
rtl/tracker/ang_tracker_tag.sv
rtl/tracker/ang_tracker_sweep_store.sv
rtl/tracker/ang_tracker_crypto.sv
rtl/tracker/ang_tracker_intake.sv
rtl/tracker/ang_tracker_resp.sv
rtl/tracker/ang_tracker.sv
rtl/tree/ang_tree_pkg.sv
rtl/mcache/ang_mcache_bank.sv
rtl/mcache/ang_mcache_tree_state.sv
rtl/mcache/ang_mcache_mac_state.sv
rtl/mcache/ang_mcache_mshr.sv
rtl/mcache/ang_mcache_fwb.sv
rtl/mcache/ang_mcache.sv
rtl/tree/ang_tree_layout.sv
rtl/tree/ang_tree_exec_mac.sv
rtl/tree/ang_tree_exec_ctr.sv
rtl/tree/ang_tree_exec_node.sv
rtl/tree/ang_tree_exec.sv
rtl/tree/ang_tree_pipe_issue.sv
rtl/tree/ang_tree_pipe_lookup.sv
rtl/tree/ang_tree_pipe_store.sv
rtl/tree/ang_tree_pipe_wbuf.sv
rtl/tree/ang_tree_pipe_bank.sv
rtl/tree/ang_tree_pipe_context.sv
rtl/tree/ang_tree_pipe_update.sv
rtl/tree/ang_tree_pipe.sv
rtl/tree/ang_tree_ctx.sv
rtl/tree/ang_tree_owner.sv
rtl/tree/ang_tree_park.sv
rtl/tree/ang_tree_hold.sv
rtl/tree/ang_tree_walk_fill.sv
rtl/tree/ang_tree_walk_slot.sv
rtl/tree/ang_tree_walk.sv
rtl/tree/ang_tree_wb.sv
rtl/tree/ang_tree_crypto.sv
rtl/tree/ang_tree_fetch.sv
rtl/tree/ang_tree_status.sv
rtl/tree/ang_tree_evict.sv
rtl/tree/ang_tree.sv
rtl/reenc/ang_reenc.sv
rtl/top/ang_share_pick.sv
rtl/top/ang_crypto_share.sv
rtl/top/ang_top.sv
