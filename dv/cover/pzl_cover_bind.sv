bind pzl_ingress pzl_cover_ingress u_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_hdr_valid     (i_hdr_valid),
    .i_hdr_ready     (o_hdr_ready),
    .i_credits       (o_credits),
    .i_ctrl_req_valid(i_ctrl_req_valid)
);

bind pzl_parser pzl_cover_parser u_cover (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_done   (last_pkt && !reenter),
    .i_err    (final_err),
    .i_reentry(reentry_take)
);

bind pzl_stage_decode pzl_cover_flip u_cover (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_flip (o_flip),
    .i_pkt  (in_slot.kind == SLOT_PKT)
);

bind pzl_ternary pzl_cover_ternary #(
    .PAIRS(PAIRS),
    .PARTS(TERN_PARTS)
) u_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_look         (i_look),
    .i_chained      (i_chained),
    .i_even_match   (even_match),
    .i_odd_match    (odd_match),
    .i_ctrl_write   (i_ctrl && i_ctrl_write),
    .i_look_m3      (step_r[POS_ENC].look),
    .i_chained_m3   (chained_r),
    .i_even_match_m3(even_match_r),
    .i_odd_match_m3 (odd_match_r),
    .i_region_m3    (region_m3)
);

bind pzl_exact pzl_cover_exact u_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_look     (i_look),
    .i_way_write(i_way_ctrl && i_way_write),
    .i_way_clear(i_way_ctrl && i_way_clear),
    .i_matches  (match_r)
);

bind pzl_select pzl_cover_select u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_look      (i_look),
    .i_desc_valid(i_desc_valid),
    .i_size      (i_desc[SEL_DESC_SIZE_LSB+:SEL_SIZE_W]),
    .i_hit       (o_hit),
    .i_choice    (o_choice)
);

bind pzl_salu pzl_cover_salu u_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_pkt          (i_pkt),
    .i_index        (i_index),
    .i_ctrl_write   (i_ctrl_write),
    .i_ctrl_read    (i_ctrl_read),
    .i_ctrl_clear   (i_ctrl_clear),
    .i_row_in_flight((near_hit_p5 && pkt_p6_r) || far_hit_p5)
);

bind pzl_counter pzl_cover_counter u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_pkt       (i_pkt),
    .i_index     (i_index),
    .i_ctrl_read (i_ctrl_read),
    .i_ctrl_clear(i_ctrl_clear),
    .i_ctrl_row  (i_ctrl_row)
);

bind pzl_meter pzl_cover_meter u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_pkt        (i_pkt),
    .i_index      (i_index),
    .i_color_valid(o_color_valid),
    .i_color      (o_color)
);

bind pzl_digest pzl_cover_digest u_cover (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_drop  (o_drop),
    .i_tvalid(o_axis_tvalid),
    .i_tready(i_axis_tready)
);
