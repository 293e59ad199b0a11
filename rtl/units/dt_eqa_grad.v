// ============================================================================
// dt_eqa_grad.v : error times input and block gradient sums
// ============================================================================
module dt_eqa_grad (
    clk,
    rst_n,
    flush,
    in_valid,
    in_adapt,
    in_err_x,
    in_err_y,
    in_win_x,
    in_win_y,
    in_blk_e,
    grad_valid,
    grad_adapt,
    grad,
    grad_blk_e
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_eq.vh"
  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire in_valid;
  input wire in_adapt;
  input wire [DT_EQA_ERR_BUS_W-1:0] in_err_x;
  input wire [DT_EQA_ERR_BUS_W-1:0] in_err_y;
  input wire [DT_EQ_WIN*DT_CPX_W-1:0] in_win_x;
  input wire [DT_EQ_WIN*DT_CPX_W-1:0] in_win_y;
  input wire [DT_EQA_BLK_E_W-1:0] in_blk_e;
  output reg grad_valid;
  output reg grad_adapt;
  output wire [DT_EQA_NPART*DT_EQA_GRAD_W-1:0] grad;
  output reg [DT_EQA_BLK_E_W-1:0] grad_blk_e;

  localparam integer NCPX = DT_NFILT * DT_NTAP;

  // ==========================================================================
  // Tap gradients
  // ==========================================================================
  // Tap c = f*DT_NTAP + m owns grad elements 2c (real) and 2c + 1 (imaginary).
  // Filter f takes the X error for f < 2 and the X input for even f.
  genvar gc;
  genvar gn;

  generate
    for (gc = 0; gc < NCPX; gc = gc + 1) begin : g_tap
      localparam integer F = gc / DT_NTAP;
      localparam integer M = gc % DT_NTAP;

      wire [P*DT_CPX_W-1:0] tap_smp;

      for (gn = 0; gn < P; gn = gn + 1) begin : g_lane
        localparam integer K = 2 * gn + 1 - M + DT_EQ_HIST;

        assign tap_smp[gn*DT_CPX_W+:DT_CPX_W] = (F % 2 == 0) ? in_win_x[K*DT_CPX_W+:DT_CPX_W] :
            in_win_y[K*DT_CPX_W+:DT_CPX_W];
      end

      dt_eqa_tap #(
          .P        (P),
          .FRAME_LEN(FRAME_LEN),
          .TRAIN_LEN(TRAIN_LEN),
          .PILOT_GAP(PILOT_GAP)
      ) u_tap (
          .clk        (clk),
          .tap_err    ((F < 2) ? in_err_x : in_err_y),
          .tap_smp    (tap_smp),
          .tap_grad_re(grad[2*gc*DT_EQA_GRAD_W+:DT_EQA_GRAD_W]),
          .tap_grad_im(grad[(2*gc+1)*DT_EQA_GRAD_W+:DT_EQA_GRAD_W])
      );
    end
  endgenerate

  // ==========================================================================
  // Block flags and error energy
  // ==========================================================================
  reg                      s4_valid;
  reg                      s4_adapt;
  reg                      s5_valid;
  reg                      s5_adapt;
  reg [DT_EQA_BLK_E_W-1:0] s4_blk_e;
  reg [DT_EQA_BLK_E_W-1:0] s5_blk_e;

  always @(posedge clk) begin
    s4_blk_e   <= in_blk_e;
    s5_blk_e   <= s4_blk_e;
    grad_blk_e <= s5_blk_e;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid   <= 1'b0;
      s4_adapt   <= 1'b0;
      s5_valid   <= 1'b0;
      s5_adapt   <= 1'b0;
      grad_valid <= 1'b0;
      grad_adapt <= 1'b0;
    end else if (flush) begin
      s4_valid   <= 1'b0;
      s4_adapt   <= 1'b0;
      s5_valid   <= 1'b0;
      s5_adapt   <= 1'b0;
      grad_valid <= 1'b0;
      grad_adapt <= 1'b0;
    end else begin
      s4_valid   <= in_valid;
      s4_adapt   <= in_adapt;
      s5_valid   <= s4_valid;
      s5_adapt   <= s4_adapt;
      grad_valid <= s5_valid;
      grad_adapt <= s5_adapt;
    end
  end

endmodule
