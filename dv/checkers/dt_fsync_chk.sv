// ============================================================================
// dt_fsync_chk.sv : bound assertions for dt_fsync
// ============================================================================
module dt_fsync_chk #(
    parameter int P        = 64,
    parameter int WIDX_W   = 7,
    parameter int LANE_W   = 6,
    parameter int TAG_W    = 14,
    parameter int SYM_W    = 10,
    parameter int SRCH_LAG = 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 mimo_valid,
    input logic [P*2*SYM_W-1:0] mimo_x,
    input logic [P*2*SYM_W-1:0] mimo_y,
    input logic                 ctl_fsync_en,
    input logic                 ctl_quad_en,
    input logic                 fsync_valid,
    input logic [P*2*SYM_W-1:0] fsync_x,
    input logic [P*2*SYM_W-1:0] fsync_y,
    input logic [    TAG_W-1:0] fsync_tag,
    input logic                 fsync_swap,
    input logic                 fsync_conj,
    input logic                 fsync_quad_valid,
    input logic                 fsync_move,
    input logic                 fsync_ts_valid,
    input logic                 ts_take,
    input logic                 eqa_curv_valid,
    input logic                 eqa_delay_valid,
    input logic                 eqa_reload,
    input logic                 search_check,
    input logic                 fsync_found,
    input logic                 fsync_lagged,
    input logic                 fsync_lock,
    input logic [          7:0] fsync_miss_count
);

  localparam int CSYM_W = 2 * SYM_W;
  localparam logic signed [SYM_W-1:0] SYM_MIN = -(2 ** (SYM_W - 1));
  localparam logic signed [SYM_W-1:0] SYM_MAX = 2 ** (SYM_W - 1) - 1;

  wire              tag_valid = fsync_tag[WIDX_W+LANE_W];
  wire [WIDX_W-1:0] tag_index = fsync_tag[WIDX_W-1:0];
  wire [LANE_W-1:0] tag_lane = fsync_tag[WIDX_W+:LANE_W];

  // ==========================================================================
  // Latency and in-line data
  // ==========================================================================
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) fsync_valid == $past(mimo_valid));

  function automatic logic [P*CSYM_W-1:0] fix(input logic [P*CSYM_W-1:0] bus, input logic conj);
    fix = bus;
    if (conj) begin
      for (int i = 0; i < P; i++) begin
        logic signed [SYM_W-1:0] q;
        q = bus[i*CSYM_W+SYM_W+:SYM_W];
        fix[i*CSYM_W+SYM_W+:SYM_W] = (q == SYM_MIN) ? SYM_MAX : -q;
      end
    end
  endfunction

  a_data_x :
  assert property (@(posedge clk) disable iff (!rst_n) fsync_valid |-> fsync_x == fix(
      fsync_swap ? $past(mimo_y) : $past(mimo_x), fsync_conj
  ));

  a_data_y :
  assert property (@(posedge clk) disable iff (!rst_n) fsync_valid |-> fsync_y == fix(
      fsync_swap ? $past(mimo_x) : $past(mimo_y), fsync_conj
  ));

  // ==========================================================================
  // Saturation
  // ==========================================================================
  logic conj_min;

  always_comb begin
    conj_min = 1'b0;
    for (int i = 0; i < P; i++) begin
      if (fsync_x[i*CSYM_W+SYM_W+:SYM_W] == SYM_MIN || fsync_y[i*CSYM_W+SYM_W+:SYM_W] == SYM_MIN)
        conj_min = 1'b1;
    end
  end

  a_conj_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) fsync_valid && fsync_conj |-> !conj_min);

  a_miss_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsync_miss_count == 8'hFF && ctl_fsync_en |=> fsync_miss_count == 8'hFF);

  // ==========================================================================
  // Frame tag
  // ==========================================================================
  logic              last_tag_valid;
  logic [WIDX_W-1:0] last_index;
  logic [LANE_W-1:0] last_lane;
  logic              last_swap;
  logic              last_conj;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_tag_valid <= 1'b0;
      last_index     <= '0;
      last_lane      <= '0;
      last_swap      <= 1'b0;
      last_conj      <= 1'b0;
    end else if (fsync_valid) begin
      last_tag_valid <= tag_valid;
      last_index     <= tag_index;
      last_lane      <= tag_lane;
      last_swap      <= fsync_swap;
      last_conj      <= fsync_conj;
    end
  end

  a_tag_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsync_valid && tag_valid && last_tag_valid |-> tag_index == WIDX_W'(last_index + 1'b1));

  a_tag_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsync_valid && tag_valid && last_tag_valid
      |-> tag_lane == last_lane && fsync_swap == last_swap && fsync_conj == last_conj);

  a_untagged_plain :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsync_valid && !tag_valid |-> tag_index == '0 && tag_lane == '0 && !fsync_swap && !fsync_conj);

  a_flags_with_word :
  assert property (@(posedge clk) disable iff (!rst_n) !fsync_valid |-> $stable(
      fsync_tag
  ) && $stable(
      fsync_swap
  ) && $stable(
      fsync_conj
  ));

  // ==========================================================================
  // Lock, quadrant and timestamp
  // ==========================================================================
  a_lock_found :
  assert property (@(posedge clk) disable iff (!rst_n) fsync_lock |-> fsync_found);

  a_lock_with_quad :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(fsync_lock) |-> fsync_quad_valid);

  logic quad_sent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) quad_sent <= 1'b0;
    else if (!fsync_found) quad_sent <= 1'b0;
    else if (fsync_quad_valid) quad_sent <= 1'b1;
  end

  a_quad_once :
  assert property (@(posedge clk) disable iff (!rst_n) fsync_quad_valid |-> !quad_sent);

  // ==========================================================================
  // Row moves and the miss count
  // ==========================================================================
  int unsigned moves;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) moves <= 0;
    else if (!fsync_found) moves <= 0;
    else if (fsync_move) moves <= moves + 1;
  end

  a_move_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fsync_move |=> !fsync_move);

  a_move_before_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsync_move |-> fsync_found && !fsync_lock && !fsync_quad_valid);

  a_move_not_on_reload :
  assert property (@(posedge clk) disable iff (!rst_n) fsync_move |-> !$past(eqa_reload));

  a_move_limit :
  assert property (@(posedge clk) disable iff (!rst_n) fsync_move |-> moves < 2);

  // ==========================================================================
  // Lag check of the search
  // ==========================================================================
  a_lagged_at_check :
  assert property (@(posedge clk) disable iff (!rst_n)
      $changed(fsync_lagged) |-> $past(search_check) || !$past(ctl_fsync_en));

  a_lagged_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !ctl_fsync_en |=> !fsync_lagged);

  // Without the search lag check the flag stays 0, so the search moves no row
  a_lagged_off :
  assert property (@(posedge clk) disable iff (!rst_n) SRCH_LAG != 0 || !fsync_lagged);

  // The check at dt_cpr's output never decides in the clock of a search
  // check, so a move in the clock after one is the search check's own.
  a_search_move_quad_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsync_move && $past(search_check) |-> !$past(ctl_quad_en) && fsync_lagged);

  // Both checks of a training fall before the next training word, and the
  // training adds at most one
  int unsigned miss_adds;
  logic [7:0] miss_before;
  wire training_word = fsync_valid && tag_valid && tag_index == '0;
  wire miss_add = fsync_miss_count > miss_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_before <= '0;
      miss_adds   <= 0;
    end else begin
      miss_before <= fsync_miss_count;
      if (training_word) miss_adds <= miss_add ? 1 : 0;
      else if (miss_add) miss_adds <= miss_adds + 1;
    end
  end

  a_miss_once_per_training :
  assert property (@(posedge clk) disable iff (!rst_n) miss_adds <= 1);

  a_ts_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fsync_ts_valid |=> !fsync_ts_valid);

  // A stamp follows every training taken with the curvature valid and the
  // delay valid 14 clocks later, and no other
  a_ts_needs_curv :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsync_ts_valid |-> $past(ts_take && eqa_curv_valid, 17) && $past(eqa_delay_valid, 3));

  a_ts_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      ts_take && eqa_curv_valid ##14 eqa_delay_valid |-> ##3 fsync_ts_valid);

endmodule

bind dt_fsync dt_fsync_chk #(
    .P       (P),
    .WIDX_W  (DT_WIDX_W),
    .LANE_W  (DT_LANE_W),
    .TAG_W   (DT_TAG_W),
    .SYM_W   (DT_SYM_W),
    .SRCH_LAG(DT_FS_SRCH_LAG_EN)
) u_fsync_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .mimo_valid      (mimo_valid),
    .mimo_x          (mimo_x),
    .mimo_y          (mimo_y),
    .ctl_fsync_en    (ctl_fsync_en),
    .ctl_quad_en     (ctl_quad_en),
    .fsync_valid     (fsync_valid),
    .fsync_x         (fsync_x),
    .fsync_y         (fsync_y),
    .fsync_tag       (fsync_tag),
    .fsync_swap      (fsync_swap),
    .fsync_conj      (fsync_conj),
    .fsync_quad_valid(fsync_quad_valid),
    .fsync_move      (fsync_move),
    .fsync_ts_valid  (fsync_ts_valid),
    .ts_take         (ts_take),
    .eqa_curv_valid  (eqa_curv_valid),
    .eqa_delay_valid (eqa_delay_valid),
    .eqa_reload      (eqa_reload),
    .search_check    (check_word),
    .fsync_found     (fsync_found),
    .fsync_lagged    (fsync_lagged),
    .fsync_lock      (fsync_lock),
    .fsync_miss_count(fsync_miss_count)
);
