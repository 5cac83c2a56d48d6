// Simulation binding of the placement proof checks.
bind bat_grant_list bat_fv_grant_list_chk u_fv_chk (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .tail_r      (tail_r),
    .head_r      (head_r),
    .rd_ptr_r    (rd_ptr_r),
    .count_r     (count_r),
    .unread_r    (unread_r),
    .rd_pending_r(rd_pending_r),
    .out_valid_r (out_valid_r)
);

bind bat_grant bat_fv_grant_chk #(
    .DRAIN    (DRAIN_TQ),
    .DISC_SPAN(DISC_SPAN_TQ)
) u_fv_chk (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_cfg            (i_cfg),
    .i_now            (i_now),
    .accept           (accept),
    .req              (req),
    .i_llid_rate_1g   (i_llid_rate_1g),
    .s1_valid_r       (s1_valid_r),
    .s1_flush_r       (s1_flush_r),
    .s1_close_r       (s1_close_r),
    .s2_valid_r       (s2_valid_r),
    .s2_flush_r       (s2_flush_r),
    .s2_close_r       (s2_close_r),
    .s2_place         (s2_place),
    .s2_earliest_r    (s2_earliest_r),
    .s2_span_stop_r   (s2_span_stop_r),
    .s2_span_free_r   (s2_span_free_r),
    .next_free_r      (next_free_r),
    .unit_prev_valid_r(prev_valid_r),
    .unit_prev_end_r  (prev_end_r),
    .s3_append        (s3_append),
    .s3_entry         (s3_entry),
    .gate_push        (gate_push),
    .list_credit_r    (list_credit_r),
    .list_count       (list_count),
    .gate_credit_r    (gate_credit_r),
    .gate_level       (gate_level),
    .group_open_r     (group_open_r),
    .group_count_r    (group_count_r)
);
