// Formal property checkers bound into the design

// The checkers keep their default payload types, which are the ones the
// design uses, because a bind may only name types visible where it is written.

bind iol_ingress iol_ingress_sva #(
    .Cfg(Cfg)
) u_ingress_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .s_sym_tvalid_i(s_sym_tvalid_i),
    .s_sym_tready_i(s_sym_tready_o),
    .s_sym_tdata_i (s_sym_tdata_i),
    .s_sym_tkeep_i (s_sym_tkeep_i),
    .s_sym_tlast_i (s_sym_tlast_i),
    .s_sym_tuser_i (s_sym_tuser_i),
    .profiles_i    (profiles_i),
    .bank_active_i (bank_active_i),
    .swap_apply_i  (swap_apply_o),
    .group_valid_i (group_valid_o),
    .group_ready_i (group_ready_i),
    .group_i       (group_o),
    .head_valid_i  (head_valid),
    .head_count_i  (head.count),
    .position_i    (position_q),
    .next_valid_i  (next_valid),
    .next_count_i  (next.count)
);

bind iol_sched iol_sched_sva #(
    .Cfg(Cfg)
) u_sched_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .group_valid_i  (group_valid_i),
    .group_ready_i  (group_ready_o),
    .group_i        (group_i),
    .slot_i         (slot_o),
    .credit_return_i(credit_return_i),
    .credit_count_i (credit_q),
    .seq_next_i     (seq_q)
);

bind iol_top iol_order_sva #(
    .Cfg(Cfg)
) u_order_sva (
    .clk_i         (clk),
    .rst_ni        (rst_sync_n),
    .slot_tag_i    (slot.tag),
    .delay_tags_i  (u_tag_delay.g_pipe.stage_q),
    .fold_tags_i   (u_fold.tag_q),
    .fold_i        (fold),
    .single_valid_i(u_fold.single_valid),
    .multi_valid_i (u_fold.multi_valid),
    .seq_next_i    (u_sched.seq_q),
    .gap_i         (u_sched.gap_q)
);

bind iol_post iol_post_sva #(
    .Cfg(Cfg)
) u_post_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .fold_i         (fold_i),
    .m_llr_tvalid_i (m_llr_tvalid_o),
    .m_llr_tready_i (m_llr_tready_i),
    .m_llr_tkeep_i  (m_llr_tkeep_o),
    .m_llr_tlast_i  (m_llr_tlast_o),
    .m_llr_tuser_i  (m_llr_tuser_o),
    .credit_return_i(credit_return_o),
    .stat_i         (stat_o),
    .llr_valid_i    (llr_valid_q),
    .llr_count_i    (llr_result_q.llr_count),
    .llr_last_i     (llr_result_q.last),
    .llr_credits_i  (llr_result_q.credits),
    .fill_i         (fill_q),
    .value_valid_i  (value_valid_q),
    .value_credits_i(value_result_q.credits),
    .value_push_i   (beat_push_d),
    .round_valid_i  (round_valid_q),
    .round_return_i (round_return_q),
    .round_push_i   (round_push_q),
    .pack_push_i    (pack_push_q),
    .pack_return_i  (pack_return_q),
    .fifo_level_i   (u_fifo.level),
    .fifo_push_i    (fifo_push),
    .fifo_pop_i     (fifo_pop),
    .fifo_valid_i   (fifo_valid),
    .out_valid_i    (out_valid_q)
);

bind iol_top iol_flow_sva #(
    .Cfg(Cfg)
) u_flow_sva (
    .clk_i         (clk),
    .rst_ni        (rst_sync_n),
    .group_valid_i (u_sched.group_valid_i),
    .group_ready_i (u_sched.group_ready_o),
    .group_i       (u_sched.group_i),
    .m_llr_tvalid_i(m_axis_llr_tvalid),
    .m_llr_tready_i(m_axis_llr_tready),
    .out_count_i   (u_post.out_count_q),
    .credit_count_i(u_sched.credit_q)
);
