-f rtl/mcache/mcache.f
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
