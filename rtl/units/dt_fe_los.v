// ============================================================================
// dt_fe_los.v : input power window and loss-of-signal flag
// ============================================================================
module dt_fe_los (
    clk,
    rst_n,
    adc_valid,
    raw_valid,
    raw_bus,
    ctl_fe_los_thresh,
    fe_los,
    fe_power
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_fe.vh"

  input wire clk;
  input wire rst_n;
  input wire adc_valid;
  input wire raw_valid;
  input wire [DT_NLANE_ADC*DT_NSMP*DT_ADC_W-1:0] raw_bus;
  input wire [DT_PWR_W-1:0] ctl_fe_los_thresh;
  output reg fe_los;
  output reg [DT_PWR_W-1:0] fe_power;

  localparam integer NRAW = DT_NLANE_ADC * DT_NSMP;
  localparam integer ACC_W = DT_FE_Q_W + DT_FE_PWR_WIN_W;
  localparam integer PWR_SHIFT = DT_FE_LOG2_NSMP + DT_FE_PWR_WIN_W;
  localparam integer PIPE = DT_FE_PWR_LEVELS + 1;
  localparam [ACC_W-1:0] PWR_MAX = (1 << DT_PWR_W) - 1;

  genvar k;

  // ==========================================================================
  // Squares and word sum
  // ==========================================================================
  reg  [NRAW*DT_FE_SQ_W-1:0] sq_q;
  wire [      DT_FE_Q_W-1:0] word_sum;

  generate
    for (k = 0; k < NRAW; k = k + 1) begin : g_sq
      wire signed [DT_ADC_W-1:0] smp;

      assign smp = raw_bus[k*DT_ADC_W+:DT_ADC_W];

      always @(posedge clk) begin
        sq_q[k*DT_FE_SQ_W+:DT_FE_SQ_W] <= smp * smp;
      end
    end
  endgenerate

  dt_fe_tree #(
      .N     (NRAW),
      .W_IN  (DT_FE_SQ_W),
      .W_OUT (DT_FE_Q_W),
      .LEVELS(DT_FE_PWR_LEVELS)
  ) u_tree (
      .clk     (clk),
      .tree_in (sq_q),
      .tree_sum(word_sum)
  );

  // ==========================================================================
  // Valid pipe from the input register to the accumulator
  // ==========================================================================
  reg  [PIPE:1] valid_q;
  wire          word_valid;
  wire          gap;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {PIPE{1'b0}};
    end else begin
      valid_q <= {valid_q[PIPE-1:1], raw_valid};
    end
  end

  assign word_valid = valid_q[PIPE];
  assign gap = ~adc_valid | ~raw_valid | ~&valid_q[PIPE-1:1];

  // ==========================================================================
  // Window accumulator and power state
  // ==========================================================================
  reg  [          ACC_W-1:0] acc_q;
  reg  [DT_FE_PWR_WIN_W-1:0] count_q;
  reg                        los_q;
  wire [          ACC_W-1:0] total;
  wire [          ACC_W-1:0] mean;
  wire [       DT_PWR_W-1:0] power_new;
  wire                       window_end;
  reg                        los_next;

  assign total      = acc_q + {{(ACC_W - DT_FE_Q_W) {1'b0}}, word_sum};
  assign mean       = total >> PWR_SHIFT;
  assign power_new  = (mean > PWR_MAX) ? PWR_MAX[DT_PWR_W-1:0] : mean[DT_PWR_W-1:0];
  assign window_end = word_valid && (&count_q);

  always @(*) begin
    los_next = los_q;
    if (!word_valid) begin
      los_next = 1'b1;
    end else if (window_end) begin
      if (power_new < ctl_fe_los_thresh) begin
        los_next = 1'b1;
      end else if ({1'b0, power_new} >= {ctl_fe_los_thresh, 1'b0}) begin
        los_next = 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q    <= {ACC_W{1'b0}};
      count_q  <= {DT_FE_PWR_WIN_W{1'b0}};
      los_q    <= 1'b1;
      fe_power <= {DT_PWR_W{1'b0}};
      fe_los   <= 1'b1;
    end else begin
      los_q  <= los_next;
      fe_los <= los_next | gap;
      if (!word_valid || window_end) begin
        acc_q   <= {ACC_W{1'b0}};
        count_q <= {DT_FE_PWR_WIN_W{1'b0}};
      end else begin
        acc_q   <= total;
        count_q <= count_q + 1'b1;
      end
      if (window_end) begin
        fe_power <= power_new;
      end
    end
  end

endmodule
