// ============================================================================
// dt_tr_loop.v : PI timing loop with synthesizer delay model
// ============================================================================
module dt_tr_loop (
    clk,
    rst_n,
    loop_update,
    loop_phase,
    ctl_synth_base,
    ctl_tr_loop_en,
    ctl_tr_kp,
    ctl_tr_ki,
    ctl_tr_synth_lat,
    synth_freq
);
  parameter integer P = 64;
  `include "dt_tr.vh"

  localparam integer WORD_W = 24;
  localparam integer LINE_LEVELS = $clog2(TR_LINE);

  // One word unit held for one clock moves the phase by P * 2^-14 units of
  // 2^-18 symbol, so phase and word scales differ by this shift.
  localparam integer PTW = TR_WORD_SHIFT - $clog2(P);
  localparam integer SCALED_W = TR_EP_W + 1 + PTW;
  localparam integer INC_W = TR_EP_W + 1 + PTW + TR_I_FRAC;
  localparam integer INT_SUM_W = INC_W + 1;
  localparam integer SHIFT_W = 5;
  localparam [SHIFT_W-1:0] KP_BASE = TR_KP_BASE[SHIFT_W-1:0];
  localparam [SHIFT_W-1:0] KI_BASE = TR_KI_BASE[SHIFT_W-1:0];

  localparam [SCALED_W-1:0] WORD_MAX = {{(SCALED_W - WORD_W + 1) {1'b0}}, {(WORD_W - 1) {1'b1}}};
  localparam [SCALED_W-1:0] WORD_MIN = {{(SCALED_W - WORD_W + 1) {1'b1}}, {(WORD_W - 1) {1'b0}}};

  // The integrator rail is the word range, (2^23 - 1) * 2^16 either way
  localparam [INT_SUM_W-1:0] I_MAX = {
    {(INT_SUM_W - WORD_W - TR_I_FRAC + 1) {1'b0}}, {(WORD_W - 1) {1'b1}}, {TR_I_FRAC{1'b0}}
  };
  localparam [INT_SUM_W-1:0] I_MIN = {
    {(INT_SUM_W - WORD_W - TR_I_FRAC + 1) {1'b1}}, {(WORD_W - 2) {1'b0}}, 1'b1, {TR_I_FRAC{1'b0}}
  };

  input wire clk;
  input wire rst_n;
  input wire loop_update;
  input wire [TR_S_W-1:0] loop_phase;
  input wire [WORD_W-1:0] ctl_synth_base;
  input wire ctl_tr_loop_en;
  input wire [3:0] ctl_tr_kp;
  input wire [3:0] ctl_tr_ki;
  input wire [5:0] ctl_tr_synth_lat;
  output reg [WORD_W-1:0] synth_freq;

  // ==========================================================================
  // Line of proportional parts sent but not yet in effect
  // ==========================================================================
  reg [WORD_W-1:0] line_q[0:TR_LINE-1];
  reg [WORD_W-1:0] prop_sent_q;
  wire [TR_LINE*WORD_W-1:0] line_leaves;
  wire [TR_PEND_W-1:0] pend_sum;

  integer slot;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (slot = 0; slot < TR_LINE; slot = slot + 1) line_q[slot] <= {WORD_W{1'b0}};
    end else begin
      line_q[0] <= prop_sent_q;
      for (slot = 1; slot < TR_LINE; slot = slot + 1) line_q[slot] <= line_q[slot-1];
    end
  end

  genvar i;
  generate
    for (i = 0; i < TR_LINE; i = i + 1) begin : g_leaf
      localparam [LINE_LEVELS:0] SLOT = i;
      assign line_leaves[i*WORD_W+:WORD_W] = (SLOT < {1'b0, ctl_tr_synth_lat}) ? line_q[i] : {WORD_W{1'b0}};
    end
  endgenerate

  dt_cde_tree #(
      .NIN  (TR_LINE),
      .IN_W (WORD_W),
      .OUT_W(TR_PEND_W)
  ) u_line_sum (
      .clk     (clk),
      .tree_in (line_leaves),
      .tree_sum(pend_sum)
  );

  // ==========================================================================
  // Predicted phase error
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TR_PEND_W-1:0] pend_shift = $signed(pend_sum) >>> PTW;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [TR_EP_W:0] ep_sum = $signed(
      {loop_phase[TR_S_W-1], loop_phase}
  ) + $signed(
      pend_shift[TR_EP_W:0]
  );
  wire ep_over = (ep_sum[TR_EP_W] != ep_sum[TR_EP_W-1]);

  reg signed [TR_EP_W-1:0] ep_q;
  reg ep_valid_q;
  reg [TR_I_W-1:0] int_q;
  reg [WORD_W-1:0] prop_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ep_q       <= {TR_EP_W{1'b0}};
      ep_valid_q <= 1'b0;
    end else begin
      ep_valid_q <= loop_update && ctl_tr_loop_en;
      if (loop_update) begin
        if (ep_over) ep_q <= {ep_sum[TR_EP_W], {(TR_EP_W - 1) {~ep_sum[TR_EP_W]}}};
        else ep_q <= ep_sum[TR_EP_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Proportional and integral paths
  // ==========================================================================
  wire signed [TR_EP_W:0] ep_neg = -$signed({ep_q[TR_EP_W-1], ep_q});
  wire [SHIFT_W-1:0] kp_shift = {1'b0, ctl_tr_kp} + KP_BASE;
  wire [SHIFT_W-1:0] ki_shift = {1'b0, ctl_tr_ki} + KI_BASE;
  wire signed [SCALED_W-1:0] prop_scaled = $signed({ep_neg, {PTW{1'b0}}}) >>> kp_shift;
  wire signed [INC_W-1:0] int_step = $signed({ep_neg, {(PTW + TR_I_FRAC) {1'b0}}}) >>> ki_shift;
  wire prop_hi = prop_scaled > $signed(WORD_MAX);
  wire prop_lo = prop_scaled < $signed(WORD_MIN);
  wire [WORD_W-1:0] prop = prop_hi ? WORD_MAX[WORD_W-1:0] : prop_lo ? WORD_MIN[WORD_W-1:0] : prop_scaled[WORD_W-1:0];

  wire signed [INT_SUM_W-1:0] int_sum = $signed(
      {{(INT_SUM_W - TR_I_W) {int_q[TR_I_W-1]}}, int_q}
  ) + $signed(
      {int_step[INC_W-1], int_step}
  );
  wire int_hi = int_sum > $signed(I_MAX);
  wire int_lo = int_sum < $signed(I_MIN);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_q  <= {TR_I_W{1'b0}};
      prop_q <= {WORD_W{1'b0}};
    end else if (!ctl_tr_loop_en) begin
      int_q  <= {TR_I_W{1'b0}};
      prop_q <= {WORD_W{1'b0}};
    end else if (ep_valid_q) begin
      int_q  <= int_hi ? I_MAX[TR_I_W-1:0] : int_lo ? I_MIN[TR_I_W-1:0] : int_sum[TR_I_W-1:0];
      prop_q <= prop;
    end
  end

  // ==========================================================================
  // Loop word and synthesizer word
  // ==========================================================================
  wire [WORD_W-1:0] int_word = int_q[TR_I_FRAC+:WORD_W];
  wire signed [WORD_W:0] loop_sum = $signed(
      {int_word[WORD_W-1], int_word}
  ) + $signed(
      {prop_q[WORD_W-1], prop_q}
  );
  wire loop_over = (loop_sum[WORD_W] != loop_sum[WORD_W-1]);

  reg [WORD_W-1:0] loop_word_q;
  reg [WORD_W-1:0] loop_prop_q;

  wire signed [WORD_W:0] synth_sum = $signed(
      {ctl_synth_base[WORD_W-1], ctl_synth_base}
  ) + $signed(
      {loop_word_q[WORD_W-1], loop_word_q}
  );
  wire synth_over = (synth_sum[WORD_W] != synth_sum[WORD_W-1]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_word_q <= {WORD_W{1'b0}};
      loop_prop_q <= {WORD_W{1'b0}};
      synth_freq  <= {WORD_W{1'b0}};
      prop_sent_q <= {WORD_W{1'b0}};
    end else begin
      if (loop_over) loop_word_q <= {loop_sum[WORD_W], {(WORD_W - 1) {~loop_sum[WORD_W]}}};
      else loop_word_q <= loop_sum[WORD_W-1:0];
      loop_prop_q <= prop_q;
      if (!ctl_tr_loop_en) begin
        synth_freq  <= ctl_synth_base;
        prop_sent_q <= {WORD_W{1'b0}};
      end else begin
        if (synth_over) synth_freq <= {synth_sum[WORD_W], {(WORD_W - 1) {~synth_sum[WORD_W]}}};
        else synth_freq <= synth_sum[WORD_W-1:0];
        prop_sent_q <= loop_prop_q;
      end
    end
  end

endmodule
