// Property modules bound into the units for simulation

bind mdl_mshr mdl_mshr_props #(
    .MSHR_ENTRIES   (MSHR_ENTRIES),
    .ONESHOT_ENTRIES(ONESHOT_ENTRIES)
) u_mshr_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .cfg_i         (cfg_i),
    .miss_req_i    (miss_req_i),
    .miss_cancel_i (miss_cancel_i),
    .miss_rsp_o    (miss_rsp_o),
    .port_id_search(port_id_search),
    .port_wb_hit   (port_wb_hit),
    .m_s3_i        (m_s3_i),
    .lane_line_q   (lane_line_q),
    .beat_arrive_i (beat_arrive_i),
    .beat_taken_i  (beat_taken_i),
    .beat_held_i   (beat_held_i),
    .fill_claim_i  (fill_claim_i),
    .entry_q       (entry_q),
    .take          (take),
    .reclaim       (reclaim),
    .decide_rsp    (decide_rsp),
    .oneshot_valid (oneshot_valid),
    .oneshot_line  (oneshot_line)
);

bind mdl_link mdl_link_props u_link_props (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .watch_id_i      ('0),
    .req_valid_o     (req_valid_o),
    .req_ready_i     (req_ready_i),
    .req_o           (req_o),
    .req_credit_i    (req_credit_i),
    .rsp_valid_i     (rsp_valid_i),
    .rsp_ready_o     (rsp_ready_o),
    .rsp_i           (rsp_i),
    .wd_release_i    (wd_release_i),
    .hdr_take        (hdr_take),
    .alloc_id        (alloc_id),
    .rsp_take        (rsp_take),
    .rsp_q           (rsp_q),
    .ack_take        (ack_take),
    .ack_pop_id      (ack_pop_id),
    .credit_q        (credit_q),
    .rsp_valid_q     (rsp_valid_q),
    .rsp_retired_q   (rsp_retired_q),
    .beat1_expected_q(beat1_expected_q),
    .route_late_q    (route_late_q),
    .rsp_beat1_id_q  (beat1_id_q),
    .late_ack_valid_q(late_ack_valid_q),
    .late_ack_id_q   (late_ack_id_q),
    .retired_q       (u_ids.retired_q)
);

bind mdl_link_ids mdl_link_ids_props u_ids_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .state_q        (state_q),
    .table_now      (table_now),
    .retired_q      (retired_q),
    .late_q         (late_q),
    .released_q     (released_q),
    .untracked_cnt_o(untracked_cnt_o),
    .free_ids_o     (free_ids_o)
);

bind mdl_wb mdl_wb_props u_wb_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .watch_slot_i('0),
    .alloc_i     (alloc_i),
    .release_o   (release_o),
    .busy        (busy),
    .release_gnt (release_gnt),
    .line_q      (line_q)
);

bind mdl_snp mdl_snp_props u_snp_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .watch_sid_i ('0),
    .snp_valid_i (snp_valid_i),
    .snp_ready_o (snp_ready_o),
    .snp_i       (snp_i),
    .snp_credit_o(snp_credit_o),
    .srsp_valid_o(srsp_valid_o),
    .srsp_ready_i(srsp_ready_i),
    .srsp_o      (srsp_o)
);

bind mdl_arr mdl_arr_props #(
    .NUM_SETS(NUM_SETS)
) u_arr_props (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .tag_q  (tag_q),
    .state_q(state_q)
);

bind mdl_l1d mdl_l1d_props u_l1d_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .watch_tag_i    ('0),
    .ld_req_valid_i (ld_req_valid_i),
    .ld_req_ready_o (ld_req_ready_o),
    .ld_req_i       (ld_req_i),
    .ld_resp_valid_o(ld_resp_valid_o),
    .ld_resp_o      (ld_resp_o)
);
