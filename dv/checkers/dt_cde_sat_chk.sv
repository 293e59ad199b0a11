// ============================================================================
// dt_cde_sat_chk.sv : candidate rounding and CD value stay in range
// ============================================================================
module dt_cde_sat_chk #(
    parameter int NCAND    = 4,
    parameter int NENT     = 4,
    parameter int A_FULL_W = 38,
    parameter int A_W      = 24,
    parameter int A_SHIFT  = 14,
    parameter int CD_FULL_W = 23,
    parameter int CD_W     = 16
) (
    input logic                   clk,
    input logic [CD_FULL_W-1:0]   cd_full,
    input logic [     CD_W-1:0]   cd_value
);

  localparam longint A_MAX = (64'sd1 <<< (A_W - 1)) - 1;
  localparam longint A_MIN = -(64'sd1 <<< (A_W - 1));
  localparam longint CD_MAX = (64'sd1 <<< (CD_W - 1)) - 1;
  localparam longint CD_MIN = -(64'sd1 <<< (CD_W - 1));

  function automatic longint rounded(input logic signed [A_FULL_W-1:0] sum);
    return (longint'(sum) + (64'sd1 <<< (A_SHIFT - 1))) >>> A_SHIFT;
  endfunction

  // The sums have no reset
  int age = 0;
  always_ff @(posedge clk) if (age < 4) age <= age + 1;

  genvar c;
  genvar e;
  generate
    for (c = 0; c < NCAND; c++) begin : g_cand
      for (e = 0; e < NENT; e++) begin : g_ent
        a_round_fits :
        assert property (@(posedge clk) age >= 4 |->
            rounded($past(dt_cde.g_cand[c].g_ent[e].a_re)) ==
                longint'(dt_cde.g_cand[c].g_ent[e].a_rnd_re_q) &&
            rounded($past(dt_cde.g_cand[c].g_ent[e].a_im)) ==
                longint'(dt_cde.g_cand[c].g_ent[e].a_rnd_im_q));
      end
    end
  endgenerate

  // The scan range keeps the CD value clear of the 16-bit limits
  a_cd_in_range :
  assert property (@(posedge clk)
      (longint'($signed(cd_full)) >>> 4) <= CD_MAX && (longint'($signed(cd_full)) >>> 4) >= CD_MIN
      && longint'($signed(cd_value)) == (longint'($signed(cd_full)) >>> 4));

endmodule

bind dt_cde dt_cde_sat_chk #(
    .NCAND    (CDE_NCAND),
    .NENT     (CDE_NENT),
    .A_FULL_W (A_FULL_W),
    .A_W      (CDE_A_W),
    .A_SHIFT  (CDE_A_SHIFT),
    .CD_FULL_W(CD_FULL_W),
    .CD_W     (DT_CD_W)
) u_cde_sat_chk (
    .clk     (clk),
    .cd_full (cd_full),
    .cd_value(cd_value)
);
