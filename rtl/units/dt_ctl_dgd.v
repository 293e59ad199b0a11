// ============================================================================
// dt_ctl_dgd.v : DGD monitor from the equalizer taps
// ============================================================================
module dt_ctl_dgd (
    clk,
    rst_n,
    dp_rst_n,
    eqa_taps,
    mon_dgd
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_ctl.vh"

  input wire clk;
  input wire rst_n;
  input wire dp_rst_n;
  input wire [DT_TAPS_BUS_W-1:0] eqa_taps;
  output reg [DT_CNT16_W-1:0] mon_dgd;

  // ==========================================================================
  // Schedule
  // ==========================================================================
  reg [DT_CTL_DGD_BLOCK_W-1:0] block_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_q <= {DT_CTL_DGD_BLOCK_W{1'b0}};
    end else if (!dp_rst_n) begin
      block_q <= {DT_CTL_DGD_BLOCK_W{1'b0}};
    end else begin
      block_q <= block_q + 1'b1;
    end
  end

  // ==========================================================================
  // Engine
  // ==========================================================================
  wire                   det_done;
  wire [DT_CNT16_W-1:0]  det_dgd;
  // The engine's delay, curvature and busy flag are used by dt_eqa only
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   det_busy;
  wire [ DT_CENT_W-1:0]  det_delay;
  wire [          15:0]  det_curv;
  /* verilator lint_on UNUSEDSIGNAL */

  dt_eqa_det #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP),
      .WITH_DGD (1)
  ) u_det (
      .clk      (clk),
      .rst_n    (rst_n),
      .det_start(dp_rst_n && block_q == {DT_CTL_DGD_BLOCK_W{1'b0}}),
      .det_abort(!dp_rst_n),
      .det_taps (eqa_taps),
      .det_busy (det_busy),
      .det_done (det_done),
      .det_delay(det_delay),
      .det_curv (det_curv),
      .det_dgd  (det_dgd)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_dgd <= {DT_CNT16_W{1'b0}};
    end else if (!dp_rst_n) begin
      mon_dgd <= {DT_CNT16_W{1'b0}};
    end else if (det_done) begin
      mon_dgd <= det_dgd;
    end
  end

endmodule
