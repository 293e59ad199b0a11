// ============================================================================
// dt_cdc_rot_sat_prop.sv : twiddle rotations saturate, never wrap
// ============================================================================
module dt_cdc_rot_sat_prop (
    clk,
    fwd_in,
    inv_in
);
  localparam integer P = 4;
  localparam integer SIZE = 16;
  localparam integer IN_W = 18;
  localparam integer FRAME_LEN = 256;
  localparam integer TRAIN_LEN = 16;
  localparam integer PILOT_GAP = 8;
  `include "dt_params.vh"
  `include "dt_cdc.vh"
  `include "dt_cdc_twiddle.vh"

  localparam integer QTR = SIZE / 4;
  localparam integer REF_W = 40;
  localparam signed [REF_W-1:0] MAX = (64'sd1 <<< (DT_CDC_W - 1)) - 1;
  localparam signed [REF_W-1:0] MIN = -(64'sd1 <<< (DT_CDC_W - 1));

  input wire clk;
  input wire [DT_NFFT*2*IN_W-1:0] fwd_in;
  input wire [DT_NFFT*2*IN_W-1:0] inv_in;

  wire [DT_NFFT*2*DT_CDC_W-1:0] fwd_out;
  wire [DT_NFFT*2*DT_CDC_W-1:0] inv_out;

  // ==========================================================================
  // Rotations under proof
  // ==========================================================================
  dt_cdc_rot #(
      .P        (P),
      .FRAME_LEN(256),
      .TRAIN_LEN(16),
      .PILOT_GAP(8),
      .SIZE     (SIZE),
      .IN_W     (IN_W),
      .CONJ     (0)
  ) u_fwd (
      .clk    (clk),
      .rot_in (fwd_in),
      .rot_out(fwd_out)
  );

  dt_cdc_rot #(
      .P        (P),
      .FRAME_LEN(256),
      .TRAIN_LEN(16),
      .PILOT_GAP(8),
      .SIZE     (SIZE),
      .IN_W     (IN_W),
      .CONJ     (1)
  ) u_inv (
      .clk    (clk),
      .rot_in (inv_in),
      .rot_out(inv_out)
  );

  // ==========================================================================
  // Reference
  // ==========================================================================
  // Each product is formed at full width, rounded half up at the stage's
  // shift and clamped by comparison, then compared with the registered
  // output one clock later.
  function signed [DT_CDC_W-1:0] clamp;
    input signed [REF_W-1:0] value;
    begin
      if (value > MAX) clamp = MAX[DT_CDC_W-1:0];
      else if (value < MIN) clamp = MIN[DT_CDC_W-1:0];
      else clamp = value[DT_CDC_W-1:0];
    end
  endfunction

  reg [DT_NFFT*2*DT_CDC_W-1:0] fwd_ref;
  reg [DT_NFFT*2*DT_CDC_W-1:0] inv_ref;
  reg checked;

  initial checked = 1'b0;

  genvar pos;
  generate
    for (pos = 0; pos < DT_NFFT; pos = pos + 1) begin : g_ref
      localparam integer QUARTER = (pos % SIZE) / QTR;
      localparam integer INDEX = pos % QTR;
      localparam integer RANK = ((QUARTER % 2) * 2) + (QUARTER / 2);
      localparam integer EXPO = INDEX * RANK * (256 / SIZE);
      localparam [2*DT_CDC_TW_W-1:0] TW = dt_cdc_twiddle(EXPO);
      localparam signed [REF_W-1:0] C = $signed(TW[DT_CDC_TW_W-1:0]);
      localparam signed [REF_W-1:0] S = $signed(TW[2*DT_CDC_TW_W-1:DT_CDC_TW_W]);

      wire signed [REF_W-1:0] f_re = $signed(fwd_in[pos*2*IN_W+:IN_W]);
      wire signed [REF_W-1:0] f_im = $signed(fwd_in[pos*2*IN_W+IN_W+:IN_W]);
      wire signed [REF_W-1:0] i_re = $signed(inv_in[pos*2*IN_W+:IN_W]);
      wire signed [REF_W-1:0] i_im = $signed(inv_in[pos*2*IN_W+IN_W+:IN_W]);

      // Forward stages scale by 1/4 as well, inverse stages do not
      wire signed [REF_W-1:0] fr = (f_re * C - f_im * S + (40'sd1 <<< 13)) >>> 14;
      wire signed [REF_W-1:0] fi = (f_re * S + f_im * C + (40'sd1 <<< 13)) >>> 14;
      wire signed [REF_W-1:0] ir = (i_re * C + i_im * S + (40'sd1 <<< 11)) >>> 12;
      wire signed [REF_W-1:0] ii = (i_im * C - i_re * S + (40'sd1 <<< 11)) >>> 12;

      always @(posedge clk) begin
        fwd_ref[pos*2*DT_CDC_W+:DT_CDC_W] <= clamp(fr);
        fwd_ref[pos*2*DT_CDC_W+DT_CDC_W+:DT_CDC_W] <= clamp(fi);
        inv_ref[pos*2*DT_CDC_W+:DT_CDC_W] <= clamp(ir);
        inv_ref[pos*2*DT_CDC_W+DT_CDC_W+:DT_CDC_W] <= clamp(ii);
      end
    end
  endgenerate

  always @(posedge clk) checked <= 1'b1;

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(posedge clk) begin
    if (checked) begin
      a_fwd_clamp : assert (fwd_out == fwd_ref);
      a_inv_clamp : assert (inv_out == inv_ref);
    end
  end

endmodule
