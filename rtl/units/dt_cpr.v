// ============================================================================
// dt_cpr.v : carrier phase recovery with pilot slip correction
// ============================================================================
module dt_cpr (
    clk,
    rst_n,
    foe_valid,
    foe_x,
    foe_y,
    foe_tag,
    fsync_quad,
    fsync_quad_valid,
    ctl_mod16,
    ctl_cpr_en,
    cpr_valid,
    cpr_x,
    cpr_y,
    cpr_tag,
    cpr_eq_valid,
    cpr_test_phase,
    cpr_dec_err,
    cpr_pilot_valid,
    cpr_pilot_err,
    cpr_lock,
    cpr_slip_count
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_cpr.vh"

  localparam integer W = CPR_WAIT;
  localparam integer LAST = DT_LAT_CPR - 1;
  localparam integer S_TP = CPR_LAT_TP;
  localparam integer S_ROT = S_TP + 1;
  localparam integer S_DEC = S_TP + 2;
  localparam integer S_OUT = S_TP + 3;
  localparam integer NS = CPR_NSLOT;
  localparam integer LANE_W = (DT_LANE_W > 0) ? DT_LANE_W : 1;
  localparam integer ROT_W = DT_SYM_W + CPR_PHASOR_W + 1;
  localparam integer GRP = (P < 8) ? P : 8;
  localparam integer NGRP = P / GRP;
  localparam integer GSUM_W = DT_SYM_W + $clog2(2 * GRP) + 1;
  localparam integer MSUM_W = DT_SYM_W + $clog2(2 * P) + 1;
  localparam integer MEAN_SHIFT = $clog2(2 * P);

  input wire clk;
  input wire rst_n;
  input wire foe_valid;
  input wire [DT_SYM_BUS_W-1:0] foe_x;
  input wire [DT_SYM_BUS_W-1:0] foe_y;
  input wire [DT_TAG_W-1:0] foe_tag;
  input wire [3:0] fsync_quad;
  input wire fsync_quad_valid;
  // The 16QAM phase search is not built yet
  /* verilator lint_off UNUSEDSIGNAL */
  input wire ctl_mod16;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire ctl_cpr_en;
  output reg cpr_valid;
  output reg [DT_SYM_BUS_W-1:0] cpr_x;
  output reg [DT_SYM_BUS_W-1:0] cpr_y;
  output reg [DT_TAG_W-1:0] cpr_tag;
  output reg cpr_eq_valid;
  output reg [DT_TPI_BUS_W-1:0] cpr_test_phase;
  output reg [DT_DERR_BUS_W-1:0] cpr_dec_err;
  output reg cpr_pilot_valid;
  output reg [DT_PERR_BUS_W-1:0] cpr_pilot_err;
  output reg cpr_lock;
  output wire [DT_CNT16_W-1:0] cpr_slip_count;


  // ==========================================================================
  // Word delay lines
  // ==========================================================================
  reg [LAST:1] valid_d;
  reg [LAST:1] en_d;
  reg [DT_TAG_W-1:0] tag_d[1:LAST];
  reg [DT_SYM_BUS_W-1:0] raw_x_d[1:S_OUT];
  reg [DT_SYM_BUS_W-1:0] raw_y_d[1:S_OUT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d <= {LAST{1'b0}};
      en_d    <= {LAST{1'b0}};
    end else begin
      valid_d <= {valid_d[LAST-1:1], foe_valid};
      en_d    <= {en_d[LAST-1:1], ctl_cpr_en};
    end
  end

  always @(posedge clk) begin : delay_lines
    integer s;
    tag_d[1]   <= foe_tag;
    raw_x_d[1] <= foe_x;
    raw_y_d[1] <= foe_y;
    for (s = 2; s <= LAST; s = s + 1) tag_d[s] <= tag_d[s-1];
    for (s = 2; s <= S_OUT; s = s + 1) begin
      raw_x_d[s] <= raw_x_d[s-1];
      raw_y_d[s] <= raw_y_d[s-1];
    end
  end

  // ==========================================================================
  // Phase estimate and unwrap
  // ==========================================================================
  wire [P*CPR_TP_W-1:0] phase_x;
  wire [P*CPR_TP_W-1:0] phase_y;
  wire [P*2*CPR_PHASOR_W-1:0] phasor_x;
  wire [P*2*CPR_PHASOR_W-1:0] phasor_y;
  wire [P*2-1:0] quad_x;
  wire [P*2-1:0] quad_y;
  wire rough_x;
  wire rough_y;
  wire unwrap_valid = valid_d[S_TP] & en_d[S_TP];
  wire unwrap_clear = ~en_d[S_TP];

  dt_cpr_vv #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_vv_x (
      .clk      (clk),
      .rst_n    (rst_n),
      .vv_valid (foe_valid),
      .vv_sym   (foe_x),
      .vv_phase (phase_x),
      .vv_phasor(phasor_x)
  );

  dt_cpr_vv #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_vv_y (
      .clk      (clk),
      .rst_n    (rst_n),
      .vv_valid (foe_valid),
      .vv_sym   (foe_y),
      .vv_phase (phase_y),
      .vv_phasor(phasor_y)
  );

  dt_cpr_unwrap #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_unwrap_x (
      .clk         (clk),
      .rst_n       (rst_n),
      .unwrap_valid(unwrap_valid),
      .unwrap_clear(unwrap_clear),
      .unwrap_phase(phase_x),
      .unwrap_quad (quad_x),
      .unwrap_rough(rough_x)
  );

  dt_cpr_unwrap #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_unwrap_y (
      .clk         (clk),
      .rst_n       (rst_n),
      .unwrap_valid(unwrap_valid),
      .unwrap_clear(unwrap_clear),
      .unwrap_phase(phase_y),
      .unwrap_quad (quad_y),
      .unwrap_rough(rough_y)
  );

  // ---- Lock score --------------------------------------------------------------
  reg [CPR_SCORE_W-1:0] score;
  reg [  CPR_SCORE_W:0] score_up;

  always @(*) score_up = {1'b0, score} + CPR_SCORE_UP[CPR_SCORE_W:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      score    <= {CPR_SCORE_W{1'b1}};
      cpr_lock <= 1'b0;
    end else if (!en_d[S_ROT]) begin
      score    <= {CPR_SCORE_W{1'b1}};
      cpr_lock <= 1'b0;
    end else if (valid_d[S_ROT]) begin
      if (rough_x || rough_y) begin
        score <= score_up[CPR_SCORE_W] ? {CPR_SCORE_W{1'b1}} : score_up[CPR_SCORE_W-1:0];
        if (score_up >= CPR_SCORE_OFF[CPR_SCORE_W:0]) cpr_lock <= 1'b0;
      end else if (score != {CPR_SCORE_W{1'b0}}) begin
        score <= score - 1'b1;
        if (score == {{(CPR_SCORE_W - 1) {1'b0}}, 1'b1}) cpr_lock <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Derotation by the estimate
  // ==========================================================================
  reg signed [ROT_W-1:0] rot_xi[0:P-1];
  reg signed [ROT_W-1:0] rot_xq[0:P-1];
  reg signed [ROT_W-1:0] rot_yi[0:P-1];
  reg signed [ROT_W-1:0] rot_yq[0:P-1];
  reg [DT_SYM_BUS_W-1:0] turned_x;
  reg [DT_SYM_BUS_W-1:0] turned_y;

  always @(posedge clk) begin : derotate
    integer i;
    for (i = 0; i < P; i = i + 1) begin
      rot_xi[i] <= turn_i(
          raw_x_d[S_TP][i*DT_CSYM_W+:DT_CSYM_W], phasor_x[i*2*CPR_PHASOR_W+:2*CPR_PHASOR_W]
      );
      rot_xq[i] <= turn_q(
          raw_x_d[S_TP][i*DT_CSYM_W+:DT_CSYM_W], phasor_x[i*2*CPR_PHASOR_W+:2*CPR_PHASOR_W]
      );
      rot_yi[i] <= turn_i(
          raw_y_d[S_TP][i*DT_CSYM_W+:DT_CSYM_W], phasor_y[i*2*CPR_PHASOR_W+:2*CPR_PHASOR_W]
      );
      rot_yq[i] <= turn_q(
          raw_y_d[S_TP][i*DT_CSYM_W+:DT_CSYM_W], phasor_y[i*2*CPR_PHASOR_W+:2*CPR_PHASOR_W]
      );
    end
    for (i = 0; i < P; i = i + 1) begin
      turned_x[i*DT_CSYM_W+:DT_CSYM_W] <= {round_rot(rot_xq[i]), round_rot(rot_xi[i])};
      turned_y[i*DT_CSYM_W+:DT_CSYM_W] <= {round_rot(rot_yq[i]), round_rot(rot_yi[i])};
    end
  end

  // ---- Phase and quadrant alignment ------------------------------------------------
  reg [P*CPR_TP_W-1:0] phase_x_d[S_ROT:S_OUT];
  reg [P*CPR_TP_W-1:0] phase_y_d[S_ROT:S_OUT];
  reg [P*2-1:0] quad_x_d[S_DEC:S_OUT];
  reg [P*2-1:0] quad_y_d[S_DEC:S_OUT];

  always @(posedge clk) begin
    phase_x_d[S_ROT] <= phase_x;
    phase_y_d[S_ROT] <= phase_y;
    phase_x_d[S_DEC] <= phase_x_d[S_ROT];
    phase_y_d[S_DEC] <= phase_y_d[S_ROT];
    phase_x_d[S_OUT] <= phase_x_d[S_DEC];
    phase_y_d[S_OUT] <= phase_y_d[S_DEC];
    quad_x_d[S_DEC]  <= quad_x;
    quad_y_d[S_DEC]  <= quad_y;
    quad_x_d[S_OUT]  <= quad_x_d[S_DEC];
    quad_y_d[S_OUT]  <= quad_y_d[S_DEC];
  end

  // ==========================================================================
  // Pilot lanes
  // ==========================================================================
  wire [NS*LANE_W-1:0] pilot_lane;
  wire [NS-1:0] pilot_present;
  wire [NS*4-1:0] pilot_bits;

  dt_cpr_pilot #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_pilot (
      .clk          (clk),
      .pilot_tag    (foe_tag),
      .pilot_lane   (pilot_lane),
      .pilot_present(pilot_present),
      .pilot_bits   (pilot_bits)
  );

  reg [NS*LANE_W-1:0] lane_d[2:S_OUT];
  reg [NS-1:0] present_d[2:S_DEC];
  reg [NS*4-1:0] bits_d[2:S_DEC];

  always @(posedge clk) begin : pilot_delay
    integer s;
    lane_d[2]    <= pilot_lane;
    present_d[2] <= pilot_present;
    bits_d[2]    <= pilot_bits;
    for (s = 3; s <= S_OUT; s = s + 1) lane_d[s] <= lane_d[s-1];
    for (s = 3; s <= S_DEC; s = s + 1) begin
      present_d[s] <= present_d[s-1];
      bits_d[s]    <= bits_d[s-1];
    end
  end

  // ---- Pilot error at the input ------------------------------------------------------
  reg [DT_CSYM_W-1:0] first_x;
  reg [DT_CSYM_W-1:0] first_y;
  reg [3:0] first_bits;
  reg first_found;
  reg [DT_CSYM_W-1:0] perr_sym_x;
  reg [DT_CSYM_W-1:0] perr_sym_y;
  reg [3:0] perr_bits;
  reg perr_valid;

  always @(*) begin : first_pilot
    integer j;
    first_x = {DT_CSYM_W{1'b0}};
    first_y = {DT_CSYM_W{1'b0}};
    first_bits = 4'd0;
    first_found = 1'b0;
    for (j = NS - 1; j >= 0; j = j - 1) begin
      if (pilot_present[j]) begin
        first_x = lane_sym(raw_x_d[1], pilot_lane[j*LANE_W+:LANE_W]);
        first_y = lane_sym(raw_y_d[1], pilot_lane[j*LANE_W+:LANE_W]);
        first_bits = pilot_bits[j*4+:4];
        first_found = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perr_valid      <= 1'b0;
      cpr_pilot_valid <= 1'b0;
    end else begin
      perr_valid      <= valid_d[1] & first_found;
      cpr_pilot_valid <= perr_valid;
    end
  end

  always @(posedge clk) begin
    perr_sym_x <= first_x;
    perr_sym_y <= first_y;
    perr_bits <= first_bits;
    cpr_pilot_err <= {pilot_err(perr_sym_y, perr_bits[3:2]), pilot_err(perr_sym_x, perr_bits[1:0])};
  end

  // ==========================================================================
  // Pilot decisions
  // ==========================================================================
  reg [NS*DT_CSYM_W-1:0] slot_sym_x;
  reg [NS*DT_CSYM_W-1:0] slot_sym_y;
  reg [NS*CPR_TP_W-1:0] slot_phase_x;
  reg [NS*CPR_TP_W-1:0] slot_phase_y;
  reg [NS*2-1:0] slot_quad_x;
  reg [NS*2-1:0] slot_quad_y;
  reg [NS*DT_CSYM_W-1:0] slot_sym_x_next;
  reg [NS*DT_CSYM_W-1:0] slot_sym_y_next;
  reg [NS*CPR_TP_W-1:0] slot_phase_x_next;
  reg [NS*CPR_TP_W-1:0] slot_phase_y_next;
  reg [NS*2-1:0] slot_quad_x_next;
  reg [NS*2-1:0] slot_quad_y_next;
  reg [LANE_W-1:0] slot_lane;

  always @(*) begin : slot_select
    integer j;
    for (j = 0; j < NS; j = j + 1) begin
      slot_lane = lane_d[S_ROT][j*LANE_W+:LANE_W];
      slot_sym_x_next[j*DT_CSYM_W+:DT_CSYM_W] = {
        round_rot(rot_xq[slot_lane]), round_rot(rot_xi[slot_lane])
      };
      slot_sym_y_next[j*DT_CSYM_W+:DT_CSYM_W] = {
        round_rot(rot_yq[slot_lane]), round_rot(rot_yi[slot_lane])
      };
      slot_phase_x_next[j*CPR_TP_W+:CPR_TP_W] = phase_x_d[S_ROT][slot_lane*CPR_TP_W+:CPR_TP_W];
      slot_phase_y_next[j*CPR_TP_W+:CPR_TP_W] = phase_y_d[S_ROT][slot_lane*CPR_TP_W+:CPR_TP_W];
      slot_quad_x_next[j*2+:2] = quad_x[slot_lane*2+:2];
      slot_quad_y_next[j*2+:2] = quad_y[slot_lane*2+:2];
    end
  end

  always @(posedge clk) begin
    slot_sym_x   <= slot_sym_x_next;
    slot_sym_y   <= slot_sym_y_next;
    slot_phase_x <= slot_phase_x_next;
    slot_phase_y <= slot_phase_y_next;
    slot_quad_x  <= slot_quad_x_next;
    slot_quad_y  <= slot_quad_y_next;
  end

  wire [3:0] off_prev;
  wire [NS-1:0] decided;
  wire [NS*4-1:0] offset;

  dt_cpr_slip #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_slip (
      .clk             (clk),
      .rst_n           (rst_n),
      .slip_valid      (valid_d[S_DEC]),
      .slip_en         (en_d[S_DEC]),
      .slip_present    (present_d[S_DEC]),
      .slip_bits       (bits_d[S_DEC]),
      .slip_sym_x      (slot_sym_x),
      .slip_sym_y      (slot_sym_y),
      .slip_phase_x    (slot_phase_x),
      .slip_phase_y    (slot_phase_y),
      .slip_quad_x     (slot_quad_x),
      .slip_quad_y     (slot_quad_y),
      .fsync_quad      (fsync_quad),
      .fsync_quad_valid(fsync_quad_valid),
      .slip_off_prev   (off_prev),
      .slip_decided    (decided),
      .slip_offset     (offset),
      .slip_count      (cpr_slip_count)
  );

  // ==========================================================================
  // Decision amplitude and decision error
  // ==========================================================================
  reg [CPR_AMP_W-1:0] amp_x;
  reg [CPR_AMP_W-1:0] amp_y;
  reg [GSUM_W-1:0] group_x[0:NGRP-1];
  reg [GSUM_W-1:0] group_y[0:NGRP-1];
  reg [MSUM_W-1:0] total_x;
  reg [MSUM_W-1:0] total_y;
  reg [1:0] amp_valid;
  reg [MSUM_W-1:0] total_x_next;
  reg [MSUM_W-1:0] total_y_next;
  reg [GSUM_W-1:0] group_x_next[0:NGRP-1];
  reg [GSUM_W-1:0] group_y_next[0:NGRP-1];

  always @(*) begin : magnitude_sums
    integer i;
    integer j;
    for (i = 0; i < NGRP; i = i + 1) begin
      group_x_next[i] = {GSUM_W{1'b0}};
      group_y_next[i] = {GSUM_W{1'b0}};
      for (j = 0; j < GRP; j = j + 1) begin
        group_x_next[i] = group_x_next[i] + sym_mag(turned_x[(i*GRP+j)*DT_CSYM_W+:DT_CSYM_W]);
        group_y_next[i] = group_y_next[i] + sym_mag(turned_y[(i*GRP+j)*DT_CSYM_W+:DT_CSYM_W]);
      end
    end
    total_x_next = {MSUM_W{1'b0}};
    total_y_next = {MSUM_W{1'b0}};
    for (i = 0; i < NGRP; i = i + 1) begin
      total_x_next = total_x_next + {{(MSUM_W - GSUM_W) {1'b0}}, group_x[i]};
      total_y_next = total_y_next + {{(MSUM_W - GSUM_W) {1'b0}}, group_y[i]};
    end
  end

  always @(posedge clk) begin : magnitude_regs
    integer i;
    for (i = 0; i < NGRP; i = i + 1) begin
      group_x[i] <= group_x_next[i];
      group_y[i] <= group_y_next[i];
    end
    total_x <= total_x_next;
    total_y <= total_y_next;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amp_valid <= 2'b00;
      amp_x     <= CPR_AMP_INIT[CPR_AMP_W-1:0];
      amp_y     <= CPR_AMP_INIT[CPR_AMP_W-1:0];
    end else begin
      amp_valid <= {amp_valid[0], valid_d[S_DEC]};
      if (amp_valid[1]) begin
        amp_x <= amp_step(amp_x, total_x);
        amp_y <= amp_step(amp_y, total_y);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpr_eq_valid <= 1'b0;
    end else begin
      cpr_eq_valid <= valid_d[S_DEC] & en_d[S_DEC];
    end
  end

  always @(posedge clk) begin : decision_error
    integer i;
    for (i = 0; i < P; i = i + 1) begin
      cpr_dec_err[i*2*DT_ERR_W+:2*DT_ERR_W] <= dec_err(turned_x[i*DT_CSYM_W+:DT_CSYM_W], amp_x);
      cpr_dec_err[(P+i)*2*DT_ERR_W+:2*DT_ERR_W] <= dec_err(turned_y[i*DT_CSYM_W+:DT_CSYM_W], amp_y);
    end
    cpr_test_phase <= {phase_y_d[S_DEC], phase_x_d[S_DEC]};
  end

  // ==========================================================================
  // Quadrant turn and output
  // ==========================================================================
  reg [DT_SYM_BUS_W-1:0] turned_x_d;
  reg [DT_SYM_BUS_W-1:0] turned_y_d;
  reg [1:0] lane_off_x;
  reg [1:0] lane_off_y;
  reg [DT_SYM_BUS_W-1:0] out_x;
  reg [DT_SYM_BUS_W-1:0] out_y;

  always @(posedge clk) begin
    turned_x_d <= turned_x;
    turned_y_d <= turned_y;
  end

  // Each lane takes the offset of the last pilot at or before it
  always @(*) begin : lane_turn
    integer i;
    integer j;
    for (i = 0; i < P; i = i + 1) begin
      lane_off_x = off_prev[1:0];
      lane_off_y = off_prev[3:2];
      for (j = 0; j < NS; j = j + 1) begin
        if (decided[j] && (lane_d[S_OUT][j*LANE_W+:LANE_W] <= i[LANE_W-1:0])) begin
          lane_off_x = offset[j*4+:2];
          lane_off_y = offset[j*4+2+:2];
        end
      end
      if (en_d[S_OUT]) begin
        out_x[i*DT_CSYM_W+:DT_CSYM_W] =
            quarter_turn(turned_x_d[i*DT_CSYM_W+:DT_CSYM_W], quad_x_d[S_OUT][i*2+:2] + lane_off_x);
        out_y[i*DT_CSYM_W+:DT_CSYM_W] =
            quarter_turn(turned_y_d[i*DT_CSYM_W+:DT_CSYM_W], quad_y_d[S_OUT][i*2+:2] + lane_off_y);
      end else begin
        out_x[i*DT_CSYM_W+:DT_CSYM_W] = raw_x_d[S_OUT][i*DT_CSYM_W+:DT_CSYM_W];
        out_y[i*DT_CSYM_W+:DT_CSYM_W] = raw_y_d[S_OUT][i*DT_CSYM_W+:DT_CSYM_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpr_valid <= 1'b0;
    end else begin
      cpr_valid <= valid_d[LAST];
    end
  end

  always @(posedge clk) begin
    cpr_x   <= out_x;
    cpr_y   <= out_y;
    cpr_tag <= tag_d[LAST];
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic [DT_CSYM_W-1:0] lane_sym;
    input [DT_SYM_BUS_W-1:0] word;
    input [LANE_W-1:0] lane;
    begin
      lane_sym = word[lane*DT_CSYM_W+:DT_CSYM_W];
    end
  endfunction

  // Real part of sym * (cos - j sin)
  function automatic signed [ROT_W-1:0] turn_i;
    input [DT_CSYM_W-1:0] sym;
    input [2*CPR_PHASOR_W-1:0] phasor;
    reg signed [ROT_W-2:0] prod_a;
    reg signed [ROT_W-2:0] prod_b;
    begin
      prod_a = $signed(sym[DT_SYM_W-1:0]) * $signed(phasor[CPR_PHASOR_W-1:0]);
      prod_b = $signed(sym[DT_CSYM_W-1:DT_SYM_W]) * $signed(phasor[2*CPR_PHASOR_W-1:CPR_PHASOR_W]);
      turn_i = {prod_a[ROT_W-2], prod_a} + {prod_b[ROT_W-2], prod_b};
    end
  endfunction

  // Imaginary part of sym * (cos - j sin)
  function automatic signed [ROT_W-1:0] turn_q;
    input [DT_CSYM_W-1:0] sym;
    input [2*CPR_PHASOR_W-1:0] phasor;
    reg signed [ROT_W-2:0] prod_a;
    reg signed [ROT_W-2:0] prod_b;
    begin
      prod_a = $signed(sym[DT_CSYM_W-1:DT_SYM_W]) * $signed(phasor[CPR_PHASOR_W-1:0]);
      prod_b = $signed(sym[DT_SYM_W-1:0]) * $signed(phasor[2*CPR_PHASOR_W-1:CPR_PHASOR_W]);
      turn_q = {prod_a[ROT_W-2], prod_a} - {prod_b[ROT_W-2], prod_b};
    end
  endfunction

  // Round half up by 2^9 and saturate to a symbol part
  function automatic [DT_SYM_W-1:0] round_rot;
    input signed [ROT_W-1:0] value;
    reg signed [ROT_W-1:0] biased;
    reg [ROT_W-DT_SYM_W-9:0] top;
    begin
      biased = value + 256;
      top = biased[ROT_W-1:DT_SYM_W+8];
      if (&top || ~|top) round_rot = biased[DT_SYM_W+8:9];
      else round_rot = {biased[ROT_W-1], {(DT_SYM_W - 1) {~biased[ROT_W-1]}}};
    end
  endfunction

  function automatic [DT_SYM_W-1:0] neg_sat;
    input [DT_SYM_W-1:0] value;
    begin
      if (value == {1'b1, {(DT_SYM_W - 1) {1'b0}}}) neg_sat = {1'b0, {(DT_SYM_W - 1) {1'b1}}};
      else neg_sat = -value;
    end
  endfunction

  // sym * (-j)^turn
  function automatic [DT_CSYM_W-1:0] quarter_turn;
    input [DT_CSYM_W-1:0] sym;
    input [1:0] turn;
    reg [DT_SYM_W-1:0] part_i;
    reg [DT_SYM_W-1:0] part_q;
    begin
      part_i = sym[DT_SYM_W-1:0];
      part_q = sym[DT_CSYM_W-1:DT_SYM_W];
      case (turn)
        2'd0:    quarter_turn = {part_q, part_i};
        2'd1:    quarter_turn = {neg_sat(part_i), part_q};
        2'd2:    quarter_turn = {neg_sat(part_q), neg_sat(part_i)};
        default: quarter_turn = {part_i, neg_sat(part_q)};
      endcase
    end
  endfunction

  function automatic [GSUM_W-1:0] sym_mag;
    input [DT_CSYM_W-1:0] sym;
    reg [DT_SYM_W:0] mag_i;
    reg [DT_SYM_W:0] mag_q;
    begin
      mag_i = sym[DT_SYM_W-1] ? -{1'b1, sym[DT_SYM_W-1:0]} : {1'b0, sym[DT_SYM_W-1:0]};
      mag_q = sym[DT_CSYM_W-1] ? -{1'b1, sym[DT_CSYM_W-1:DT_SYM_W]} : {1'b0, sym[DT_CSYM_W-1:DT_SYM_W]};
      sym_mag = {{(GSUM_W - DT_SYM_W - 1) {1'b0}}, mag_i} + {{(GSUM_W - DT_SYM_W - 1) {1'b0}}, mag_q};
    end
  endfunction

  // A + ((mean - A) >>> 4)
  function automatic [CPR_AMP_W-1:0] amp_step;
    input [CPR_AMP_W-1:0] amp;
    input [MSUM_W-1:0] total;
    reg [MSUM_W-1:0] mean;
    reg signed [MSUM_W:0] diff;
    // The result lies between A and the mean, so its upper bits are zero
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [MSUM_W:0] next;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      mean = total >> MEAN_SHIFT;
      diff = $signed({1'b0, mean}) - $signed({{(MSUM_W + 1 - CPR_AMP_W) {1'b0}}, amp});
      next = $signed({{(MSUM_W + 1 - CPR_AMP_W) {1'b0}}, amp}) + (diff >>> CPR_AMP_SHIFT);
      amp_step = next[CPR_AMP_W-1:0];
    end
  endfunction

  function automatic [DT_ERR_W-1:0] err_part;
    input [DT_SYM_W-1:0] part;
    input [CPR_AMP_W-1:0] amp;
    reg signed [DT_SYM_W+1:0] value;
    begin
      if (part[DT_SYM_W-1]) value = $signed({{2{part[DT_SYM_W-1]}}, part}) + $signed({2'b00, amp});
      else value = $signed({2'b00, part}) - $signed({2'b00, amp});
      if (value[DT_SYM_W+1:DT_ERR_W-1] == {(DT_SYM_W + 3 - DT_ERR_W) {1'b0}}
          || value[DT_SYM_W+1:DT_ERR_W-1] == {(DT_SYM_W + 3 - DT_ERR_W) {1'b1}})
        err_part = value[DT_ERR_W-1:0];
      else err_part = {value[DT_SYM_W+1], {(DT_ERR_W - 1) {~value[DT_SYM_W+1]}}};
    end
  endfunction

  function automatic [2*DT_ERR_W-1:0] dec_err;
    input [DT_CSYM_W-1:0] sym;
    input [CPR_AMP_W-1:0] amp;
    begin
      dec_err = {err_part(sym[DT_CSYM_W-1:DT_SYM_W], amp), err_part(sym[DT_SYM_W-1:0], amp)};
    end
  endfunction

  // r * conj(p), halved with rounding half up
  function automatic [2*DT_ERR_W-1:0] pilot_err;
    input [DT_CSYM_W-1:0] sym;
    input [1:0] bits;
    reg signed [DT_SYM_W+1:0] part_i;
    reg signed [DT_SYM_W+1:0] part_q;
    reg signed [DT_SYM_W+1:0] err_i;
    reg signed [DT_SYM_W+1:0] err_q;
    begin
      part_i = {{2{sym[DT_SYM_W-1]}}, sym[DT_SYM_W-1:0]};
      part_q = {{2{sym[DT_CSYM_W-1]}}, sym[DT_CSYM_W-1:DT_SYM_W]};
      err_i = (bits[0] ? -part_i : part_i) + (bits[1] ? -part_q : part_q) + 1;
      err_q = (bits[0] ? -part_q : part_q) - (bits[1] ? -part_i : part_i) + 1;
      pilot_err = {half_sat(err_q), half_sat(err_i)};
    end
  endfunction

  function automatic [DT_ERR_W-1:0] half_sat;
    input signed [DT_SYM_W+1:0] value;
    begin
      if (value[DT_SYM_W+1:DT_ERR_W] == {(DT_SYM_W + 2 - DT_ERR_W) {1'b0}}
          || value[DT_SYM_W+1:DT_ERR_W] == {(DT_SYM_W + 2 - DT_ERR_W) {1'b1}})
        half_sat = value[DT_ERR_W:1];
      else half_sat = {value[DT_SYM_W+1], {(DT_ERR_W - 1) {~value[DT_SYM_W+1]}}};
    end
  endfunction

endmodule
