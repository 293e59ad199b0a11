// ============================================================================
// dt_cde.v : clock-tone chromatic dispersion estimator
// ============================================================================
module dt_cde (
    clk,
    rst_n,
    cdc_edge_valid,
    cdc_raw_edge,
    ctl_cde_start,
    ctl_cde_blocks,
    ctl_cde_flat_ratio,
    cde_busy,
    cde_done,
    cde_fail,
    cde_cd_value
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_cde.vh"

  input wire clk;
  input wire rst_n;
  input wire cdc_edge_valid;
  input wire [DT_EDGE_BUS_W-1:0] cdc_raw_edge;
  input wire ctl_cde_start;
  input wire [3:0] ctl_cde_blocks;
  input wire [7:0] ctl_cde_flat_ratio;
  output reg cde_busy;
  output reg cde_done;
  output reg cde_fail;
  output reg [DT_CD_W-1:0] cde_cd_value;

  // ==========================================================================
  // Local sizes
  // ==========================================================================
  localparam integer NEDGE = DT_NEDGE;
  localparam integer TREE_LEVELS = $clog2(NEDGE);
  localparam integer TREE_LAT = (TREE_LEVELS + 1) / 2;
  // The sum over bins needs at most CDE_T_W + 6 bits at P = 64, so the
  // rounded sum always fits CDE_A_W bits and needs no saturation.
  localparam integer A_FULL_W = CDE_A_W + CDE_A_SHIFT;
  localparam integer PHASOR_W = 2 * CDE_RAMP_W;
  localparam integer S_CPX_W = 2 * CDE_S_W;
  localparam integer STORE_DEPTH = 1 << CDE_STORE_LOG2;
  localparam [3:0] BLOCKS_MAX = CDE_STORE_LOG2[3:0];

  // Flags travel from the input register to the power register
  localparam integer FLAG_LAT = 6 + TREE_LAT;

  localparam integer CD_MULT = 5 * P;
  localparam integer CD_FULL_W = CDE_N_W + 12;

  localparam integer COARSE_ROUND_END = CDE_COARSE_ROUNDS - 1;
  localparam integer REFINE_ROUND_END = CDE_REFINE_ROUNDS - 1;
  localparam [4:0] COARSE_ROUND_LAST = COARSE_ROUND_END[4:0];
  localparam [4:0] REFINE_ROUND_LAST = REFINE_ROUND_END[4:0];
  localparam [6:0] COARSE_SLOT_LAST = CDE_COARSE_LAST[6:0];
  localparam [6:0] REFINE_SLOT_LAST = CDE_REFINE_LAST[6:0];
  localparam signed [CDE_N_W-1:0] COARSE_STEP = CDE_COARSE_STEP[CDE_N_W-1:0];
  localparam signed [CDE_N_W-1:0] REFINE_STEP = 1;
  localparam signed [CDE_N_W-1:0] COARSE_FIRST = CDE_COARSE_FIRST[CDE_N_W-1:0];
  localparam signed [CDE_N_W-1:0] REFINE_HALF = CDE_REFINE_HALF[CDE_N_W-1:0];
  localparam signed [CD_FULL_W-1:0] CD_MULT_W = CD_MULT[CD_FULL_W-1:0];
  localparam signed [CD_FULL_W-1:0] CD_HALF = 8;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_FILL = 3'd1;
  localparam [2:0] ST_GAP = 3'd2;
  localparam [2:0] ST_COARSE = 3'd3;
  localparam [2:0] ST_CWAIT = 3'd4;
  localparam [2:0] ST_REFINE = 3'd5;
  localparam [2:0] ST_RWAIT = 3'd6;

  // Flag vector {n0, mask, address, live, round_first, refine, phase_end,
  // last, first, valid}
  localparam integer F_VALID = 0;
  localparam integer F_FIRST = 1;
  localparam integer F_LAST = 2;
  localparam integer F_PEND = 3;
  localparam integer F_REFINE = 4;
  localparam integer F_RFIRST = 5;
  localparam integer F_LIVE = 6;
  localparam integer F_ADDR = 7;
  localparam integer F_MASK = F_ADDR + CDE_STORE_LOG2;
  localparam integer F_N0 = F_MASK + CDE_NCAND;
  localparam integer FLAG_W = F_N0 + CDE_N_W;

  // ==========================================================================
  // Scan control
  // ==========================================================================
  reg [2:0] state_q;
  reg [3:0] blocks_q;
  reg [7:0] ratio_q;
  reg [CDE_BLK_W-1:0] block_cnt_q;
  reg [4:0] round_q;
  reg signed [CDE_N_W-1:0] round_n0_q;

  // Round 0 takes live blocks into the store, every later round replays them
  wire filling = (state_q == ST_FILL);
  wire replaying = (state_q == ST_COARSE) || (state_q == ST_REFINE);
  wire in_refine = (state_q == ST_REFINE);
  wire take_live = filling && cdc_edge_valid;
  wire take = take_live || replaying;
  wire [CDE_BLK_W-1:0] block_max = ~({CDE_BLK_W{1'b1}} << blocks_q);
  wire round_end = (block_cnt_q == block_max);
  wire [4:0] round_last = in_refine ? REFINE_ROUND_LAST : COARSE_ROUND_LAST;
  wire phase_end = round_end && (round_q == round_last);
  wire [6:0] slot_last = in_refine ? REFINE_SLOT_LAST : COARSE_SLOT_LAST;
  wire signed [CDE_N_W-1:0] round_step = in_refine ? REFINE_STEP : COARSE_STEP;

  reg [CDE_NCAND-1:0] slot_mask;
  integer c_mask;
  always @(*) begin
    for (c_mask = 0; c_mask < CDE_NCAND; c_mask = c_mask + 1) begin
      slot_mask[c_mask] = ({round_q, 2'b00} + c_mask[6:0]) <= slot_last;
    end
  end

  // Result path outputs used by the state machine
  reg phase_done_q;
  reg phase_refine_q;
  reg flat_check_q;
  reg signed [CDE_N_W-1:0] best_n_q;
  reg [CDE_LHS_W-1:0] flat_lhs_q;
  reg [CDE_RHS_W-1:0] flat_rhs_q;
  reg refine_done_q;
  reg signed [CDE_N_W-1:0] corr_n_q;

  reg [CDE_SUM_W-1:0] coarse_sum_q;

  wire coarse_done = phase_done_q && !phase_refine_q;
  wire refine_done = phase_done_q && phase_refine_q;

  // An input of zeros or of bins too weak for the rounding is flat as well
  wire peak_low = {{(CDE_RHS_W - CDE_LHS_W) {1'b0}}, flat_lhs_q} < flat_rhs_q;
  wire sum_low = (coarse_sum_q[CDE_SUM_W-1:CDE_FLOOR_LOG2] == {(CDE_SUM_W - CDE_FLOOR_LOG2) {1'b0}});
  wire is_flat = (ratio_q != 8'd0) && (peak_low || sum_low);

  // ---- Bias correction of the refine peak ----------------------------------------
  `include "dt_cde_bias.vh"

  wire best_neg = best_n_q[CDE_N_W-1];
  wire [CDE_N_W-1:0] best_abs = best_neg ? -best_n_q : best_n_q;
  wire [CDE_N_W-2:0] corr_abs = dt_cde_bias(P, best_abs);

  always @(posedge clk) begin
    corr_n_q <= best_neg ? -{1'b0, corr_abs} : {1'b0, corr_abs};
  end

  // ---- Result conversion to ps/nm ----------------------------------------------
  // A flat scan reports the coarse peak as it is
  wire signed [CDE_N_W-1:0] result_n = (state_q == ST_CWAIT) ? best_n_q : corr_n_q;
  wire signed [CD_FULL_W-1:0] result_n_ext = {
    {(CD_FULL_W - CDE_N_W) {result_n[CDE_N_W-1]}}, result_n
  };
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [CD_FULL_W-1:0] cd_full = result_n_ext * CD_MULT_W + CD_HALF;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [CD_FULL_W-5:0] cd_shift = cd_full[CD_FULL_W-1:4];
  wire cd_over = (cd_shift[CD_FULL_W-5:DT_CD_W-1] != {(CD_FULL_W - 3 - DT_CD_W) {cd_shift[CD_FULL_W-5]}});
  wire [DT_CD_W-1:0] cd_value = cd_over ? {cd_shift[CD_FULL_W-5], {(DT_CD_W - 1) {~cd_shift[CD_FULL_W-5]}}}
                                        : cd_shift[DT_CD_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= ST_IDLE;
      blocks_q     <= 4'd0;
      ratio_q      <= 8'd0;
      block_cnt_q  <= {CDE_BLK_W{1'b0}};
      round_q      <= 5'd0;
      round_n0_q   <= {CDE_N_W{1'b0}};
      cde_busy     <= 1'b0;
      cde_done     <= 1'b0;
      cde_fail     <= 1'b0;
      cde_cd_value <= {DT_CD_W{1'b0}};
    end else begin
      cde_done <= 1'b0;
      if (ctl_cde_start) begin
        state_q     <= ST_FILL;
        blocks_q    <= (ctl_cde_blocks > BLOCKS_MAX) ? BLOCKS_MAX : ctl_cde_blocks;
        ratio_q     <= ctl_cde_flat_ratio;
        block_cnt_q <= {CDE_BLK_W{1'b0}};
        round_q     <= 5'd0;
        round_n0_q  <= COARSE_FIRST;
        cde_busy    <= 1'b1;
      end else begin
        case (state_q)
          ST_FILL, ST_COARSE, ST_REFINE: begin
            if (take) begin
              if (round_end) begin
                block_cnt_q <= {CDE_BLK_W{1'b0}};
                round_q     <= round_q + 5'd1;
                round_n0_q  <= round_n0_q + (round_step <<< 2);
                if (phase_end) state_q <= in_refine ? ST_RWAIT : ST_CWAIT;
                else if (filling) state_q <= ST_GAP;
              end else begin
                block_cnt_q <= block_cnt_q + 1'b1;
              end
            end
          end
          // One idle clock keeps the last store write apart from the first read
          ST_GAP: state_q <= ST_COARSE;
          ST_CWAIT: begin
            if (flat_check_q) begin
              if (is_flat) begin
                state_q      <= ST_IDLE;
                cde_busy     <= 1'b0;
                cde_done     <= 1'b1;
                cde_fail     <= 1'b1;
                cde_cd_value <= cd_value;
              end else begin
                state_q     <= ST_REFINE;
                block_cnt_q <= {CDE_BLK_W{1'b0}};
                round_q     <= 5'd0;
                round_n0_q  <= best_n_q - REFINE_HALF;
              end
            end
          end
          ST_RWAIT: begin
            if (refine_done_q) begin
              state_q      <= ST_IDLE;
              cde_busy     <= 1'b0;
              cde_done     <= 1'b1;
              cde_fail     <= 1'b0;
              cde_cd_value <= cd_value;
            end
          end
          default: state_q <= ST_IDLE;
        endcase
      end
    end
  end

  // ==========================================================================
  // Input register and flag pipeline
  // ==========================================================================
  reg [DT_EDGE_BUS_W-1:0] edge_q;
  reg signed [CDE_N_W-1:0] cand_n_q[0:CDE_NCAND-1];
  reg [FLAG_W-1:0] flag_q[0:FLAG_LAT];

  wire [FLAG_W-1:0] flag_in = {
    round_n0_q,
    slot_mask,
    block_cnt_q[CDE_STORE_LOG2-1:0],
    take_live,
    (round_q == 5'd0),
    in_refine,
    phase_end,
    round_end,
    (block_cnt_q == {CDE_BLK_W{1'b0}}),
    take
  };

  integer c_in;
  always @(posedge clk) begin
    edge_q <= cdc_raw_edge;
    for (c_in = 0; c_in < CDE_NCAND; c_in = c_in + 1) begin
      cand_n_q[c_in] <= round_n0_q + c_in[CDE_N_W-1:0] * round_step;
    end
  end

  integer stage;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 0; stage <= FLAG_LAT; stage = stage + 1) begin
        flag_q[stage] <= {FLAG_W{1'b0}};
      end
    end else begin
      flag_q[0] <= ctl_cde_start ? {FLAG_W{1'b0}} : flag_in;
      for (stage = 1; stage <= FLAG_LAT; stage = stage + 1) begin
        flag_q[stage] <= flag_q[stage-1];
        if (ctl_cde_start) flag_q[stage][F_VALID] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Block store
  // ==========================================================================
  // Live blocks are written from the input register, and a replayed block is
  // read in its own slot so that the read data stand beside the input
  // register. The idle clock after round 0 keeps the write of the last live
  // block apart from the first read, so one port serves both.
  wire [DT_EDGE_BUS_W-1:0] replay_bins;
  wire [FLAG_W-1:0] flag_input = flag_q[0];
  wire store_write = flag_input[F_VALID] && flag_input[F_LIVE];
  wire store_read = replaying;
  wire [CDE_STORE_LOG2-1:0] store_addr = store_write ? flag_input[F_ADDR+:CDE_STORE_LOG2]
                                                     : block_cnt_q[CDE_STORE_LOG2-1:0];

  dt_ram_1p #(
      .WIDTH(DT_EDGE_BUS_W),
      .DEPTH(STORE_DEPTH)
  ) u_store (
      .clk      (clk),
      .ram_en   (store_write || store_read),
      .ram_we   (store_write),
      .ram_addr (store_addr),
      .ram_wdata(edge_q),
      .ram_rdata(replay_bins)
  );

  wire [DT_EDGE_BUS_W-1:0] block_bins = flag_input[F_LIVE] ? edge_q : replay_bins;

  // ==========================================================================
  // Tone matrix
  // ==========================================================================
  wire [CDE_NENT*NEDGE*S_CPX_W-1:0] tone_mat;

  dt_cde_tone #(
      .NEDGE(NEDGE),
      .BIN_W(DT_BIN_W)
  ) u_tone (
      .clk      (clk),
      .tone_bins(block_bins),
      .tone_mat (tone_mat)
  );

  // ==========================================================================
  // Candidate metrics
  // ==========================================================================
  wire [CDE_Q_W-1:0] power_q[0:CDE_NCAND-1];

  localparam integer SQ_W = 2 * CDE_A_W - 1;
  localparam [A_FULL_W-1:0] A_HALF = 1 << (CDE_A_SHIFT - 1);
  localparam [CDE_PWR_W-1:0] Q_HALF = 1 << (CDE_Q_SHIFT - 1);

  genvar c;
  genvar j;
  genvar e;
  generate
    for (c = 0; c < CDE_NCAND; c = c + 1) begin : g_cand
      wire [PHASOR_W-1:0] phasor_bins[0:NEDGE-1];

      // ---- Ramp phasor per bin -------------------------------------------------
      for (j = 0; j < NEDGE; j = j + 1) begin : g_ramp
        // Compensation with D turns the tone by -n * (2j - N) * H
        localparam integer RAMP_K = (NEDGE - 2 * j) * CDE_RAMP_H;
        localparam [CDE_THETA_W-1:0] RAMP_K_MOD = RAMP_K[CDE_THETA_W-1:0];

        // Only the phase modulo one turn is needed, so the product is kept to
        // the phase width.
        wire [CDE_THETA_W-1:0] cand_ext = {
          {(CDE_THETA_W - CDE_N_W) {cand_n_q[c][CDE_N_W-1]}}, cand_n_q[c]
        };
        /* verilator lint_off UNUSEDSIGNAL */
        wire [CDE_THETA_W-1:0] theta = cand_ext * RAMP_K_MOD;
        /* verilator lint_on UNUSEDSIGNAL */
        reg [CDE_IDX_W-1:0] idx_q;
        reg [PHASOR_W-1:0] phasor_q;
        wire [PHASOR_W-1:0] phasor;

        always @(posedge clk) begin
          idx_q <= theta[CDE_THETA_W-1:CDE_THETA_W-CDE_IDX_W] + {{(CDE_IDX_W - 1) {1'b0}}, theta[CDE_THETA_W-CDE_IDX_W-1]};
          phasor_q <= phasor;
        end

        dt_cde_ramp_rom u_rom (
            .rom_idx (idx_q),
            .rom_data(phasor)
        );

        assign phasor_bins[j] = phasor_q;
      end

      // ---- Four entries ramped by the same phasor ------------------------------
      wire [SQ_W-1:0] sq_re[0:CDE_NENT-1];
      wire [SQ_W-1:0] sq_im[0:CDE_NENT-1];

      for (e = 0; e < CDE_NENT; e = e + 1) begin : g_ent
        wire [NEDGE*CDE_T_W-1:0] rot_re;
        wire [NEDGE*CDE_T_W-1:0] rot_im;

        for (j = 0; j < NEDGE; j = j + 1) begin : g_bin
          wire signed [CDE_S_W-1:0] w_re = tone_mat[(j*CDE_NENT+e)*S_CPX_W+:CDE_S_W];
          wire signed [CDE_S_W-1:0] w_im = tone_mat[(j*CDE_NENT+e)*S_CPX_W+CDE_S_W+:CDE_S_W];
          wire signed [CDE_RAMP_W-1:0] ph_cos = phasor_bins[j][CDE_RAMP_W-1:0];
          wire signed [CDE_RAMP_W-1:0] ph_sin = phasor_bins[j][PHASOR_W-1:CDE_RAMP_W];
          wire signed [CDE_T_W-1:0] t_re = w_re * ph_cos - w_im * ph_sin;
          wire signed [CDE_T_W-1:0] t_im = w_re * ph_sin + w_im * ph_cos;
          reg [CDE_T_W-1:0] t_re_q;
          reg [CDE_T_W-1:0] t_im_q;

          always @(posedge clk) begin
            t_re_q <= t_re;
            t_im_q <= t_im;
          end

          assign rot_re[j*CDE_T_W+:CDE_T_W] = t_re_q;
          assign rot_im[j*CDE_T_W+:CDE_T_W] = t_im_q;
        end

        // ---- Sum over bins -----------------------------------------------------
        wire [A_FULL_W-1:0] a_re;
        wire [A_FULL_W-1:0] a_im;

        dt_cde_tree #(
            .NIN  (NEDGE),
            .IN_W (CDE_T_W),
            .OUT_W(A_FULL_W)
        ) u_tree_re (
            .clk     (clk),
            .tree_in (rot_re),
            .tree_sum(a_re)
        );

        dt_cde_tree #(
            .NIN  (NEDGE),
            .IN_W (CDE_T_W),
            .OUT_W(A_FULL_W)
        ) u_tree_im (
            .clk     (clk),
            .tree_in (rot_im),
            .tree_sum(a_im)
        );

        // ---- Round the sum and square ------------------------------------------
        /* verilator lint_off UNUSEDSIGNAL */
        wire [A_FULL_W-1:0] a_re_round = a_re + A_HALF;
        wire [A_FULL_W-1:0] a_im_round = a_im + A_HALF;
        /* verilator lint_on UNUSEDSIGNAL */
        reg signed [CDE_A_W-1:0] a_rnd_re_q;
        reg signed [CDE_A_W-1:0] a_rnd_im_q;
        wire signed [SQ_W-1:0] square_re = a_rnd_re_q * a_rnd_re_q;
        wire signed [SQ_W-1:0] square_im = a_rnd_im_q * a_rnd_im_q;
        reg [SQ_W-1:0] sq_re_q;
        reg [SQ_W-1:0] sq_im_q;

        always @(posedge clk) begin
          a_rnd_re_q <= a_re_round[A_FULL_W-1:CDE_A_SHIFT];
          a_rnd_im_q <= a_im_round[A_FULL_W-1:CDE_A_SHIFT];
          sq_re_q    <= square_re;
          sq_im_q    <= square_im;
        end

        assign sq_re[e] = sq_re_q;
        assign sq_im[e] = sq_im_q;
      end

      // ---- Power of the four sums ------------------------------------------------
      // The eight squares stay below 2^49, so the top bit of the sum is zero
      localparam [CDE_PWR_W-SQ_W-1:0] SQ_PAD = {(CDE_PWR_W - SQ_W) {1'b0}};

      /* verilator lint_off UNUSEDSIGNAL */
      wire [CDE_PWR_W-1:0] q_round = {SQ_PAD, sq_re[0]} + {SQ_PAD, sq_im[0]}
                                   + {SQ_PAD, sq_re[1]} + {SQ_PAD, sq_im[1]}
                                   + {SQ_PAD, sq_re[2]} + {SQ_PAD, sq_im[2]}
                                   + {SQ_PAD, sq_re[3]} + {SQ_PAD, sq_im[3]} + Q_HALF;
      /* verilator lint_on UNUSEDSIGNAL */
      reg [CDE_Q_W-1:0] q_q;

      always @(posedge clk) begin
        q_q <= q_round[CDE_Q_SHIFT+CDE_Q_W-1:CDE_Q_SHIFT];
      end

      assign power_q[c] = q_q;
    end
  endgenerate

  // ==========================================================================
  // Accumulation over the round
  // ==========================================================================
  wire [FLAG_W-1:0] flag_pwr = flag_q[FLAG_LAT];

  reg [CDE_ACC_W-1:0] acc_q[0:CDE_NCAND-1];
  reg acc_last_q;
  reg [FLAG_W-1:0] acc_flag_q;

  integer c_acc;
  always @(posedge clk) begin
    for (c_acc = 0; c_acc < CDE_NCAND; c_acc = c_acc + 1) begin
      if (flag_pwr[F_VALID]) begin
        if (flag_pwr[F_FIRST]) acc_q[c_acc] <= {{(CDE_ACC_W - CDE_Q_W) {1'b0}}, power_q[c_acc]};
        else acc_q[c_acc] <= acc_q[c_acc] + {{(CDE_ACC_W - CDE_Q_W) {1'b0}}, power_q[c_acc]};
      end
    end
    acc_flag_q <= flag_pwr;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) acc_last_q <= 1'b0;
    else acc_last_q <= flag_pwr[F_VALID] && flag_pwr[F_LAST] && !ctl_cde_start;
  end

  // ==========================================================================
  // Peak search and coarse sum
  // ==========================================================================
  wire [CDE_NCAND-1:0] acc_mask = acc_flag_q[F_MASK+:CDE_NCAND];

  // ---- Pairs ---------------------------------------------------------------------
  wire pick_1 = acc_mask[1] && (!acc_mask[0] || (acc_q[1] > acc_q[0]));
  wire pick_3 = acc_mask[3] && (acc_q[3] > acc_q[2]);

  reg r1_valid_q;
  reg [CDE_ACC_W-1:0] r1_m01_q;
  reg [CDE_ACC_W-1:0] r1_m23_q;
  reg [1:0] r1_c01_q;
  reg [1:0] r1_c23_q;
  reg r1_v23_q;
  reg [CDE_ACC_W:0] r1_s01_q;
  reg [CDE_ACC_W:0] r1_s23_q;
  reg [FLAG_W-1:0] r1_flag_q;

  always @(posedge clk) begin
    r1_m01_q <= pick_1 ? acc_q[1] : acc_q[0];
    r1_c01_q <= pick_1 ? 2'd1 : 2'd0;
    r1_m23_q <= pick_3 ? acc_q[3] : acc_q[2];
    r1_c23_q <= pick_3 ? 2'd3 : 2'd2;
    r1_v23_q <= acc_mask[2];
    r1_s01_q  <= (acc_mask[0] ? {1'b0, acc_q[0]} : {(CDE_ACC_W + 1) {1'b0}})
               + (acc_mask[1] ? {1'b0, acc_q[1]} : {(CDE_ACC_W + 1) {1'b0}});
    r1_s23_q  <= (acc_mask[2] ? {1'b0, acc_q[2]} : {(CDE_ACC_W + 1) {1'b0}})
               + (acc_mask[3] ? {1'b0, acc_q[3]} : {(CDE_ACC_W + 1) {1'b0}});
    r1_flag_q <= acc_flag_q;
  end

  // ---- Round winner --------------------------------------------------------------
  wire pick_23 = r1_v23_q && (r1_m23_q > r1_m01_q);

  reg r2_valid_q;
  reg [CDE_ACC_W-1:0] r2_m_q;
  reg [1:0] r2_c_q;
  reg [CDE_ACC_W+1:0] r2_s_q;
  reg [FLAG_W-1:0] r2_flag_q;

  always @(posedge clk) begin
    r2_m_q    <= pick_23 ? r1_m23_q : r1_m01_q;
    r2_c_q    <= pick_23 ? r1_c23_q : r1_c01_q;
    r2_s_q    <= {1'b0, r1_s01_q} + {1'b0, r1_s23_q};
    r2_flag_q <= r1_flag_q;
  end

  // ---- Running peak ----------------------------------------------------------------
  wire r2_first = r2_flag_q[F_RFIRST];
  wire r2_refine = r2_flag_q[F_REFINE];
  wire signed [CDE_N_W-1:0] r2_n0 = r2_flag_q[F_N0+:CDE_N_W];
  wire signed [CDE_N_W-1:0] r2_c = {{(CDE_N_W - 2) {1'b0}}, r2_c_q};
  wire signed [CDE_N_W-1:0] r2_n = r2_n0 + (r2_refine ? r2_c : r2_c * COARSE_STEP);

  reg [CDE_ACC_W-1:0] best_m_q;

  always @(posedge clk) begin
    if (r2_valid_q) begin
      if (r2_first || (r2_m_q > best_m_q)) begin
        best_m_q <= r2_m_q;
        best_n_q <= r2_n;
      end
      if (!r2_refine) begin
        coarse_sum_q <= (r2_first ? {CDE_SUM_W{1'b0}} : coarse_sum_q)
                      + {{(CDE_SUM_W - CDE_ACC_W - 2) {1'b0}}, r2_s_q};
      end
    end
  end

  // ---- Flat test ---------------------------------------------------------------------
  always @(posedge clk) begin
    flat_lhs_q <= best_m_q * CDE_FLAT_SCALE;
    flat_rhs_q <= coarse_sum_q * ratio_q;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid_q     <= 1'b0;
      r2_valid_q     <= 1'b0;
      phase_done_q   <= 1'b0;
      phase_refine_q <= 1'b0;
      flat_check_q   <= 1'b0;
      refine_done_q  <= 1'b0;
    end else begin
      r1_valid_q     <= acc_last_q && !ctl_cde_start;
      r2_valid_q     <= r1_valid_q && !ctl_cde_start;
      phase_done_q   <= r2_valid_q && r2_flag_q[F_PEND] && !ctl_cde_start;
      phase_refine_q <= r2_refine;
      flat_check_q   <= coarse_done && !ctl_cde_start;
      refine_done_q  <= refine_done && !ctl_cde_start;
    end
  end

endmodule
