// ============================================================================
// dt_eqa_upd.v : gradient averaging, tap update and error power
// ============================================================================
module dt_eqa_upd (
    clk,
    rst_n,
    init,
    reinit,
    reinit_centre,
    shift,
    shift_dir,
    row_move,
    row_sel,
    row_dir,
    in_valid,
    in_adapt,
    in_mode,
    in_grad,
    in_blk_e,
    ctl_eq_mu,
    ctl_eq_avg,
    ctl_eq_rde_mu,
    ctl_eq_rde_avg,
    ctl_eq_dd_mu,
    ctl_eq_dd_avg,
    upd_apply,
    upd_bus,
    eqa_taps,
    eqa_err_power
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_eq.vh"
  input wire clk;
  input wire rst_n;
  input wire init;
  input wire reinit;
  input wire [DT_EQA_SR_W-1:0] reinit_centre;
  input wire shift;
  input wire shift_dir;
  input wire row_move;
  input wire row_sel;
  input wire row_dir;
  input wire in_valid;
  input wire in_adapt;
  input wire [1:0] in_mode;
  input wire [DT_EQA_NPART*DT_EQA_GRAD_W-1:0] in_grad;
  input wire [DT_EQA_BLK_E_W-1:0] in_blk_e;
  input wire [3:0] ctl_eq_mu;
  input wire [2:0] ctl_eq_avg;
  input wire [3:0] ctl_eq_rde_mu;
  input wire [2:0] ctl_eq_rde_avg;
  input wire [3:0] ctl_eq_dd_mu;
  input wire [2:0] ctl_eq_dd_avg;
  output reg upd_apply;
  output reg upd_bus;
  output reg [DT_TAPS_BUS_W-1:0] eqa_taps;
  output reg [DT_CNT16_W-1:0] eqa_err_power;

  localparam integer SUM_W = ((DT_EQA_ACC_W > DT_EQA_HINT_W) ? DT_EQA_ACC_W : DT_EQA_HINT_W) + 1;
  localparam integer PPROD_W = DT_EQA_AVG_E_W + DT_EQA_RECIP_W;
  localparam integer PWR_W = PPROD_W - DT_EQA_PWR_SHIFT;
  localparam integer BUS_SUM_W = DT_EQA_HINT_W + 1;
  localparam integer BUS_RND_W = BUS_SUM_W - DT_EQA_BUS_SHIFT;
  localparam [DT_EQA_HINT_W-1:0] HINT_ONE = 1 << DT_EQA_HINT_FRAC;
  localparam [DT_TAP_W-1:0] TAP_ONE = 1 << DT_TAP_FRAC;
  localparam signed [BUS_SUM_W-1:0] BUS_HALF = 1 << (DT_EQA_BUS_SHIFT - 1);
  localparam integer SPIKE_XX = (0 * DT_NTAP + DT_EQ_CTAP) * 2;
  localparam integer SPIKE_YY = (3 * DT_NTAP + DT_EQ_CTAP) * 2;
  localparam [1:0] MODE_RDE = 2'd2;
  localparam [1:0] MODE_DD = 2'd3;

  // ==========================================================================
  // Average
  // ==========================================================================
  reg  [               2:0] count;
  reg  [               2:0] avg_n;
  reg  [               3:0] mu_n;
  reg  [               1:0] mode_n;
  wire                      first;
  wire                      last;
  wire [               2:0] count_eff;
  wire [               2:0] avg_mode;
  wire [               3:0] mu_mode;
  wire [               2:0] avg_sel;
  wire [               3:0] mu_sel;
  wire [  DT_EQA_ACC_W-1:0] half;
  wire                      take;

  reg  [DT_EQA_AVG_E_W-1:0] avg_e;

  // An average never mixes modes, so a block of another mode opens a new one
  assign first = (count == 3'd0) | (in_mode != mode_n);
  assign count_eff = first ? 3'd0 : count;
  assign avg_mode = (in_mode == MODE_DD) ? ctl_eq_dd_avg :
                    (in_mode == MODE_RDE) ? ctl_eq_rde_avg : ctl_eq_avg;
  assign mu_mode = (in_mode == MODE_DD) ? ctl_eq_dd_mu :
                   (in_mode == MODE_RDE) ? ctl_eq_rde_mu : ctl_eq_mu;
  assign avg_sel = first ? avg_mode : avg_n;
  assign mu_sel = first ? mu_mode : mu_n;
  assign last = (count_eff == avg_sel);
  assign take = in_valid & in_adapt;
  assign half    = (mu_sel == 4'd0) ? {DT_EQA_ACC_W{1'b0}} :
                   ({{(DT_EQA_ACC_W - 1) {1'b0}}, 1'b1} << (mu_sel - 4'd1));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count     <= 3'd0;
      avg_n     <= 3'd0;
      mu_n      <= 4'd0;
      mode_n    <= 2'd0;
      upd_apply <= 1'b0;
    end else if (init | reinit | shift | row_move) begin
      count     <= 3'd0;
      upd_apply <= 1'b0;
    end else begin
      upd_apply <= take & last;
      if (take) begin
        avg_n  <= avg_sel;
        mu_n   <= mu_sel;
        mode_n <= in_mode;
        count  <= last ? 3'd0 : count_eff + 3'd1;
      end else if (in_valid) begin
        count <= 3'd0;
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      avg_e <= (first ? {DT_EQA_AVG_E_W{1'b0}} : avg_e) +
               {{(DT_EQA_AVG_E_W - DT_EQA_BLK_E_W) {1'b0}}, in_blk_e};
    end
  end

  // ==========================================================================
  // Tap update
  // ==========================================================================
  reg  [ DT_EQA_NPART*DT_EQA_ACC_W-1:0] acc_all;
  reg  [DT_EQA_NPART*DT_EQA_HINT_W-1:0] h_all;
  reg  [DT_EQA_NPART*DT_EQA_HINT_W-1:0] oob_all;

  // The move takes the rounding of the internal taps, so that it keeps an
  // update written in the clock before it
  wire [              DT_TAPS_BUS_W-1:0] bus_next;

  genvar gk;

  generate
    for (gk = 0; gk < DT_EQA_NPART; gk = gk + 1) begin : g_part
      localparam [DT_EQA_HINT_W-1:0] INIT = ((gk == SPIKE_XX) || (gk == SPIKE_YY)) ? HINT_ONE : 0;
      localparam [DT_TAP_W-1:0] INIT_BUS = ((gk == SPIKE_XX) || (gk == SPIKE_YY)) ? TAP_ONE : 0;

      wire signed [DT_EQA_GRAD_W-1:0] grad;
      wire signed [ DT_EQA_ACC_W-1:0] grad_ext;
      wire signed [        SUM_W-1:0] step_ext;
      wire signed [        SUM_W-1:0] h_ext;
      wire signed [DT_EQA_HINT_W-1:0] shifted;
      wire signed [DT_EQA_HINT_W-1:0] leak;
      wire signed [        SUM_W-1:0] leak_ext;
      wire signed [ DT_EQA_ACC_W-1:0] acc;
      wire signed [DT_EQA_HINT_W-1:0] h_int;
      wire signed [ DT_EQA_ACC_W-1:0] step;
      wire signed [        SUM_W-1:0] sum;
      wire        [DT_EQA_HINT_W-1:0] h_next;
      wire        [DT_EQA_HINT_W-1:0] h_pair;
      wire        [DT_EQA_HINT_W-1:0] h_moved;
      wire        [     DT_TAP_W-1:0] tap_moved;
      wire        [DT_EQA_HINT_W-1:0] h_row;
      wire        [     DT_TAP_W-1:0] tap_row;
      wire        [     DT_TAP_W-1:0] tap_next;

      // Bits below the rounding position are dropped
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [    BUS_SUM_W-1:0] bias;
      /* verilator lint_on UNUSEDSIGNAL */

      assign grad = in_grad[gk*DT_EQA_GRAD_W+:DT_EQA_GRAD_W];
      assign acc = acc_all[gk*DT_EQA_ACC_W+:DT_EQA_ACC_W];
      assign h_int = h_all[gk*DT_EQA_HINT_W+:DT_EQA_HINT_W];
      assign grad_ext = {{(DT_EQA_ACC_W - DT_EQA_GRAD_W) {grad[DT_EQA_GRAD_W-1]}}, grad};

      // Sum of the average, seeded with the rounding constant
      always @(posedge clk) begin
        if (take) begin
          acc_all[gk*DT_EQA_ACC_W+:DT_EQA_ACC_W] <= (first ? $signed(half) : acc) + grad_ext;
        end
      end

      // Out-of-band part of the taps, one clock old
      localparam integer FILT_BASE = (gk / (2 * DT_NTAP)) * 2 * DT_NTAP + gk % 2;
      localparam integer TAP_AT = (gk / 2) % DT_NTAP;

      wire signed [DT_EQA_OOB_W-1:0] high_pass;

      // The rounded leak always fits the tap width
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [DT_EQA_OOB_W-1:0] rounded;
      /* verilator lint_on UNUSEDSIGNAL */

      assign high_pass = oob_sum(h_all, FILT_BASE, TAP_AT);
      assign rounded = (high_pass + DT_EQA_OOB_HALF) >>> DT_EQA_OOB_TOTAL;

      always @(posedge clk) begin
        oob_all[gk*DT_EQA_HINT_W+:DT_EQA_HINT_W] <= rounded[DT_EQA_HINT_W-1:0];
      end

      // Stepped update with DD leak and saturation
      assign step = acc >>> mu_n;
      assign step_ext = {{(SUM_W - DT_EQA_ACC_W) {step[DT_EQA_ACC_W-1]}}, step};
      assign h_ext = {{(SUM_W - DT_EQA_HINT_W) {h_int[DT_EQA_HINT_W-1]}}, h_int};
      assign shifted = oob_all[gk*DT_EQA_HINT_W+:DT_EQA_HINT_W];
      assign leak = shifted & {DT_EQA_HINT_W{mode_n == MODE_DD}};
      assign leak_ext = {{(SUM_W - DT_EQA_HINT_W) {leak[DT_EQA_HINT_W-1]}}, leak};
      assign sum = step_ext + h_ext - leak_ext;
      assign h_next = sat_hint(sum);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          h_all[gk*DT_EQA_HINT_W+:DT_EQA_HINT_W] <= INIT;
        end else if (init) begin
          h_all[gk*DT_EQA_HINT_W+:DT_EQA_HINT_W] <= INIT;
        end else if (shift) begin
          h_all[gk*DT_EQA_HINT_W+:DT_EQA_HINT_W] <= h_moved;
        end else if (row_move) begin
          h_all[gk*DT_EQA_HINT_W+:DT_EQA_HINT_W] <= h_row;
        end else if (reinit) begin
          h_all[gk*DT_EQA_HINT_W+:DT_EQA_HINT_W] <= h_pair;
        end else if (upd_apply) begin
          h_all[gk*DT_EQA_HINT_W+:DT_EQA_HINT_W] <= h_next;
        end
      end

      // One tap position down (direction 1) or up (direction 0)
      localparam integer TAP_POS = (gk / 2) % DT_NTAP;

      if (TAP_POS == DT_NTAP - 1) begin : g_top
        assign h_moved = shift_dir ? {DT_EQA_HINT_W{1'b0}} : h_all[(gk-2)*DT_EQA_HINT_W+:DT_EQA_HINT_W];
        assign tap_moved = shift_dir ? {DT_TAP_W{1'b0}} : bus_next[(gk-2)*DT_TAP_W+:DT_TAP_W];
      end else if (TAP_POS == 0) begin : g_bottom
        assign h_moved = shift_dir ? h_all[(gk+2)*DT_EQA_HINT_W+:DT_EQA_HINT_W] : {DT_EQA_HINT_W{1'b0}};
        assign tap_moved = shift_dir ? bus_next[(gk+2)*DT_TAP_W+:DT_TAP_W] : {DT_TAP_W{1'b0}};
      end else begin : g_middle
        assign h_moved = shift_dir ? h_all[(gk+2)*DT_EQA_HINT_W+:DT_EQA_HINT_W] :
                                     h_all[(gk-2)*DT_EQA_HINT_W+:DT_EQA_HINT_W];
        assign tap_moved = shift_dir ? bus_next[(gk+2)*DT_TAP_W+:DT_TAP_W] :
                                       bus_next[(gk-2)*DT_TAP_W+:DT_TAP_W];
      end

      // Two tap positions down (direction 1) or up (direction 0) in the
      // named row, the other row holds
      localparam [0:0] IN_ROW_Y = (gk >= DT_EQA_NPART / 2);

      wire row_hit = (row_sel == IN_ROW_Y);
      wire [DT_EQA_HINT_W-1:0] h_down;
      wire [DT_EQA_HINT_W-1:0] h_up;
      wire [DT_TAP_W-1:0] tap_down;
      wire [DT_TAP_W-1:0] tap_up;

      if (TAP_POS < DT_NTAP - 2) begin : g_row_down
        assign h_down = h_all[(gk+4)*DT_EQA_HINT_W+:DT_EQA_HINT_W];
        assign tap_down = bus_next[(gk+4)*DT_TAP_W+:DT_TAP_W];
      end else begin : g_row_down_end
        assign h_down = {DT_EQA_HINT_W{1'b0}};
        assign tap_down = {DT_TAP_W{1'b0}};
      end

      if (TAP_POS > 1) begin : g_row_up
        assign h_up = h_all[(gk-4)*DT_EQA_HINT_W+:DT_EQA_HINT_W];
        assign tap_up = bus_next[(gk-4)*DT_TAP_W+:DT_TAP_W];
      end else begin : g_row_up_end
        assign h_up = {DT_EQA_HINT_W{1'b0}};
        assign tap_up = {DT_TAP_W{1'b0}};
      end

      assign h_row = !row_hit ? h_int : row_dir ? h_down : h_up;
      assign tap_row = !row_hit ? tap_next : row_dir ? tap_down : tap_up;

      // Orthogonal pair of the X row for the Y filters, reversed about
      // half the centre, X holds
      if (gk < DT_EQA_NPART / 2) begin : g_row_x
        assign h_pair = h_int;
      end else begin : g_row_y
        localparam integer FILT = gk / (2 * DT_NTAP);
        localparam integer TAP = (gk / 2) % DT_NTAP;
        localparam integer PART = gk % 2;
        localparam integer SRC_FILT = 3 - FILT;
        localparam [0:0] NEG = ((FILT == 2) && (PART == 0)) || ((FILT == 3) && (PART == 1));

        reg     [DT_EQA_HINT_W-1:0] source;
        integer                     src_tap;

        always @(*) begin
          source = {DT_EQA_HINT_W{1'b0}};
          for (src_tap = 0; src_tap < DT_NTAP; src_tap = src_tap + 1) begin
            if ({{(32 - DT_EQA_SR_W) {1'b0}}, reinit_centre} == src_tap + TAP) begin
              source = h_all[((SRC_FILT*DT_NTAP+src_tap)*2+PART)*DT_EQA_HINT_W+:DT_EQA_HINT_W];
            end
          end
        end

        assign h_pair = NEG ? neg_hint(source) : source;
      end

      // Bus rounding
      assign bias = {h_int[DT_EQA_HINT_W-1], h_int} + BUS_HALF;
      assign tap_next = sat_tap(bias[BUS_SUM_W-1:DT_EQA_BUS_SHIFT]);
      assign bus_next[gk*DT_TAP_W+:DT_TAP_W] = tap_next;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          eqa_taps[gk*DT_TAP_W+:DT_TAP_W] <= INIT_BUS;
        end else if (init) begin
          eqa_taps[gk*DT_TAP_W+:DT_TAP_W] <= INIT_BUS;
        end else if (shift) begin
          eqa_taps[gk*DT_TAP_W+:DT_TAP_W] <= tap_moved;
        end else if (row_move) begin
          eqa_taps[gk*DT_TAP_W+:DT_TAP_W] <= tap_row;
        end else begin
          eqa_taps[gk*DT_TAP_W+:DT_TAP_W] <= tap_next;
        end
      end
    end
  endgenerate

  // Kernel 1 -8 28 -56 70 -56 28 -8 1 along the taps of one filter and
  // part, as shifts, with zeros beyond both ends
  function signed [DT_EQA_OOB_W-1:0] oob_sum;
    input [DT_EQA_NPART*DT_EQA_HINT_W-1:0] taps;
    input integer base;
    input integer center;
    integer k;
    integer at;
    reg signed [DT_EQA_OOB_W-1:0] total;
    reg signed [DT_EQA_OOB_W-1:0] value;
    begin
      total = {DT_EQA_OOB_W{1'b0}};
      for (k = -4; k <= 4; k = k + 1) begin
        at = center + k;
        if (at >= 0 && at < DT_NTAP) begin
          value = {{(DT_EQA_OOB_W - DT_EQA_HINT_W) {taps[(base+2*at+1)*DT_EQA_HINT_W-1]}},
                   taps[(base+2*at)*DT_EQA_HINT_W+:DT_EQA_HINT_W]};
          case (k)
            0:       total = total + (value <<< 6) + (value <<< 2) + (value <<< 1);
            -1, 1:   total = total - (value <<< 6) + (value <<< 3);
            -2, 2:   total = total + (value <<< 5) - (value <<< 2);
            -3, 3:   total = total - (value <<< 3);
            default: total = total + value;
          endcase
        end
      end
      oob_sum = total;
    end
  endfunction

  function [DT_EQA_HINT_W-1:0] sat_hint;
    input [SUM_W-1:0] value;
    begin
      if (value[SUM_W-1:DT_EQA_HINT_W-1] == {(SUM_W - DT_EQA_HINT_W + 1) {1'b0}}) begin
        sat_hint = value[DT_EQA_HINT_W-1:0];
      end else if (value[SUM_W-1:DT_EQA_HINT_W-1] == {(SUM_W - DT_EQA_HINT_W + 1) {1'b1}}) begin
        sat_hint = value[DT_EQA_HINT_W-1:0];
      end else begin
        sat_hint = {value[SUM_W-1], {(DT_EQA_HINT_W - 1) {~value[SUM_W-1]}}};
      end
    end
  endfunction

  function [DT_EQA_HINT_W-1:0] neg_hint;
    input [DT_EQA_HINT_W-1:0] value;
    begin
      if (value == {1'b1, {(DT_EQA_HINT_W - 1) {1'b0}}}) begin
        neg_hint = {1'b0, {(DT_EQA_HINT_W - 1) {1'b1}}};
      end else begin
        neg_hint = ~value + 1'b1;
      end
    end
  endfunction

  function [DT_TAP_W-1:0] sat_tap;
    input [BUS_RND_W-1:0] value;
    begin
      if (value[BUS_RND_W-1:DT_TAP_W-1] == {(BUS_RND_W - DT_TAP_W + 1) {1'b0}}) begin
        sat_tap = value[DT_TAP_W-1:0];
      end else if (value[BUS_RND_W-1:DT_TAP_W-1] == {(BUS_RND_W - DT_TAP_W + 1) {1'b1}}) begin
        sat_tap = value[DT_TAP_W-1:0];
      end else begin
        sat_tap = {value[BUS_RND_W-1], {(DT_TAP_W - 1) {~value[BUS_RND_W-1]}}};
      end
    end
  endfunction

  // ==========================================================================
  // Error power
  // ==========================================================================
  // Bits below the mean's LSB are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [       PPROD_W-1:0] power_prod;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DT_EQA_RECIP_W-1:0] recip;
  wire [    DT_CNT16_W-1:0] power_next;

  assign recip = recip_of(avg_n);
  assign power_next = sat_power(power_prod[PPROD_W-1:DT_EQA_PWR_SHIFT]);

  always @(posedge clk) begin
    power_prod <= avg_e * recip;
  end

  // A block already past the update stage keeps its error power when a
  // flush arrives, because only its taps are overwritten.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_bus       <= 1'b0;
      eqa_err_power <= {DT_CNT16_W{1'b0}};
    end else begin
      upd_bus <= upd_apply & ~init & ~reinit & ~shift & ~row_move;
      if (upd_bus) begin
        eqa_err_power <= power_next;
      end
    end
  end

  function [DT_CNT16_W-1:0] sat_power;
    input [PWR_W-1:0] value;
    begin
      if (value[PWR_W-1:DT_CNT16_W] == {(PWR_W - DT_CNT16_W) {1'b0}}) begin
        sat_power = value[DT_CNT16_W-1:0];
      end else begin
        sat_power = {DT_CNT16_W{1'b1}};
      end
    end
  endfunction

  // Rounded 2^16 / (n + 1)
  function [DT_EQA_RECIP_W-1:0] recip_of;
    input [2:0] n;
    begin
      case (n)
        3'd0: recip_of = 17'd65536;
        3'd1: recip_of = 17'd32768;
        3'd2: recip_of = 17'd21845;
        3'd3: recip_of = 17'd16384;
        3'd4: recip_of = 17'd13107;
        3'd5: recip_of = 17'd10923;
        3'd6: recip_of = 17'd9362;
        default: recip_of = 17'd8192;
      endcase
    end
  endfunction

endmodule
