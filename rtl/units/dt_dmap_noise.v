// ============================================================================
// dt_dmap_noise.v : pilot terms, superframe sums and pilot errors
// ============================================================================
module dt_dmap_noise (
    clk,
    rst_n,
    noise_en,
    noise_valid,
    noise_index,
    noise_x,
    noise_y,
    noise_scale_x,
    noise_scale_y,
    noise_scale16_x,
    noise_scale16_y,
    noise_inner_x,
    noise_inner_y,
    noise_bias_x,
    noise_bias_y,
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
  localparam integer TERM1_W = DT_SYM_W + 2 + $clog2(NS + 1);
  localparam integer TERM2_W = 2 * DT_SYM_W + $clog2(NS + 1);
  localparam integer ERR_W = $clog2(2 * NS + 1);
  localparam integer LVL_W = DT_SYM_W + 1 + $clog2(NS + 1);
  localparam integer CNT_W = DMAP_NP_LOG + 1;
  localparam [DT_WIDX_W-1:0] LAST_WORD = DT_NWORD[DT_WIDX_W-1:0] - 1'b1;
  localparam [DT_WIDX_W-1:0] FIRST_WORD = DMAP_FIRST_WORD[DT_WIDX_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire noise_en;
  input wire noise_valid;
  input wire [DT_WIDX_W-1:0] noise_index;
  input wire [DT_SYM_BUS_W-1:0] noise_x;
  input wire [DT_SYM_BUS_W-1:0] noise_y;
  output wire [DMAP_K_W-1:0] noise_scale_x;
  output wire [DMAP_K_W-1:0] noise_scale_y;
  output wire [DMAP_K_W-1:0] noise_scale16_x;
  output wire [DMAP_K_W-1:0] noise_scale16_y;
  output wire [DMAP_INNER_W-1:0] noise_inner_x;
  output wire [DMAP_INNER_W-1:0] noise_inner_y;
  output wire [DMAP_BIAS_W-1:0] noise_bias_x;
  output wire [DMAP_BIAS_W-1:0] noise_bias_y;
  output wire [DT_CNT16_W-1:0] dmap_noise_var_x;
  output wire [DT_CNT16_W-1:0] dmap_noise_var_y;
  output wire [DMAP_AMP_W-1:0] dmap_amp_x;
  output wire [DMAP_AMP_W-1:0] dmap_amp_y;
  output reg [DT_CNT16_W-1:0] dmap_pilot_err_x;
  output reg [DT_CNT16_W-1:0] dmap_pilot_err_y;

  // ==========================================================================
  // Pilot terms of one aligned word
  // ==========================================================================
  // Pilots sit at slots 0, PILOT_GAP, ... of every aligned word past the
  // training when P >= PILOT_GAP, and at slot 0 of every PILOT_GAP/P-th word
  // otherwise.
  reg has_pilot;
  reg [CPR_SYM_IDX_W:0] first_symbol;
  reg [CPR_SYM_IDX_W:0] slot_symbol;
  // Only the pilot index bits of the offset are read
  /* verilator lint_off UNUSEDSIGNAL */
  reg [CPR_SYM_IDX_W:0] pilot_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [CPR_PIDX_W-1:0] pilot_index;
  reg [3:0] bits;
  reg signed [TERM1_W-1:0] term1_x_next;
  reg signed [TERM1_W-1:0] term1_y_next;
  reg [TERM2_W-1:0] term2_x_next;
  reg [TERM2_W-1:0] term2_y_next;
  reg [ERR_W-1:0] errors_x_next;
  reg [ERR_W-1:0] errors_y_next;
  reg [LVL_W-1:0] lvl_x_next;
  reg [LVL_W-1:0] lvl_y_next;

  always @(*) begin : pilot_terms
    integer k;
    first_symbol = {{(CPR_SYM_IDX_W + 1 - DT_WIDX_W) {1'b0}}, noise_index} << DT_LANE_W;
    has_pilot = (noise_index >= FIRST_WORD)
             && ((first_symbol & (PILOT_GAP[CPR_SYM_IDX_W:0] - 1'b1)) == 0);
    term1_x_next = {TERM1_W{1'b0}};
    term1_y_next = {TERM1_W{1'b0}};
    term2_x_next = {TERM2_W{1'b0}};
    term2_y_next = {TERM2_W{1'b0}};
    errors_x_next = {ERR_W{1'b0}};
    errors_y_next = {ERR_W{1'b0}};
    lvl_x_next = {LVL_W{1'b0}};
    lvl_y_next = {LVL_W{1'b0}};
    for (k = 0; k < NS; k = k + 1) begin
      slot_symbol = first_symbol + slot_start(k[CPR_SYM_IDX_W:0]);
      pilot_offset = slot_symbol - TRAIN_LEN[CPR_SYM_IDX_W:0];
      pilot_index = pilot_offset[CPR_GAP_W+:CPR_PIDX_W];
      bits = {CPR_PILOT_Y[pilot_index*2+:2], CPR_PILOT_X[pilot_index*2+:2]};
      term1_x_next = term1_x_next + ext1(pilot_dot(slot(noise_x, k * PILOT_GAP), bits[1:0]));
      term1_y_next = term1_y_next + ext1(pilot_dot(slot(noise_y, k * PILOT_GAP), bits[3:2]));
      term2_x_next = term2_x_next + ext2(power(slot(noise_x, k * PILOT_GAP)));
      term2_y_next = term2_y_next + ext2(power(slot(noise_y, k * PILOT_GAP)));
      errors_x_next = errors_x_next + bit_errors(slot(noise_x, k * PILOT_GAP), bits[1:0]);
      errors_y_next = errors_y_next + bit_errors(slot(noise_y, k * PILOT_GAP), bits[3:2]);
      lvl_x_next = lvl_x_next + ext_lvl(magnitude(slot(noise_x, k * PILOT_GAP)));
      lvl_y_next = lvl_y_next + ext_lvl(magnitude(slot(noise_y, k * PILOT_GAP)));
    end
    if (!has_pilot) begin
      errors_x_next = {ERR_W{1'b0}};
      errors_y_next = {ERR_W{1'b0}};
    end
  end

  reg term_valid;
  reg term_en;
  reg term_pilot;
  reg term_first;
  reg term_last;
  reg signed [TERM1_W-1:0] term1_x;
  reg signed [TERM1_W-1:0] term1_y;
  reg [TERM2_W-1:0] term2_x;
  reg [TERM2_W-1:0] term2_y;
  reg [ERR_W-1:0] errors_x;
  reg [ERR_W-1:0] errors_y;
  reg [LVL_W-1:0] lvl_x;
  reg [LVL_W-1:0] lvl_y;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_valid <= 1'b0;
      term_en    <= 1'b0;
    end else begin
      term_valid <= noise_valid;
      term_en    <= noise_en;
    end
  end

  always @(posedge clk) begin
    term_pilot <= has_pilot;
    term_first <= noise_index == {DT_WIDX_W{1'b0}};
    term_last  <= noise_index == LAST_WORD;
    term1_x    <= term1_x_next;
    term1_y    <= term1_y_next;
    term2_x    <= term2_x_next;
    term2_y    <= term2_y_next;
    errors_x   <= errors_x_next;
    errors_y   <= errors_y_next;
    lvl_x      <= lvl_x_next;
    lvl_y      <= lvl_y_next;
  end

  // ==========================================================================
  // Superframe sums
  // ==========================================================================
  reg started;
  reg [CNT_W-1:0] pilot_count;
  reg signed [DMAP_S1_W-1:0] sum1_x;
  reg signed [DMAP_S1_W-1:0] sum1_y;
  reg [DMAP_S2_W-1:0] sum2_x;
  reg [DMAP_S2_W-1:0] sum2_y;
  reg [DT_CNT16_W:0] bit_err_x;
  reg [DT_CNT16_W:0] bit_err_y;
  reg [DT_CNT16_W:0] err_total_x;
  reg [DT_CNT16_W:0] err_total_y;
  reg [CNT_W-1:0] count_next;
  reg take;
  reg start_estimate;

  always @(*) begin
    err_total_x = bit_err_x + {{(DT_CNT16_W + 1 - ERR_W) {1'b0}}, errors_x};
    err_total_y = bit_err_y + {{(DT_CNT16_W + 1 - ERR_W) {1'b0}}, errors_y};
    count_next = pilot_count + NS[CNT_W-1:0];
    take = term_valid && term_pilot && started && (pilot_count < DMAP_NP[CNT_W-1:0]);
    start_estimate = take && (count_next == DMAP_NP[CNT_W-1:0]);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started          <= 1'b0;
      pilot_count      <= {CNT_W{1'b0}};
      sum1_x           <= {DMAP_S1_W{1'b0}};
      sum1_y           <= {DMAP_S1_W{1'b0}};
      sum2_x           <= {DMAP_S2_W{1'b0}};
      sum2_y           <= {DMAP_S2_W{1'b0}};
      bit_err_x        <= {(DT_CNT16_W + 1) {1'b0}};
      bit_err_y        <= {(DT_CNT16_W + 1) {1'b0}};
      dmap_pilot_err_x <= {DT_CNT16_W{1'b0}};
      dmap_pilot_err_y <= {DT_CNT16_W{1'b0}};
    end else if (term_valid) begin
      if (term_first) begin
        started     <= 1'b1;
        pilot_count <= {CNT_W{1'b0}};
        sum1_x      <= {DMAP_S1_W{1'b0}};
        sum1_y      <= {DMAP_S1_W{1'b0}};
        sum2_x      <= {DMAP_S2_W{1'b0}};
        sum2_y      <= {DMAP_S2_W{1'b0}};
        bit_err_x   <= {(DT_CNT16_W + 1) {1'b0}};
        bit_err_y   <= {(DT_CNT16_W + 1) {1'b0}};
      end else begin
        if (take) begin
          pilot_count <= count_next;
          sum1_x      <= sum1_x + {{(DMAP_S1_W - TERM1_W) {term1_x[TERM1_W-1]}}, term1_x};
          sum1_y      <= sum1_y + {{(DMAP_S1_W - TERM1_W) {term1_y[TERM1_W-1]}}, term1_y};
          sum2_x      <= sum2_x + {{(DMAP_S2_W - TERM2_W) {1'b0}}, term2_x};
          sum2_y      <= sum2_y + {{(DMAP_S2_W - TERM2_W) {1'b0}}, term2_y};
        end
        if (term_pilot) begin
          bit_err_x <= err_total_x[DT_CNT16_W] ? {1'b0, {DT_CNT16_W{1'b1}}} : err_total_x;
          bit_err_y <= err_total_y[DT_CNT16_W] ? {1'b0, {DT_CNT16_W{1'b1}}} : err_total_y;
        end
      end
      if (term_last && started) begin
        dmap_pilot_err_x <= err_total_x[DT_CNT16_W] ? {DT_CNT16_W{1'b1}}
                                                      : err_total_x[DT_CNT16_W-1:0];
        dmap_pilot_err_y <= err_total_y[DT_CNT16_W] ? {DT_CNT16_W{1'b1}}
                                                      : err_total_y[DT_CNT16_W-1:0];
      end
    end
  end

  // An estimate is kept only from a superframe that began with LLRs enabled
  // and kept them enabled until the estimate is used.
  reg armed;
  reg est_armed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed     <= 1'b0;
      est_armed <= 1'b0;
    end else if (!term_en) begin
      armed     <= 1'b0;
      est_armed <= 1'b0;
    end else begin
      if (term_valid && term_first) begin
        armed <= 1'b1;
      end
      if (start_estimate) begin
        est_armed <= armed;
      end
    end
  end

  // ==========================================================================
  // Estimate and LLR scales
  // ==========================================================================
  dt_dmap_scale #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_scale (
      .clk              (clk),
      .rst_n            (rst_n),
      .term_en          (term_en),
      .term_valid       (term_valid),
      .term_pilot       (term_pilot),
      .term_first       (term_first),
      .lvl_x            (lvl_x),
      .lvl_y            (lvl_y),
      .start_estimate   (start_estimate),
      .est_armed        (est_armed),
      .sum1_x           (sum1_x),
      .sum1_y           (sum1_y),
      .sum2_x           (sum2_x),
      .sum2_y           (sum2_y),
      .noise_scale_x    (noise_scale_x),
      .noise_scale_y    (noise_scale_y),
      .noise_scale16_x  (noise_scale16_x),
      .noise_scale16_y  (noise_scale16_y),
      .noise_inner_x    (noise_inner_x),
      .noise_inner_y    (noise_inner_y),
      .noise_bias_x     (noise_bias_x),
      .noise_bias_y     (noise_bias_y),
      .dmap_noise_var_x (dmap_noise_var_x),
      .dmap_noise_var_y (dmap_noise_var_y),
      .dmap_amp_x       (dmap_amp_x),
      .dmap_amp_y       (dmap_amp_y)
  );

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic [CPR_SYM_IDX_W:0] slot_start;
    input [CPR_SYM_IDX_W:0] index;
    begin
      slot_start = index << CPR_GAP_W;
    end
  endfunction

  function automatic [DT_CSYM_W-1:0] slot;
    input [DT_SYM_BUS_W-1:0] word;
    input integer index;
    begin
      slot = word[index*DT_CSYM_W+:DT_CSYM_W];
    end
  endfunction

  function automatic signed [DT_SYM_W+1:0] pilot_dot;
    input [DT_CSYM_W-1:0] sym;
    input [1:0] pilot;
    reg signed [DT_SYM_W+1:0] part_i;
    reg signed [DT_SYM_W+1:0] part_q;
    begin
      part_i = {{2{sym[DT_SYM_W-1]}}, sym[DT_SYM_W-1:0]};
      part_q = {{2{sym[DT_CSYM_W-1]}}, sym[DT_CSYM_W-1:DT_SYM_W]};
      pilot_dot = (pilot[0] ? -part_i : part_i) + (pilot[1] ? -part_q : part_q);
    end
  endfunction

  // |I| + |Q|
  function automatic [DT_SYM_W:0] magnitude;
    input [DT_CSYM_W-1:0] sym;
    reg signed [DT_SYM_W:0] part_i;
    reg signed [DT_SYM_W:0] part_q;
    reg [DT_SYM_W:0] abs_i;
    reg [DT_SYM_W:0] abs_q;
    begin
      part_i = {sym[DT_SYM_W-1], sym[DT_SYM_W-1:0]};
      part_q = {sym[DT_CSYM_W-1], sym[DT_CSYM_W-1:DT_SYM_W]};
      abs_i = part_i[DT_SYM_W] ? -part_i : part_i;
      abs_q = part_q[DT_SYM_W] ? -part_q : part_q;
      magnitude = abs_i + abs_q;
    end
  endfunction

  function automatic [LVL_W-1:0] ext_lvl;
    input [DT_SYM_W:0] value;
    begin
      ext_lvl = {{(LVL_W - DT_SYM_W - 1) {1'b0}}, value};
    end
  endfunction

  function automatic [2*DT_SYM_W-1:0] power;
    input [DT_CSYM_W-1:0] sym;
    reg signed [DT_SYM_W-1:0] part_i;
    reg signed [DT_SYM_W-1:0] part_q;
    reg [2*DT_SYM_W-1:0] square_i;
    reg [2*DT_SYM_W-1:0] square_q;
    begin
      part_i = sym[DT_SYM_W-1:0];
      part_q = sym[DT_CSYM_W-1:DT_SYM_W];
      square_i = part_i * part_i;
      square_q = part_q * part_q;
      power = square_i + square_q;
    end
  endfunction

  function automatic [ERR_W-1:0] bit_errors;
    input [DT_CSYM_W-1:0] sym;
    input [1:0] pilot;
    begin
      bit_errors = {{(ERR_W - 1) {1'b0}}, sym[DT_SYM_W-1] ^ pilot[0]}
                 + {{(ERR_W - 1) {1'b0}}, sym[DT_CSYM_W-1] ^ pilot[1]};
    end
  endfunction

  function automatic signed [TERM1_W-1:0] ext1;
    input signed [DT_SYM_W+1:0] value;
    begin
      ext1 = {{(TERM1_W - DT_SYM_W - 2) {value[DT_SYM_W+1]}}, value};
    end
  endfunction

  function automatic [TERM2_W-1:0] ext2;
    input [2*DT_SYM_W-1:0] value;
    begin
      ext2 = {{(TERM2_W - 2 * DT_SYM_W) {1'b0}}, value};
    end
  endfunction

endmodule
