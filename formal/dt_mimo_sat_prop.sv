// ============================================================================
// dt_mimo_sat_prop.sv : filter outputs saturate, never wrap
// ============================================================================
module dt_mimo_sat_prop #(
    parameter integer P     = 4,
    parameter integer ACC_W = 28,
    parameter integer FRAC  = 10,
    parameter integer SYM_W = 10
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    s3_valid,
    input wire signed [ACC_W-1:0] s3_re     [2*P],
    input wire signed [ACC_W-1:0] s3_im     [2*P],
    input wire [   P*2*SYM_W-1:0] mimo_x,
    input wire [   P*2*SYM_W-1:0] mimo_y
);

  localparam signed [63:0] SYM_MAX = (64'sd1 <<< (SYM_W - 1)) - 1;
  localparam signed [63:0] SYM_MIN = -(64'sd1 <<< (SYM_W - 1));

  // Rounded half up, then clamped by comparison
  reg [2*P*2*SYM_W-1:0] expected;
  reg signed [63:0] value;
  integer q;
  integer part;

  always @(*) begin
    expected = {2 * P * 2 * SYM_W{1'b0}};
    for (q = 0; q < 2 * P; q = q + 1) begin
      for (part = 0; part < 2; part = part + 1) begin
        value = (part == 0) ? s3_re[q] : s3_im[q];
        value = (value + (64'sd1 <<< (FRAC - 1))) >>> FRAC;
        if (value > SYM_MAX) value = SYM_MAX;
        if (value < SYM_MIN) value = SYM_MIN;
        expected[(2*q+part)*SYM_W+:SYM_W] = value[SYM_W-1:0];
      end
    end
  end

  // Previous clock
  reg [1:0]             settle;
  reg                   s3_valid_q;
  reg [2*P*2*SYM_W-1:0] expected_q;

  // The sums have no reset, so the check starts once they have been loaded
  // from the products at least once
  initial settle = 2'd0;

  always @(posedge clk) begin
    if (!rst_n) settle <= 2'd0;
    else if (settle != 2'd2) settle <= settle + 2'd1;
    s3_valid_q <= s3_valid;
    expected_q <= expected;
  end

  always @(posedge clk) begin
    if (settle == 2'd2 && rst_n && s3_valid_q)
      a_sat_no_wrap : assert ({mimo_y, mimo_x} == expected_q);
  end

endmodule

bind dt_mimo dt_mimo_sat_prop #(
    .P    (P),
    .ACC_W(DT_MIMO_ACC_W),
    .FRAC (DT_TAP_FRAC),
    .SYM_W(DT_SYM_W)
) u_mimo_sat_prop (
    .clk     (clk),
    .rst_n   (rst_n),
    .s3_valid(s3_valid),
    .s3_re   (s3_re),
    .s3_im   (s3_im),
    .mimo_x  (mimo_x),
    .mimo_y  (mimo_y)
);
