// ============================================================================
// dt_cdc_bfly.v : one registered radix-2 butterfly level
// ============================================================================
module dt_cdc_bfly (
    clk,
    bfly_in,
    bfly_out
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  parameter integer SPAN = 1;
  parameter integer IN_W = 16;
  parameter integer ROT = 0;
  parameter integer ROT_SIZE = 4;
  parameter integer ROT_LO = 0;
  parameter integer ROT_HI = 0;
  `include "dt_params.vh"

  localparam integer OUT_W = IN_W + 1;

  // Rotation of the lower input before the sum and difference
  localparam integer ROT_NONE = 0;
  localparam integer ROT_MJ = 1;
  localparam integer ROT_PJ = 2;

  input wire clk;
  input wire [DT_NFFT*2*IN_W-1:0] bfly_in;
  output wire [DT_NFFT*2*OUT_W-1:0] bfly_out;

  genvar pair;
  generate
    for (pair = 0; pair < DT_NFFT / 2; pair = pair + 1) begin : g_pair
      localparam integer TOP = (pair / SPAN) * 2 * SPAN + (pair % SPAN);
      localparam integer BOT = TOP + SPAN;
      localparam integer MODE = ((TOP % ROT_SIZE) >= ROT_LO && (TOP % ROT_SIZE) < ROT_HI) ? ROT : ROT_NONE;

      wire signed [ IN_W-1:0] a_re = bfly_in[TOP*2*IN_W+:IN_W];
      wire signed [ IN_W-1:0] a_im = bfly_in[TOP*2*IN_W+IN_W+:IN_W];
      wire signed [ IN_W-1:0] b_re = bfly_in[BOT*2*IN_W+:IN_W];
      wire signed [ IN_W-1:0] b_im = bfly_in[BOT*2*IN_W+IN_W+:IN_W];

      reg signed  [OUT_W-1:0] sum_re_q;
      reg signed  [OUT_W-1:0] sum_im_q;
      reg signed  [OUT_W-1:0] dif_re_q;
      reg signed  [OUT_W-1:0] dif_im_q;

      if (MODE == ROT_MJ) begin : g_mj
        always @(posedge clk) begin
          sum_re_q <= a_re + b_im;
          sum_im_q <= a_im - b_re;
          dif_re_q <= a_re - b_im;
          dif_im_q <= a_im + b_re;
        end
      end else if (MODE == ROT_PJ) begin : g_pj
        always @(posedge clk) begin
          sum_re_q <= a_re - b_im;
          sum_im_q <= a_im + b_re;
          dif_re_q <= a_re + b_im;
          dif_im_q <= a_im - b_re;
        end
      end else begin : g_plain
        always @(posedge clk) begin
          sum_re_q <= a_re + b_re;
          sum_im_q <= a_im + b_im;
          dif_re_q <= a_re - b_re;
          dif_im_q <= a_im - b_im;
        end
      end

      assign bfly_out[TOP*2*OUT_W+:OUT_W]       = sum_re_q;
      assign bfly_out[TOP*2*OUT_W+OUT_W+:OUT_W] = sum_im_q;
      assign bfly_out[BOT*2*OUT_W+:OUT_W]       = dif_re_q;
      assign bfly_out[BOT*2*OUT_W+OUT_W+:OUT_W] = dif_im_q;
    end
  endgenerate

endmodule
