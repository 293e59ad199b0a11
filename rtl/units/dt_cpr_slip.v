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
    slip_hold,
    slip_decided,
    slip_offset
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
  output reg slip_hold;
  output reg [NS-1:0] slip_decided;
  output reg [NS*4-1:0] slip_offset;


  // ==========================================================================
  // State
  // ==========================================================================
  reg [1:0] off_x;
  reg [1:0] off_y;
  reg [CPR_REF_W-1:0] ref_diff;
  reg ref_valid;
  reg applied;
  reg [1:0] seed_free;
  reg seed_valid;

  // ==========================================================================
  // Pilot metrics
  // ==========================================================================
  // Everything that does not depend on the state is formed a clock ahead of
  // the decision: the free turns and, for each of the four relations, the
  // turn with the largest joint metric.
  reg signed [M_W-1:0] gx[0:NS*4-1];
  reg signed [M_W-1:0] gy[0:NS*4-1];
  reg [NS*8-1:0] joint_turn_next;
  reg [NS*2-1:0] free_turn_next;
  reg [NS*2-1:0] kappa_free_next;
  reg [NS*7-1:0] phase_diff_next;
  reg signed [Z_W-1:0] z_i;
  reg signed [Z_W-1:0] z_q;
  reg [1:0] free_x;
  reg [1:0] free_y;
  reg [1:0] best;
  reg signed [M_W:0] metric;
  reg signed [M_W:0] best_metric;

  always @(*) begin : slot_metrics
    integer j;
    integer k;
    integer t;
    for (j = 0; j < NS; j = j + 1) begin
      z_i = pilot_dot(slip_sym_x[j*DT_CSYM_W+:DT_CSYM_W], slip_bits[j*4+:2]);
      z_q = pilot_cross(slip_sym_x[j*DT_CSYM_W+:DT_CSYM_W], slip_bits[j*4+:2]);
      gx[j*4] = ext_z(z_i);
      gx[j*4+1] = ext_z(z_q);
      gx[j*4+2] = -ext_z(z_i);
      gx[j*4+3] = -ext_z(z_q);
      z_i = pilot_dot(slip_sym_y[j*DT_CSYM_W+:DT_CSYM_W], slip_bits[j*4+2+:2]);
      z_q = pilot_cross(slip_sym_y[j*DT_CSYM_W+:DT_CSYM_W], slip_bits[j*4+2+:2]);
      gy[j*4] = ext_z(z_i);
      gy[j*4+1] = ext_z(z_q);
      gy[j*4+2] = -ext_z(z_i);
      gy[j*4+3] = -ext_z(z_q);

      phase_diff_next[j*7+:7] = ext_phase(slip_phase_x[j*CPR_TP_W+:CPR_TP_W]) -
          ext_phase(slip_phase_y[j*CPR_TP_W+:CPR_TP_W]);
      free_x = best_turn(gx[j*4], gx[j*4+1], gx[j*4+2], gx[j*4+3]);
      free_y = best_turn(gy[j*4], gy[j*4+1], gy[j*4+2], gy[j*4+3]);
      free_turn_next[j*2+:2] = free_x;
      kappa_free_next[j*2+:2] = free_x - free_y;

      // Largest joint metric per relation, ties to the smallest turn
      for (k = 0; k < 4; k = k + 1) begin
        best = 2'd0;
        best_metric = {gx[j*4][M_W-1], gx[j*4]} +
            {gy[slot_turn(j, 2'd0-k[1:0])][M_W-1], gy[slot_turn(j, 2'd0-k[1:0])]};
        for (t = 1; t < 4; t = t + 1) begin
          metric = {gx[j*4+t][M_W-1], gx[j*4+t]} +
              {gy[slot_turn(j, t[1:0]-k[1:0])][M_W-1], gy[slot_turn(j, t[1:0]-k[1:0])]};
          if (metric > best_metric) begin
            best = t[1:0];
            best_metric = metric;
          end
        end
        joint_turn_next[(j*4+k)*2+:2] = best;
      end
    end
  end

  reg [NS*8-1:0] joint_turn;
  reg [NS*2-1:0] free_turn;
  reg [NS*2-1:0] kappa_free;
  reg [NS*7-1:0] phase_diff;
  reg [NS*2-1:0] quad_x;
  reg [NS*2-1:0] quad_y;

  always @(posedge clk) begin
    joint_turn <= joint_turn_next;
    free_turn  <= free_turn_next;
    kappa_free <= kappa_free_next;
    phase_diff <= phase_diff_next;
    quad_x     <= slip_quad_x;
    quad_y     <= slip_quad_y;
  end

  // ==========================================================================
  // Decision per pilot slot
  // ==========================================================================
  reg [1:0] miss_count;
  reg [NS*2-1:0] kappa_ref;
  reg [NS-1:0] decide;

  // Only the quadrant bits of the sum are read
  /* verilator lint_off UNUSEDSIGNAL */
  reg [CPR_REF_W-1:0] kappa_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  // Relation of the two polarizations from the reference as it stands
  always @(*) begin : slot_relation
    integer j;
    for (j = 0; j < NS; j = j + 1) begin
      kappa_sum = ref_diff - {phase_diff[j*7+:7], 3'b000} + 10'd128;
      kappa_ref[j*2+:2] = kappa_sum[CPR_REF_W-1-:2];
      decide[j] = slip_valid && slip_en && applied && slip_present[j];
    end
  end

  // A reference that disagrees with the pilots of four pilot words in a row
  // is taken again from the pilots.
  reg word_miss;
  reg found;
  reg reseed;
  reg [1:0] first_free;
  reg seed;

  always @(*) begin : reference_check
    integer j;
    word_miss = 1'b0;
    found = 1'b0;
    first_free = 2'd0;
    for (j = 0; j < NS; j = j + 1) begin
      if (decide[j] && !found) begin
        word_miss = kappa_free[j*2+:2] != kappa_ref[j*2+:2];
        first_free = kappa_free[j*2+:2];
        found = 1'b1;
      end
    end
    reseed = ref_valid && word_miss && (miss_count == CPR_RESEED[1:0] - 2'd1);

    // Without a reference, two pilot words in a row must agree on the relation
    seed = !ref_valid && seed_valid && (first_free == seed_free);
  end

  reg [1:0] kappa;
  reg [1:0] turn_x;
  reg [1:0] turn_y;
  reg [NS*4-1:0] offset_next;
  reg [NS*CPR_REF_W-1:0] diff_next;

  always @(*) begin : slot_decision
    integer j;
    for (j = 0; j < NS; j = j + 1) begin
      if (!ref_valid || reseed) kappa = kappa_free[j*2+:2];
      else kappa = kappa_ref[j*2+:2];
      // Each polarization alone while there is no reference
      if (!ref_valid) turn_x = free_turn[j*2+:2];
      else turn_x = joint_turn[slot_turn(j, kappa)*2+:2];
      turn_y = turn_x - kappa;
      offset_next[j*4+:2] = turn_x - quad_x[j*2+:2];
      offset_next[j*4+2+:2] = turn_y - quad_y[j*2+:2];
      diff_next[j*CPR_REF_W+:CPR_REF_W] = {{kappa, 5'd0} + phase_diff[j*7+:7], 3'b000};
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

  always @(*) begin : state_next
    integer j;
    off_x_next = off_x;
    off_y_next = off_y;
    last_diff = ref_diff;
    any_decision = 1'b0;
    for (j = 0; j < NS; j = j + 1) begin
      if (decide[j]) begin
        off_x_next = offset_next[j*4+:2];
        off_y_next = offset_next[j*4+2+:2];
        last_diff = diff_next[j*CPR_REF_W+:CPR_REF_W];
        any_decision = 1'b1;
      end
    end

    // Move an eighth of the way to the last pilot, rounding down
    ref_step  = last_diff - ref_diff;
    ref_step  = {{3{ref_step[CPR_REF_W-1]}}, ref_step[CPR_REF_W-1:3]};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      off_x      <= 2'd0;
      off_y      <= 2'd0;
      ref_diff   <= {CPR_REF_W{1'b0}};
      ref_valid  <= 1'b0;
      applied    <= 1'b0;
      miss_count <= 2'd0;
      seed_free  <= 2'd0;
      seed_valid <= 1'b0;
      slip_hold  <= 1'b1;
    end else begin
      slip_hold <= ~applied;
      if (!slip_en) begin
        off_x      <= 2'd0;
        off_y      <= 2'd0;
        ref_diff   <= {CPR_REF_W{1'b0}};
        ref_valid  <= 1'b0;
        applied    <= 1'b0;
        miss_count <= 2'd0;
        seed_free  <= 2'd0;
        seed_valid <= 1'b0;
      end else if (fsync_quad_valid && !applied) begin
        off_x   <= off_x - fsync_quad[1:0];
        off_y   <= off_y - fsync_quad[3:2];
        applied <= 1'b1;
      end else if (any_decision) begin
        off_x     <= off_x_next;
        off_y     <= off_y_next;
        if (ref_valid && !reseed) ref_diff <= ref_diff + ref_step;
        else if (ref_valid || seed) ref_diff <= last_diff;
        ref_valid  <= ref_valid || seed;
        seed_free  <= first_free;
        seed_valid <= 1'b1;
        if (!ref_valid || reseed || !word_miss) miss_count <= 2'd0;
        else miss_count <= miss_count + 2'd1;
      end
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
  function automatic integer slot_turn;
    input integer slot;
    input [1:0] turn;
    begin
      slot_turn = slot * 4 + {30'd0, turn};
    end
  endfunction

  function automatic [1:0] best_turn;
    input signed [M_W-1:0] g0;
    input signed [M_W-1:0] g1;
    input signed [M_W-1:0] g2;
    input signed [M_W-1:0] g3;
    reg signed [M_W-1:0] top;
    begin
      best_turn = 2'd0;
      top = g0;
      if (g1 > top) begin
        best_turn = 2'd1;
        top = g1;
      end
      if (g2 > top) begin
        best_turn = 2'd2;
        top = g2;
      end
      if (g3 > top) best_turn = 2'd3;
    end
  endfunction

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
