// ============================================================================
// dt_cde_sat_bind.sv : saturation properties bound for the proof at P = 4
// ============================================================================
// The bins, entries and candidates are named one by one, so this file holds
// for the three band-edge bins of P = 4 only.
bind dt_cde_tone dt_sat_prop #(
    .NUM    (24),
    .IN_W   (WIDE_W),
    .OUT_W  (CDE_S_W),
    .SHIFT  (CDE_S_SHIFT),
    .LATENCY(1),
    .SETTLE (3)
) u_tone_sat_prop (
    .clk     (clk),
    .active  (1'b1),
    .enable  (1'b1),
    .sat_wide({g_bin[2].g_ent[3].sum_im, g_bin[2].g_ent[3].sum_re, g_bin[2].g_ent[2].sum_im,
               g_bin[2].g_ent[2].sum_re, g_bin[2].g_ent[1].sum_im, g_bin[2].g_ent[1].sum_re,
               g_bin[2].g_ent[0].sum_im, g_bin[2].g_ent[0].sum_re, g_bin[1].g_ent[3].sum_im,
               g_bin[1].g_ent[3].sum_re, g_bin[1].g_ent[2].sum_im, g_bin[1].g_ent[2].sum_re,
               g_bin[1].g_ent[1].sum_im, g_bin[1].g_ent[1].sum_re, g_bin[1].g_ent[0].sum_im,
               g_bin[1].g_ent[0].sum_re, g_bin[0].g_ent[3].sum_im, g_bin[0].g_ent[3].sum_re,
               g_bin[0].g_ent[2].sum_im, g_bin[0].g_ent[2].sum_re, g_bin[0].g_ent[1].sum_im,
               g_bin[0].g_ent[1].sum_re, g_bin[0].g_ent[0].sum_im, g_bin[0].g_ent[0].sum_re}),
    .sat_out ({g_bin[2].g_ent[3].w_im_q, g_bin[2].g_ent[3].w_re_q, g_bin[2].g_ent[2].w_im_q,
               g_bin[2].g_ent[2].w_re_q, g_bin[2].g_ent[1].w_im_q, g_bin[2].g_ent[1].w_re_q,
               g_bin[2].g_ent[0].w_im_q, g_bin[2].g_ent[0].w_re_q, g_bin[1].g_ent[3].w_im_q,
               g_bin[1].g_ent[3].w_re_q, g_bin[1].g_ent[2].w_im_q, g_bin[1].g_ent[2].w_re_q,
               g_bin[1].g_ent[1].w_im_q, g_bin[1].g_ent[1].w_re_q, g_bin[1].g_ent[0].w_im_q,
               g_bin[1].g_ent[0].w_re_q, g_bin[0].g_ent[3].w_im_q, g_bin[0].g_ent[3].w_re_q,
               g_bin[0].g_ent[2].w_im_q, g_bin[0].g_ent[2].w_re_q, g_bin[0].g_ent[1].w_im_q,
               g_bin[0].g_ent[1].w_re_q, g_bin[0].g_ent[0].w_im_q, g_bin[0].g_ent[0].w_re_q})
);

// The rounding of the candidate sums has no clamp, so the sums must stay
// inside the range
bind dt_cde dt_sat_prop #(
    .NUM     (32),
    .IN_W    (A_FULL_W),
    .OUT_W   (CDE_A_W),
    .SHIFT   (CDE_A_SHIFT),
    .ROUND   (1 << (CDE_A_SHIFT - 1)),
    .LATENCY (1),
    .SETTLE  (4),
    .IN_RANGE(1)
) u_round_sat_prop (
    .clk     (clk),
    .active  (1'b1),
    .enable  (1'b1),
    .sat_wide({g_cand[3].g_ent[3].a_im, g_cand[3].g_ent[3].a_re, g_cand[3].g_ent[2].a_im,
               g_cand[3].g_ent[2].a_re, g_cand[3].g_ent[1].a_im, g_cand[3].g_ent[1].a_re,
               g_cand[3].g_ent[0].a_im, g_cand[3].g_ent[0].a_re, g_cand[2].g_ent[3].a_im,
               g_cand[2].g_ent[3].a_re, g_cand[2].g_ent[2].a_im, g_cand[2].g_ent[2].a_re,
               g_cand[2].g_ent[1].a_im, g_cand[2].g_ent[1].a_re, g_cand[2].g_ent[0].a_im,
               g_cand[2].g_ent[0].a_re, g_cand[1].g_ent[3].a_im, g_cand[1].g_ent[3].a_re,
               g_cand[1].g_ent[2].a_im, g_cand[1].g_ent[2].a_re, g_cand[1].g_ent[1].a_im,
               g_cand[1].g_ent[1].a_re, g_cand[1].g_ent[0].a_im, g_cand[1].g_ent[0].a_re,
               g_cand[0].g_ent[3].a_im, g_cand[0].g_ent[3].a_re, g_cand[0].g_ent[2].a_im,
               g_cand[0].g_ent[2].a_re, g_cand[0].g_ent[1].a_im, g_cand[0].g_ent[1].a_re,
               g_cand[0].g_ent[0].a_im, g_cand[0].g_ent[0].a_re}),
    .sat_out ({g_cand[3].g_ent[3].a_rnd_im_q, g_cand[3].g_ent[3].a_rnd_re_q,
               g_cand[3].g_ent[2].a_rnd_im_q, g_cand[3].g_ent[2].a_rnd_re_q,
               g_cand[3].g_ent[1].a_rnd_im_q, g_cand[3].g_ent[1].a_rnd_re_q,
               g_cand[3].g_ent[0].a_rnd_im_q, g_cand[3].g_ent[0].a_rnd_re_q,
               g_cand[2].g_ent[3].a_rnd_im_q, g_cand[2].g_ent[3].a_rnd_re_q,
               g_cand[2].g_ent[2].a_rnd_im_q, g_cand[2].g_ent[2].a_rnd_re_q,
               g_cand[2].g_ent[1].a_rnd_im_q, g_cand[2].g_ent[1].a_rnd_re_q,
               g_cand[2].g_ent[0].a_rnd_im_q, g_cand[2].g_ent[0].a_rnd_re_q,
               g_cand[1].g_ent[3].a_rnd_im_q, g_cand[1].g_ent[3].a_rnd_re_q,
               g_cand[1].g_ent[2].a_rnd_im_q, g_cand[1].g_ent[2].a_rnd_re_q,
               g_cand[1].g_ent[1].a_rnd_im_q, g_cand[1].g_ent[1].a_rnd_re_q,
               g_cand[1].g_ent[0].a_rnd_im_q, g_cand[1].g_ent[0].a_rnd_re_q,
               g_cand[0].g_ent[3].a_rnd_im_q, g_cand[0].g_ent[3].a_rnd_re_q,
               g_cand[0].g_ent[2].a_rnd_im_q, g_cand[0].g_ent[2].a_rnd_re_q,
               g_cand[0].g_ent[1].a_rnd_im_q, g_cand[0].g_ent[1].a_rnd_re_q,
               g_cand[0].g_ent[0].a_rnd_im_q, g_cand[0].g_ent[0].a_rnd_re_q})
);

// The CD value in ps/nm, whose clamp arms the scan range never reaches
bind dt_cde dt_sat_prop #(
    .NUM     (1),
    .IN_W    (CD_FULL_W),
    .OUT_W   (DT_CD_W),
    .SHIFT   (4),
    .IN_RANGE(1)
) u_cd_sat_prop (
    .clk     (clk),
    .active  (1'b1),
    .enable  (1'b1),
    .sat_wide(cd_full),
    .sat_out (cd_value)
);
