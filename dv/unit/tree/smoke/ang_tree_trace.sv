// periodic state dump for debugging hangs, bound into the unit
module ang_tree_trace;
  int cycle = 0;
  always @(posedge u_pipe.clk_i) begin
    cycle <= cycle + 1;
    if (u_walk.mshr_free_walk_o)
      $display(
          "%0d free walk %0d phase %0d",
          cycle,
          u_walk.mshr_free_walk_idx_o,
          u_walk.slot_q[u_walk.mshr_free_walk_idx_o].phase
      );
    if (u_walk.mshr_alloc_o)
      $display(
          "%0d alloc walk %0d need %b idx %h",
          cycle,
          u_walk.mshr_alloc_walk_o,
          u_walk.mshr_alloc_need_o,
          u_walk.mshr_alloc_idx_i
      );
    for (int m = 11; m < 14; m++)
    if (u_mcache.u_mshr.state_q[m] != u_mcache.u_mshr.state_d[m])
      $display(
          "%0d mshr %0d %0d -> %0d fill %0d err %0d fidx %0d",
          cycle,
          m,
          u_mcache.u_mshr.state_q[m],
          u_mcache.u_mshr.state_d[m],
          u_mcache.u_mshr.fill_valid_i,
          u_mcache.u_mshr.fill_err_i,
          u_mcache.u_mshr.fill_idx_i
      );
    if (u_walk.mshr_free_one_o) $display("%0d free one %0d", cycle, u_walk.mshr_free_one_idx_o);
    for (int w = 0; w < 4; w++)
    if (u_walk.slot_q[w].phase != u_walk.slot_d[w].phase)
      $display(
          "%0d walk %0d phase %0d -> %0d", cycle, w, u_walk.slot_q[w].phase, u_walk.slot_d[w].phase
      );
    if (cycle % 5000 == 4999) begin
      $display(
          "trace %0d: park busy %0d free %0d replay %0d walk phases %0d %0d %0d %0d wb %0d %0d %0d %0d %0d %0d mshr %b adv %0d store %b tbusy %0d mbusy %0d walk free %0d",
          cycle, u_park.busy_o, u_park.free_o, u_park.replay_valid_o, u_walk.slot_q[0].phase,
          u_walk.slot_q[1].phase, u_walk.slot_q[2].phase, u_walk.slot_q[3].phase,
          u_wb.slot_q[0].state, u_wb.slot_q[1].state, u_wb.slot_q[2].state, u_wb.slot_q[3].state,
          u_wb.slot_q[4].state, u_wb.slot_q[5].state, u_mcache.u_mshr.valid_o, u_pipe.advance_valid,
          u_pipe.store_valid_q, u_pipe.tree_busy_q, u_pipe.mac_busy_q, u_walk.free_o);
      for (int w = 0; w < 4; w++) begin
        $display("  walk %0d page %0d level %0d top %0d first %0d waiting %0d delay %0d kind %0d",
                 w, u_walk.slot_q[w].page, u_walk.slot_q[w].level, u_walk.slot_q[w].top,
                 u_walk.slot_q[w].first, u_walk.slot_q[w].waiting, u_walk.slot_q[w].delay,
                 u_walk.slot_q[w].kind);
      end
      for (int i = 0; i < 64; i++) begin
        if (u_park.valid_q[i]) begin
          $display("  park %0d ready %0d wait %0d id %0d op %0d page %0d", i, u_park.ready_q[i],
                   u_park.wait_q[i], u_park.wait_id_q[i],
                   u_park.u_ops.gen_flops.storage_q[i][40:38],
                   u_park.u_ops.gen_flops.storage_q[i][29:6]);
        end
      end
      for (int m = 0; m < 16; m++) begin
        $display("  mshr %0d state %0d owned %0d walk %0d line %h", m, u_mcache.u_mshr.state_q[m],
                 u_mcache.u_mshr.walk_owned_q[m], u_mcache.u_mshr.walk_q[m],
                 u_mcache.u_mshr.line_q[m]);
      end
      $display("  walk2 mshr %h", u_walk.mshr_q[2]);
      for (int w = 0; w < 8; w++) begin
        $display("  tree way %0d state %b tag %h", w, u_mcache.tree_state_o[0][w],
                 u_mcache.u_tree_bank.u_tags.gen_flops.storage_q[0][27*w+:27]);
      end
    end
  end
endmodule

bind ang_tree ang_tree_trace u_trace ();
