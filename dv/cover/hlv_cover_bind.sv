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

bind hlv_lookup hlv_cover_lookup #(
    .Cfg(Cfg)
) u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .candidate      (candidate_c0),
    .leader_alone   (leader_alone_c0),
    .leader_grant   (leader_grant_c0),
    .group_grant    (group_grant_c0),
    .need           (need_c0),
    .overlap        (overlap),
    .walk_read_taken(walk_read_taken),
    .granted_c1     ({ctrl_c1_q[2].granted, ctrl_c1_q[1].granted, ctrl_c1_q[0].granted}),
    .row_c1         ({data_c1_q[2].row, data_c1_q[1].row, data_c1_q[0].row}),
    .match_c1       (match_c1),
    .write_c0_c1    (meta_fwd_c1_q),
    .half_write_c1  (half_write_c1)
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
    .s1_allowed    (s1_allowed),
    .s1_named_way  (s1_op_q.entry.way),
    .s1_id         (s1_id),
    .stale_o       (stale_o),
    .pending_i     (pending_i),
    .landing_meta_i(landing_meta_i),
    .landed_meta_i (landed_meta_i),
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
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .nru_touch_i(nru_touch_i),
    .nru_q      (nru_q)
);

bind hlv_train_queue hlv_cover_queue #(
    .Cfg(Cfg)
) u_cover (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (push_i),
    .count_q(count_q)
);

bind hlv_ctx hlv_cover_ctx u_cover (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .sharing_pending (sharing_pending),
    .partition_active(partition_active)
);
