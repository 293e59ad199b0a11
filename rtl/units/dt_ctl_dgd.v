// ============================================================================
// dt_ctl_dgd.v : DGD estimate from the equalizer taps
// ============================================================================
module dt_ctl_dgd (
    clk,
    rst_n,
    dp_rst_n,
    eqa_taps,
    mon_dgd
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_ctl.vh"

  localparam integer A_W = DT_TAP_W + 4;
  localparam integer B_W = DT_TAP_W + 6;
  localparam integer M_W = A_W + B_W + 1;
  localparam integer D_W = M_W + 1;
  localparam integer S_W = D_W - DT_CTL_DGD_SHIFT;
  localparam integer NUM_W = 2 * S_W + 2;
  localparam integer ROOT_W = NUM_W / 2;
  localparam integer G_W = 2 * A_W + 2;
  localparam integer DIV_W = G_W + 17;
  localparam [5:0] STEP_PRODUCT = 6'd1;
  localparam [5:0] STEP_SPLIT = 6'd2;
  localparam [5:0] STEP_SQUARE = 6'd3;
  localparam [5:0] STEP_ROOT_INIT = 6'd4;
  localparam [5:0] STEP_ROOT = 6'd5;
  localparam [5:0] STEP_DIVIDE_INIT = STEP_ROOT + ROOT_W[5:0];
  localparam [5:0] STEP_DIVIDE = STEP_DIVIDE_INIT + 6'd1;
  localparam [5:0] STEP_LOAD = STEP_DIVIDE + 6'd16;

  input wire clk;
  input wire rst_n;
  input wire dp_rst_n;
  input wire [DT_TAPS_BUS_W-1:0] eqa_taps;
  output reg [DT_CNT16_W-1:0] mon_dgd;

  // ==========================================================================
  // Schedule
  // ==========================================================================
  reg [5:0] step_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= 6'd0;
    end else if (!dp_rst_n) begin
      step_q <= 6'd0;
    end else begin
      step_q <= step_q + 1'b1;
    end
  end

  // ==========================================================================
  // Tap sums: A = sum h[m], B = sum (m - 7) h[m], per filter and part
  // ==========================================================================
  reg signed [A_W-1:0] sum_a[0:7];
  reg signed [B_W-1:0] sum_b[0:7];

  always @(posedge clk) begin : tap_sums
    integer f;
    integer part;
    integer m;
    reg signed [A_W-1:0] acc_a;
    reg signed [B_W-1:0] acc_b;
    reg signed [DT_TAP_W-1:0] tap;
    reg signed [3:0] weight;
    reg signed [B_W-1:0] weighted;
    if (step_q == 6'd0) begin
      for (f = 0; f < DT_NFILT; f = f + 1) begin
        for (part = 0; part < 2; part = part + 1) begin
          acc_a = {A_W{1'b0}};
          acc_b = {B_W{1'b0}};
          for (m = 0; m < DT_NTAP; m = m + 1) begin
            tap      = eqa_taps[((f*DT_NTAP+m)*2+part)*DT_TAP_W+:DT_TAP_W];
            weight   = m[3:0] - 4'd7;
            weighted = tap * weight;
            acc_a    = acc_a + {{(A_W - DT_TAP_W) {tap[DT_TAP_W-1]}}, tap};
            acc_b    = acc_b + weighted;
          end
          sum_a[f*2+part] <= acc_a;
          sum_b[f*2+part] <= acc_b;
        end
      end
    end
  end

  // ==========================================================================
  // M = W1 * W0^H and the tap power
  // ==========================================================================
  // Filters 0 xx, 1 xy, 2 yx, 3 yy, parts 0 I, 1 Q
  reg signed [M_W-1:0] m11_re;
  reg signed [M_W-1:0] m22_re;
  reg signed [M_W-1:0] m12_re;
  reg signed [M_W-1:0] m12_im;
  reg signed [M_W-1:0] m21_re;
  reg signed [M_W-1:0] m21_im;
  reg        [G_W-1:0] power_x_q;
  reg        [G_W-1:0] power_y_q;
  reg        [G_W-1:0] power_q;

  // The tap power is summed over two steps, because eight squares in one
  // clock miss 400 MHz. It is first read at STEP_DIVIDE_INIT.
  always @(posedge clk) begin
    if (step_q == STEP_PRODUCT) begin
      m11_re    <= dot_re(0, 0) + dot_re(1, 1);
      m22_re    <= dot_re(2, 2) + dot_re(3, 3);
      m12_re    <= dot_re(0, 2) + dot_re(1, 3);
      m12_im    <= dot_im(0, 2) + dot_im(1, 3);
      m21_re    <= dot_re(2, 0) + dot_re(3, 1);
      m21_im    <= dot_im(2, 0) + dot_im(3, 1);
      power_x_q <= magnitude(0) + magnitude(1);
      power_y_q <= magnitude(2) + magnitude(3);
    end
    if (step_q == STEP_SPLIT) begin
      power_q <= power_x_q + power_y_q;
    end
  end

  // ==========================================================================
  // Eigenvalue spread and its square
  // ==========================================================================
  reg signed [S_W-1:0] diff_q;
  reg signed [S_W-1:0] off_re_q;
  reg signed [S_W-1:0] off_im_q;
  reg [NUM_W-1:0] num_q;

  always @(posedge clk) begin
    if (step_q == STEP_SPLIT) begin
      diff_q   <= narrow(m11_re - m22_re);
      off_re_q <= narrow(m12_re + m21_re);
      off_im_q <= narrow(m12_im - m21_im);
    end
    if (step_q == STEP_SQUARE) begin
      num_q <= square(diff_q) + square(off_re_q) + square(off_im_q);
    end
  end

  // ==========================================================================
  // Square root, one bit per clock
  // ==========================================================================
  reg  [ ROOT_W-1:0] root_q;
  reg  [ ROOT_W-1:0] rest_q;
  reg  [  NUM_W-1:0] radicand_q;
  wire [ ROOT_W+1:0] trial;
  // Before the last step the remainder is at most twice the partial root,
  // below 2^(ROOT_W-1), and the last remainder is not used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ ROOT_W+1:0] rest_shift;
  wire [ ROOT_W+1:0] rest_sub;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rest_shift = {rest_q, radicand_q[NUM_W-1-:2]};
  assign trial      = {root_q, 2'b01};
  assign rest_sub   = rest_shift - trial;

  always @(posedge clk) begin
    if (step_q == STEP_ROOT_INIT) begin
      root_q     <= {ROOT_W{1'b0}};
      rest_q     <= {ROOT_W{1'b0}};
      radicand_q <= num_q;
    end else if (step_q >= STEP_ROOT && step_q < STEP_DIVIDE) begin
      radicand_q <= radicand_q << 2;
      if (rest_shift >= trial) begin
        rest_q <= rest_sub[ROOT_W-1:0];
        root_q <= {root_q[ROOT_W-2:0], 1'b1};
      end else begin
        rest_q <= rest_shift[ROOT_W-1:0];
        root_q <= {root_q[ROOT_W-2:0], 1'b0};
      end
    end
  end

  // ==========================================================================
  // DGD = (2^18 * root + power / 2) / power, sixteen quotient bits
  // ==========================================================================
  reg  [DIV_W-1:0] dividend_q;
  reg  [     15:0] quot_q;
  reg              over_q;
  wire [DIV_W-1:0] divisor;
  wire [      3:0] bit_index;

  wire [DIV_W-1:0] dividend;

  assign bit_index = 4'd15 - (step_q[3:0] - STEP_DIVIDE[3:0]);
  assign divisor   = {{(DIV_W - G_W) {1'b0}}, power_q} << bit_index;
  assign dividend  = ({{(DIV_W - ROOT_W) {1'b0}}, root_q} << 18) +
      {{(DIV_W - G_W + 1) {1'b0}}, power_q[G_W-1:1]};

  always @(posedge clk) begin
    if (step_q == STEP_DIVIDE_INIT) begin
      dividend_q <= dividend;
      quot_q     <= 16'd0;
      over_q     <= dividend >= ({{(DIV_W - G_W) {1'b0}}, power_q} << 16);
    end else if (step_q >= STEP_DIVIDE && step_q < STEP_LOAD) begin
      if (dividend_q >= divisor) begin
        dividend_q <= dividend_q - divisor;
        quot_q[bit_index] <= 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_dgd <= {DT_CNT16_W{1'b0}};
    end else if (!dp_rst_n) begin
      mon_dgd <= {DT_CNT16_W{1'b0}};
    end else if (step_q == STEP_LOAD) begin
      if (power_q == {G_W{1'b0}}) mon_dgd <= {DT_CNT16_W{1'b0}};
      else if (over_q) mon_dgd <= 16'hFFFF;
      else mon_dgd <= quot_q;
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================
  // Re and Im of B[row] * conj(A[col])
  function automatic signed [M_W-1:0] dot_re;
    input integer row;
    input integer col;
    begin
      dot_re = sum_b[row*2] * sum_a[col*2] + sum_b[row*2+1] * sum_a[col*2+1];
    end
  endfunction

  function automatic signed [M_W-1:0] dot_im;
    input integer row;
    input integer col;
    begin
      dot_im = sum_b[row*2+1] * sum_a[col*2] - sum_b[row*2] * sum_a[col*2+1];
    end
  endfunction

  function automatic [G_W-1:0] magnitude;
    input integer filter;
    begin
      magnitude = sum_a[filter*2] * sum_a[filter*2] + sum_a[filter*2+1] * sum_a[filter*2+1];
    end
  endfunction

  // Drop the low bits, which carry no DGD resolution that matters
  function automatic signed [S_W-1:0] narrow;
    input signed [D_W-1:0] value;
    // The dropped bits are not read
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [D_W-1:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      shifted = value >>> DT_CTL_DGD_SHIFT;
      narrow  = shifted[S_W-1:0];
    end
  endfunction

  function automatic [NUM_W-1:0] square;
    input signed [S_W-1:0] value;
    reg signed [2*S_W-1:0] product;
    begin
      product = value * value;
      square  = {2'b00, product};
    end
  endfunction

endmodule
