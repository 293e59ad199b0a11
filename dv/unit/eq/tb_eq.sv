// ============================================================================
// tb_eq.sv : unit harness for dt_mimo and dt_eqa
// ============================================================================
module tb_eq;
  parameter integer P = 8;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"

  localparam integer WATCHDOG = 200000;

  logic                       clk;
  logic                       rst_n;
  logic                       tr_valid;
  logic [   DT_SMP_BUS_W-1:0] tr_x;
  logic [   DT_SMP_BUS_W-1:0] tr_y;
  logic                       mimo_valid;
  logic [   DT_SYM_BUS_W-1:0] mimo_x;
  logic [   DT_SYM_BUS_W-1:0] mimo_y;
  logic [  DT_TAPS_BUS_W-1:0] eqa_taps;
  logic [  DT_TAPS_BUS_W-1:0] fixed_taps;
  logic [  DT_TAPS_BUS_W-1:0] filter_taps;
  logic                       eqa_shift_req;
  logic                       eqa_shift_dir;
  logic [      DT_CENT_W-1:0] eqa_centroid;
  logic [      DT_CENT_W-1:0] eqa_delay;
  logic [               15:0] eqa_curv;
  logic                       eqa_curv_valid;
  logic                       eqa_reload;
  logic                       eqa_delay_valid;
  logic                       eqa_singular;
  logic [     DT_CNT16_W-1:0] eqa_err_power;
  logic [     DT_CNT16_W-1:0] eqa_out_power;
  logic [                1:0] ctl_eq_mode;
  logic [                3:0] ctl_eq_mu;
  logic [                2:0] ctl_eq_avg;
  logic [                3:0] ctl_eq_rde_mu;
  logic [                2:0] ctl_eq_rde_avg;
  logic [                3:0] ctl_eq_dd_mu;
  logic [                2:0] ctl_eq_dd_avg;
  logic [                7:0] ctl_eq_dd_limit;
  logic [               15:0] ctl_eq_cma_r2;
  logic                       fsync_valid;
  logic [       DT_TAG_W-1:0] fsync_tag;
  logic                       fsync_swap;
  logic                       fsync_conj;
  logic                       fsync_move;
  logic                       fsync_move_row;
  logic                       fsync_move_dir;
  logic [DT_PHASOR_BUS_W-1:0] foe_phasor;
  logic                       cpr_eq_valid;
  logic [   DT_TPI_BUS_W-1:0] cpr_test_phase;
  logic [  DT_DERR_BUS_W-1:0] cpr_dec_err;
  logic                       ctl_eq_init;
  logic                       use_fixed;
  logic                       tr_shift_ack;
  int                         ack_delay;
  int                         ack_row;

  // ==========================================================================
  // Units
  // ==========================================================================
  assign filter_taps = use_fixed ? fixed_taps : eqa_taps;

  dt_mimo #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_mimo (
      .clk       (clk),
      .rst_n     (rst_n),
      .tr_valid    (tr_valid),
      .tr_x        (tr_x),
      .tr_y        (tr_y),
      // The harness has no dt_tr to give the seam sample, so dt_mimo's
      // history edit at a move is checked at the top level only.
      .tr_shift_ack(1'b0),
      .tr_shift_dir(1'b0),
      .tr_seam_x   ({DT_CPX_W{1'b0}}),
      .tr_seam_y   ({DT_CPX_W{1'b0}}),
      .eqa_taps    (filter_taps),
      .mimo_valid  (mimo_valid),
      .mimo_x      (mimo_x),
      .mimo_y      (mimo_y)
  );

  dt_eqa #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_eqa (
      .clk           (clk),
      .rst_n         (rst_n),
      .tr_valid      (tr_valid),
      .tr_x          (tr_x),
      .tr_y          (tr_y),
      .mimo_valid    (mimo_valid),
      .mimo_x        (mimo_x),
      .mimo_y        (mimo_y),
      .fsync_valid   (fsync_valid),
      .fsync_tag     (fsync_tag),
      .fsync_swap    (fsync_swap),
      .fsync_conj    (fsync_conj),
      .fsync_move    (fsync_move),
      .fsync_move_row(fsync_move_row),
      .fsync_move_dir(fsync_move_dir),
      .foe_phasor    (foe_phasor),
      .cpr_eq_valid  (cpr_eq_valid),
      .cpr_test_phase(cpr_test_phase),
      .cpr_dec_err   (cpr_dec_err),
      .tr_shift_ack  (tr_shift_ack),
      .ctl_eq_mode   (ctl_eq_mode),
      .ctl_eq_mu     (ctl_eq_mu),
      .ctl_eq_avg    (ctl_eq_avg),
      .ctl_eq_rde_mu (ctl_eq_rde_mu),
      .ctl_eq_rde_avg(ctl_eq_rde_avg),
      .ctl_eq_dd_mu  (ctl_eq_dd_mu),
      .ctl_eq_dd_avg (ctl_eq_dd_avg),
      .ctl_eq_dd_limit(ctl_eq_dd_limit),
      .ctl_eq_cma_r2 (ctl_eq_cma_r2),
      .ctl_eq_init   (ctl_eq_init),
      .eqa_taps      (eqa_taps),
      .eqa_shift_req (eqa_shift_req),
      .eqa_shift_dir (eqa_shift_dir),
      .eqa_centroid  (eqa_centroid),
      .eqa_delay     (eqa_delay),
      .eqa_curv      (eqa_curv),
      .eqa_curv_valid(eqa_curv_valid),
      .eqa_reload    (eqa_reload),
      .eqa_delay_valid(eqa_delay_valid),
      .eqa_singular  (eqa_singular),
      .eqa_err_power (eqa_err_power),
      .eqa_out_power (eqa_out_power)
  );

  // ==========================================================================
  // Clock, reset and stimulus
  // ==========================================================================
  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Optional backdoor load of the internal taps, to reach tap states such as
  // parallel rows that the loop does not produce in a short run
  localparam integer HALL_W = DT_NFILT * DT_NTAP * 2 * 22;
  logic [HALL_W-1:0] load_taps;
  int load_row;

  // Optional rows that carry a training word, as dt_fsync tags it
  bit train_rows[int];

  // Optional row move requests, each a row of the stimulus with its filter
  // row and direction
  int move_rows[int];
  localparam [DT_TAG_W-1:0] TRAIN_TAG = {1'b1, {(DT_TAG_W - 1) {1'b0}}};

  string stim_path;
  string out_path;
  int stim_fd;
  int out_fd;
  int cycle;
  int fields;
  int line_reset;
  int line_valid;
  int line_init;
  int line_mode;
  int line_mu;
  int line_avg;
  int line_r2;
  int line_rde_mu;
  int line_rde_avg;
  int line_dd_mu;
  int line_dd_avg;
  int line_limit;
  int line_swap;
  int line_conj;
  int line_eq_valid;
  logic [DT_SMP_BUS_W-1:0] line_x;
  logic [DT_SMP_BUS_W-1:0] line_y;
  logic [DT_PHASOR_BUS_W-1:0] line_phasor;
  logic [DT_TPI_BUS_W-1:0] line_phase;
  logic [DT_DERR_BUS_W-1:0] line_err;

  initial begin
    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "no +stim file");
    if (!$value$plusargs("out=%s", out_path)) $fatal(1, "no +out file");
    use_fixed  = 1'b0;
    fixed_taps = '0;
    if ($test$plusargs("fixed_taps")) begin
      string taps_path;
      int taps_fd;
      if (!$value$plusargs("taps=%s", taps_path)) $fatal(1, "no +taps file");
      taps_fd = $fopen(taps_path, "r");
      if (taps_fd == 0) $fatal(1, "cannot open %s", taps_path);
      if ($fscanf(taps_fd, "%h", fixed_taps) != 1) $fatal(1, "bad taps file");
      $fclose(taps_fd);
      use_fixed = 1'b1;
    end
    load_row = -1;
    if ($value$plusargs("load_row=%d", load_row)) begin
      string load_path;
      int load_fd;
      if (!$value$plusargs("load=%s", load_path)) $fatal(1, "no +load file");
      load_fd = $fopen(load_path, "r");
      if (load_fd == 0) $fatal(1, "cannot open %s", load_path);
      if ($fscanf(load_fd, "%h", load_taps) != 1) $fatal(1, "bad load file");
      $fclose(load_fd);
    end
    begin
      string train_path;
      int train_fd;
      int train_row;
      if ($value$plusargs("train=%s", train_path)) begin
        train_fd = $fopen(train_path, "r");
        if (train_fd == 0) $fatal(1, "cannot open %s", train_path);
        while ($fscanf(train_fd, "%d", train_row) == 1) train_rows[train_row] = 1'b1;
        $fclose(train_fd);
      end
    end
    begin
      string move_path;
      int move_fd;
      int move_row;
      int move_sel;
      int move_dir;
      if ($value$plusargs("move=%s", move_path)) begin
        move_fd = $fopen(move_path, "r");
        if (move_fd == 0) $fatal(1, "cannot open %s", move_path);
        while ($fscanf(move_fd, "%d %d %d", move_row, move_sel, move_dir) == 3) begin
          move_rows[move_row] = 2 * move_sel + move_dir;
        end
        $fclose(move_fd);
      end
    end
    // dt_tr's acknowledge, ack_delay clocks after a request (0: never)
    ack_delay = 0;
    ack_row = -1;
    tr_shift_ack = 1'b0;
    void'($value$plusargs("ack_delay=%d", ack_delay));
    stim_fd = $fopen(stim_path, "r");
    if (stim_fd == 0) $fatal(1, "cannot open %s", stim_path);
    out_fd = $fopen(out_path, "w");
    if (out_fd == 0) $fatal(1, "cannot open %s", out_path);

    rst_n         = 1'b0;
    tr_valid      = 1'b0;
    tr_x          = '0;
    tr_y          = '0;
    ctl_eq_mode   = 2'd0;
    ctl_eq_mu     = 4'd0;
    ctl_eq_avg    = 3'd0;
    ctl_eq_rde_mu = 4'd0;
    ctl_eq_rde_avg = 3'd0;
    ctl_eq_dd_mu  = 4'd0;
    ctl_eq_dd_avg = 3'd0;
    ctl_eq_dd_limit = 8'd0;
    ctl_eq_cma_r2 = 16'd0;
    ctl_eq_init   = 1'b0;
    fsync_valid   = 1'b0;
    fsync_tag     = '0;
    fsync_swap    = 1'b0;
    fsync_conj    = 1'b0;
    fsync_move    = 1'b0;
    fsync_move_row = 1'b0;
    fsync_move_dir = 1'b0;
    foe_phasor    = '0;
    cpr_eq_valid  = 1'b0;
    cpr_test_phase = '0;
    cpr_dec_err   = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    if (load_row == 0) begin
      $assertoff;
      u_eqa.u_upd.h_all = load_taps;
    end

    // Row k holds the outputs seen during clock k and the inputs driven in it
    cycle = 0;
    while (!$feof(stim_fd)) begin
      @(negedge clk);
      fields = $fscanf(stim_fd, "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %h %h %h %h %h\n",
                       line_reset, line_valid, line_init, line_mode, line_mu, line_avg, line_r2,
                       line_rde_mu, line_rde_avg, line_dd_mu, line_dd_avg, line_limit, line_swap,
                       line_conj, line_eq_valid, line_x, line_y, line_phasor, line_phase,
                       line_err);
      if (fields != 20) begin
        if ($feof(stim_fd)) break;
        $fatal(1, "bad stimulus line at clock %0d", cycle);
      end
      $fwrite(out_fd, "%0d %0d %h %h %h %h %h %0d %0d %0d %h %h %h %0d %0d\n", cycle, mimo_valid,
              mimo_x, mimo_y, eqa_taps, eqa_centroid, eqa_err_power, eqa_singular, eqa_shift_req,
              eqa_shift_dir, eqa_out_power, eqa_delay, eqa_curv, eqa_curv_valid, eqa_delay_valid);
      if (eqa_shift_req && ack_delay > 0) ack_row = cycle + ack_delay;
      tr_shift_ack = (cycle == ack_row);
      // The bound checks compare each clock with the one before, so they are
      // paused across the backdoor load
      if (cycle == load_row && load_row > 0) begin
        $assertoff;
        u_eqa.u_upd.h_all = load_taps;
      end
      if (cycle == load_row + 3) $asserton;
      rst_n         = ~line_reset[0];
      tr_valid      = line_valid[0];
      ctl_eq_init   = line_init[0];
      ctl_eq_mode   = line_mode[1:0];
      ctl_eq_mu     = line_mu[3:0];
      ctl_eq_avg    = line_avg[2:0];
      ctl_eq_cma_r2 = line_r2[15:0];
      ctl_eq_rde_mu = line_rde_mu[3:0];
      ctl_eq_rde_avg = line_rde_avg[2:0];
      ctl_eq_dd_mu  = line_dd_mu[3:0];
      ctl_eq_dd_avg = line_dd_avg[2:0];
      ctl_eq_dd_limit = line_limit[7:0];
      fsync_valid   = train_rows.exists(cycle);
      fsync_tag     = train_rows.exists(cycle) ? TRAIN_TAG : '0;
      fsync_swap    = line_swap[0];
      fsync_conj    = line_conj[0];
      fsync_move    = move_rows.exists(cycle);
      fsync_move_row = move_rows.exists(cycle) ? move_rows[cycle][1] : 1'b0;
      fsync_move_dir = move_rows.exists(cycle) ? move_rows[cycle][0] : 1'b0;
      cpr_eq_valid  = line_eq_valid[0];
      foe_phasor    = line_phasor;
      cpr_test_phase = line_phase;
      cpr_dec_err   = line_err;
      tr_x          = line_x;
      tr_y          = line_y;
      cycle         = cycle + 1;
      if (cycle > WATCHDOG) $fatal(1, "cycle watchdog expired");
    end
    $fclose(out_fd);
    $fclose(stim_fd);
    $finish;
  end

endmodule
