// ============================================================================
// dt_dmap.v : superframe alignment, QPSK LLRs and LLR stream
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
  localparam integer RND_W = PROD_W - DMAP_LLR_SHIFT;
  localparam signed [PROD_W-1:0] HALF_LSB = 1 << (DMAP_LLR_SHIFT - 1);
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
  // 16QAM demapping is not built yet
  /* verilator lint_off UNUSEDSIGNAL */
  input wire ctl_mod16;
  /* verilator lint_on UNUSEDSIGNAL */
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
  // Noise variance and scale
  // ==========================================================================
  wire [DMAP_K_W-1:0] scale_x;
  wire [DMAP_K_W-1:0] scale_y;

  dt_dmap_noise #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_noise (
      .clk             (clk),
      .rst_n           (rst_n),
      .noise_valid     (al_valid),
      .noise_index     (al_index),
      .noise_x         (al_x),
      .noise_y         (al_y),
      .noise_scale_x   (scale_x),
      .noise_scale_y   (scale_y),
      .dmap_noise_var_x(dmap_noise_var_x),
      .dmap_noise_var_y(dmap_noise_var_y),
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
    pk_first <= al_index == FIRST_WORD;
    pk_last  <= al_index == LAST_WORD;
    pk_count <= has_pilot ? P[DT_CNT_W-1:0] - NS[DT_CNT_W-1:0] : P[DT_CNT_W-1:0];
    pk_x     <= packed_x;
    pk_y     <= packed_y;
  end

  // ==========================================================================
  // LLRs
  // ==========================================================================
  reg signed [PROD_W-1:0] prod[0:4*P-1];
  reg [DT_LLR_W-1:0] llr[0:4*P-1];
  reg [1:0] llr_valid;
  reg [1:0] llr_first;
  reg [1:0] llr_last;
  reg [DT_CNT_W-1:0] llr_count[0:1];

  // Element ((pol*P + slot)*2 + b) of prod and llr, b = 0 from I, 1 from Q
  always @(posedge clk) begin : llr_stages
    integer n;
    for (n = 0; n < P; n = n + 1) begin
      prod[4*n]   <= weigh(pk_x[n*DT_CSYM_W+:DT_SYM_W], scale_x);
      prod[4*n+1] <= weigh(pk_x[n*DT_CSYM_W+DT_SYM_W+:DT_SYM_W], scale_x);
      prod[4*n+2] <= weigh(pk_y[n*DT_CSYM_W+:DT_SYM_W], scale_y);
      prod[4*n+3] <= weigh(pk_y[n*DT_CSYM_W+DT_SYM_W+:DT_SYM_W], scale_y);
    end
    for (n = 0; n < 4 * P; n = n + 1) llr[n] <= clamp_llr(prod[n]);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_valid <= 2'b00;
    end else begin
      llr_valid <= {llr_valid[0], pk_valid};
    end
  end

  always @(posedge clk) begin
    llr_first    <= {llr_first[0], pk_first};
    llr_last     <= {llr_last[0], pk_last};
    llr_count[0] <= pk_count;
    llr_count[1] <= llr_count[0];
  end

  // ---- Beat -----------------------------------------------------------------------------
  reg [DT_TDATA_W-1:0] beat_data;
  reg [DT_TDATA_W-1:0] beat_data_d[0:2];
  reg [2:0] beat_valid;
  reg [2:0] beat_first;
  reg [2:0] beat_last;
  reg [DT_CNT_W-1:0] beat_count[0:2];

  always @(*) begin : beat_pack
    integer n;
    beat_data = {DT_TDATA_W{1'b0}};
    for (n = 0; n < P; n = n + 1) begin
      beat_data[(n*DT_NLLR)*DT_LLR_W+:DT_LLR_W]       = llr[4*n];
      beat_data[(n*DT_NLLR+1)*DT_LLR_W+:DT_LLR_W]     = llr[4*n+1];
      beat_data[((P+n)*DT_NLLR)*DT_LLR_W+:DT_LLR_W]   = llr[4*n+2];
      beat_data[((P+n)*DT_NLLR+1)*DT_LLR_W+:DT_LLR_W] = llr[4*n+3];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid <= 3'b000;
    end else begin
      beat_valid <= {beat_valid[1:0], llr_valid[1]};
    end
  end

  always @(posedge clk) begin
    beat_data_d[0] <= beat_data;
    beat_data_d[1] <= beat_data_d[0];
    beat_data_d[2] <= beat_data_d[1];
    beat_first     <= {beat_first[1:0], llr_first[1]};
    beat_last      <= {beat_last[1:0], llr_last[1]};
    beat_count[0]  <= llr_count[1];
    beat_count[1]  <= beat_count[0];
    beat_count[2]  <= beat_count[1];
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
      .beat_valid     (beat_valid[2]),
      .beat_first     (beat_first[2]),
      .beat_last      (beat_last[2]),
      .beat_count     (beat_count[2]),
      .beat_data      (beat_data_d[2]),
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

  // clamp((v * K + 2^13) >>> 14, -15, 15)
  function automatic [DT_LLR_W-1:0] clamp_llr;
    input signed [PROD_W-1:0] product;
    // The fraction below the LLR LSB is dropped after the rounding add
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [PROD_W-1:0] biased;
    /* verilator lint_on UNUSEDSIGNAL */
    reg signed [ RND_W-1:0] rounded;
    begin
      biased  = product + HALF_LSB;
      rounded = biased[PROD_W-1:DMAP_LLR_SHIFT];
      if (rounded > LLR_HIGH) clamp_llr = LLR_HIGH[DT_LLR_W-1:0];
      else if (rounded < -LLR_HIGH) clamp_llr = -LLR_HIGH[DT_LLR_W-1:0];
      else clamp_llr = rounded[DT_LLR_W-1:0];
    end
  endfunction

endmodule
