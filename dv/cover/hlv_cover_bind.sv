// Cover point bindings

bind hlv_top hlv_cover_top #(
    .Cfg(Cfg)
) u_cover (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .ready_o             (ready_o),
    .mode                (mode),
    .lookup_req          (lookup_req),
    .wb_req_i            (wb_req_i),
    .wb_req              (wb_req),
    .flush_req           (flush_req),
    .vpq_alloc           (vpq_alloc),
    .vpq_grant           (vpq_grant),
    .view                (view),
    .lookup_event        (lookup_event),
    .train_event         (train_event),
    .lane_req            (lane_req),
    .lane_grant          (lane_grant),
    .lane_ride           (lane_ride),
    .lookup_counter_rd_en(lookup_counter_rd_en),
    .train_counter_rd_en (train_counter_rd_en),
    .victim_req          (victim_req),
    .victim_rsp          (victim_rsp),
    .suppress            (suppress),
    .walk_busy           (walk_busy)
);

bind hlv_lookup_arb hlv_cover_arb #(
    .Cfg(Cfg)
) u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .lookup_valid(lookup_valid_i),
    .lookup_grant(lookup_grant_o),
    .leader_trial(leader_trial),
    .leader_grant(leader_grant),
    .lookup_need (lookup_need),
    .overlap     (overlap),
    .walk_taken  (walk_taken)
);

bind hlv_lookup hlv_cover_lookup u_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .granted_c1({ctrl_c1_q[2].granted, ctrl_c1_q[1].granted, ctrl_c1_q[0].granted}),
    .match_c1  (match_c1),
    .fwd_c0_c1 (fwd_c0_c1),
    .fwd_c1    (fwd_c1)
);

bind hlv_train_lane hlv_cover_lane #(
    .Thread(Thread)
) u_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .issue_i       (issue_i),
    .ride_i        (ride_i),
    .follow_o      (follow_o),
    .s1_valid      (s1_valid_q),
    .s1_follow     (s1_follow_q),
    .s1_set        (s1_op_q.entry.set),
    .s1_read       (s1_read),
    .s1_allowed    (s1_allowed),
    .s1_named_way  (s1_op_q.entry.way),
    .s1_flags      (s1_flags),
    .stale_o       (stale_o),
    .cancel_o      (cancel_o),
    .pending_i     (pending_i),
    .landing_meta_o(landing_meta_o),
    .landed_meta_o (landed_meta_o),
    .count_en      (s3_count_en_q),
    .count_up      (s3_count_up_q),
    .count_row     (s3_count_row_q),
    .count_sel     (s3_count_sel_q),
    .profile       (s3_profile_q),
    .row_data      (s3_row_data),
    .s4_counter    (s4_counter_q),
    .s5_counter    (s5_counter_q)
);

bind hlv_alloc hlv_cover_alloc #(
    .Cfg(Cfg)
) u_cover (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .victim_req_i     (victim_req_i),
    .victim_rsp_o     (victim_rsp_o),
    .line_change_i    (line_change_i),
    .partition_clear_i(partition_clear_i),
    .nru_touch_i      (nru_touch_i),
    .nru_q            (nru_q)
);

bind hlv_train_queue hlv_cover_queue #(
    .Cfg   (Cfg),
    .Thread(Thread)
) u_cover (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (push_i),
    .count_q(count_q)
);

bind hlv_ctx hlv_cover_ctx u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .sharing_pending(sharing_pending),
    .clear_delay    (clear_delay_q)
);
