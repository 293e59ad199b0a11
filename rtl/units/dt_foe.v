// ============================================================================
// dt_foe.v : carrier frequency offset estimator and NCO rotator
// ============================================================================
module dt_foe (
    clk,
    rst_n,
    fsync_valid,
    fsync_x,
    fsync_y,
    fsync_tag,
    cpr_pilot_valid,
    cpr_pilot_err,
    fsync_lagged,
    ctl_foe_en,
    ctl_foe_pll_en,
    ctl_foe_kp,
    ctl_foe_ki,
    foe_valid,
    foe_x,
    foe_y,
    foe_tag,
    foe_phasor,
    foe_nco_freq,
    foe_coarse_done,
    foe_lock
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  input wire clk;
  input wire rst_n;
  input wire fsync_valid;
  input wire [DT_SYM_BUS_W-1:0] fsync_x;
  input wire [DT_SYM_BUS_W-1:0] fsync_y;
  input wire [DT_TAG_W-1:0] fsync_tag;
  input wire cpr_pilot_valid;
  input wire [DT_PERR_BUS_W-1:0] cpr_pilot_err;
  input wire fsync_lagged;
  input wire ctl_foe_pll_en;
  input wire [3:0] ctl_foe_kp;
  input wire [3:0] ctl_foe_ki;
  input wire ctl_foe_en;
  output reg foe_valid;
  output reg [DT_SYM_BUS_W-1:0] foe_x;
  output reg [DT_SYM_BUS_W-1:0] foe_y;
  output reg [DT_TAG_W-1:0] foe_tag;
  output reg [DT_PHASOR_BUS_W-1:0] foe_phasor;
  output reg [DT_NCO_W-1:0] foe_nco_freq;
  output reg foe_coarse_done;
  output reg foe_lock;

  localparam integer NW = DT_NCO_W;
  localparam integer PW = DT_PHASOR_W;
  localparam integer CPW = 2 * PW;
  localparam integer PROD_W = DT_SYM_W + PW;
  localparam integer SUM_W = PROD_W + 1;
  localparam integer LOCK_TOL = 65536;
  localparam integer LOCK_TOL_NEG = -LOCK_TOL;
  localparam signed [NW-1:0] TOL_HI = LOCK_TOL[NW-1:0];
  localparam signed [NW-1:0] TOL_LO = LOCK_TOL_NEG[NW-1:0];
  localparam integer IDX_W = 10;
  localparam signed [SUM_W-1:0] ROUND_HALF = 256;
  localparam signed [SUM_W-10:0] OUT_MAX = 511;
  localparam signed [SUM_W-10:0] OUT_MIN = -512;

  // ==========================================================================
  // Coarse estimate and frequency word
  // ==========================================================================
  wire          coarse_valid;
  wire [NW-1:0] coarse_freq;
  reg           have_estimate;
  reg  [NW-1:0] last_estimate;

  dt_foe_coarse #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_coarse (
      .clk            (clk),
      .rst_n          (rst_n),
      .coarse_en      (ctl_foe_en),
      .coarse_in_valid(fsync_valid),
      .coarse_in_x    (fsync_x),
      .coarse_in_y    (fsync_y),
      .coarse_in_tag  (fsync_tag),
      .coarse_valid   (coarse_valid),
      .coarse_freq    (coarse_freq)
  );

  // Fine loop, active once a coarse estimate is in
  wire [NW-1:0] fine_int;
  wire [NW-1:0] fine_prop;
  wire          fine_en = ctl_foe_en & ctl_foe_pll_en & have_estimate;

  dt_foe_fine #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_fine (
      .clk             (clk),
      .rst_n           (rst_n),
      .fine_en         (fine_en),
      .fine_pilot_valid(cpr_pilot_valid),
      .fine_pilot_err  (cpr_pilot_err),
      .fine_kp         (ctl_foe_kp),
      .fine_ki         (ctl_foe_ki),
      .fine_int        (fine_int),
      .fine_prop       (fine_prop)
  );

  // Later estimates move the coarse word by a quarter of their difference,
  // unless the fine loop owns the frequency.
  reg         [NW-1:0] coarse_word;
  reg         [NW-1:0] word_next;
  reg                  lock_next;
  reg                  done_next;
  wire signed [NW-1:0] pull = coarse_freq - coarse_word;
  wire signed [NW-1:0] pull_step = pull >>> 2;
  wire signed [NW-1:0] spread = coarse_freq - last_estimate;
  wire                 agree = (spread <= TOL_HI) && (spread >= TOL_LO);

  // An estimate loads in the clock after coarse_valid, the clock before
  // foe_coarse_done, and a lagged training is dropped there. The new word and
  // lock are formed at coarse_valid, so the load is only a mux, and
  // coarse_freq still holds the estimate because it changes only with
  // coarse_valid.
  wire                 load = done_next & ~fsync_lagged;
  wire        [NW-1:0] word_loaded = load ? word_next : coarse_word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coarse_word     <= {NW{1'b0}};
      word_next       <= {NW{1'b0}};
      foe_nco_freq    <= {NW{1'b0}};
      foe_coarse_done <= 1'b0;
      foe_lock        <= 1'b0;
      lock_next       <= 1'b0;
      done_next       <= 1'b0;
      have_estimate   <= 1'b0;
      last_estimate   <= {NW{1'b0}};
    end else if (!ctl_foe_en) begin
      coarse_word     <= {NW{1'b0}};
      word_next       <= {NW{1'b0}};
      foe_nco_freq    <= {NW{1'b0}};
      foe_coarse_done <= 1'b0;
      foe_lock        <= 1'b0;
      lock_next       <= 1'b0;
      done_next       <= 1'b0;
      have_estimate   <= 1'b0;
      last_estimate   <= {NW{1'b0}};
    end else begin
      done_next       <= coarse_valid;
      foe_coarse_done <= load;
      foe_nco_freq    <= word_loaded + fine_int + fine_prop;
      if (coarse_valid) begin
        lock_next <= have_estimate & agree;
        if (!have_estimate) begin
          word_next <= coarse_freq;
        end else if (!ctl_foe_pll_en) begin
          word_next <= coarse_word + pull_step;
        end else begin
          word_next <= coarse_word;
        end
      end
      if (load) begin
        coarse_word   <= word_next;
        foe_lock      <= lock_next;
        have_estimate <= 1'b1;
        last_estimate <= coarse_freq;
      end
    end
  end

  // ==========================================================================
  // Phase accumulator
  // ==========================================================================
  // lane_phase holds the phases of the next word to arrive, formed from
  // phase_next when a word is taken now and from phase_cur otherwise.
  reg [NW-1:0] freq_used;
  wire [P*IDX_W-1:0] lane_phase;
  reg [NW-1:0] phase_cur;
  reg [NW-1:0] phase_next;
  wire [NW-1:0] word_step = freq_used << DT_LANE_W;
  wire [NW-1:0] phase_base = fsync_valid ? phase_next : phase_cur;

  dt_foe_lanes #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP),
      .IDX_W    (IDX_W)
  ) u_lanes (
      .clk        (clk),
      .rst_n      (rst_n),
      .lanes_freq (foe_nco_freq),
      .lanes_base (phase_base),
      .lanes_phase(lane_phase)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_used  <= {NW{1'b0}};
      phase_cur  <= {NW{1'b0}};
      phase_next <= {NW{1'b0}};
    end else begin
      freq_used  <= foe_nco_freq;
      phase_cur  <= phase_base;
      phase_next <= phase_base + word_step;
    end
  end

  // ==========================================================================
  // Phasor lookup
  // ==========================================================================
  // The phasor applied is cos - j sin of the lane phase.
  reg  [       P*CPW-1:0] s1_phasor;
  wire [       P*CPW-1:0] phasor;
  reg                     s1_valid;
  reg  [    DT_TAG_W-1:0] s1_tag;
  reg  [DT_SYM_BUS_W-1:0] s1_x;
  reg  [DT_SYM_BUS_W-1:0] s1_y;

  genvar gl;

  generate
    for (gl = 0; gl < P; gl = gl + 1) begin : g_lookup
      wire [1:0] quarter = lane_phase[gl*IDX_W+IDX_W-1-:2];
      wire [7:0] index = lane_phase[gl*IDX_W+:8];
      wire [8:0] cos_fwd;
      wire [8:0] cos_rev;
      reg signed [PW-1:0] cos_val;
      reg signed [PW-1:0] sin_val;

      dt_foe_sincos_rom u_rom_fwd (
          .rom_index(index),
          .rom_data (cos_fwd)
      );

      dt_foe_sincos_rom u_rom_rev (
          .rom_index(~index),
          .rom_data (cos_rev)
      );

      always @(*) begin
        case (quarter)
          2'd0: begin
            cos_val = {1'b0, cos_fwd};
            sin_val = {1'b0, cos_rev};
          end
          2'd1: begin
            cos_val = -{1'b0, cos_rev};
            sin_val = {1'b0, cos_fwd};
          end
          2'd2: begin
            cos_val = -{1'b0, cos_fwd};
            sin_val = -{1'b0, cos_rev};
          end
          default: begin
            cos_val = {1'b0, cos_rev};
            sin_val = -{1'b0, cos_fwd};
          end
        endcase
      end

      assign phasor[gl*CPW+:CPW] = {-sin_val, cos_val};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_tag   <= {DT_TAG_W{1'b0}};
    end else begin
      s1_valid <= fsync_valid;
      s1_tag   <= fsync_tag;
    end
  end

  always @(posedge clk) begin
    s1_phasor <= phasor;
    s1_x      <= fsync_x;
    s1_y      <= fsync_y;
  end

  // ==========================================================================
  // Rotator
  // ==========================================================================
  wire [DT_SYM_BUS_W-1:0] rot_x;
  wire [DT_SYM_BUS_W-1:0] rot_y;

  function automatic [DT_CSYM_W-1:0] rotate;
    input [DT_CSYM_W-1:0] sym;
    input [CPW-1:0] ph;
    reg signed [DT_SYM_W-1:0] r_i;
    reg signed [DT_SYM_W-1:0] r_q;
    reg signed [PW-1:0] e_i;
    reg signed [PW-1:0] e_q;
    // The rounding shift drops the low nine bits.
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [SUM_W-1:0] acc_i;
    reg signed [SUM_W-1:0] acc_q;
    /* verilator lint_on UNUSEDSIGNAL */
    reg signed [SUM_W-10:0] sh_i;
    reg signed [SUM_W-10:0] sh_q;
    begin
      r_i   = sym[DT_SYM_W-1:0];
      r_q   = sym[DT_CSYM_W-1:DT_SYM_W];
      e_i   = ph[PW-1:0];
      e_q   = ph[CPW-1:PW];
      acc_i = r_i * e_i - r_q * e_q + ROUND_HALF;
      acc_q = r_i * e_q + r_q * e_i + ROUND_HALF;
      sh_i  = acc_i[SUM_W-1:9];
      sh_q  = acc_q[SUM_W-1:9];
      if (sh_i > OUT_MAX) sh_i = OUT_MAX;
      else if (sh_i < OUT_MIN) sh_i = OUT_MIN;
      if (sh_q > OUT_MAX) sh_q = OUT_MAX;
      else if (sh_q < OUT_MIN) sh_q = OUT_MIN;
      rotate = {sh_q[DT_SYM_W-1:0], sh_i[DT_SYM_W-1:0]};
    end
  endfunction

  generate
    for (gl = 0; gl < P; gl = gl + 1) begin : g_rotate
      assign rot_x[gl*DT_CSYM_W+:DT_CSYM_W] = rotate(
          s1_x[gl*DT_CSYM_W+:DT_CSYM_W], s1_phasor[gl*CPW+:CPW]
      );
      assign rot_y[gl*DT_CSYM_W+:DT_CSYM_W] = rotate(
          s1_y[gl*DT_CSYM_W+:DT_CSYM_W], s1_phasor[gl*CPW+:CPW]
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foe_valid <= 1'b0;
      foe_tag   <= {DT_TAG_W{1'b0}};
    end else begin
      foe_valid <= s1_valid;
      foe_tag   <= s1_tag;
    end
  end

  always @(posedge clk) begin
    foe_x      <= rot_x;
    foe_y      <= rot_y;
    foe_phasor <= s1_phasor;
  end

endmodule
