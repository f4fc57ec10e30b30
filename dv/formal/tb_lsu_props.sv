// Load-store unit properties in simulation

bind gj_lsu gj_lsu_check #(
    .Cfg(Cfg)
) u_lsu_check (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .mreq_i       (mreq_i),
    .kill_i       (kill_i),
    .credit_ret_i (credit_ret_o),
    .valid_i      (entry_valid),
    .store_i      (entry_store),
    .vector_i     (entry_vector),
    .size_i       (entry_size),
    .line_i       (entry_line),
    .off_i        (entry_off),
    .pend0_i      (entry_pend0),
    .pend1_i      (entry_pend1),
    .older_i      (entry_older),
    .deps_i       (entry_deps),
    .forced_i     (forced_bank),
    .agent_force_i({u_agents.force_host, u_agents.force_rd, u_agents.force_wr}),
    .alloc_i      (alloc),
    .alloc_entry_i(alloc_entry),
    .free_now_i   (u_entries.free_now),
    .replay_done_i(replay_done),
    .use0_i       (use0),
    .use1_i       (use1),
    .use_bank_i   (use_bank),
    .pick_entry_i (pick_entry),
    .pick_line1_i (pick_line1),
    .new_use0_i   (new_use0),
    .new_use1_i   (new_use1),
    .new_done_i   (new_done),
    .fwd_i        (fwd),
    .lane_only_i  (lane_only)
);
