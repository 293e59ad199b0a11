// ============================================================================
// dt_cpr_vv.v : Viterbi-Viterbi phase estimate of one polarization
// ============================================================================
module dt_cpr_vv (
    clk,
    rst_n,
    vv_valid,
    vv_sym,
    vv_phase,
    vv_phasor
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
  localparam integer NEXT = (2 * CPR_WAIT + 1) * P;
  localparam integer BASE = CPR_WAIT * P - CPR_HALF;
  localparam integer N4 = P + 28;
  localparam integer N16 = P + 16;
  localparam integer S4_W = CPR_P4_W + 2;
  localparam integer S16_W = CPR_P4_W + 4;
  localparam integer MAG_W = CPR_SUM_W - 1;
  localparam integer CMP_W = MAG_W + CPR_TAN_W;
  localparam integer PHASOR_BUS_W = P * 2 * CPR_PHASOR_W;

  input wire clk;
  input wire rst_n;
  input wire vv_valid;
  input wire [DT_SYM_BUS_W-1:0] vv_sym;
  output reg [P*CPR_TP_W-1:0] vv_phase;
  output reg [PHASOR_BUS_W-1:0] vv_phasor;


  // ==========================================================================
  // Fourth power
  // ==========================================================================
  reg [1:0] valid_pipe;
  reg signed [SQP_W-1:0] sq_re[0:P-1];
  reg signed [SQP_W-1:0] sq_im[0:P-1];
  reg signed [P4P_W-1:0] p4_re[0:P-1];
  reg signed [P4P_W-1:0] p4_im[0:P-1];

  reg signed [SQP_W-1:0] sq_re_next[0:P-1];
  reg signed [SQP_W-1:0] sq_im_next[0:P-1];
  reg signed [P4P_W-1:0] p4_re_next[0:P-1];
  reg signed [P4P_W-1:0] p4_im_next[0:P-1];
  reg signed [DT_SYM_W:0] sym_i;
  reg signed [DT_SYM_W:0] sym_q;
  reg signed [CPR_SQ_W:0] a2;
  reg signed [CPR_SQ_W:0] b2;

  always @(*) begin : fourth_power
    integer i;
    for (i = 0; i < P; i = i + 1) begin
      sym_i = {vv_sym[i*DT_CSYM_W+DT_SYM_W-1], vv_sym[i*DT_CSYM_W+:DT_SYM_W]};
      sym_q = {vv_sym[i*DT_CSYM_W+DT_CSYM_W-1], vv_sym[i*DT_CSYM_W+DT_SYM_W+:DT_SYM_W]};
      sq_re_next[i] = mul_sq(sym_i + sym_q, sym_i - sym_q);
      sq_im_next[i] = mul_sq(sym_i, sym_q) <<< 1;

      // r^2 scaled by 2^-8 into 12 bits
      a2 = ext_sq(sat_sq(sq_re[i][SQP_W-1:CPR_SQ_SHIFT]));
      b2 = ext_sq(sat_sq(sq_im[i][SQP_W-1:CPR_SQ_SHIFT]));
      p4_re_next[i] = mul_p4(a2 + b2, a2 - b2);
      p4_im_next[i] = mul_p4(a2, b2) <<< 1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= 2'b00;
    end else begin
      valid_pipe <= {valid_pipe[0], vv_valid};
    end
  end

  always @(posedge clk) begin : fourth_power_regs
    integer i;
    for (i = 0; i < P; i = i + 1) begin
      sq_re[i] <= sq_re_next[i];
      sq_im[i] <= sq_im_next[i];
      p4_re[i] <= p4_re_next[i];
      p4_im[i] <= p4_im_next[i];
    end
  end

  // ==========================================================================
  // Window history
  // ==========================================================================
  // Element x of the line is symbol x of words k-W .. k+W, oldest first.
  // Words with valid low enter as zero.
  reg [NEXT*CPR_P4_W-1:0] line_re;
  reg [NEXT*CPR_P4_W-1:0] line_im;
  reg [P*CPR_P4_W-1:0] new_re;
  reg [P*CPR_P4_W-1:0] new_im;

  always @(*) begin : new_word
    integer i;
    for (i = 0; i < P; i = i + 1) begin
      new_re[i*CPR_P4_W+:CPR_P4_W] = valid_pipe[1] ?
          sat_p4(p4_re[i][P4P_W-1:CPR_P4_SHIFT]) : {CPR_P4_W{1'b0}};
      new_im[i*CPR_P4_W+:CPR_P4_W] = valid_pipe[1] ?
          sat_p4(p4_im[i][P4P_W-1:CPR_P4_SHIFT]) : {CPR_P4_W{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_re <= {NEXT * CPR_P4_W{1'b0}};
      line_im <= {NEXT * CPR_P4_W{1'b0}};
    end else begin
      line_re <= {new_re, line_re[NEXT*CPR_P4_W-1:P*CPR_P4_W]};
      line_im <= {new_im, line_im[NEXT*CPR_P4_W-1:P*CPR_P4_W]};
    end
  end

  // ==========================================================================
  // Window sum
  // ==========================================================================
  reg signed [S4_W-1:0] s4_re[0:N4-1];
  reg signed [S4_W-1:0] s4_im[0:N4-1];
  reg signed [CPR_P4_W-1:0] tail1_re[0:P-1];
  reg signed [CPR_P4_W-1:0] tail1_im[0:P-1];
  reg signed [S16_W-1:0] s16_re[0:N16-1];
  reg signed [S16_W-1:0] s16_im[0:N16-1];
  reg signed [CPR_P4_W-1:0] tail2_re[0:P-1];
  reg signed [CPR_P4_W-1:0] tail2_im[0:P-1];
  reg signed [CPR_SUM_W-1:0] sum_re[0:P-1];
  reg signed [CPR_SUM_W-1:0] sum_im[0:P-1];

  always @(posedge clk) begin : window_sums
    integer i;
    for (i = 0; i < N4; i = i + 1) begin
      s4_re[i] <= ext4(
          elem(line_re, BASE + i)
      ) + ext4(
          elem(line_re, BASE + i + 1)
      ) + ext4(
          elem(line_re, BASE + i + 2)
      ) + ext4(
          elem(line_re, BASE + i + 3)
      );
      s4_im[i] <= ext4(
          elem(line_im, BASE + i)
      ) + ext4(
          elem(line_im, BASE + i + 1)
      ) + ext4(
          elem(line_im, BASE + i + 2)
      ) + ext4(
          elem(line_im, BASE + i + 3)
      );
    end
    for (i = 0; i < P; i = i + 1) begin
      tail1_re[i] <= elem(line_re, BASE + 2 * CPR_HALF + i);
      tail1_im[i] <= elem(line_im, BASE + 2 * CPR_HALF + i);
    end

    for (i = 0; i < N16; i = i + 1) begin
      s16_re[i] <= ext16(s4_re[i]) + ext16(s4_re[i+4]) + ext16(s4_re[i+8]) + ext16(s4_re[i+12]);
      s16_im[i] <= ext16(s4_im[i]) + ext16(s4_im[i+4]) + ext16(s4_im[i+8]) + ext16(s4_im[i+12]);
    end
    for (i = 0; i < P; i = i + 1) begin
      tail2_re[i] <= tail1_re[i];
      tail2_im[i] <= tail1_im[i];
    end

    for (i = 0; i < P; i = i + 1) begin
      sum_re[i] <= ext_sum(s16_re[i]) + ext_sum(s16_re[i+16]) + ext_sum(ext16(ext4(tail2_re[i])));
      sum_im[i] <= ext_sum(s16_im[i]) + ext_sum(s16_im[i+16]) + ext_sum(ext16(ext4(tail2_im[i])));
    end
  end

  // ==========================================================================
  // Angle of the window sum
  // ==========================================================================
  reg [MAG_W-1:0] fold_u[0:P-1];
  reg [MAG_W-1:0] fold_v[0:P-1];
  reg [P-1:0] fold_swap;
  reg [P-1:0] fold_neg_i;
  reg [P-1:0] fold_neg_q;
  reg [2:0] cmp_count[0:P-1];
  reg [P-1:0] cmp_swap;
  reg [P-1:0] cmp_neg_i;
  reg [P-1:0] cmp_neg_q;

  reg [MAG_W-1:0] mag_i[0:P-1];
  reg [MAG_W-1:0] mag_q[0:P-1];
  reg [2:0] count_next[0:P-1];
  reg [CMP_W-1:0] scaled_v;
  reg [CMP_W-1:0] scaled_u;
  reg [4:0] octant_steps;
  reg [4:0] angle;
  reg [P*CPR_TP_W-1:0] phase_next;
  wire [PHASOR_BUS_W-1:0] phasor_next;

  // Octant fold
  always @(*) begin : octant_fold
    integer i;
    for (i = 0; i < P; i = i + 1) begin
      mag_i[i] = sum_re[i][CPR_SUM_W-1] ? -sum_re[i][MAG_W-1:0] : sum_re[i][MAG_W-1:0];
      mag_q[i] = sum_im[i][CPR_SUM_W-1] ? -sum_im[i][MAG_W-1:0] : sum_im[i][MAG_W-1:0];
    end
  end

  // Tangent compares
  always @(*) begin : tangent_compare
    integer i;
    for (i = 0; i < P; i = i + 1) begin
      scaled_v = {fold_v[i], {CPR_TAN_W{1'b0}}};
      scaled_u = {{CPR_TAN_W{1'b0}}, fold_u[i]};
      count_next[i] = {2'b00, scaled_v > scaled_u * CPR_TAN0}
                    + {2'b00, scaled_v > scaled_u * CPR_TAN1}
                    + {2'b00, scaled_v > scaled_u * CPR_TAN2}
                    + {2'b00, scaled_v > scaled_u * CPR_TAN3};
    end
  end

  // Fourth power of a diagonal point lies at half a turn
  always @(*) begin : quantized_angle
    integer i;
    for (i = 0; i < P; i = i + 1) begin
      octant_steps = cmp_swap[i] ? 5'd8 - {2'b00, cmp_count[i]} : {2'b00, cmp_count[i]};
      case ({
        cmp_neg_q[i], cmp_neg_i[i]
      })
        2'b00:   angle = octant_steps;
        2'b01:   angle = 5'd16 - octant_steps;
        2'b11:   angle = 5'd16 + octant_steps;
        default: angle = 5'd0 - octant_steps;
      endcase
      phase_next[i*CPR_TP_W+:CPR_TP_W] = angle + 5'd16;
    end
  end

  genvar g;
  generate
    for (g = 0; g < P; g = g + 1) begin : g_phasor
      dt_cpr_phasor u_phasor (
          .phasor_index(phase_next[g*CPR_TP_W+:CPR_TP_W]),
          .phasor_value(phasor_next[g*2*CPR_PHASOR_W+:2*CPR_PHASOR_W])
      );
    end
  endgenerate

  always @(posedge clk) begin : angle_regs
    integer i;
    for (i = 0; i < P; i = i + 1) begin
      fold_swap[i] <= mag_q[i] > mag_i[i];
      fold_u[i] <= (mag_q[i] > mag_i[i]) ? mag_q[i] : mag_i[i];
      fold_v[i] <= (mag_q[i] > mag_i[i]) ? mag_i[i] : mag_q[i];
      fold_neg_i[i] <= sum_re[i][CPR_SUM_W-1];
      fold_neg_q[i] <= sum_im[i][CPR_SUM_W-1];

      cmp_count[i] <= count_next[i];
      cmp_swap[i] <= fold_swap[i];
      cmp_neg_i[i] <= fold_neg_i[i];
      cmp_neg_q[i] <= fold_neg_q[i];
    end
    vv_phase  <= phase_next;
    vv_phasor <= phasor_next;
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
    input [NEXT*CPR_P4_W-1:0] line;
    input integer index;
    begin
      elem = line[index*CPR_P4_W+:CPR_P4_W];
    end
  endfunction

  function automatic signed [S4_W-1:0] ext4;
    input signed [CPR_P4_W-1:0] value;
    begin
      ext4 = {{(S4_W - CPR_P4_W) {value[CPR_P4_W-1]}}, value};
    end
  endfunction

  function automatic signed [S16_W-1:0] ext16;
    input signed [S4_W-1:0] value;
    begin
      ext16 = {{(S16_W - S4_W) {value[S4_W-1]}}, value};
    end
  endfunction

  function automatic signed [CPR_SUM_W-1:0] ext_sum;
    input signed [S16_W-1:0] value;
    begin
      ext_sum = {{(CPR_SUM_W - S16_W) {value[S16_W-1]}}, value};
    end
  endfunction

endmodule
