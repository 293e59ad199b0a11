// ============================================================================
// dt_cdc_fft.v : pipelined radix-2^2 forward FFT, bit-reversed output
// ============================================================================
module dt_cdc_fft (
    clk,
    rst_n,
    fft_in_valid,
    fft_in,
    fft_out_valid,
    fft_out
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_cdc.vh"

  input wire clk;
  input wire rst_n;
  input wire fft_in_valid;
  input wire [DT_NFFT*2*DT_CDC_W-1:0] fft_in;
  output wire fft_out_valid;
  output wire [DT_NFFT*2*DT_CDC_VW-1:0] fft_out;

  // Group inputs
  wire [DT_NFFT*2*DT_CDC_W-1:0] grp_data[0:DT_CDC_NGRP-1];

  assign grp_data[0] = fft_in;

  genvar grp;
  generate
    for (grp = 0; grp < DT_CDC_NGRP; grp = grp + 1) begin : g_grp
      localparam integer SIZE = DT_NFFT >> (2 * grp);
      localparam integer QTR = SIZE / 4;

      if (SIZE == 2) begin : g_r2
        dt_cdc_bfly #(
            .P        (P),
            .FRAME_LEN(FRAME_LEN),
            .TRAIN_LEN(TRAIN_LEN),
            .PILOT_GAP(PILOT_GAP),
            .SPAN     (1),
            .IN_W     (DT_CDC_W)
        ) u_lvl (
            .clk     (clk),
            .bfly_in (grp_data[grp]),
            .bfly_out(fft_out)
        );
      end else begin : g_r22
        wire [DT_NFFT*2*(DT_CDC_W+1)-1:0] lvl_a;
        wire [DT_NFFT*2*(DT_CDC_W+2)-1:0] lvl_b;

        dt_cdc_bfly #(
            .P        (P),
            .FRAME_LEN(FRAME_LEN),
            .TRAIN_LEN(TRAIN_LEN),
            .PILOT_GAP(PILOT_GAP),
            .SPAN     (2 * QTR),
            .IN_W     (DT_CDC_W)
        ) u_lvl_a (
            .clk     (clk),
            .bfly_in (grp_data[grp]),
            .bfly_out(lvl_a)
        );

        // Lower input of the third quarter takes -j
        dt_cdc_bfly #(
            .P        (P),
            .FRAME_LEN(FRAME_LEN),
            .TRAIN_LEN(TRAIN_LEN),
            .PILOT_GAP(PILOT_GAP),
            .SPAN     (QTR),
            .IN_W     (DT_CDC_W + 1),
            .ROT      (1),
            .ROT_SIZE (SIZE),
            .ROT_LO   (2 * QTR),
            .ROT_HI   (3 * QTR)
        ) u_lvl_b (
            .clk     (clk),
            .bfly_in (lvl_a),
            .bfly_out(lvl_b)
        );

        if (grp < DT_CDC_NGRP - 1) begin : g_tw
          dt_cdc_rot #(
              .P        (P),
              .FRAME_LEN(FRAME_LEN),
              .TRAIN_LEN(TRAIN_LEN),
              .PILOT_GAP(PILOT_GAP),
              .SIZE     (SIZE),
              .IN_W     (DT_CDC_W + 2),
              .CONJ     (0)
          ) u_rot (
              .clk    (clk),
              .rot_in (lvl_b),
              .rot_out(grp_data[grp+1])
          );
        end else begin : g_last
          assign fft_out = lvl_b;
        end
      end
    end
  endgenerate

  // Valid pipeline
  reg [DT_CDC_NSTAGE-1:0] vld_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_q <= {DT_CDC_NSTAGE{1'b0}};
    end else begin
      vld_q <= {vld_q[DT_CDC_NSTAGE-2:0], fft_in_valid};
    end
  end

  assign fft_out_valid = vld_q[DT_CDC_NSTAGE-1];

endmodule
