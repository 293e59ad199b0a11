// ============================================================================
// dt_eqa.v : equalizer tap adaptation
// ============================================================================
module dt_eqa (
    clk,
    rst_n,
    tr_valid,
    tr_x,
    tr_y,
    mimo_valid,
    mimo_x,
    mimo_y,
    fsync_valid,
    fsync_tag,
    fsync_swap,
    fsync_conj,
    fsync_move,
    fsync_move_row,
    fsync_move_dir,
    foe_phasor,
    cpr_eq_valid,
    cpr_test_phase,
    cpr_dec_err,
    tr_shift_ack,
    ctl_eq_mode,
    ctl_eq_mu,
    ctl_eq_avg,
    ctl_eq_rde_mu,
    ctl_eq_rde_avg,
    ctl_eq_dd_mu,
    ctl_eq_dd_avg,
    ctl_eq_dd_limit,
    ctl_eq_cma_r2,
    ctl_eq_init,
    eqa_taps,
    eqa_shift_req,
    eqa_shift_dir,
    eqa_centroid,
    eqa_delay,
    eqa_delay_valid,
    eqa_curv,
    eqa_curv_valid,
    eqa_reload,
    eqa_singular,
    eqa_err_power,
    eqa_out_power
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_cpr.vh"
  `include "dt_eq.vh"
  input wire clk;
  input wire rst_n;
  input wire tr_valid;
  input wire [DT_SMP_BUS_W-1:0] tr_x;
  input wire [DT_SMP_BUS_W-1:0] tr_y;
  input wire mimo_valid;
  input wire [DT_SYM_BUS_W-1:0] mimo_x;
  input wire [DT_SYM_BUS_W-1:0] mimo_y;
  input wire fsync_valid;
  // Only the word index and the valid bit of the tag are read
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [DT_TAG_W-1:0] fsync_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire fsync_swap;
  input wire fsync_conj;
  input wire fsync_move;
  input wire fsync_move_row;
  input wire fsync_move_dir;
  input wire [DT_PHASOR_BUS_W-1:0] foe_phasor;
  input wire cpr_eq_valid;
  input wire [DT_TPI_BUS_W-1:0] cpr_test_phase;
  input wire [DT_DERR_BUS_W-1:0] cpr_dec_err;
  input wire tr_shift_ack;
  input wire [1:0] ctl_eq_mode;
  input wire [3:0] ctl_eq_mu;
  input wire [2:0] ctl_eq_avg;
  input wire [3:0] ctl_eq_rde_mu;
  input wire [2:0] ctl_eq_rde_avg;
  input wire [3:0] ctl_eq_dd_mu;
  input wire [2:0] ctl_eq_dd_avg;
  input wire [DT_EQA_LIMIT_W-1:0] ctl_eq_dd_limit;
  input wire [15:0] ctl_eq_cma_r2;
  input wire ctl_eq_init;
  output wire [DT_TAPS_BUS_W-1:0] eqa_taps;
  output wire eqa_shift_req;
  output wire eqa_shift_dir;
  output wire [DT_CENT_W-1:0] eqa_centroid;
  output wire [DT_CENT_W-1:0] eqa_delay;
  output wire eqa_delay_valid;
  output reg [DT_EQD_Z_W-1:0] eqa_curv;
  output reg eqa_curv_valid;
  output reg eqa_reload;
  output wire eqa_singular;
  output wire [DT_CNT16_W-1:0] eqa_err_power;
  output reg [DT_CNT16_W-1:0] eqa_out_power;

  localparam [1:0] MODE_CMA = 2'd1;
  localparam [1:0] MODE_RDE = 2'd2;
  localparam [1:0] MODE_DD = 2'd3;

  // S1 follows dt_cpr's decision error, and the delays follow S1
  localparam integer SEL_AT = DT_LAT_MIMO + DT_LAT_FSYNC + DT_LAT_FOE + CPR_LAT_EQ;
  localparam integer ERAM_DLY = SEL_AT - 9;
  localparam integer SRAM_DLY = SEL_AT + 2;
  localparam integer LOOP = SEL_AT + 9;
  localparam integer RESTART_SKIP = SEL_AT;
  localparam integer RSKIP_W = $clog2(RESTART_SKIP + 1);
  localparam integer SMP_WORD_W = 2 * DT_SMP_BUS_W;
  localparam integer ERR_WORD_W = 2 * DT_EQA_ERR_BUS_W;
  localparam integer SADDR_W = $clog2(DT_EQA_SRAM_DEPTH);
  localparam integer EADDR_W = $clog2(DT_EQA_ERAM_DEPTH);
  localparam integer HIST_W = DT_EQ_HIST * DT_CPX_W;
  localparam integer NERR = 2 * P;

  // Blocks in flight are discarded by an init, a singular reinit and a move
  wire sing_fire;
  wire [DT_EQA_SR_W-1:0] sing_centre;
  wire shift_apply;
  wire shift_skip;
  wire row_apply;
  wire row_sel;
  wire row_dir;
  wire flush;

  assign flush = ctl_eq_init | sing_fire | shift_apply | row_apply;

  // Blocks filtered with the taps that an init or a reinit replaced do not
  // adapt afterwards
  reg  [RSKIP_W-1:0] restart_skip;
  wire               restart_hold;

  assign restart_hold = (restart_skip != {RSKIP_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_skip <= {RSKIP_W{1'b0}};
    end else if (ctl_eq_init | sing_fire | row_apply) begin
      restart_skip <= RESTART_SKIP[RSKIP_W-1:0];
    end else if (restart_hold) begin
      restart_skip <= restart_skip - 1'b1;
    end
  end

  // ==========================================================================
  // CMA error
  // ==========================================================================
  wire                        cma_valid;
  wire [DT_EQA_ERR_BUS_W-1:0] cma_err_x;
  wire [DT_EQA_ERR_BUS_W-1:0] cma_err_y;
  wire                        cma_pow_valid;
  wire [   DT_EQA_WPOW_W-1:0] cma_pow;

  dt_eqa_cma #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_cma (
      .clk          (clk),
      .rst_n        (rst_n),
      .mimo_valid   (mimo_valid),
      .mimo_x       (mimo_x),
      .mimo_y       (mimo_y),
      .ctl_eq_mode  (ctl_eq_mode),
      .ctl_eq_cma_r2(ctl_eq_cma_r2),
      .cma_valid    (cma_valid),
      .cma_err_x    (cma_err_x),
      .cma_err_y    (cma_err_y),
      .cma_pow_valid(cma_pow_valid),
      .cma_pow      (cma_pow)
  );

  // ==========================================================================
  // Output power over windows of 2048 symbols
  // ==========================================================================
  localparam integer POW_WORDS = DT_EQA_POW_SYM / (2 * P);
  localparam integer POW_CNT_W = $clog2(POW_WORDS);
  localparam integer POW_SHIFT = $clog2(DT_EQA_POW_SYM);
  localparam integer POW_LAST_INT = POW_WORDS - 1;
  localparam [POW_CNT_W-1:0] POW_LAST = POW_LAST_INT[POW_CNT_W-1:0];

  reg  [       POW_CNT_W-1:0] pow_count;
  reg  [DT_EQA_POW_SUM_W-1:0] pow_window;
  wire [DT_EQA_POW_SUM_W-1:0] pow_total;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DT_EQA_POW_SUM_W-1:0] pow_mean;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pow_total = pow_window + {{(DT_EQA_POW_SUM_W - DT_EQA_WPOW_W) {1'b0}}, cma_pow};
  assign pow_mean  = pow_total >> POW_SHIFT;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pow_count     <= {POW_CNT_W{1'b0}};
      pow_window    <= {DT_EQA_POW_SUM_W{1'b0}};
      eqa_out_power <= {DT_CNT16_W{1'b0}};
    end else if (cma_pow_valid) begin
      if (pow_count == POW_LAST) begin
        pow_count <= {POW_CNT_W{1'b0}};
        pow_window <= {DT_EQA_POW_SUM_W{1'b0}};
        eqa_out_power <= (|pow_mean[DT_EQA_POW_SUM_W-1:DT_CNT16_W]) ? {DT_CNT16_W{1'b1}} :
                         pow_mean[DT_CNT16_W-1:0];
      end else begin
        pow_count  <= pow_count + 1'b1;
        pow_window <= pow_total;
      end
    end
  end

  // ==========================================================================
  // Error delay to the select stage
  // ==========================================================================
  reg  [        EADDR_W-1:0] err_waddr;
  reg  [        EADDR_W-1:0] err_raddr;
  reg  [ERAM_DLY-1:0] err_rd_pipe;
  reg                        err_rd_valid;
  wire                       err_re;
  wire [     ERR_WORD_W-1:0] err_rdata;

  assign err_re = err_rd_pipe[ERAM_DLY-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_waddr    <= {EADDR_W{1'b0}};
      err_raddr    <= {EADDR_W{1'b0}};
      err_rd_pipe  <= {ERAM_DLY{1'b0}};
      err_rd_valid <= 1'b0;
    end else begin
      err_rd_pipe  <= {err_rd_pipe[ERAM_DLY-2:0], cma_valid};
      err_rd_valid <= err_re;
      if (cma_valid) begin
        err_waddr <= err_waddr + 1'b1;
      end
      if (err_re) begin
        err_raddr <= err_raddr + 1'b1;
      end
    end
  end

  dt_ram_1r1w #(
      .WIDTH(ERR_WORD_W),
      .DEPTH(DT_EQA_ERAM_DEPTH)
  ) u_err_ram (
      .clk      (clk),
      .ram_we   (cma_valid),
      .ram_waddr(err_waddr),
      .ram_wdata({cma_err_y, cma_err_x}),
      .ram_re   (err_re),
      .ram_raddr(err_raddr),
      .ram_rdata(err_rdata)
  );

  // ==========================================================================
  // Select and rotate-back stages
  // ==========================================================================
  // The blind error passes the two turn-back clocks unchanged, so that every
  // mode meets its input samples at the same stage.
  reg                          s1_valid;
  reg                          s1_adapt;
  reg  [                  1:0] s1_mode;
  reg  [                  1:0] s2_mode;
  reg  [                  1:0] s3_mode;
  reg  [                  1:0] s4_mode;
  reg  [                  1:0] s5_mode;
  reg  [                  1:0] s6_mode;
  reg                          s2_valid;
  reg                          s2_adapt;
  reg                          s3_valid;
  reg                          s3_adapt;
  reg  [       ERR_WORD_W-1:0] s1_err;
  reg  [       ERR_WORD_W-1:0] s2_err;
  reg  [       ERR_WORD_W-1:0] s3_err;
  wire [NERR*DT_EQA_ESQ_W-1:0] s1_esq;
  wire [   DT_EQA_BLK_E_W-1:0] s3_blk_e;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_adapt <= 1'b0;
      s2_valid <= 1'b0;
      s2_adapt <= 1'b0;
      s3_valid <= 1'b0;
      s3_adapt <= 1'b0;
    end else if (flush) begin
      s1_valid <= 1'b0;
      s1_adapt <= 1'b0;
      s2_valid <= 1'b0;
      s2_adapt <= 1'b0;
      s3_valid <= 1'b0;
      s3_adapt <= 1'b0;
    end else begin
      s1_valid <= err_rd_valid;
      s1_adapt <= err_rd_valid & ~shift_skip & ~restart_hold &
                  ((ctl_eq_mode == MODE_CMA) | (ctl_eq_mode == MODE_RDE) |
                   ((ctl_eq_mode == MODE_DD) & cpr_eq_valid));
      s2_valid <= s1_valid;
      s2_adapt <= s1_adapt;
      s3_valid <= s2_valid;
      s3_adapt <= s2_adapt;
    end
  end

  // Mode of each block, carried beside the gradient to the average stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_mode <= 2'd0;
      s2_mode <= 2'd0;
      s3_mode <= 2'd0;
      s4_mode <= 2'd0;
      s5_mode <= 2'd0;
      s6_mode <= 2'd0;
    end else begin
      s1_mode <= ctl_eq_mode;
      s2_mode <= s1_mode;
      s3_mode <= s2_mode;
      s4_mode <= s3_mode;
      s5_mode <= s4_mode;
      s6_mode <= s5_mode;
    end
  end

  // Decision error, limited in S1 and turned back in S2 and S3
  wire [ERR_WORD_W-1:0] dd_limited;
  wire [ERR_WORD_W-1:0] dd_turned;

  dt_eqa_dd #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_dd (
      .clk            (clk),
      .rst_n          (rst_n),
      .fsync_swap     (fsync_swap),
      .fsync_conj     (fsync_conj),
      .foe_phasor     (foe_phasor),
      .cpr_test_phase (cpr_test_phase),
      .cpr_dec_err    (cpr_dec_err),
      .ctl_eq_dd_limit(ctl_eq_dd_limit),
      .s1_err         (s1_err),
      .dd_limited     (dd_limited),
      .dd_turned      (dd_turned)
  );

  always @(posedge clk) begin
    s1_err <= (ctl_eq_mode == MODE_DD) ? dd_limited : err_rdata;
    s2_err <= s1_err;
    s3_err <= (s2_mode == MODE_DD) ? dd_turned : s2_err;
  end

  // Error energy per symbol, then per block
  genvar ge;

  generate
    for (ge = 0; ge < NERR; ge = ge + 1) begin : g_esq
      wire signed [DT_EQA_ERR_W-1:0] err_re_part;
      wire signed [DT_EQA_ERR_W-1:0] err_im_part;

      assign err_re_part = s1_err[ge*DT_EQA_CERR_W+:DT_EQA_ERR_W];
      assign err_im_part = s1_err[ge*DT_EQA_CERR_W+DT_EQA_ERR_W+:DT_EQA_ERR_W];
      assign s1_esq[ge*DT_EQA_ESQ_W+:DT_EQA_ESQ_W] = err_re_part * err_re_part +
          err_im_part * err_im_part;
    end
  endgenerate

  dt_eqa_energy #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_energy (
      .clk       (clk),
      .energy_sq (s1_esq),
      .energy_blk(s3_blk_e)
  );

  // ==========================================================================
  // Input sample delay
  // ==========================================================================
  reg  [           SADDR_W-1:0] smp_waddr;
  reg  [           SADDR_W-1:0] smp_raddr;
  reg  [   SRAM_DLY-1:0] smp_rd_pipe;
  reg                           smp_rd_valid;
  wire                          smp_re;
  wire [        SMP_WORD_W-1:0] smp_rdata;
  reg  [            HIST_W-1:0] hist_x;
  reg  [            HIST_W-1:0] hist_y;
  wire [DT_EQ_WIN*DT_CPX_W-1:0] win_x;
  wire [DT_EQ_WIN*DT_CPX_W-1:0] win_y;

  assign smp_re = smp_rd_pipe[SRAM_DLY-1];
  assign win_x  = {smp_rdata[0+:DT_SMP_BUS_W], hist_x};
  assign win_y  = {smp_rdata[DT_SMP_BUS_W+:DT_SMP_BUS_W], hist_y};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      smp_waddr    <= {SADDR_W{1'b0}};
      smp_raddr    <= {SADDR_W{1'b0}};
      smp_rd_pipe  <= {SRAM_DLY{1'b0}};
      smp_rd_valid <= 1'b0;
      hist_x       <= {HIST_W{1'b0}};
      hist_y       <= {HIST_W{1'b0}};
    end else begin
      smp_rd_pipe  <= {smp_rd_pipe[SRAM_DLY-2:0], tr_valid};
      smp_rd_valid <= smp_re;
      if (tr_valid) begin
        smp_waddr <= smp_waddr + 1'b1;
      end
      if (smp_re) begin
        smp_raddr <= smp_raddr + 1'b1;
      end
      if (smp_rd_valid) begin
        hist_x <= win_x[DT_EQ_WIN*DT_CPX_W-1-:HIST_W];
        hist_y <= win_y[DT_EQ_WIN*DT_CPX_W-1-:HIST_W];
      end
    end
  end

  dt_ram_1r1w #(
      .WIDTH(SMP_WORD_W),
      .DEPTH(DT_EQA_SRAM_DEPTH)
  ) u_smp_ram (
      .clk      (clk),
      .ram_we   (tr_valid),
      .ram_waddr(smp_waddr),
      .ram_wdata({tr_y, tr_x}),
      .ram_re   (smp_re),
      .ram_raddr(smp_raddr),
      .ram_rdata(smp_rdata)
  );

  // ==========================================================================
  // Gradient, update, singularity, recentering and centroid
  // ==========================================================================
  wire                                  grad_valid;
  wire                                  grad_adapt;
  wire [DT_EQA_NPART*DT_EQA_GRAD_W-1:0] grad;
  wire [            DT_EQA_BLK_E_W-1:0] grad_blk_e;
  // Update strobes are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire                                  upd_apply;
  wire                                  upd_bus;
  /* verilator lint_on UNUSEDSIGNAL */

  dt_eqa_grad #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_grad (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .in_valid  (s3_valid),
      .in_adapt  (s3_adapt),
      .in_err_x  (s3_err[0+:DT_EQA_ERR_BUS_W]),
      .in_err_y  (s3_err[DT_EQA_ERR_BUS_W+:DT_EQA_ERR_BUS_W]),
      .in_win_x  (win_x),
      .in_win_y  (win_y),
      .in_blk_e  (s3_blk_e),
      .grad_valid(grad_valid),
      .grad_adapt(grad_adapt),
      .grad      (grad),
      .grad_blk_e(grad_blk_e)
  );

  dt_eqa_upd #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_upd (
      .clk          (clk),
      .rst_n        (rst_n),
      .init         (ctl_eq_init),
      .reinit       (sing_fire),
      .reinit_centre(sing_centre),
      .shift        (shift_apply),
      .shift_dir    (eqa_shift_dir),
      .row_move     (row_apply),
      .row_sel      (row_sel),
      .row_dir      (row_dir),
      .in_valid     (grad_valid),
      .in_adapt     (grad_adapt),
      .in_mode      (s6_mode),
      .in_grad      (grad),
      .in_blk_e     (grad_blk_e),
      .ctl_eq_mu    (ctl_eq_mu),
      .ctl_eq_avg   (ctl_eq_avg),
      .ctl_eq_rde_mu (ctl_eq_rde_mu),
      .ctl_eq_rde_avg(ctl_eq_rde_avg),
      .ctl_eq_dd_mu  (ctl_eq_dd_mu),
      .ctl_eq_dd_avg (ctl_eq_dd_avg),
      .upd_apply    (upd_apply),
      .upd_bus      (upd_bus),
      .eqa_taps     (eqa_taps),
      .eqa_err_power(eqa_err_power)
  );

  dt_eqa_sing #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_sing (
      .clk         (clk),
      .rst_n       (rst_n),
      .eqa_taps    (eqa_taps),
      .ctl_eq_mode (ctl_eq_mode),
      .ctl_eq_init (ctl_eq_init),
      .shift_apply (shift_apply | row_apply),
      .sing_fire   (sing_fire),
      .sing_centre (sing_centre),
      .eqa_singular(eqa_singular)
  );

  dt_eqa_ctr #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_ctr (
      .clk          (clk),
      .rst_n        (rst_n),
      .eqa_centroid (eqa_centroid),
      .ctl_eq_mode  (ctl_eq_mode),
      .ctl_eq_init  (ctl_eq_init),
      .tr_shift_ack (tr_shift_ack),
      .fsync_move   (fsync_move),
      .fsync_move_row(fsync_move_row),
      .fsync_move_dir(fsync_move_dir),
      .eqa_reload   (eqa_reload),
      .eqa_shift_req(eqa_shift_req),
      .eqa_shift_dir(eqa_shift_dir),
      .shift_apply  (shift_apply),
      .shift_skip   (shift_skip),
      .row_apply    (row_apply),
      .row_sel      (row_sel),
      .row_dir      (row_dir)
  );

  dt_eqa_cent #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_cent (
      .clk         (clk),
      .rst_n       (rst_n),
      .eqa_taps    (eqa_taps),
      .eqa_centroid(eqa_centroid)
  );

  // ==========================================================================
  // Equalizer delay of the training word's taps
  // ==========================================================================
  localparam signed [DT_CENT_W-1:0] MOVE = 16'sd512;

  wire                 det_start;
  wire                 det_busy;
  wire                 det_done;
  wire [DT_CENT_W-1:0] det_delay;
  wire [DT_EQD_Z_W-1:0] det_curv;
  // The DGD half of the engine is built in dt_ctl only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DT_CNT16_W-1:0] det_dgd;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [DT_CENT_W-1:0] move_step;
  reg  signed [DT_CENT_W-1:0] move_sum;
  reg  signed [DT_CENT_W-1:0] delay_now;
  reg         [DT_CENT_W-1:0] delay_line[0:DT_EQA_DLY_LAG-1];

  // A singular reload leaves a Y row that is still converging, and its
  // delay is the negative of the X row's, so trainings are not taken for
  // a while after it
  reg  [DT_EQA_DLY_HOLD_W-1:0] sing_hold;
  wire                         held = (sing_hold != {DT_EQA_DLY_HOLD_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sing_hold <= {DT_EQA_DLY_HOLD_W{1'b0}};
    end else if (ctl_eq_init) begin
      sing_hold <= {DT_EQA_DLY_HOLD_W{1'b0}};
    end else if (sing_fire) begin
      sing_hold <= DT_EQA_DLY_HOLD[DT_EQA_DLY_HOLD_W-1:0];
    end else if (held) begin
      sing_hold <= sing_hold - 1'b1;
    end
  end

  // The delay stays with the replaced taps from a singular reload until the
  // engine starts again, and no row move may step it then. After a
  // ctl_eq_init the training words already past dt_mimo's multiply were
  // filtered with the old taps, so a start on one of them keeps the flag.
  localparam integer INIT_WAIT = DT_LAT_MIMO + DT_LAT_FSYNC - 1;

  reg [2:0] init_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eqa_reload <= 1'b1;
      init_wait  <= 3'd0;
    end else if (ctl_eq_init) begin
      eqa_reload <= 1'b1;
      init_wait  <= INIT_WAIT[2:0];
    end else begin
      if (sing_fire) begin
        eqa_reload <= 1'b1;
      end else if (det_start & ~det_busy & (init_wait == 3'd0)) begin
        eqa_reload <= 1'b0;
      end
      if (init_wait != 3'd0) init_wait <= init_wait - 1'b1;
    end
  end

  assign det_start = fsync_valid & fsync_tag[DT_TAG_VLD_BIT] &
                     (fsync_tag[DT_WIDX_W-1:0] == {DT_WIDX_W{1'b0}}) & ~ctl_eq_init & ~held;
  // A row move shifts one row by a symbol, which is half a symbol of delay
  assign move_step = shift_apply ? (eqa_shift_dir ? -MOVE : MOVE) :
                     row_apply ? (row_dir ? -MOVE : MOVE) : {DT_CENT_W{1'b0}};

  dt_eqa_det #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP),
      .WITH_DGD (0)
  ) u_det (
      .clk      (clk),
      .rst_n    (rst_n),
      .det_start(det_start),
      .det_abort(ctl_eq_init),
      .det_taps (eqa_taps),
      .det_busy (det_busy),
      .det_done (det_done),
      .det_delay(det_delay),
      .det_curv (det_curv),
      .det_dgd  (det_dgd)
  );

  // A run started with eqa_reload low is unwrapped against the tracked
  // delay, because E repeats every two symbols and a row move can leave the
  // pair up to 2.75 samples from the centre tap
  reg                         run_tracked;
  wire signed [DT_CENT_W-1:0] result = $signed(det_delay) + move_sum;
  // Only the residue modulo two symbols is kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [DT_CENT_W-1:0] residue = result - delay_now;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [DT_CENT_W-1:0] unwrapped = delay_now +
                                          {{(DT_CENT_W - 11) {residue[10]}}, residue[10:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_tracked <= 1'b0;
    end else if (det_start & ~det_busy) begin
      run_tracked <= ~eqa_reload;
    end
  end

  // Moves after the latch are added to the result, and every move steps the
  // delay of the taps on the bus, as it steps their centroid
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_sum  <= {DT_CENT_W{1'b0}};
      delay_now <= {DT_CENT_W{1'b0}};
    end else if (ctl_eq_init) begin
      move_sum  <= {DT_CENT_W{1'b0}};
      delay_now <= {DT_CENT_W{1'b0}};
    end else begin
      move_sum  <= (det_start & ~det_busy) ? move_step : move_sum + move_step;
      delay_now <= (det_done ? (run_tracked ? unwrapped : result) : delay_now) + move_step;
    end
  end

  // Aligned with the centroid, 17 clocks after the taps it describes
  always @(posedge clk or negedge rst_n) begin : delay_align
    integer k;
    if (!rst_n) begin
      for (k = 0; k < DT_EQA_DLY_LAG; k = k + 1) delay_line[k] <= {DT_CENT_W{1'b0}};
    end else begin
      delay_line[0] <= delay_now;
      for (k = 1; k < DT_EQA_DLY_LAG; k = k + 1) delay_line[k] <= delay_line[k-1];
    end
  end

  assign eqa_delay = delay_line[DT_EQA_DLY_LAG-1];

  // ==========================================================================
  // Valid bit of the delay
  // ==========================================================================
  // A result counts only if the run started on a training filtered with
  // the taps after the last replacement and none fell before it was ready.
  // The reload hold keeps starts well clear of a firing.
  wire                      replace = sing_fire | row_apply;

  reg                       valid_now;
  reg                       run_ok;
  reg  [               2:0] valid_wait;
  reg  [DT_EQA_DLY_LAG-1:0] valid_line;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_now  <= 1'b0;
      run_ok     <= 1'b0;
      valid_wait <= 3'd0;
    end else if (ctl_eq_init | replace) begin
      valid_now  <= 1'b0;
      run_ok     <= 1'b0;
      valid_wait <= INIT_WAIT[2:0];
    end else begin
      if (valid_wait != 3'd0) valid_wait <= valid_wait - 1'b1;
      if (det_start & ~det_busy) run_ok <= (valid_wait == 3'd0);
      if (det_done) valid_now <= run_ok;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_line <= {DT_EQA_DLY_LAG{1'b0}};
    end else begin
      valid_line <= {valid_line[DT_EQA_DLY_LAG-2:0], valid_now};
    end
  end

  assign eqa_delay_valid = valid_line[DT_EQA_DLY_LAG-1];

  // ==========================================================================
  // Curvature filter
  // ==========================================================================
  // The state carries 5 fraction bits below the 1/65536 turn of b. Every
  // step wraps, so a curvature near the half turn is followed through it.
  // A firing restarts the filter as an init does, because the taps it
  // replaced can be singular and their b is then meaningless. A result is
  // taken only with eqa_reload low, so its run started on a training
  // filtered with the taps in use.
  localparam integer CURV_W = DT_EQD_Z_W + 5;

  reg signed [CURV_W-1:0] curv_acc;
  reg signed [CURV_W-1:0] curv_diff;
  reg        [       2:0] curv_shift;
  reg        [       4:0] curv_count;
  reg                     curv_add;
  reg                     curv_round;
  wire       [       2:0] curv_gain = curv_gain_shift(curv_count);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      curv_acc       <= {CURV_W{1'b0}};
      curv_diff      <= {CURV_W{1'b0}};
      curv_shift     <= 3'd0;
      curv_count     <= 5'd0;
      curv_add       <= 1'b0;
      curv_round     <= 1'b0;
      eqa_curv       <= {DT_EQD_Z_W{1'b0}};
      eqa_curv_valid <= 1'b0;
    end else if (ctl_eq_init | sing_fire) begin
      curv_acc       <= {CURV_W{1'b0}};
      curv_count     <= 5'd0;
      curv_add       <= 1'b0;
      curv_round     <= 1'b0;
      eqa_curv       <= {DT_EQD_Z_W{1'b0}};
      eqa_curv_valid <= 1'b0;
    end else begin
      curv_add   <= det_done & ~eqa_reload;
      curv_round <= curv_add;

      if (det_done) begin
        curv_diff  <= {det_curv, 5'd0} - curv_acc;
        curv_shift <= curv_gain;
      end

      if (curv_add) begin
        curv_acc <= curv_acc + (curv_diff >>> curv_shift);
        if (curv_count != 5'd31) curv_count <= curv_count + 1'b1;
      end

      if (curv_round) begin
        eqa_curv       <= curv_acc[CURV_W-1:5] + {{(DT_EQD_Z_W - 1) {1'b0}}, curv_acc[4]};
        eqa_curv_valid <= 1'b1;
      end
    end
  end

  // floor(log2(n + 1)), at most 5: the gain follows 1/(n + 1) within a
  // factor of two until it settles at 1/32
  function [2:0] curv_gain_shift;
    input [4:0] count;
    begin
      if (count == 5'd0) curv_gain_shift = 3'd0;
      else if (count < 5'd3) curv_gain_shift = 3'd1;
      else if (count < 5'd7) curv_gain_shift = 3'd2;
      else if (count < 5'd15) curv_gain_shift = 3'd3;
      else if (count < 5'd31) curv_gain_shift = 3'd4;
      else curv_gain_shift = 3'd5;
    end
  endfunction

endmodule
