// ============================================================================
// dt_eqa_dd.v : decision error turned back to the filter frame
// ============================================================================
module dt_eqa_dd (
    clk,
    rst_n,
    fsync_swap,
    fsync_conj,
    foe_phasor,
    cpr_test_phase,
    cpr_dec_err,
    ctl_eq_dd_limit,
    s1_err,
    dd_limited,
    dd_turned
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
  input wire fsync_swap;
  input wire fsync_conj;
  input wire [DT_PHASOR_BUS_W-1:0] foe_phasor;
  input wire [DT_TPI_BUS_W-1:0] cpr_test_phase;
  input wire [DT_DERR_BUS_W-1:0] cpr_dec_err;
  input wire [DT_EQA_LIMIT_W-1:0] ctl_eq_dd_limit;
  input wire [2*DT_EQA_ERR_BUS_W-1:0] s1_err;
  output wire [2*DT_EQA_ERR_BUS_W-1:0] dd_limited;
  output wire [2*DT_EQA_ERR_BUS_W-1:0] dd_turned;

  localparam integer NERR = 2 * P;
  localparam integer FLAG_DLY = CPR_LAT_EQ + 2;
  localparam integer PHASOR_DLY = CPR_LAT_EQ + 1;
  localparam integer PADDR_W = $clog2(DT_EQA_PRAM_DEPTH);
  localparam integer LIM_W = DT_EQA_LIMIT_W + 1;
  localparam integer EXT_W = DT_EQA_ERR_W - LIM_W;
  localparam integer TURN_W = DT_EQA_ERR_W + DT_PHASOR_W + 1;
  localparam integer RND_W = TURN_W - (DT_PHASOR_W - 1);
  localparam integer CERR_W = DT_EQA_CERR_W;
  localparam integer CPH_W = 2 * DT_PHASOR_W;
  localparam signed [TURN_W-1:0] TURN_HALF = 1 << (DT_PHASOR_W - 2);

  // ==========================================================================
  // Flags and phasors of each word, delayed to meet its decision error
  // ==========================================================================
  reg  [       FLAG_DLY-1:0] swap_pipe;
  reg  [       FLAG_DLY-1:0] conj_pipe;
  reg  [        PADDR_W-1:0] phasor_waddr;
  wire [        PADDR_W-1:0] phasor_raddr;
  wire [DT_PHASOR_BUS_W-1:0] phasor_rdata;
  wire                       swap;
  wire                       conj;

  assign swap = swap_pipe[FLAG_DLY-1];
  assign conj = conj_pipe[FLAG_DLY-1];
  assign phasor_raddr = phasor_waddr - PHASOR_DLY[PADDR_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_pipe    <= {FLAG_DLY{1'b0}};
      conj_pipe    <= {FLAG_DLY{1'b0}};
      phasor_waddr <= {PADDR_W{1'b0}};
    end else begin
      swap_pipe    <= {swap_pipe[FLAG_DLY-2:0], fsync_swap};
      conj_pipe    <= {conj_pipe[FLAG_DLY-2:0], fsync_conj};
      phasor_waddr <= phasor_waddr + 1'b1;
    end
  end

  // Written and read every clock, because every word keeps its place in
  // the stream whether it is valid or not
  dt_ram_1r1w #(
      .WIDTH(DT_PHASOR_BUS_W),
      .DEPTH(DT_EQA_PRAM_DEPTH)
  ) u_phasor_ram (
      .clk      (clk),
      .ram_we   (1'b1),
      .ram_waddr(phasor_waddr),
      .ram_wdata(foe_phasor),
      .ram_re   (1'b1),
      .ram_raddr(phasor_raddr),
      .ram_rdata(phasor_rdata)
  );

  // ==========================================================================
  // Turn back per symbol
  // ==========================================================================
  reg s1_conj;
  reg s2_conj;

  always @(posedge clk) begin
    s1_conj <= conj;
    s2_conj <= s1_conj;
  end

  genvar ge;

  generate
    for (ge = 0; ge < NERR; ge = ge + 1) begin : g_err
      localparam integer LANE = ge % P;
      localparam integer OTHER = (ge < P) ? ge + P : ge - P;

      // S1: source polarization, limit, sign and test phasor
      wire        [      CERR_W-1:0] eps;
      wire        [    DT_TPI_W-1:0] phase;
      wire signed [       LIM_W-1:0] lim_re;
      wire signed [       LIM_W-1:0] lim_im;
      wire signed [       LIM_W-1:0] a_re;
      wire signed [       LIM_W-1:0] a_im;
      wire        [       CPH_W-1:0] phasor;
      wire signed [DT_PHASOR_W-1:0] sin_raw;
      reg signed  [DT_PHASOR_W-1:0] s1_cos;
      reg signed  [DT_PHASOR_W-1:0] s1_sin;

      assign eps = swap ? cpr_dec_err[OTHER*CERR_W+:CERR_W] : cpr_dec_err[ge*CERR_W+:CERR_W];
      assign phase = swap ? cpr_test_phase[OTHER*DT_TPI_W+:DT_TPI_W] :
                            cpr_test_phase[ge*DT_TPI_W+:DT_TPI_W];
      assign lim_re = limit(eps[0+:DT_ERR_W], ctl_eq_dd_limit);
      assign lim_im = limit(eps[DT_ERR_W+:DT_ERR_W], ctl_eq_dd_limit);
      assign a_re = -lim_re;
      assign a_im = conj ? lim_im : -lim_im;

      assign dd_limited[ge*CERR_W+:CERR_W] = {
        {EXT_W{a_im[LIM_W-1]}}, a_im, {EXT_W{a_re[LIM_W-1]}}, a_re
      };

      dt_cpr_phasor u_test_phasor (
          .phasor_index(phase),
          .phasor_value(phasor)
      );

      // The table's sine never reaches -512, so its negation is exact
      assign sin_raw = phasor[DT_PHASOR_W+:DT_PHASOR_W];

      always @(posedge clk) begin
        s1_cos <= phasor[0+:DT_PHASOR_W];
        s1_sin <= conj ? -sin_raw : sin_raw;
      end

      // S2: turn by the test phase
      wire signed [DT_EQA_ERR_W-1:0] a1_re;
      wire signed [DT_EQA_ERR_W-1:0] a1_im;
      // Bits below the rounding position are dropped
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [      TURN_W-1:0] b_sum_re;
      wire signed [      TURN_W-1:0] b_sum_im;
      /* verilator lint_on UNUSEDSIGNAL */
      reg signed  [DT_EQA_ERR_W-1:0] s2_re;
      reg signed  [DT_EQA_ERR_W-1:0] s2_im;

      assign a1_re = s1_err[ge*CERR_W+:DT_EQA_ERR_W];
      assign a1_im = s1_err[ge*CERR_W+DT_EQA_ERR_W+:DT_EQA_ERR_W];
      assign b_sum_re = a1_re * s1_cos - a1_im * s1_sin + TURN_HALF;
      assign b_sum_im = a1_im * s1_cos + a1_re * s1_sin + TURN_HALF;

      always @(posedge clk) begin
        s2_re <= sat_err(b_sum_re[TURN_W-1:DT_PHASOR_W-1]);
        s2_im <= sat_err(b_sum_im[TURN_W-1:DT_PHASOR_W-1]);
      end

      // S3: turn by the NCO phasor of the lane
      wire signed [ DT_PHASOR_W-1:0] nco_re;
      wire signed [ DT_PHASOR_W-1:0] nco_im_raw;
      wire signed [ DT_PHASOR_W-1:0] nco_im;
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [      TURN_W-1:0] e_sum_re;
      wire signed [      TURN_W-1:0] e_sum_im;
      /* verilator lint_on UNUSEDSIGNAL */

      assign nco_re = phasor_rdata[LANE*2*DT_PHASOR_W+:DT_PHASOR_W];
      assign nco_im_raw = phasor_rdata[LANE*2*DT_PHASOR_W+DT_PHASOR_W+:DT_PHASOR_W];
      assign nco_im = s2_conj ? -nco_im_raw : nco_im_raw;
      assign e_sum_re = s2_re * nco_re + s2_im * nco_im + TURN_HALF;
      assign e_sum_im = s2_im * nco_re - s2_re * nco_im + TURN_HALF;

      assign dd_turned[ge*CERR_W+:CERR_W] = {
        sat_err(e_sum_im[TURN_W-1:DT_PHASOR_W-1]), sat_err(e_sum_re[TURN_W-1:DT_PHASOR_W-1])
      };
    end
  endgenerate

  function signed [LIM_W-1:0] limit;
    input signed [DT_ERR_W-1:0] value;
    input [DT_EQA_LIMIT_W-1:0] bound;
    reg signed [DT_ERR_W-1:0] high;
    begin
      high = $signed({{(DT_ERR_W - DT_EQA_LIMIT_W) {1'b0}}, bound});
      if (value > high) begin
        limit = high[LIM_W-1:0];
      end else if (value < -high) begin
        limit = -high[LIM_W-1:0];
      end else begin
        limit = value[LIM_W-1:0];
      end
    end
  endfunction

  function [DT_EQA_ERR_W-1:0] sat_err;
    input [RND_W-1:0] value;
    begin
      if (value[RND_W-1:DT_EQA_ERR_W-1] == {(RND_W - DT_EQA_ERR_W + 1) {1'b0}}) begin
        sat_err = value[DT_EQA_ERR_W-1:0];
      end else if (value[RND_W-1:DT_EQA_ERR_W-1] == {(RND_W - DT_EQA_ERR_W + 1) {1'b1}}) begin
        sat_err = value[DT_EQA_ERR_W-1:0];
      end else begin
        sat_err = {value[RND_W-1], {(DT_EQA_ERR_W - 1) {~value[RND_W-1]}}};
      end
    end
  endfunction

endmodule
