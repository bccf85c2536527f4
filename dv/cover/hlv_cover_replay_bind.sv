// Cover point bindings of the replay engine

bind hlv_replay_top hlv_cover_replay_top #(
    .Cfg(Cfg)
) u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .ready_o        (ready_o),
    .dispatch_i     (dispatch_i),
    .credit_o       (credit_o),
    .issue_i        (issue_i),
    .verdict_i      (verdict_i),
    .request_o      (request_o),
    .request_ready_i(request_ready_i),
    .barrier_o      (barrier_o),
    .flush_i        (flush_i),
    .psel_i         (psel_i),
    .penable_i      (penable_i),
    .pwrite_i       (pwrite_i),
    .paddr_i        (paddr_i)
);

bind hlv_replay_window hlv_cover_replay_window #(
    .Cfg(Cfg)
) u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .dispatch_i   (dispatch_i),
    .issue_i      (issue_i),
    .issue_stale_i(issue_stale_i),
    .issue_take_o (issue_take_o),
    .verdict_i    (verdict_i),
    .live_i       (live_i),
    .free_o       (free_o),
    .match_o      (match_o),
    .flush_i      (flush_i),
    .accept_i     (accept_i),
    .accept_dst_o (accept_dst_o),
    .valid_q      (valid_q),
    .issued_q     (issued_q),
    .wrap_q       (wrap_q),
    .predicted_q  (predicted_q),
    .had_token_q  (had_token_q),
    .vector_q     (vector_q),
    .dst_q        (dst_q)
);

bind hlv_replay_verdict hlv_cover_replay_verdict #(
    .Cfg(Cfg)
) u_cover (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .verdict_i       (verdict_i),
    .live_i          (live_i),
    .flush_i         (flush_i),
    .pending_i       (pending_i),
    .barrier_o       (barrier_o),
    .events_o        (events_o),
    .stage_valid     ({stage_q[2].valid, stage_q[1].valid, stage_q[0].valid}),
    .stage_thread    ({stage_q[2].thread, stage_q[1].thread, stage_q[0].thread}),
    .stage_rob_id    ({stage_q[2].rob_id, stage_q[1].rob_id, stage_q[0].rob_id}),
    .stage_mispredict({stage_q[2].mispredict, stage_q[1].mispredict, stage_q[0].mispredict}),
    .stage_hit       ({stage_q[2].hit, stage_q[1].hit, stage_q[0].hit}),
    .stage_token     ({stage_q[2].token, stage_q[1].token, stage_q[0].token}),
    .stage_pending   ({stage_q[2].pending, stage_q[1].pending, stage_q[0].pending}),
    .stage_freed     ({stage_q[2].freed, stage_q[1].freed, stage_q[0].freed})
);

bind hlv_replay_token hlv_cover_replay_token #(
    .Cfg(Cfg)
) u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .dispatch_i  (dispatch_i),
    .grant_o     (grant_o),
    .clear_o     (clear_o),
    .free_count_o(free_count_o),
    .live_q      (live_q),
    .tag_q       (tag_q)
);

bind hlv_replay_select hlv_cover_replay_select u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .first_kind ({range_q[1][0].kind, range_q[0][0].kind}),
    .second_kind({range_q[1][1].kind, range_q[0][1].kind})
);
