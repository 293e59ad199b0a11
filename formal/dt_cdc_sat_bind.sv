// ============================================================================
// dt_cdc_sat_bind.sv : saturation checkers bound for the proof
// ============================================================================
bind dt_cdc dt_cdc_sat_chk #(
    .NUM  (2 * DT_NFFT * 2),
    .IN_W (BMUL_WIDE_W),
    .OUT_W(DT_CDC_W)
) u_bmul_sat_chk (
    .clk     (clk),
    .sat_wide(bmul_wide),
    .sat_out (bmul_sat)
);

bind dt_cdc dt_cdc_sat_chk #(
    .NUM  (2 * 2 * DT_NEDGE * 2),
    .IN_W (RAW_WIDE_W),
    .OUT_W(DT_BIN_W)
) u_raw_sat_chk (
    .clk     (clk),
    .sat_wide(raw_wide),
    .sat_out (raw_sat)
);

bind dt_cdc dt_cdc_sat_chk #(
    .NUM  (2 * DT_NSMP * 2),
    .IN_W (OUT_WIDE_W),
    .OUT_W(DT_SMP_W)
) u_out_sat_chk (
    .clk     (clk),
    .sat_wide(out_wide),
    .sat_out (out_sat)
);

bind dt_cdc_rot dt_cdc_sat_chk #(
    .NUM  (DT_NFFT * 2),
    .IN_W (WIDE_W),
    .OUT_W(DT_CDC_W)
) u_rot_sat_chk (
    .clk     (clk),
    .sat_wide(rot_wide),
    .sat_out (rot_sat)
);
