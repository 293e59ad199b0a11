// ============================================================================
// dt_mimo_chk.sv : bound assertions for dt_mimo
// ============================================================================
module dt_mimo_chk #(
    parameter int P     = 8,
    parameter int LAT   = 4,
    parameter int ACC_W = 28,
    parameter int FRAC  = 10,
    parameter int SYM_W = 10
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   tr_valid,
    input logic                   s3_valid,
    input logic signed [ACC_W-1:0] s3_re[2*P],
    input logic signed [ACC_W-1:0] s3_im[2*P],
    input logic                   mimo_valid,
    input logic [P*2*SYM_W-1:0]   mimo_x,
    input logic [P*2*SYM_W-1:0]   mimo_y
);

  localparam longint SYM_MAX = (64'sd1 <<< (SYM_W - 1)) - 1;
  localparam longint SYM_MIN = -(64'sd1 <<< (SYM_W - 1));

  int unsigned since_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < 1000) since_reset <= since_reset + 1;
  end

  // ==========================================================================
  // Rounding and saturation of the product sums
  // ==========================================================================
  function automatic logic [2*P*2*SYM_W-1:0] expect_out(input logic signed [ACC_W-1:0] re[2*P],
                                                         input logic signed [ACC_W-1:0] im[2*P]);
    logic [2*P*2*SYM_W-1:0] out;
    longint value;
    for (int q = 0; q < 2 * P; q++) begin
      for (int part = 0; part < 2; part++) begin
        value = longint'(part == 0 ? re[q] : im[q]);
        value = (value + (64'sd1 <<< (FRAC - 1))) >>> FRAC;
        if (value > SYM_MAX) value = SYM_MAX;
        if (value < SYM_MIN) value = SYM_MIN;
        out[(2*q+part)*SYM_W+:SYM_W] = value[SYM_W-1:0];
      end
    end
    return out;
  endfunction

  logic [2*P*2*SYM_W-1:0] expected;

  assign expected = expect_out(s3_re, s3_im);

  a_sat_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid |=> {mimo_y, mimo_x} == $past(
      expected
  ));

  // ==========================================================================
  // Latency
  // ==========================================================================
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset >= LAT |-> mimo_valid == $past(tr_valid, LAT));

endmodule

bind dt_mimo dt_mimo_chk #(
    .P    (P),
    .LAT  (DT_LAT_MIMO),
    .ACC_W(DT_MIMO_ACC_W),
    .FRAC (DT_TAP_FRAC),
    .SYM_W(DT_SYM_W)
) u_mimo_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .tr_valid  (tr_valid),
    .s3_valid  (s3_valid),
    .s3_re     (s3_re),
    .s3_im     (s3_im),
    .mimo_valid(mimo_valid),
    .mimo_x    (mimo_x),
    .mimo_y    (mimo_y)
);
