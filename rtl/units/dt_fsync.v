// ============================================================================
// dt_fsync.v : frame synchronization, ambiguity removal and timestamps
// ============================================================================
module dt_fsync (
    clk,
    rst_n,
    mimo_valid,
    mimo_x,
    mimo_y,
    tr_phase,
    eqa_delay,
    eqa_delay_valid,
    eqa_curv,
    eqa_curv_valid,
    eqa_reload,
    ctl_cd_applied,
    foe_nco_freq,
    ctl_symtime,
    cpr_valid,
    cpr_x,
    cpr_y,
    cpr_tag,
    ctl_fsync_en,
    ctl_quad_en,
    ctl_mod16,
    fsync_valid,
    fsync_x,
    fsync_y,
    fsync_tag,
    fsync_swap,
    fsync_conj,
    fsync_quad,
    fsync_quad_valid,
    fsync_move,
    fsync_move_row,
    fsync_move_dir,
    fsync_ts,
    fsync_ts_valid,
    fsync_found,
    fsync_lagged,
    fsync_lock,
    fsync_miss_count
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_fsync.vh"
  input wire clk;
  input wire rst_n;
  input wire mimo_valid;
  input wire [DT_SYM_BUS_W-1:0] mimo_x;
  input wire [DT_SYM_BUS_W-1:0] mimo_y;
  input wire [DT_TPHASE_W-1:0] tr_phase;
  input wire [DT_CENT_W-1:0] eqa_delay;
  input wire eqa_delay_valid;
  input wire [15:0] eqa_curv;
  input wire eqa_curv_valid;
  input wire eqa_reload;
  input wire [DT_CD_W-1:0] ctl_cd_applied;
  input wire [DT_NCO_W-1:0] foe_nco_freq;
  input wire [DT_TIME_W-1:0] ctl_symtime;
  input wire cpr_valid;
  input wire [DT_SYM_BUS_W-1:0] cpr_x;
  input wire [DT_SYM_BUS_W-1:0] cpr_y;
  input wire [DT_TAG_W-1:0] cpr_tag;
  input wire ctl_fsync_en;
  input wire ctl_quad_en;
  // Training symbols are QPSK corner points in both modulations.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire ctl_mod16;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg fsync_valid;
  output reg [DT_SYM_BUS_W-1:0] fsync_x;
  output reg [DT_SYM_BUS_W-1:0] fsync_y;
  output reg [DT_TAG_W-1:0] fsync_tag;
  output reg fsync_swap;
  output reg fsync_conj;
  output reg [3:0] fsync_quad;
  output reg fsync_quad_valid;
  output reg fsync_move;
  output reg fsync_move_row;
  output reg fsync_move_dir;
  output wire [DT_TS_W-1:0] fsync_ts;
  output wire fsync_ts_valid;
  output wire fsync_found;
  output reg fsync_lagged;
  output wire fsync_lock;
  output reg [7:0] fsync_miss_count;

  localparam [1:0] ST_SCAN = 2'd0;
  localparam [1:0] ST_CONFIRM = 2'd1;
  localparam [1:0] ST_FOUND = 2'd2;
  localparam integer MW = DT_FS_MET_W;
  localparam [DT_WIDX_W-1:0] LAST_WORD = {DT_WIDX_W{1'b1}};

  // ==========================================================================
  // Word counter and training search
  // ==========================================================================
  reg  [DT_WIDX_W-1:0] word_count;

  wire                 srch_valid;
  wire [DT_WIDX_W-1:0] srch_count;
  wire [DT_LANE_W-1:0] srch_lane;
  wire [          1:0] srch_hyp;
  wire [       MW-1:0] srch_metric;
  wire [      4*P-1:0] srch_hits;
  wire [          1:0] srch_lag_zero;
  wire [          1:0] srch_lag_late;
  wire [          1:0] srch_lag_match;
  reg  [DT_LANE_W-1:0] cand_lane;
  reg  [          1:0] cand_hyp;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_count <= {DT_WIDX_W{1'b0}};
    end else if (mimo_valid) begin
      word_count <= word_count + 1'b1;
    end
  end

  dt_fsync_srch #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_srch (
      .clk           (clk),
      .rst_n         (rst_n),
      .srch_in_valid (mimo_valid),
      .srch_in_x     (mimo_x),
      .srch_in_y     (mimo_y),
      .srch_in_count (word_count),
      .srch_cand_lane(cand_lane),
      .srch_cand_hyp (cand_hyp),
      .srch_valid    (srch_valid),
      .srch_count    (srch_count),
      .srch_lane     (srch_lane),
      .srch_hyp      (srch_hyp),
      .srch_metric   (srch_metric),
      .srch_hits     (srch_hits),
      .srch_lag_zero (srch_lag_zero),
      .srch_lag_late (srch_lag_late),
      .srch_lag_match(srch_lag_match)
  );

  // ==========================================================================
  // Frame state
  // ==========================================================================
  reg [1:0] state;
  reg [DT_WIDX_W-1:0] window_count;
  reg [MW-1:0] best_metric;
  reg [DT_LANE_W-1:0] best_lane;
  reg [1:0] best_hyp;
  reg [DT_WIDX_W-1:0] best_count;
  reg [DT_WIDX_W-1:0] cand_count;
  reg [1:0] hit_count;
  reg [1:0] miss_run;
  reg found;
  reg lock;
  reg quad_sent;
  reg quad_marked;
  reg search_missed;
  reg search_moved;
  reg [1:0] move_count;

  wire quad_done;
  wire [3:0] quad_value;
  wire [1:0] quad_match;
  wire [1:0] quad_early;
  wire [1:0] quad_late;

  // Best of the window including the word now delivered
  wire take_new = (window_count == {DT_WIDX_W{1'b0}}) | (srch_metric > best_metric);
  wire [MW-1:0] final_metric = take_new ? srch_metric : best_metric;
  wire [DT_LANE_W-1:0] final_lane = take_new ? srch_lane : best_lane;
  wire [1:0] final_hyp = take_new ? srch_hyp : best_hyp;
  wire [DT_WIDX_W-1:0] final_count = take_new ? srch_count : best_count;
  wire final_hit = final_metric >= DT_FS_THR[MW-1:0];

  wire check_word = srch_valid & (srch_count == cand_count);
  wire check_hit = srch_hits[{cand_lane, cand_hyp}];
  wire miss_count_full = &fsync_miss_count;

  // Training start at dt_cpr's output
  wire                 cpr_first = cpr_valid & cpr_tag[DT_TAG_VLD_BIT]
                       & (cpr_tag[DT_TAG_IDX_LSB+:DT_WIDX_W] == {DT_WIDX_W{1'b0}});
  // Lag of each output, X in bit 0
  wire [1:0] at_zero = quad_match & ~quad_early & ~quad_late;
  wire [1:0] one_off = quad_match & (quad_early | quad_late);
  wire lag_x = at_zero[1] & one_off[0];
  wire lag_y = at_zero[0] & one_off[1];
  wire move_left = (move_count < DT_FS_MOVE_MAX[1:0]);

  wire quad_send = quad_done & quad_marked & found & (&at_zero);
  wire move_send = quad_done & quad_marked & found & (lag_x | lag_y) & move_left & ~eqa_reload;
  wire lag_in_lock = quad_done & ~quad_marked & lock & (|one_off);
  wire quad_mismatch = quad_done & ~quad_marked & lock & ((quad_value != 4'd0) | ~(&at_zero));
  wire check_miss = (state == ST_FOUND) & check_word & ~check_hit;
  wire drop = check_miss & (miss_run == DT_FS_MISS_MAX[1:0] - 2'd1);

  // Lag at the search check, dt_mimo outputs before the exchange
  wire [1:0] srch_on_time = srch_lag_match & srch_lag_zero;
  wire [1:0] srch_off = srch_lag_match & ~srch_lag_zero;
  wire srch_lag_x = srch_on_time[1] & srch_off[0];
  wire srch_lag_y = srch_on_time[0] & srch_off[1];
  wire srch_lagged = (DT_FS_SRCH_LAG_EN != 0) & (srch_lag_x | srch_lag_y);
  wire found_now = (state == ST_CONFIRM) & check_hit & (hit_count == 2'd2);
  wire lag_check = check_word & (found_now | (state == ST_FOUND));
  wire search_move = lag_check & srch_lagged & ~ctl_quad_en & ~drop & move_left & ~eqa_reload;

  // A training whose search check missed has been counted already
  wire train_fail = check_miss | (quad_mismatch & ~search_missed);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state            <= ST_SCAN;
      window_count     <= {DT_WIDX_W{1'b0}};
      best_metric      <= {MW{1'b0}};
      best_lane        <= {DT_LANE_W{1'b0}};
      best_hyp         <= 2'd0;
      best_count       <= {DT_WIDX_W{1'b0}};
      cand_lane        <= {DT_LANE_W{1'b0}};
      cand_hyp         <= 2'd0;
      cand_count       <= {DT_WIDX_W{1'b0}};
      hit_count        <= 2'd0;
      miss_run         <= 2'd0;
      found            <= 1'b0;
      lock             <= 1'b0;
      quad_sent        <= 1'b0;
      quad_marked      <= 1'b0;
      search_missed    <= 1'b0;
      search_moved     <= 1'b0;
      move_count       <= 2'd0;
      fsync_lagged     <= 1'b0;
      fsync_quad       <= 4'd0;
      fsync_quad_valid <= 1'b0;
      fsync_move       <= 1'b0;
      fsync_move_row   <= 1'b0;
      fsync_move_dir   <= 1'b0;
      fsync_miss_count <= 8'd0;
    end else if (!ctl_fsync_en) begin
      state            <= ST_SCAN;
      window_count     <= {DT_WIDX_W{1'b0}};
      cand_lane        <= {DT_LANE_W{1'b0}};
      cand_hyp         <= 2'd0;
      cand_count       <= {DT_WIDX_W{1'b0}};
      hit_count        <= 2'd0;
      miss_run         <= 2'd0;
      found            <= 1'b0;
      lock             <= 1'b0;
      quad_sent        <= 1'b0;
      quad_marked      <= 1'b0;
      search_missed    <= 1'b0;
      search_moved     <= 1'b0;
      move_count       <= 2'd0;
      fsync_lagged     <= 1'b0;
      fsync_quad_valid <= 1'b0;
      fsync_move       <= 1'b0;
      fsync_miss_count <= 8'd0;
    end else begin
      fsync_quad_valid <= 1'b0;
      fsync_move       <= 1'b0;

      case (state)
        ST_SCAN: begin
          if (srch_valid) begin
            best_metric  <= final_metric;
            best_lane    <= final_lane;
            best_hyp     <= final_hyp;
            best_count   <= final_count;
            window_count <= window_count + 1'b1;
            if (window_count == LAST_WORD && final_hit) begin
              state      <= ST_CONFIRM;
              cand_lane  <= final_lane;
              cand_hyp   <= final_hyp;
              cand_count <= final_count;
              hit_count  <= 2'd1;
            end
          end
        end

        ST_CONFIRM: begin
          if (check_word) begin
            if (check_hit) begin
              hit_count <= hit_count + 1'b1;
              if (hit_count == 2'd2) begin
                state    <= ST_FOUND;
                found    <= 1'b1;
                miss_run <= 2'd0;
              end
            end else begin
              state        <= ST_SCAN;
              window_count <= {DT_WIDX_W{1'b0}};
            end
          end
        end

        default: begin
          if (check_word) begin
            search_missed <= ~check_hit;
            if (check_hit) begin
              miss_run <= 2'd0;
            end else if (drop) begin
              state        <= ST_SCAN;
              window_count <= {DT_WIDX_W{1'b0}};
              found        <= 1'b0;
              lock         <= 1'b0;
              quad_sent    <= 1'b0;
              quad_marked  <= 1'b0;
            end else begin
              miss_run <= miss_run + 1'b1;
            end
          end
        end
      endcase

      // Lag check of the search, the check that clears found included
      if (lag_check) begin
        fsync_lagged <= srch_lagged;
      end

      // Quadrant sent once per acquisition, never on a training that the
      // search check has moved
      if (found && cpr_first && !drop) begin
        quad_marked <= ctl_quad_en & ~quad_sent & ~search_moved;
      end
      if (search_move) begin
        search_moved <= 1'b1;
      end else if (!found || cpr_first) begin
        search_moved <= 1'b0;
      end
      if (quad_send && !drop) begin
        fsync_quad       <= quad_value;
        fsync_quad_valid <= 1'b1;
        quad_sent        <= 1'b1;
        quad_marked      <= 1'b0;
        lock             <= 1'b1;
      end

      // A polarization one symbol off in lock ends the frame lock
      if (lag_in_lock) begin
        lock <= 1'b0;
      end

      // Row of the lagged output, mapped back through the exchange at
      // dt_cpr's output. The two checks never move in the same clock.
      if (search_move) begin
        fsync_move     <= 1'b1;
        fsync_move_row <= srch_lag_y;
        fsync_move_dir <= srch_lag_y ? srch_lag_late[1] : srch_lag_late[0];
        move_count     <= move_count + 1'b1;
      end else if (!found) begin
        move_count <= 2'd0;
      end else if (move_send && !drop) begin
        fsync_move     <= 1'b1;
        fsync_move_row <= lag_y ^ cand_hyp[1];
        fsync_move_dir <= lag_y ? quad_late[1] : quad_late[0];
        move_count     <= move_count + 1'b1;
      end

      // Failed trainings in lock, one count each
      if (lock && train_fail && !miss_count_full) begin
        fsync_miss_count <= fsync_miss_count + 1'b1;
      end
    end
  end

  assign fsync_found = found;
  assign fsync_lock  = lock;

  // ==========================================================================
  // In-line stage
  // ==========================================================================
  localparam [DT_SYM_W-1:0] SYM_MIN = {1'b1, {(DT_SYM_W - 1) {1'b0}}};
  localparam [DT_SYM_W-1:0] SYM_MAX = {1'b0, {(DT_SYM_W - 1) {1'b1}}};

  wire                       swap = found & cand_hyp[1];
  wire                       conj = found & cand_hyp[0];
  wire    [   DT_WIDX_W-1:0] word_index = word_count - cand_count;
  wire    [DT_SYM_BUS_W-1:0] pick_x = swap ? mimo_y : mimo_x;
  wire    [DT_SYM_BUS_W-1:0] pick_y = swap ? mimo_x : mimo_y;
  reg     [DT_SYM_BUS_W-1:0] fix_x;
  reg     [DT_SYM_BUS_W-1:0] fix_y;
  integer                    i;

  // Conjugate with saturation, -512 becomes +511
  always @(*) begin
    fix_x = pick_x;
    fix_y = pick_y;
    if (conj) begin
      for (i = 0; i < P; i = i + 1) begin
        fix_x[i*DT_CSYM_W+DT_SYM_W+:DT_SYM_W] =
            (pick_x[i*DT_CSYM_W+DT_SYM_W+:DT_SYM_W] == SYM_MIN) ? SYM_MAX
            : (~pick_x[i*DT_CSYM_W+DT_SYM_W+:DT_SYM_W] + 1'b1);
        fix_y[i*DT_CSYM_W+DT_SYM_W+:DT_SYM_W] =
            (pick_y[i*DT_CSYM_W+DT_SYM_W+:DT_SYM_W] == SYM_MIN) ? SYM_MAX
            : (~pick_y[i*DT_CSYM_W+DT_SYM_W+:DT_SYM_W] + 1'b1);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsync_valid <= 1'b0;
      fsync_tag   <= {DT_TAG_W{1'b0}};
      fsync_swap  <= 1'b0;
      fsync_conj  <= 1'b0;
    end else begin
      fsync_valid <= mimo_valid;
      if (mimo_valid) begin
        fsync_tag  <= found ? {1'b1, cand_lane, word_index} : {DT_TAG_W{1'b0}};
        fsync_swap <= swap;
        fsync_conj <= conj;
      end
    end
  end

  always @(posedge clk) begin
    fsync_x <= fix_x;
    fsync_y <= fix_y;
  end

  // ==========================================================================
  // Quadrant at dt_cpr's output
  // ==========================================================================
  dt_fsync_quad #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_quad (
      .clk          (clk),
      .rst_n        (rst_n),
      .quad_in_valid(cpr_valid & found),
      .quad_in_x    (cpr_x),
      .quad_in_y    (cpr_y),
      .quad_in_tag  (cpr_tag),
      .quad_done    (quad_done),
      .quad_value   (quad_value),
      .quad_match   (quad_match),
      .quad_early   (quad_early),
      .quad_late    (quad_late)
  );

  // ==========================================================================
  // Timestamp
  // ==========================================================================
  wire ts_take = mimo_valid & lock & (word_index == {DT_WIDX_W{1'b0}});

  dt_fsync_ts #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_ts (
      .clk            (clk),
      .rst_n          (rst_n),
      .ts_take        (ts_take),
      .ts_lane        (cand_lane),
      .ts_conj        (conj),
      .ctl_symtime    (ctl_symtime),
      .tr_phase       (tr_phase),
      .eqa_delay      (eqa_delay),
      .eqa_delay_valid(eqa_delay_valid),
      .eqa_curv       (eqa_curv),
      .eqa_curv_valid (eqa_curv_valid),
      .ctl_cd_applied (ctl_cd_applied),
      .foe_nco_freq   (foe_nco_freq),
      .fsync_ts       (fsync_ts),
      .fsync_ts_valid (fsync_ts_valid)
  );

endmodule
