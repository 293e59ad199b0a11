// ============================================================================
// dt_cdc_ifft.v : pipelined radix-2^2 inverse FFT, bit-reversed input
// ============================================================================
module dt_cdc_ifft (
    clk,
    rst_n,
    ifft_in_valid,
    ifft_in,
    ifft_out_valid,
    ifft_out
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_cdc.vh"

  localparam integer OUT_W = DT_CDC_W + 2;

  input wire clk;
  input wire rst_n;
  input wire ifft_in_valid;
  input wire [DT_NFFT*2*DT_CDC_W-1:0] ifft_in;
  output wire ifft_out_valid;
  output wire [DT_NFFT*2*OUT_W-1:0] ifft_out;

  // Group results in processing order, smallest block first
  wire [DT_NFFT*2*OUT_W-1:0] grp_res[0:DT_CDC_NGRP-1];

  genvar step;
  genvar pos;
  generate
    for (step = 0; step < DT_CDC_NGRP; step = step + 1) begin : g_step
      localparam integer SIZE = DT_NFFT >> (2 * (DT_CDC_NGRP - 1 - step));
      localparam integer QTR = SIZE / 4;

      if (SIZE == 2) begin : g_r2
        wire [DT_NFFT*2*(DT_CDC_W+1)-1:0] lvl;

        dt_cdc_bfly #(
            .P        (P),
            .FRAME_LEN(FRAME_LEN),
            .TRAIN_LEN(TRAIN_LEN),
            .PILOT_GAP(PILOT_GAP),
            .SPAN     (1),
            .IN_W     (DT_CDC_W)
        ) u_lvl (
            .clk     (clk),
            .bfly_in (ifft_in),
            .bfly_out(lvl)
        );

        for (pos = 0; pos < 2 * DT_NFFT; pos = pos + 1) begin : g_ext
          assign grp_res[step][pos*OUT_W+:OUT_W] = {
            lvl[pos*(DT_CDC_W+1)+DT_CDC_W], lvl[pos*(DT_CDC_W+1)+:DT_CDC_W+1]
          };
        end
      end else begin : g_r22
        wire [DT_NFFT*2*DT_CDC_W-1:0] grp_in;
        wire [DT_NFFT*2*(DT_CDC_W+1)-1:0] lvl_b;

        if (step == 0) begin : g_first
          assign grp_in = ifft_in;
        end else begin : g_tw
          dt_cdc_rot #(
              .P        (P),
              .FRAME_LEN(FRAME_LEN),
              .TRAIN_LEN(TRAIN_LEN),
              .PILOT_GAP(PILOT_GAP),
              .SIZE     (SIZE),
              .IN_W     (OUT_W),
              .CONJ     (1)
          ) u_rot (
              .clk    (clk),
              .rot_in (grp_res[step-1]),
              .rot_out(grp_in)
          );
        end

        dt_cdc_bfly #(
            .P        (P),
            .FRAME_LEN(FRAME_LEN),
            .TRAIN_LEN(TRAIN_LEN),
            .PILOT_GAP(PILOT_GAP),
            .SPAN     (QTR),
            .IN_W     (DT_CDC_W)
        ) u_lvl_b (
            .clk     (clk),
            .bfly_in (grp_in),
            .bfly_out(lvl_b)
        );

        // Lower input of the second quarter takes +j
        dt_cdc_bfly #(
            .P        (P),
            .FRAME_LEN(FRAME_LEN),
            .TRAIN_LEN(TRAIN_LEN),
            .PILOT_GAP(PILOT_GAP),
            .SPAN     (2 * QTR),
            .IN_W     (DT_CDC_W + 1),
            .ROT      (2),
            .ROT_SIZE (SIZE),
            .ROT_LO   (QTR),
            .ROT_HI   (2 * QTR)
        ) u_lvl_a (
            .clk     (clk),
            .bfly_in (lvl_b),
            .bfly_out(grp_res[step])
        );
      end
    end
  endgenerate

  assign ifft_out = grp_res[DT_CDC_NGRP-1];

  // Valid pipeline
  reg [DT_CDC_NSTAGE-1:0] vld_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_q <= {DT_CDC_NSTAGE{1'b0}};
    end else begin
      vld_q <= {vld_q[DT_CDC_NSTAGE-2:0], ifft_in_valid};
    end
  end

  assign ifft_out_valid = vld_q[DT_CDC_NSTAGE-1];

endmodule
