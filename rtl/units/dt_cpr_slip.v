// ============================================================================
// dt_cpr_slip.v : joint pilot quadrant decision and slip correction
// ============================================================================
module dt_cpr_slip (
    clk,
    rst_n,
    slip_valid,
    slip_en,
    slip_present,
    slip_bits,
    slip_sym_x,
    slip_sym_y,
    slip_phase_x,
    slip_phase_y,
    slip_quad_x,
    slip_quad_y,
    fsync_quad,
    fsync_quad_valid,
    slip_off_prev,
    slip_decided,
    slip_offset,
    slip_count
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_cpr.vh"

  localparam integer NS = CPR_NSLOT;
  localparam integer Z_W = DT_SYM_W + 2;
  localparam integer M_W = Z_W + 1;

  input wire clk;
  input wire rst_n;
  input wire slip_valid;
  input wire slip_en;
  input wire [NS-1:0] slip_present;
  input wire [NS*4-1:0] slip_bits;
  input wire [NS*DT_CSYM_W-1:0] slip_sym_x;
  input wire [NS*DT_CSYM_W-1:0] slip_sym_y;
  input wire [NS*CPR_TP_W-1:0] slip_phase_x;
  input wire [NS*CPR_TP_W-1:0] slip_phase_y;
  input wire [NS*2-1:0] slip_quad_x;
  input wire [NS*2-1:0] slip_quad_y;
  input wire [3:0] fsync_quad;
  input wire fsync_quad_valid;
  output reg [3:0] slip_off_prev;
  output reg [NS-1:0] slip_decided;
  output reg [NS*4-1:0] slip_offset;
  output reg [DT_CNT16_W-1:0] slip_count;


  // ==========================================================================
  // State
  // ==========================================================================
  reg [1:0] off_x;
  reg [1:0] off_y;
  reg [CPR_REF_W-1:0] ref_diff;
  reg ref_valid;
  reg applied;

  // ==========================================================================
  // Decision per pilot slot
  // ==========================================================================
  reg signed [Z_W-1:0] zx_i;
  reg signed [Z_W-1:0] zx_q;
  reg signed [Z_W-1:0] zy_i;
  reg signed [Z_W-1:0] zy_q;
  reg signed [M_W-1:0] gx[0:3];
  reg signed [M_W-1:0] gy[0:3];
  reg signed [M_W:0] metric;
  reg signed [M_W:0] best_metric;
  reg [1:0] best;
  reg [1:0] kappa;
  reg [1:0] turn_y;
  reg [6:0] phase_diff;
  // Only the quadrant bits of the sum are read
  /* verilator lint_off UNUSEDSIGNAL */
  reg [CPR_REF_W-1:0] kappa_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [NS-1:0] decide;
  reg [NS*4-1:0] offset_next;
  reg [NS*CPR_REF_W-1:0] diff_next;

  always @(*) begin : slot_decision
    integer j;
    integer t;
    for (j = 0; j < NS; j = j + 1) begin
      zx_i = pilot_dot(slip_sym_x[j*DT_CSYM_W+:DT_CSYM_W], slip_bits[j*4+:2]);
      zx_q = pilot_cross(slip_sym_x[j*DT_CSYM_W+:DT_CSYM_W], slip_bits[j*4+:2]);
      zy_i = pilot_dot(slip_sym_y[j*DT_CSYM_W+:DT_CSYM_W], slip_bits[j*4+2+:2]);
      zy_q = pilot_cross(slip_sym_y[j*DT_CSYM_W+:DT_CSYM_W], slip_bits[j*4+2+:2]);
      gx[0] = ext_z(zx_i);
      gx[1] = ext_z(zx_q);
      gx[2] = -ext_z(zx_i);
      gx[3] = -ext_z(zx_q);
      gy[0] = ext_z(zy_i);
      gy[1] = ext_z(zy_q);
      gy[2] = -ext_z(zy_i);
      gy[3] = -ext_z(zy_q);

      // Relation of the two polarizations, from the reference or as it stands
      phase_diff = ext_phase(slip_phase_x[j*CPR_TP_W+:CPR_TP_W]) -
          ext_phase(slip_phase_y[j*CPR_TP_W+:CPR_TP_W]);
      kappa_sum = ref_diff - {phase_diff, 3'b000} + 10'd128;
      if (ref_valid) kappa = kappa_sum[CPR_REF_W-1-:2];
      else kappa = slip_quad_x[j*2+:2] - slip_quad_y[j*2+:2] + off_x - off_y;

      // Largest joint metric, ties to the smallest turn
      best = 2'd0;
      best_metric = {gx[0][M_W-1], gx[0]} + {gy[2'd0-kappa][M_W-1], gy[2'd0-kappa]};
      for (t = 1; t < 4; t = t + 1) begin
        metric = {gx[t][M_W-1], gx[t]} + {gy[t[1:0]-kappa][M_W-1], gy[t[1:0]-kappa]};
        if (metric > best_metric) begin
          best = t[1:0];
          best_metric = metric;
        end
      end
      turn_y = best - kappa;

      decide[j] = slip_valid && slip_en && applied && slip_present[j];
      offset_next[j*4+:2] = best - slip_quad_x[j*2+:2];
      offset_next[j*4+2+:2] = turn_y - slip_quad_y[j*2+:2];
      diff_next[j*CPR_REF_W+:CPR_REF_W] = {{kappa, 5'd0} + phase_diff, 3'b000};
    end
  end

  // ==========================================================================
  // State update
  // ==========================================================================
  reg [1:0] off_x_next;
  reg [1:0] off_y_next;
  reg [CPR_REF_W-1:0] last_diff;
  reg [CPR_REF_W-1:0] ref_step;
  reg any_decision;
  reg [3:0] held;
  reg [3:0] corrections;
  reg [DT_CNT16_W:0] count_sum;

  always @(*) begin : state_next
    integer j;
    off_x_next = off_x;
    off_y_next = off_y;
    last_diff = ref_diff;
    any_decision = 1'b0;
    held = {off_y, off_x};
    corrections = 4'd0;
    for (j = 0; j < NS; j = j + 1) begin
      if (decide[j]) begin
        off_x_next = offset_next[j*4+:2];
        off_y_next = offset_next[j*4+2+:2];
        last_diff = diff_next[j*CPR_REF_W+:CPR_REF_W];
        any_decision = 1'b1;
        corrections = corrections + {3'd0, held[1:0] != offset_next[j*4+:2]}
                    + {3'd0, held[3:2] != offset_next[j*4+2+:2]};
        held = offset_next[j*4+:4];
      end
    end

    // Move an eighth of the way to the last pilot, rounding down
    ref_step  = last_diff - ref_diff;
    ref_step  = {{3{ref_step[CPR_REF_W-1]}}, ref_step[CPR_REF_W-1:3]};

    count_sum = {1'b0, slip_count} + {{(DT_CNT16_W - 3) {1'b0}}, corrections};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      off_x      <= 2'd0;
      off_y      <= 2'd0;
      ref_diff   <= {CPR_REF_W{1'b0}};
      ref_valid  <= 1'b0;
      applied    <= 1'b0;
      slip_count <= {DT_CNT16_W{1'b0}};
    end else begin
      if (!slip_en) begin
        off_x     <= 2'd0;
        off_y     <= 2'd0;
        ref_diff  <= {CPR_REF_W{1'b0}};
        ref_valid <= 1'b0;
        applied   <= 1'b0;
      end else if (fsync_quad_valid && !applied) begin
        off_x   <= off_x - fsync_quad[1:0];
        off_y   <= off_y - fsync_quad[3:2];
        applied <= 1'b1;
      end else if (any_decision) begin
        off_x     <= off_x_next;
        off_y     <= off_y_next;
        ref_diff  <= ref_valid ? ref_diff + ref_step : last_diff;
        ref_valid <= 1'b1;
      end
      if (count_sum[DT_CNT16_W]) slip_count <= {DT_CNT16_W{1'b1}};
      else slip_count <= count_sum[DT_CNT16_W-1:0];
    end
  end

  always @(posedge clk) begin
    slip_off_prev <= {off_y, off_x};
    slip_decided  <= decide;
    slip_offset   <= offset_next;
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================
  // Real part of the symbol times the conjugate of the known pilot
  function automatic signed [Z_W-1:0] pilot_dot;
    input [DT_CSYM_W-1:0] sym;
    input [1:0] bits;
    reg signed [Z_W-1:0] part_i;
    reg signed [Z_W-1:0] part_q;
    begin
      part_i = {{2{sym[DT_SYM_W-1]}}, sym[DT_SYM_W-1:0]};
      part_q = {{2{sym[DT_CSYM_W-1]}}, sym[DT_CSYM_W-1:DT_SYM_W]};
      pilot_dot = (bits[0] ? -part_i : part_i) + (bits[1] ? -part_q : part_q);
    end
  endfunction

  // Imaginary part of the same product
  function automatic signed [Z_W-1:0] pilot_cross;
    input [DT_CSYM_W-1:0] sym;
    input [1:0] bits;
    reg signed [Z_W-1:0] part_i;
    reg signed [Z_W-1:0] part_q;
    begin
      part_i = {{2{sym[DT_SYM_W-1]}}, sym[DT_SYM_W-1:0]};
      part_q = {{2{sym[DT_CSYM_W-1]}}, sym[DT_CSYM_W-1:DT_SYM_W]};
      pilot_cross = (bits[0] ? -part_q : part_q) - (bits[1] ? -part_i : part_i);
    end
  endfunction

  function automatic signed [M_W-1:0] ext_z;
    input signed [Z_W-1:0] value;
    begin
      ext_z = {value[Z_W-1], value};
    end
  endfunction

  function automatic [6:0] ext_phase;
    input [CPR_TP_W-1:0] value;
    begin
      ext_phase = {{(7 - CPR_TP_W) {value[CPR_TP_W-1]}}, value};
    end
  endfunction

endmodule
