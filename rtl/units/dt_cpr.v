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
    ctl_eq_dd_level,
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
    cpr_slip_count,
    cpr_err_power_x,
    cpr_err_power_y
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_cpr.vh"

  localparam integer W = CPR_WAIT;
  localparam integer LAST = DT_LAT_CPR - 1;
  localparam integer E_TP = CPR_LAT_EST;
  localparam integer E_ROT = E_TP + 1;
  localparam integer E_DEC = CPR_LAT_EQ;
  localparam integer U_Q = E_TP + 1;
  localparam integer D_IN = E_DEC + 1;
  localparam integer K = CPR_LOOK;
  localparam integer NS = CPR_NSLOT;
  localparam integer LANE_W = (DT_LANE_W > 0) ? DT_LANE_W : 1;
  localparam integer ROT_W = DT_SYM_W + CPR_PHASOR_W + 1;

  input wire clk;
  input wire rst_n;
  input wire foe_valid;
  input wire [DT_SYM_BUS_W-1:0] foe_x;
  input wire [DT_SYM_BUS_W-1:0] foe_y;
  input wire [DT_TAG_W-1:0] foe_tag;
  input wire [3:0] fsync_quad;
  input wire fsync_quad_valid;
  input wire ctl_mod16;
  input wire ctl_cpr_en;
  input wire [CPR_LEVEL_W-1:0] ctl_eq_dd_level;
  output reg cpr_valid;
  output reg [DT_SYM_BUS_W-1:0] cpr_x;
  output reg [DT_SYM_BUS_W-1:0] cpr_y;
  output reg [DT_TAG_W-1:0] cpr_tag;
  output reg cpr_eq_valid;
  output reg [DT_TPI_BUS_W-1:0] cpr_test_phase;
  output reg [DT_DERR_BUS_W-1:0] cpr_dec_err;
  output wire cpr_pilot_valid;
  output wire [DT_PERR_BUS_W-1:0] cpr_pilot_err;
  output reg cpr_lock;
  output wire [DT_CNT16_W-1:0] cpr_slip_count;
  output reg [DT_CNT16_W-1:0] cpr_err_power_x;
  output reg [DT_CNT16_W-1:0] cpr_err_power_y;


  // ==========================================================================
  // Word delay lines
  // ==========================================================================
  reg [LAST:1] valid_d;
  reg [LAST:1] en_d;
  reg [E_ROT:1] mod_d;
  reg [CPR_LEVEL_W-1:0] level_d[1:E_ROT];
  reg [DT_TAG_W-1:0] tag_d[1:LAST];
  reg [DT_SYM_BUS_W-1:0] raw_x_d[1:LAST];
  reg [DT_SYM_BUS_W-1:0] raw_y_d[1:LAST];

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
    mod_d      <= {mod_d[E_ROT-1:1], ctl_mod16};
    level_d[1] <= ctl_eq_dd_level;
    for (s = 2; s <= E_ROT; s = s + 1) level_d[s] <= level_d[s-1];
    for (s = 2; s <= LAST; s = s + 1) tag_d[s] <= tag_d[s-1];
    for (s = 2; s <= LAST; s = s + 1) begin
      raw_x_d[s] <= raw_x_d[s-1];
      raw_y_d[s] <= raw_y_d[s-1];
    end
  end

  // ==========================================================================
  // Phase estimates
  // ==========================================================================
  wire [P*CPR_TP_W-1:0] vv_phase_x;
  wire [P*CPR_TP_W-1:0] vv_phase_y;
  wire [P*CPR_TP_W-1:0] bps_phase_x;
  wire [P*CPR_TP_W-1:0] bps_phase_y;

  dt_cpr_vv #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_vv_x (
      .clk     (clk),
      .rst_n   (rst_n),
      .vv_valid(foe_valid),
      .vv_sym  (foe_x),
      .vv_phase(vv_phase_x)
  );

  dt_cpr_vv #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_vv_y (
      .clk     (clk),
      .rst_n   (rst_n),
      .vv_valid(foe_valid),
      .vv_sym  (foe_y),
      .vv_phase(vv_phase_y)
  );

  dt_cpr_bps #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_bps_x (
      .clk      (clk),
      .rst_n    (rst_n),
      .bps_valid(foe_valid),
      .bps_sym  (foe_x),
      .bps_level(ctl_eq_dd_level),
      .bps_phase(bps_phase_x)
  );

  dt_cpr_bps #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_bps_y (
      .clk      (clk),
      .rst_n    (rst_n),
      .bps_valid(foe_valid),
      .bps_sym  (foe_y),
      .bps_level(ctl_eq_dd_level),
      .bps_phase(bps_phase_y)
  );

  // ---- Mode select and phase delay -------------------------------------------------
  reg [P*CPR_TP_W-1:0] phase_x_d[E_TP:LAST];
  reg [P*CPR_TP_W-1:0] phase_y_d[E_TP:LAST];

  always @(posedge clk) begin : phase_delay
    integer s;
    phase_x_d[E_TP] <= mod_d[E_TP-1] ? bps_phase_x : vv_phase_x;
    phase_y_d[E_TP] <= mod_d[E_TP-1] ? bps_phase_y : vv_phase_y;
    for (s = E_TP + 1; s <= LAST; s = s + 1) begin
      phase_x_d[s] <= phase_x_d[s-1];
      phase_y_d[s] <= phase_y_d[s-1];
    end
  end

  // ==========================================================================
  // Derotation by the estimate
  // ==========================================================================
  wire [P*2*CPR_PHASOR_W-1:0] phasor_x;
  wire [P*2*CPR_PHASOR_W-1:0] phasor_y;

  genvar g;
  generate
    for (g = 0; g < P; g = g + 1) begin : g_phasor
      dt_cpr_phasor u_phasor_x (
          .phasor_index(phase_x_d[E_TP][g*CPR_TP_W+:CPR_TP_W]),
          .phasor_value(phasor_x[g*2*CPR_PHASOR_W+:2*CPR_PHASOR_W])
      );
      dt_cpr_phasor u_phasor_y (
          .phasor_index(phase_y_d[E_TP][g*CPR_TP_W+:CPR_TP_W]),
          .phasor_value(phasor_y[g*2*CPR_PHASOR_W+:2*CPR_PHASOR_W])
      );
    end
  endgenerate

  reg signed [ROT_W-1:0] rot_xi[0:P-1];
  reg signed [ROT_W-1:0] rot_xq[0:P-1];
  reg signed [ROT_W-1:0] rot_yi[0:P-1];
  reg signed [ROT_W-1:0] rot_yq[0:P-1];
  reg [DT_SYM_BUS_W-1:0] turned_x_next;
  reg [DT_SYM_BUS_W-1:0] turned_y_next;

  always @(posedge clk) begin : derotate
    integer i;
    for (i = 0; i < P; i = i + 1) begin
      rot_xi[i] <= turn_i(
          raw_x_d[E_TP][i*DT_CSYM_W+:DT_CSYM_W], phasor_x[i*2*CPR_PHASOR_W+:2*CPR_PHASOR_W]
      );
      rot_xq[i] <= turn_q(
          raw_x_d[E_TP][i*DT_CSYM_W+:DT_CSYM_W], phasor_x[i*2*CPR_PHASOR_W+:2*CPR_PHASOR_W]
      );
      rot_yi[i] <= turn_i(
          raw_y_d[E_TP][i*DT_CSYM_W+:DT_CSYM_W], phasor_y[i*2*CPR_PHASOR_W+:2*CPR_PHASOR_W]
      );
      rot_yq[i] <= turn_q(
          raw_y_d[E_TP][i*DT_CSYM_W+:DT_CSYM_W], phasor_y[i*2*CPR_PHASOR_W+:2*CPR_PHASOR_W]
      );
    end
  end

  always @(*) begin : rounding
    integer i;
    for (i = 0; i < P; i = i + 1) begin
      turned_x_next[i*DT_CSYM_W+:DT_CSYM_W] = {round_rot(rot_xq[i]), round_rot(rot_xi[i])};
      turned_y_next[i*DT_CSYM_W+:DT_CSYM_W] = {round_rot(rot_yq[i]), round_rot(rot_yi[i])};
    end
  end

  // ==========================================================================
  // Decision error
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpr_eq_valid <= 1'b0;
    end else begin
      cpr_eq_valid <= valid_d[E_ROT] & en_d[E_ROT];
    end
  end

  always @(posedge clk) begin : decision_error
    integer i;
    for (i = 0; i < P; i = i + 1) begin
      cpr_dec_err[i*2*DT_ERR_W+:2*DT_ERR_W] <=
          dec_err(turned_x_next[i*DT_CSYM_W+:DT_CSYM_W], level_d[E_ROT], mod_d[E_ROT]);
      cpr_dec_err[(P+i)*2*DT_ERR_W+:2*DT_ERR_W] <=
          dec_err(turned_y_next[i*DT_CSYM_W+:DT_CSYM_W], level_d[E_ROT], mod_d[E_ROT]);
    end
    cpr_test_phase <= {phase_y_d[E_ROT], phase_x_d[E_ROT]};
  end

  // ==========================================================================
  // Decision-error power
  // ==========================================================================
  localparam integer EP_WORDS = 2048 / P;
  localparam integer EP_CNT_W = (EP_WORDS > 1) ? $clog2(EP_WORDS) : 1;
  localparam integer EP_LANE_W = 2 * DT_ERR_W;
  localparam integer EP_WORD_W = EP_LANE_W + $clog2(P);
  localparam integer EP_SUM_W = EP_LANE_W + 11;
  localparam integer EP_LAST_INT = EP_WORDS - 1;
  localparam [EP_CNT_W-1:0] EP_LAST = EP_LAST_INT[EP_CNT_W-1:0];

  reg  [  P*EP_LANE_W-1:0] ep_lane_x;
  reg  [  P*EP_LANE_W-1:0] ep_lane_y;
  reg                      ep_lane_valid;
  reg  [    EP_WORD_W-1:0] ep_word_x;
  reg  [    EP_WORD_W-1:0] ep_word_y;
  reg                      ep_word_valid;
  reg  [     EP_SUM_W-1:0] ep_sum_x;
  reg  [     EP_SUM_W-1:0] ep_sum_y;
  reg  [     EP_CNT_W-1:0] ep_count;
  reg  [    EP_WORD_W-1:0] ep_word_x_next;
  reg  [    EP_WORD_W-1:0] ep_word_y_next;
  wire [     EP_SUM_W-1:0] ep_total_x;
  wire [     EP_SUM_W-1:0] ep_total_y;
  wire                     ep_last;

  assign ep_total_x = ep_sum_x + {{(EP_SUM_W - EP_WORD_W) {1'b0}}, ep_word_x};
  assign ep_total_y = ep_sum_y + {{(EP_SUM_W - EP_WORD_W) {1'b0}}, ep_word_y};
  assign ep_last    = ep_count == EP_LAST;

  // Lane energies
  always @(posedge clk) begin : error_energy
    integer i;
    for (i = 0; i < P; i = i + 1) begin
      ep_lane_x[i*EP_LANE_W+:EP_LANE_W] <= lane_energy(cpr_dec_err[i*2*DT_ERR_W+:2*DT_ERR_W]);
      ep_lane_y[i*EP_LANE_W+:EP_LANE_W] <=
          lane_energy(cpr_dec_err[(P+i)*2*DT_ERR_W+:2*DT_ERR_W]);
    end
  end

  // Word sums
  always @(*) begin : error_word_sum
    integer i;
    ep_word_x_next = {EP_WORD_W{1'b0}};
    ep_word_y_next = {EP_WORD_W{1'b0}};
    for (i = 0; i < P; i = i + 1) begin
      ep_word_x_next = ep_word_x_next +
          {{(EP_WORD_W - EP_LANE_W) {1'b0}}, ep_lane_x[i*EP_LANE_W+:EP_LANE_W]};
      ep_word_y_next = ep_word_y_next +
          {{(EP_WORD_W - EP_LANE_W) {1'b0}}, ep_lane_y[i*EP_LANE_W+:EP_LANE_W]};
    end
  end

  always @(posedge clk) begin
    ep_word_x <= ep_word_x_next;
    ep_word_y <= ep_word_y_next;
  end

  // Windows, cleared while the unit is disabled
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ep_lane_valid   <= 1'b0;
      ep_word_valid   <= 1'b0;
      ep_sum_x        <= {EP_SUM_W{1'b0}};
      ep_sum_y        <= {EP_SUM_W{1'b0}};
      ep_count        <= {EP_CNT_W{1'b0}};
      cpr_err_power_x <= {DT_CNT16_W{1'b1}};
      cpr_err_power_y <= {DT_CNT16_W{1'b1}};
    end else if (!ctl_cpr_en) begin
      ep_lane_valid   <= 1'b0;
      ep_word_valid   <= 1'b0;
      ep_sum_x        <= {EP_SUM_W{1'b0}};
      ep_sum_y        <= {EP_SUM_W{1'b0}};
      ep_count        <= {EP_CNT_W{1'b0}};
      cpr_err_power_x <= {DT_CNT16_W{1'b1}};
      cpr_err_power_y <= {DT_CNT16_W{1'b1}};
    end else begin
      ep_lane_valid <= cpr_eq_valid;
      ep_word_valid <= ep_lane_valid;
      if (ep_word_valid) begin
        if (ep_last) begin
          ep_sum_x        <= {EP_SUM_W{1'b0}};
          ep_sum_y        <= {EP_SUM_W{1'b0}};
          ep_count        <= {EP_CNT_W{1'b0}};
          cpr_err_power_x <= sat_power(ep_total_x[EP_SUM_W-1:11]);
          cpr_err_power_y <= sat_power(ep_total_y[EP_SUM_W-1:11]);
        end else begin
          ep_sum_x <= ep_total_x;
          ep_sum_y <= ep_total_y;
          ep_count <= ep_count + 1'b1;
        end
      end
    end
  end

  function [EP_LANE_W-1:0] lane_energy;
    input [2*DT_ERR_W-1:0] error;
    reg signed [DT_ERR_W-1:0] part_i;
    reg signed [DT_ERR_W-1:0] part_q;
    begin
      part_i = error[DT_ERR_W-1:0];
      part_q = error[2*DT_ERR_W-1:DT_ERR_W];
      lane_energy = part_i * part_i + part_q * part_q;
    end
  endfunction

  function [DT_CNT16_W-1:0] sat_power;
    input [EP_SUM_W-12:0] value;
    begin
      if (|value[EP_SUM_W-12:DT_CNT16_W]) sat_power = {DT_CNT16_W{1'b1}};
      else sat_power = value[DT_CNT16_W-1:0];
    end
  endfunction

  // ---- Turned symbols for the output path --------------------------------------------
  reg [DT_SYM_BUS_W-1:0] turned_x_d[E_DEC:LAST];
  reg [DT_SYM_BUS_W-1:0] turned_y_d[E_DEC:LAST];

  always @(posedge clk) begin : turned_delay
    integer s;
    turned_x_d[E_DEC] <= turned_x_next;
    turned_y_d[E_DEC] <= turned_y_next;
    for (s = E_DEC + 1; s <= LAST; s = s + 1) begin
      turned_x_d[s] <= turned_x_d[s-1];
      turned_y_d[s] <= turned_y_d[s-1];
    end
  end

  // ==========================================================================
  // Unwrap
  // ==========================================================================
  wire [P*2-1:0] quad_x;
  wire [P*2-1:0] quad_y;
  wire rough_x;
  wire rough_y;
  wire rough_many_x;
  wire rough_many_y;
  wire unwrap_valid = valid_d[E_TP] & en_d[E_TP];
  wire unwrap_clear = ~en_d[E_TP];
  wire [P*CPR_TP_W-1:0] phase_x = phase_x_d[E_TP];
  wire [P*CPR_TP_W-1:0] phase_y = phase_y_d[E_TP];
  wire [P-1:0] window_full;

  // A lane counts toward lock only if every word under its window is valid,
  // because an estimate from a part window steps at the gap without a slip.
  genvar gw;
  generate
    for (gw = 0; gw < P; gw = gw + 1) begin : g_window_full
      localparam integer FIRST_WORD = (gw - CPR_HALF + CPR_HALF * P) / P - CPR_HALF;
      localparam integer LAST_WORD = (gw + CPR_HALF) / P;
      assign window_full[gw] = &valid_d[E_TP-FIRST_WORD:E_TP-LAST_WORD];
    end
  endgenerate

  dt_cpr_unwrap #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_unwrap_x (
      .clk              (clk),
      .rst_n            (rst_n),
      .unwrap_valid     (unwrap_valid),
      .unwrap_clear     (unwrap_clear),
      .unwrap_phase     (phase_x),
      .unwrap_full      (window_full),
      .unwrap_quad      (quad_x),
      .unwrap_rough     (rough_x),
      .unwrap_rough_many(rough_many_x)
  );

  dt_cpr_unwrap #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_unwrap_y (
      .clk              (clk),
      .rst_n            (rst_n),
      .unwrap_valid     (unwrap_valid),
      .unwrap_clear     (unwrap_clear),
      .unwrap_phase     (phase_y),
      .unwrap_full      (window_full),
      .unwrap_quad      (quad_y),
      .unwrap_rough     (rough_y),
      .unwrap_rough_many(rough_many_y)
  );

  // ---- Lock score --------------------------------------------------------------
  reg [CPR_SCORE_W-1:0] score;
  reg [  CPR_SCORE_W:0] score_up;

  // A lone outlier of the 16QAM search makes two large steps, so in 16QAM a
  // word needs a few rough lanes before it counts against lock. Its outliers
  // also come in bursts, so a rough 16QAM word adds less.
  wire rough_word = mod_d[U_Q] ? (rough_many_x || rough_many_y) : (rough_x || rough_y);

  always @(*)
    score_up = {1'b0, score}
        + (mod_d[U_Q] ? CPR_SCORE_UP16[CPR_SCORE_W:0] : CPR_SCORE_UP[CPR_SCORE_W:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      score    <= {CPR_SCORE_W{1'b1}};
      cpr_lock <= 1'b0;
    end else if (!en_d[U_Q]) begin
      score    <= {CPR_SCORE_W{1'b1}};
      cpr_lock <= 1'b0;
    end else if (valid_d[U_Q]) begin
      if (rough_word) begin
        score <= score_up[CPR_SCORE_W] ? {CPR_SCORE_W{1'b1}} : score_up[CPR_SCORE_W-1:0];
        if (score_up >= CPR_SCORE_OFF[CPR_SCORE_W:0]) cpr_lock <= 1'b0;
      end else if (score != {CPR_SCORE_W{1'b0}}) begin
        score <= score - 1'b1;
        if (score == {{(CPR_SCORE_W - 1) {1'b0}}, 1'b1}) cpr_lock <= 1'b1;
      end
    end
  end

  // ---- Quadrant alignment ---------------------------------------------------------
  reg [P*2-1:0] quad_x_d[E_DEC:LAST];
  reg [P*2-1:0] quad_y_d[E_DEC:LAST];

  always @(posedge clk) begin : quad_delay
    integer s;
    quad_x_d[E_DEC] <= quad_x;
    quad_y_d[E_DEC] <= quad_y;
    for (s = E_DEC + 1; s <= LAST; s = s + 1) begin
      quad_x_d[s] <= quad_x_d[s-1];
      quad_y_d[s] <= quad_y_d[s-1];
    end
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
      .rst_n        (rst_n),
      .pilot_tag    (foe_tag),
      .pilot_lane   (pilot_lane),
      .pilot_present(pilot_present),
      .pilot_bits   (pilot_bits)
  );

  reg [NS*LANE_W-1:0] lane_d[2:LAST];
  reg [NS-1:0] present_d[2:D_IN];
  reg [NS*4-1:0] bits_d[2:E_DEC];

  always @(posedge clk) begin : pilot_delay
    integer s;
    lane_d[2]    <= pilot_lane;
    present_d[2] <= pilot_present;
    bits_d[2]    <= pilot_bits;
    for (s = 3; s <= LAST; s = s + 1) lane_d[s] <= lane_d[s-1];
    for (s = 3; s <= D_IN; s = s + 1) present_d[s] <= present_d[s-1];
    for (s = 3; s <= E_DEC; s = s + 1) bits_d[s] <= bits_d[s-1];
  end

  dt_cpr_perr #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_perr (
      .clk            (clk),
      .rst_n          (rst_n),
      .perr_word_valid(valid_d[1]),
      .perr_x         (raw_x_d[1]),
      .perr_y         (raw_y_d[1]),
      .perr_lane      (pilot_lane),
      .perr_present   (pilot_present),
      .perr_known     (pilot_bits),
      .perr_out_valid (cpr_pilot_valid),
      .perr_out       (cpr_pilot_err)
  );

  // ==========================================================================
  // Pilot decisions
  // ==========================================================================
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
      slot_lane = lane_d[E_DEC][j*LANE_W+:LANE_W];
      slot_sym_x_next[j*DT_CSYM_W+:DT_CSYM_W] = lane_sym(turned_x_d[E_DEC], slot_lane);
      slot_sym_y_next[j*DT_CSYM_W+:DT_CSYM_W] = lane_sym(turned_y_d[E_DEC], slot_lane);
      slot_phase_x_next[j*CPR_TP_W+:CPR_TP_W] = phase_x_d[E_DEC][slot_lane*CPR_TP_W+:CPR_TP_W];
      slot_phase_y_next[j*CPR_TP_W+:CPR_TP_W] = phase_y_d[E_DEC][slot_lane*CPR_TP_W+:CPR_TP_W];
      slot_quad_x_next[j*2+:2] = quad_x_d[E_DEC][slot_lane*2+:2];
      slot_quad_y_next[j*2+:2] = quad_y_d[E_DEC][slot_lane*2+:2];
    end
  end

  wire [3:0] off_prev;
  wire hold;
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
      .slip_valid      (valid_d[D_IN]),
      .slip_en         (en_d[D_IN]),
      .slip_present    (present_d[D_IN]),
      .slip_bits       (bits_d[E_DEC]),
      .slip_sym_x      (slot_sym_x_next),
      .slip_sym_y      (slot_sym_y_next),
      .slip_phase_x    (slot_phase_x_next),
      .slip_phase_y    (slot_phase_y_next),
      .slip_quad_x     (slot_quad_x_next),
      .slip_quad_y     (slot_quad_y_next),
      .fsync_quad      (fsync_quad),
      .fsync_quad_valid(fsync_quad_valid),
      .slip_off_prev   (off_prev),
      .slip_hold       (hold),
      .slip_decided    (decided),
      .slip_offset     (offset)
  );

  // ==========================================================================
  // Confirmation and quadrant turn
  // ==========================================================================
  wire [DT_SYM_BUS_W-1:0] out_x;
  wire [DT_SYM_BUS_W-1:0] out_y;

  dt_cpr_confirm #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_confirm (
      .clk               (clk),
      .rst_n             (rst_n),
      .confirm_en        (en_d[LAST]),
      .confirm_off_prev  (off_prev),
      .confirm_hold      (hold),
      .confirm_decided   (decided),
      .confirm_offset    (offset),
      .confirm_lane      (lane_d[LAST]),
      .confirm_next_lane (lane_d[LAST-K][LANE_W-1:0]),
      .confirm_turned_x  (turned_x_d[LAST]),
      .confirm_turned_y  (turned_y_d[LAST]),
      .confirm_quad_x    (quad_x_d[LAST]),
      .confirm_quad_y    (quad_y_d[LAST]),
      .confirm_raw_x     (raw_x_d[LAST]),
      .confirm_raw_y     (raw_y_d[LAST]),
      .confirm_x         (out_x),
      .confirm_y         (out_y),
      .confirm_slip_count(cpr_slip_count)
  );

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



  // x - dec(x) on the grid of L (QPSK) or L and 3L (16QAM)
  function automatic [DT_ERR_W-1:0] err_part;
    input [DT_SYM_W-1:0] part;
    input [CPR_LEVEL_W-1:0] level;
    input mod16;
    reg [DT_SYM_W:0] mag;
    reg [DT_SYM_W:0] nearest;
    reg signed [DT_SYM_W+1:0] value;
    begin
      mag = part[DT_SYM_W-1] ? -{1'b1, part} : {1'b0, part};
      if (mod16 && mag >= {{(DT_SYM_W - CPR_LEVEL_W) {1'b0}}, level, 1'b0})
        nearest = {{(DT_SYM_W - CPR_LEVEL_W) {1'b0}}, level, 1'b0}
                + {{(DT_SYM_W + 1 - CPR_LEVEL_W) {1'b0}}, level};
      else nearest = {{(DT_SYM_W + 1 - CPR_LEVEL_W) {1'b0}}, level};
      if (part[DT_SYM_W-1])
        value = $signed({{2{part[DT_SYM_W-1]}}, part}) + $signed({1'b0, nearest});
      else value = $signed({2'b00, part}) - $signed({1'b0, nearest});
      if (value[DT_SYM_W+1:DT_ERR_W-1] == {(DT_SYM_W + 3 - DT_ERR_W) {1'b0}}
          || value[DT_SYM_W+1:DT_ERR_W-1] == {(DT_SYM_W + 3 - DT_ERR_W) {1'b1}})
        err_part = value[DT_ERR_W-1:0];
      else err_part = {value[DT_SYM_W+1], {(DT_ERR_W - 1) {~value[DT_SYM_W+1]}}};
    end
  endfunction

  function automatic [2*DT_ERR_W-1:0] dec_err;
    input [DT_CSYM_W-1:0] sym;
    input [CPR_LEVEL_W-1:0] level;
    input mod16;
    begin
      dec_err = {
        err_part(sym[DT_CSYM_W-1:DT_SYM_W], level, mod16), err_part(sym[DT_SYM_W-1:0], level, mod16)
      };
    end
  endfunction



endmodule
