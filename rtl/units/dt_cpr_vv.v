// ============================================================================
// dt_cpr_vv.v : Viterbi-Viterbi phase estimate of one polarization
// ============================================================================
module dt_cpr_vv (
    clk,
    rst_n,
    vv_valid,
    vv_sym,
    vv_phase
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_cpr.vh"

  localparam integer SQP_W = 2 * DT_SYM_W + 2;
  localparam integer SQT_W = SQP_W - CPR_SQ_SHIFT;
  localparam integer P4P_W = 2 * CPR_SQ_W + 2;
  localparam integer P4T_W = P4P_W - CPR_P4_SHIFT;
  localparam integer LINE = 2 * CPR_WAIT * P;
  localparam integer SPAN = LINE + P;
  localparam integer BASE = CPR_WAIT * P - CPR_HALF;
  localparam integer MAG_W = CPR_SUM_W - 1;
  localparam integer CMP_W = MAG_W + CPR_TAN_W;

  input wire clk;
  input wire rst_n;
  input wire vv_valid;
  input wire [DT_SYM_BUS_W-1:0] vv_sym;
  output reg [P*CPR_TP_W-1:0] vv_phase;


  // ==========================================================================
  // Fourth power
  // ==========================================================================
  reg valid_pipe;
  reg signed [SQP_W-1:0] sq_re[0:P-1];
  reg signed [SQP_W-1:0] sq_im[0:P-1];
  reg [P*CPR_P4_W-1:0] p4_re;
  reg [P*CPR_P4_W-1:0] p4_im;

  reg signed [SQP_W-1:0] sq_re_next[0:P-1];
  reg signed [SQP_W-1:0] sq_im_next[0:P-1];
  reg [P*CPR_P4_W-1:0] p4_re_next;
  reg [P*CPR_P4_W-1:0] p4_im_next;
  reg signed [DT_SYM_W:0] sym_i;
  reg signed [DT_SYM_W:0] sym_q;
  reg signed [CPR_SQ_W:0] a2;
  reg signed [CPR_SQ_W:0] b2;
  // The bits below the shift are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [P4P_W-1:0] prod_re;
  reg signed [P4P_W-1:0] prod_im;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin : fourth_power
    integer i;
    for (i = 0; i < P; i = i + 1) begin
      sym_i = {vv_sym[i*DT_CSYM_W+DT_SYM_W-1], vv_sym[i*DT_CSYM_W+:DT_SYM_W]};
      sym_q = {vv_sym[i*DT_CSYM_W+DT_CSYM_W-1], vv_sym[i*DT_CSYM_W+DT_SYM_W+:DT_SYM_W]};
      sq_re_next[i] = mul_sq(sym_i + sym_q, sym_i - sym_q);
      sq_im_next[i] = mul_sq(sym_i, sym_q) <<< 1;

      // r^2 scaled by 2^-8 into 12 bits, r^4 by 2^-22 into 14 bits
      a2 = ext_sq(sat_sq(sq_re[i][SQP_W-1:CPR_SQ_SHIFT]));
      b2 = ext_sq(sat_sq(sq_im[i][SQP_W-1:CPR_SQ_SHIFT]));
      prod_re = mul_p4(a2 + b2, a2 - b2);
      prod_im = mul_p4(a2, b2) <<< 1;
      p4_re_next[i*CPR_P4_W+:CPR_P4_W] = valid_pipe ?
          sat_p4(prod_re[P4P_W-1:CPR_P4_SHIFT]) : {CPR_P4_W{1'b0}};
      p4_im_next[i*CPR_P4_W+:CPR_P4_W] = valid_pipe ?
          sat_p4(prod_im[P4P_W-1:CPR_P4_SHIFT]) : {CPR_P4_W{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= 1'b0;
    end else begin
      valid_pipe <= vv_valid;
    end
  end

  always @(posedge clk) begin : fourth_power_regs
    integer i;
    for (i = 0; i < P; i = i + 1) begin
      sq_re[i] <= sq_re_next[i];
      sq_im[i] <= sq_im_next[i];
    end
    p4_re <= p4_re_next;
    p4_im <= p4_im_next;
  end

  // ==========================================================================
  // Window history
  // ==========================================================================
  // Element x of the span is symbol x of words k-W .. k+W, oldest first,
  // with word k+W in the fourth-power register.
  reg [LINE*CPR_P4_W-1:0] line_re;
  reg [LINE*CPR_P4_W-1:0] line_im;
  wire [SPAN*CPR_P4_W-1:0] span_re = {p4_re, line_re};
  wire [SPAN*CPR_P4_W-1:0] span_im = {p4_im, line_im};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_re <= {LINE * CPR_P4_W{1'b0}};
      line_im <= {LINE * CPR_P4_W{1'b0}};
    end else begin
      line_re <= span_re[SPAN*CPR_P4_W-1:P*CPR_P4_W];
      line_im <= span_im[SPAN*CPR_P4_W-1:P*CPR_P4_W];
    end
  end

  // ==========================================================================
  // Window sum and magnitudes
  // ==========================================================================
  reg signed [CPR_SUM_W-1:0] sum_re;
  reg signed [CPR_SUM_W-1:0] sum_im;
  reg [MAG_W-1:0] mag_i_next[0:P-1];
  reg [MAG_W-1:0] mag_q_next[0:P-1];
  reg [P-1:0] neg_i_next;
  reg [P-1:0] neg_q_next;
  reg [MAG_W-1:0] mag_i[0:P-1];
  reg [MAG_W-1:0] mag_q[0:P-1];
  reg [P-1:0] neg_i;
  reg [P-1:0] neg_q;

  always @(*) begin : window_sum
    integer i;
    integer o;
    for (i = 0; i < P; i = i + 1) begin
      sum_re = {CPR_SUM_W{1'b0}};
      sum_im = {CPR_SUM_W{1'b0}};
      for (o = 0; o <= 2 * CPR_HALF; o = o + 1) begin
        sum_re = sum_re + ext_sum(elem(span_re, BASE + i + o));
        sum_im = sum_im + ext_sum(elem(span_im, BASE + i + o));
      end
      neg_i_next[i] = sum_re[CPR_SUM_W-1];
      neg_q_next[i] = sum_im[CPR_SUM_W-1];
      mag_i_next[i] = sum_re[CPR_SUM_W-1] ? -sum_re[MAG_W-1:0] : sum_re[MAG_W-1:0];
      mag_q_next[i] = sum_im[CPR_SUM_W-1] ? -sum_im[MAG_W-1:0] : sum_im[MAG_W-1:0];
    end
  end

  always @(posedge clk) begin : window_regs
    integer i;
    for (i = 0; i < P; i = i + 1) begin
      mag_i[i] <= mag_i_next[i];
      mag_q[i] <= mag_q_next[i];
    end
    neg_i <= neg_i_next;
    neg_q <= neg_q_next;
  end

  // ==========================================================================
  // Angle of the window sum
  // ==========================================================================
  reg swap;
  reg [MAG_W-1:0] fold_u;
  reg [MAG_W-1:0] fold_v;
  reg [CMP_W-1:0] scaled_v;
  reg [CMP_W-1:0] scaled_u;
  reg [2:0] count;
  reg [4:0] octant_steps;
  reg [4:0] angle;

  // Fourth power of a diagonal point lies at half a turn
  always @(*) begin : quantized_angle
    integer i;
    for (i = 0; i < P; i = i + 1) begin
      swap = mag_q[i] > mag_i[i];
      fold_u = swap ? mag_q[i] : mag_i[i];
      fold_v = swap ? mag_i[i] : mag_q[i];
      scaled_v = {fold_v, {CPR_TAN_W{1'b0}}};
      scaled_u = {{CPR_TAN_W{1'b0}}, fold_u};
      count = {2'b00, scaled_v > scaled_u * CPR_TAN0}
            + {2'b00, scaled_v > scaled_u * CPR_TAN1}
            + {2'b00, scaled_v > scaled_u * CPR_TAN2}
            + {2'b00, scaled_v > scaled_u * CPR_TAN3};
      octant_steps = swap ? 5'd8 - {2'b00, count} : {2'b00, count};
      case ({
        neg_q[i], neg_i[i]
      })
        2'b00:   angle = octant_steps;
        2'b01:   angle = 5'd16 - octant_steps;
        2'b11:   angle = 5'd16 + octant_steps;
        default: angle = 5'd0 - octant_steps;
      endcase
      vv_phase[i*CPR_TP_W+:CPR_TP_W] = angle + 5'd16;
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic signed [SQP_W-1:0] mul_sq;
    input signed [DT_SYM_W:0] left;
    input signed [DT_SYM_W:0] right;
    begin
      mul_sq = left * right;
    end
  endfunction

  function automatic signed [P4P_W-1:0] mul_p4;
    input signed [CPR_SQ_W:0] left;
    input signed [CPR_SQ_W:0] right;
    begin
      mul_p4 = left * right;
    end
  endfunction

  function automatic [CPR_SQ_W-1:0] sat_sq;
    input [SQT_W-1:0] value;
    reg [SQT_W-CPR_SQ_W:0] top;
    begin
      top = value[SQT_W-1:CPR_SQ_W-1];
      if (&top || ~|top) sat_sq = value[CPR_SQ_W-1:0];
      else sat_sq = {value[SQT_W-1], {(CPR_SQ_W - 1) {~value[SQT_W-1]}}};
    end
  endfunction

  function automatic signed [CPR_SQ_W:0] ext_sq;
    input [CPR_SQ_W-1:0] value;
    begin
      ext_sq = {value[CPR_SQ_W-1], value};
    end
  endfunction

  function automatic [CPR_P4_W-1:0] sat_p4;
    input [P4T_W-1:0] value;
    reg [P4T_W-CPR_P4_W:0] top;
    begin
      top = value[P4T_W-1:CPR_P4_W-1];
      if (&top || ~|top) sat_p4 = value[CPR_P4_W-1:0];
      else sat_p4 = {value[P4T_W-1], {(CPR_P4_W - 1) {~value[P4T_W-1]}}};
    end
  endfunction

  function automatic signed [CPR_P4_W-1:0] elem;
    input [SPAN*CPR_P4_W-1:0] span;
    input integer index;
    begin
      elem = span[index*CPR_P4_W+:CPR_P4_W];
    end
  endfunction

  function automatic signed [CPR_SUM_W-1:0] ext_sum;
    input signed [CPR_P4_W-1:0] value;
    begin
      ext_sum = {{(CPR_SUM_W - CPR_P4_W) {value[CPR_P4_W-1]}}, value};
    end
  endfunction

endmodule
