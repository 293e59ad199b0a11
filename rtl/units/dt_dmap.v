// ============================================================================
// dt_dmap.v : superframe alignment, LLRs and LLR stream
// ============================================================================
module dt_dmap (
    clk,
    rst_n,
    cpr_valid,
    cpr_x,
    cpr_y,
    cpr_tag,
    fsync_ts,
    fsync_ts_valid,
    ctl_llr_en,
    ctl_mod16,
    ctl_drop_clear,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tuser,
    m_axis_tlast,
    dmap_sf_open,
    dmap_drop_count,
    dmap_drop_evt,
    dmap_noise_var_x,
    dmap_noise_var_y,
    dmap_amp_x,
    dmap_amp_y,
    dmap_pilot_err_x,
    dmap_pilot_err_y
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_cpr.vh"
  `include "dt_dmap.vh"

  localparam integer NS = CPR_NSLOT;
  localparam integer LANE_W = (DT_LANE_W > 0) ? DT_LANE_W : 1;
  localparam integer PROD_W = DT_SYM_W + DMAP_K_W + 1;
  localparam integer TERM_W = PROD_W + 2;
  localparam integer RND_W = TERM_W - DMAP_LLR_SHIFT;
  localparam signed [TERM_W-1:0] HALF_LSB = 1 << (DMAP_LLR_SHIFT - 1);
  localparam signed [RND_W-1:0] LLR_HIGH = DMAP_LLR_MAX[RND_W-1:0];
  localparam [DT_WIDX_W-1:0] LAST_WORD = DT_NWORD[DT_WIDX_W-1:0] - 1'b1;
  localparam [DT_WIDX_W-1:0] FIRST_WORD = DMAP_FIRST_WORD[DT_WIDX_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire cpr_valid;
  input wire [DT_SYM_BUS_W-1:0] cpr_x;
  input wire [DT_SYM_BUS_W-1:0] cpr_y;
  input wire [DT_TAG_W-1:0] cpr_tag;
  input wire [DT_TS_W-1:0] fsync_ts;
  input wire fsync_ts_valid;
  input wire ctl_llr_en;
  input wire ctl_mod16;
  input wire ctl_drop_clear;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [DT_TDATA_W-1:0] m_axis_tdata;
  output wire [DT_TUSER_W-1:0] m_axis_tuser;
  output wire m_axis_tlast;
  output wire dmap_sf_open;
  output wire [DT_CNT16_W-1:0] dmap_drop_count;
  output wire dmap_drop_evt;
  output wire [DT_CNT16_W-1:0] dmap_noise_var_x;
  output wire [DT_CNT16_W-1:0] dmap_noise_var_y;
  output wire [DMAP_AMP_W-1:0] dmap_amp_x;
  output wire [DMAP_AMP_W-1:0] dmap_amp_y;
  output wire [DT_CNT16_W-1:0] dmap_pilot_err_x;
  output wire [DT_CNT16_W-1:0] dmap_pilot_err_y;

  // ==========================================================================
  // Alignment
  // ==========================================================================
  reg prev_valid;
  reg [DT_TAG_W-1:0] prev_tag;
  reg [DT_SYM_BUS_W-1:0] prev_x;
  reg [DT_SYM_BUS_W-1:0] prev_y;

  wire [DT_WIDX_W-1:0] prev_index = prev_tag[DT_TAG_IDX_LSB+:DT_WIDX_W];
  wire [LANE_W-1:0] prev_lane = prev_tag[DT_TAG_LANE_LSB+:LANE_W];
  wire [DT_WIDX_W-1:0] cur_index = cpr_tag[DT_TAG_IDX_LSB+:DT_WIDX_W];
  wire pair_valid = prev_valid && prev_tag[DT_TAG_VLD_BIT] && cpr_valid && cpr_tag[DT_TAG_VLD_BIT]
                 && (cur_index == prev_index + 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid <= 1'b0;
    end else begin
      prev_valid <= cpr_valid;
    end
  end

  always @(posedge clk) begin
    prev_tag <= cpr_tag;
    prev_x   <= cpr_x;
    prev_y   <= cpr_y;
  end

  // Aligned word j is lanes L.. of word j and lanes ..L-1 of word j+1
  // Only the lower word of the shifted pair is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*DT_SYM_BUS_W-1:0] pair_x = {cpr_x, prev_x} >> (prev_lane * DT_CSYM_W);
  wire [2*DT_SYM_BUS_W-1:0] pair_y = {cpr_y, prev_y} >> (prev_lane * DT_CSYM_W);
  /* verilator lint_on UNUSEDSIGNAL */
  wire late = {prev_lane, 1'b0} >= DMAP_LATE_LANE2[LANE_W:0];

  reg early_valid;
  reg early_late;
  reg [DT_WIDX_W-1:0] early_index;
  reg [DT_SYM_BUS_W-1:0] early_x;
  reg [DT_SYM_BUS_W-1:0] early_y;
  reg held_valid;
  reg [DT_WIDX_W-1:0] held_index;
  reg [DT_SYM_BUS_W-1:0] held_x;
  reg [DT_SYM_BUS_W-1:0] held_y;
  reg al_valid;
  reg [DT_WIDX_W-1:0] al_index;
  reg [DT_SYM_BUS_W-1:0] al_x;
  reg [DT_SYM_BUS_W-1:0] al_y;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_valid <= 1'b0;
      early_late  <= 1'b0;
      held_valid  <= 1'b0;
      al_valid    <= 1'b0;
    end else begin
      early_valid <= pair_valid;
      early_late  <= late;
      held_valid  <= early_valid;
      al_valid    <= early_late ? held_valid : early_valid;
    end
  end

  // A late start lane holds the aligned word one more clock, which keeps
  // the marker at a constant distance from its ADC word.
  always @(posedge clk) begin
    early_index <= prev_index;
    early_x     <= pair_x[DT_SYM_BUS_W-1:0];
    early_y     <= pair_y[DT_SYM_BUS_W-1:0];
    held_index  <= early_index;
    held_x      <= early_x;
    held_y      <= early_y;
    al_index    <= early_late ? held_index : early_index;
    al_x        <= early_late ? held_x : early_x;
    al_y        <= early_late ? held_y : early_y;
  end

  // ==========================================================================
  // Superframes that start with LLRs enabled
  // ==========================================================================
  // The superframe of the training that brings frame lock left dt_cpr before
  // its quadrant was applied and has no timestamp, so it must not open.
  reg armed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed <= 1'b0;
    end else if (!ctl_llr_en) begin
      armed <= 1'b0;
    end else if (al_valid && al_index == {DT_WIDX_W{1'b0}}) begin
      armed <= 1'b1;
    end
  end

  // ==========================================================================
  // Noise variance and scale
  // ==========================================================================
  wire [DMAP_K_W-1:0] scale_x;
  wire [DMAP_K_W-1:0] scale_y;
  wire [DMAP_K_W-1:0] scale16_x;
  wire [DMAP_K_W-1:0] scale16_y;
  wire [DMAP_INNER_W-1:0] inner_x;
  wire [DMAP_INNER_W-1:0] inner_y;
  wire [DMAP_BIAS_W-1:0] bias_x;
  wire [DMAP_BIAS_W-1:0] bias_y;

  dt_dmap_noise #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_noise (
      .clk             (clk),
      .rst_n           (rst_n),
      .noise_en        (ctl_llr_en),
      .noise_valid     (al_valid),
      .noise_index     (al_index),
      .noise_x         (al_x),
      .noise_y         (al_y),
      .noise_scale_x   (scale_x),
      .noise_scale_y   (scale_y),
      .noise_scale16_x (scale16_x),
      .noise_scale16_y (scale16_y),
      .noise_inner_x   (inner_x),
      .noise_inner_y   (inner_y),
      .noise_bias_x    (bias_x),
      .noise_bias_y    (bias_y),
      .dmap_noise_var_x(dmap_noise_var_x),
      .dmap_noise_var_y(dmap_noise_var_y),
      .dmap_amp_x      (dmap_amp_x),
      .dmap_amp_y      (dmap_amp_y),
      .dmap_pilot_err_x(dmap_pilot_err_x),
      .dmap_pilot_err_y(dmap_pilot_err_y)
  );

  // ==========================================================================
  // Payload packing
  // ==========================================================================
  wire [CPR_SYM_IDX_W:0] first_symbol = {{(CPR_SYM_IDX_W + 1 - DT_WIDX_W) {1'b0}}, al_index}
                                        << DT_LANE_W;
  wire has_pilot = (al_index >= FIRST_WORD)
                && ((first_symbol & (PILOT_GAP[CPR_SYM_IDX_W:0] - 1'b1)) == 0);

  wire [DT_SYM_BUS_W-1:0] packed_x;
  wire [DT_SYM_BUS_W-1:0] packed_y;

  genvar o;
  generate
    for (o = 0; o < P; o = o + 1) begin : g_pack
      localparam integer SRC = o + 1 + o / (PILOT_GAP - 1);
      if (SRC < P) begin : g_shift
        assign packed_x[o*DT_CSYM_W+:DT_CSYM_W] = has_pilot ? al_x[SRC*DT_CSYM_W+:DT_CSYM_W]
                                                            : al_x[o*DT_CSYM_W+:DT_CSYM_W];
        assign packed_y[o*DT_CSYM_W+:DT_CSYM_W] = has_pilot ? al_y[SRC*DT_CSYM_W+:DT_CSYM_W]
                                                            : al_y[o*DT_CSYM_W+:DT_CSYM_W];
      end else begin : g_tail
        assign packed_x[o*DT_CSYM_W+:DT_CSYM_W] = has_pilot ? {DT_CSYM_W{1'b0}}
                                                            : al_x[o*DT_CSYM_W+:DT_CSYM_W];
        assign packed_y[o*DT_CSYM_W+:DT_CSYM_W] = has_pilot ? {DT_CSYM_W{1'b0}}
                                                            : al_y[o*DT_CSYM_W+:DT_CSYM_W];
      end
    end
  endgenerate

  reg pk_valid;
  reg pk_first;
  reg pk_marker;
  reg pk_last;
  reg [DT_CNT_W-1:0] pk_count;
  reg [DT_SYM_BUS_W-1:0] pk_x;
  reg [DT_SYM_BUS_W-1:0] pk_y;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_valid <= 1'b0;
    end else begin
      pk_valid <= al_valid && (al_index >= FIRST_WORD);
    end
  end

  always @(posedge clk) begin
    pk_first  <= al_index == FIRST_WORD && armed && ctl_llr_en;
    pk_marker <= al_index == FIRST_WORD;
    pk_last   <= al_index == LAST_WORD;
    pk_count  <= has_pilot ? P[DT_CNT_W-1:0] - NS[DT_CNT_W-1:0] : P[DT_CNT_W-1:0];
    pk_x      <= packed_x;
    pk_y      <= packed_y;
  end

  // ==========================================================================
  // LLRs
  // ==========================================================================
  // Flags of the word from packing to the beat
  reg [2:0] llr_valid;
  reg [2:0] llr_first;
  reg [2:0] llr_marker;
  reg [2:0] llr_last;
  reg [2:0] llr_mod16;
  reg [DT_CNT_W-1:0] llr_count[0:2];
  reg pk_mod16;

  // Element ((pol*P + slot)*2 + part) of the arrays, part 0 for I and 1 for Q
  reg signed [PROD_W-1:0] prod[0:4*P-1];
  reg [4*P-1:0] prod_outer;
  reg [4*P-1:0] prod_neg;
  reg signed [TERM_W-1:0] term0[0:4*P-1];
  reg signed [TERM_W-1:0] term1[0:4*P-1];
  reg [DT_LLR_W-1:0] llr0[0:4*P-1];
  reg [DT_LLR_W-1:0] llr1[0:4*P-1];
  reg [DT_SYM_W-1:0] parts[0:4*P-1];

  // The packed words are read in the statement itself, because @* does not
  // see reads inside a function body, and a standard simulator would never
  // run the block.
  always @(*) begin : part_select
    integer n;
    for (n = 0; n < 2 * P; n = n + 1) begin
      parts[n]     = pk_x[n*DT_SYM_W+:DT_SYM_W];
      parts[2*P+n] = pk_y[n*DT_SYM_W+:DT_SYM_W];
    end
  end

  always @(posedge clk) begin : llr_stages
    integer n;
    for (n = 0; n < 4 * P; n = n + 1) begin
      if (n < 2 * P) begin
        prod[n] <= weigh(parts[n], pk_mod16 ? scale16_x : scale_x);
        prod_outer[n] <= outer(parts[n], inner_x);
      end else begin
        prod[n] <= weigh(parts[n], pk_mod16 ? scale16_y : scale_y);
        prod_outer[n] <= outer(parts[n], inner_y);
      end
      prod_neg[n] <= parts[n][DT_SYM_W-1];

      // 16QAM: sign bit from the inner or outer segment, level bit from |v|
      if (!llr_mod16[0]) begin
        term0[n] <= ext_term(prod[n]);
        term1[n] <= {TERM_W{1'b0}};
      end else begin
        term0[n] <= outer_term(prod[n], prod_outer[n], prod_neg[n], n < 2 * P ? bias_x : bias_y);
        term1[n] <= level_term(prod[n], n < 2 * P ? bias_x : bias_y);
      end

      llr0[n] <= clamp_llr(term0[n]);
      llr1[n] <= clamp_llr(term1[n]);
    end
  end

  always @(posedge clk) pk_mod16 <= ctl_mod16;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_valid <= 3'b000;
    end else begin
      llr_valid <= {llr_valid[1:0], pk_valid};
    end
  end

  always @(posedge clk) begin
    llr_first    <= {llr_first[1:0], pk_first};
    llr_marker   <= {llr_marker[1:0], pk_marker};
    llr_last     <= {llr_last[1:0], pk_last};
    llr_mod16    <= {llr_mod16[1:0], pk_mod16};
    llr_count[0] <= pk_count;
    llr_count[1] <= llr_count[0];
    llr_count[2] <= llr_count[1];
  end

  // ---- Beat -----------------------------------------------------------------------------
  reg [DT_TDATA_W-1:0] beat_data;
  reg [DT_TDATA_W-1:0] beat_data_d[0:1];
  reg [1:0] beat_valid;
  reg [1:0] beat_first;
  reg [1:0] beat_marker;
  reg [1:0] beat_last;
  reg [DT_CNT_W-1:0] beat_count[0:1];

  // Slots past the count carry zero LLRs
  wire [P-1:0] slot_used;

  genvar u;
  generate
    for (u = 0; u < P; u = u + 1) begin : g_used
      localparam integer SLOT_INT = u;
      localparam [DT_CNT_W:0] SLOT = SLOT_INT[DT_CNT_W:0];
      assign slot_used[u] = SLOT < {1'b0, llr_count[2]};
    end
  endgenerate

  // QPSK puts I and Q in LLRs 0 and 1, 16QAM puts b0 b1 of I and b2 b3 of Q
  always @(*) begin : beat_pack
    integer n;
    beat_data = {DT_TDATA_W{1'b0}};
    for (n = 0; n < 2 * P; n = n + 1) begin
      if (slot_used[n%P]) begin
        if (llr_mod16[2]) begin
          beat_data[(n*DT_NLLR)*DT_LLR_W+:DT_LLR_W]   = llr0[2*n];
          beat_data[(n*DT_NLLR+1)*DT_LLR_W+:DT_LLR_W] = llr1[2*n];
          beat_data[(n*DT_NLLR+2)*DT_LLR_W+:DT_LLR_W] = llr0[2*n+1];
          beat_data[(n*DT_NLLR+3)*DT_LLR_W+:DT_LLR_W] = llr1[2*n+1];
        end else begin
          beat_data[(n*DT_NLLR)*DT_LLR_W+:DT_LLR_W]   = llr0[2*n];
          beat_data[(n*DT_NLLR+1)*DT_LLR_W+:DT_LLR_W] = llr0[2*n+1];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid <= 2'b00;
    end else begin
      beat_valid <= {beat_valid[0], llr_valid[2]};
    end
  end

  always @(posedge clk) begin
    beat_data_d[0] <= beat_data;
    beat_data_d[1] <= beat_data_d[0];
    beat_first     <= {beat_first[0], llr_first[2]};
    beat_marker    <= {beat_marker[0], llr_marker[2]};
    beat_last      <= {beat_last[0], llr_last[2]};
    beat_count[0]  <= llr_count[2];
    beat_count[1]  <= beat_count[0];
  end

  // ==========================================================================
  // Output stream
  // ==========================================================================
  dt_dmap_out #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .beat_valid     (beat_valid[1]),
      .beat_first     (beat_first[1]),
      .beat_marker    (beat_marker[1]),
      .beat_last      (beat_last[1]),
      .beat_count     (beat_count[1]),
      .beat_data      (beat_data_d[1]),
      .fsync_ts       (fsync_ts),
      .fsync_ts_valid (fsync_ts_valid),
      .ctl_llr_en     (ctl_llr_en),
      .ctl_drop_clear (ctl_drop_clear),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tready  (m_axis_tready),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tuser   (m_axis_tuser),
      .m_axis_tlast   (m_axis_tlast),
      .dmap_sf_open   (dmap_sf_open),
      .dmap_drop_count(dmap_drop_count),
      .dmap_drop_evt  (dmap_drop_evt)
  );

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic signed [PROD_W-1:0] weigh;
    input [DT_SYM_W-1:0] part;
    input [DMAP_K_W-1:0] scale;
    begin
      weigh = $signed(part) * $signed({1'b0, scale});
    end
  endfunction

  // |v| > 2d
  function automatic outer;
    input [DT_SYM_W-1:0] value;
    input [DMAP_INNER_W-1:0] inner;
    reg [DT_SYM_W:0] magnitude;
    begin
      magnitude = value[DT_SYM_W-1] ? -{1'b1, value} : {1'b0, value};
      outer = magnitude > {1'b0, inner, 1'b0};
    end
  endfunction

  function automatic signed [TERM_W-1:0] ext_term;
    input signed [PROD_W-1:0] value;
    begin
      ext_term = {{(TERM_W - PROD_W) {value[PROD_W-1]}}, value};
    end
  endfunction

  // v*K16 inside +-2d, else 2*v*K16 - sign(v)*C
  function automatic signed [TERM_W-1:0] outer_term;
    input signed [PROD_W-1:0] product;
    input is_outer;
    input is_negative;
    input [DMAP_BIAS_W-1:0] bias_value;
    reg signed [TERM_W-1:0] twice;
    reg signed [TERM_W-1:0] offset;
    begin
      twice  = {product[PROD_W-1], product, 1'b0};
      offset = {{(TERM_W - DMAP_BIAS_W) {1'b0}}, bias_value};
      if (!is_outer) outer_term = ext_term(product);
      else if (is_negative) outer_term = twice + offset;
      else outer_term = twice - offset;
    end
  endfunction

  // |v*K16| - C
  function automatic signed [TERM_W-1:0] level_term;
    input signed [PROD_W-1:0] product;
    input [DMAP_BIAS_W-1:0] bias_value;
    reg signed [TERM_W-1:0] magnitude;
    begin
      magnitude  = product[PROD_W-1] ? -ext_term(product) : ext_term(product);
      level_term = magnitude - {{(TERM_W - DMAP_BIAS_W) {1'b0}}, bias_value};
    end
  endfunction

  // clamp((x + 2^13) >>> 14, -15, 15)
  // A term that rounds to zero keeps its sign as an LLR of one, so that
  // a hard decision on the LLR follows the symbol.
  function automatic [DT_LLR_W-1:0] clamp_llr;
    input signed [TERM_W-1:0] value;
    // The fraction below the LLR LSB is dropped after the rounding add
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [TERM_W-1:0] biased;
    /* verilator lint_on UNUSEDSIGNAL */
    reg signed [ RND_W-1:0] rounded;
    begin
      biased  = value + HALF_LSB;
      rounded = biased[TERM_W-1:DMAP_LLR_SHIFT];
      if (rounded > LLR_HIGH) clamp_llr = LLR_HIGH[DT_LLR_W-1:0];
      else if (rounded < -LLR_HIGH) clamp_llr = -LLR_HIGH[DT_LLR_W-1:0];
      else if (rounded == 0 && value < 0) clamp_llr = {DT_LLR_W{1'b1}};
      else if (rounded == 0 && value > 0) clamp_llr = {{(DT_LLR_W - 1) {1'b0}}, 1'b1};
      else clamp_llr = rounded[DT_LLR_W-1:0];
    end
  endfunction

endmodule
