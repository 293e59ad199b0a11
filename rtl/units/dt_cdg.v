// ============================================================================
// dt_cdg.v : CD coefficient bank generator
// ============================================================================
module dt_cdg (
    clk,
    rst_n,
    ctl_cd_value,
    ctl_cd_load,
    cdc_swap_ack,
    cdg_bank_we,
    cdg_bank_addr,
    cdg_bank_data,
    cdg_swap_req,
    cdg_busy
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"

  // ---- Phase constant -round(K_P * 2^40) per build ---------------------------
  // Negative because the bank undoes a fiber of phase +K_P * D * f^2
  localparam integer K_W = 28;
  localparam signed [K_W-1:0] K_CD = (P == 4)  ? -28'sd45114119 :
                                     (P == 8)  ? -28'sd11278530 :
                                     (P == 16) ? -28'sd2819632  :
                                     (P == 32) ? -28'sd704908   :
                                                 -28'sd176227;

  // ---- Widths and pipeline ---------------------------------------------------
  localparam integer ADDR_W = DT_BANK_ADDR_W;
  localparam integer GAIN_W = 40;
  localparam integer FSQ_W = 16;
  localparam integer PH_W = 16;
  localparam integer XY_W = 16;
  localparam integer Z_W = 18;
  localparam integer NSTAGE = 18;
  localparam integer ROUND_W = XY_W + 1 - 4;

  // CORDIC start magnitude, round(16384 / 1.6467602540)
  localparam signed [XY_W-1:0] X_START = 16'sd9949;

  localparam [ADDR_W-1:0] LAST_PAIR = {ADDR_W{1'b1}};
  localparam [ADDR_W:0] TWO_P = {1'b1, {ADDR_W{1'b0}}};

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire [DT_CD_W-1:0] ctl_cd_value;
  input wire ctl_cd_load;
  input wire cdc_swap_ack;
  output reg cdg_bank_we;
  output reg [DT_BANK_ADDR_W-1:0] cdg_bank_addr;
  output reg [DT_BANK_DATA_W-1:0] cdg_bank_data;
  output reg cdg_swap_req;
  output reg cdg_busy;

  // ==========================================================================
  // Fill control
  // ==========================================================================
  reg signed [DT_CD_W-1:0] cd_q;
  reg                      gain_pend_q;
  reg                      issue_q;
  reg        [ ADDR_W-1:0] issue_addr_q;
  reg                      wait_ack_q;
  reg        [ ADDR_W-1:0] out_addr_q;
  reg        [   NSTAGE:1] vld_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cd_q         <= {DT_CD_W{1'b0}};
      gain_pend_q  <= 1'b0;
      issue_q      <= 1'b0;
      issue_addr_q <= {ADDR_W{1'b0}};
    end else if (ctl_cd_load) begin
      cd_q         <= ctl_cd_value;
      gain_pend_q  <= 1'b1;
      issue_q      <= 1'b0;
      issue_addr_q <= {ADDR_W{1'b0}};
    end else if (gain_pend_q) begin
      gain_pend_q <= 1'b0;
      issue_q     <= 1'b1;
    end else if (issue_q) begin
      issue_q      <= (issue_addr_q != LAST_PAIR);
      issue_addr_q <= issue_addr_q + 1'b1;
    end
  end

  // A load discards every pair still in flight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_q <= {NSTAGE{1'b0}};
    end else if (ctl_cd_load) begin
      vld_q <= {NSTAGE{1'b0}};
    end else begin
      vld_q <= {vld_q[NSTAGE-1:1], issue_q};
    end
  end

  // ---- Output, request and busy ------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cdg_bank_we   <= 1'b0;
      cdg_bank_addr <= {ADDR_W{1'b0}};
      out_addr_q    <= {ADDR_W{1'b0}};
      cdg_swap_req  <= 1'b0;
      wait_ack_q    <= 1'b0;
      cdg_busy      <= 1'b0;
    end else if (ctl_cd_load) begin
      cdg_bank_we  <= 1'b0;
      out_addr_q   <= {ADDR_W{1'b0}};
      cdg_swap_req <= 1'b0;
      wait_ack_q   <= 1'b0;
      cdg_busy     <= 1'b1;
    end else begin
      cdg_bank_we  <= vld_q[NSTAGE];
      cdg_swap_req <= cdg_bank_we & (cdg_bank_addr == LAST_PAIR);
      if (vld_q[NSTAGE]) begin
        cdg_bank_addr <= out_addr_q;
        out_addr_q    <= out_addr_q + 1'b1;
      end
      if (cdg_swap_req) begin
        wait_ack_q <= 1'b1;
      end else if (wait_ack_q & cdc_swap_ack) begin
        wait_ack_q <= 1'b0;
        cdg_busy   <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Phase pipeline, two lanes
  // ==========================================================================
  // Fill gain (-K * D) mod 2^40
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [K_W+DT_CD_W-1:0] gain_full = K_CD * cd_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [GAIN_W-1:0] gain_q;

  always @(posedge clk) begin
    if (gain_pend_q) begin
      gain_q <= gain_full[GAIN_W-1:0];
    end
  end

  // Stage 1: bins of the pair and their squared frequencies
  wire [ADDR_W:0] slot_even = {issue_addr_q, 1'b0};
  wire [ADDR_W:0] bin_low;

  genvar bit_idx;
  generate
    for (bit_idx = 0; bit_idx <= ADDR_W; bit_idx = bit_idx + 1) begin : g_rev
      assign bin_low[bit_idx] = slot_even[ADDR_W-bit_idx];
    end
  endgenerate

  wire [ ADDR_W:0] dist_high = TWO_P - bin_low;
  reg  [FSQ_W-1:0] fsq_q                       [0:1];

  always @(posedge clk) begin
    fsq_q[0] <= bin_low * bin_low;
    fsq_q[1] <= dist_high * dist_high;
  end

  // Stage 2: partial products of G * f^2, stage 3: phase in 2^-16 turn
  reg  [     GAIN_W-1:0] pp_lo_q   [0:1];
  reg  [         32-1:0] pp_hi_q   [0:1];
  reg  [       PH_W-1:0] ph_q      [0:1];

  // Stage 4: quadrant and residual, CORDIC start
  reg  [       XY_W-1:0] x0_q      [0:1];
  reg  [       XY_W-1:0] y0_q      [0:1];
  reg  [        Z_W-1:0] z0_q      [0:1];

  wire [       XY_W-1:0] x14       [0:1];
  wire [       XY_W-1:0] y14       [0:1];

  // Unsaturated coefficient parts, observed by the bound checker
  wire [  4*ROUND_W-1:0] coef_wide;
  wire [4*DT_COEF_W-1:0] coef_sat;

  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_lane
      wire [  PH_W-1:0] ph_turn;
      wire [  PH_W-1:0] ph_off = ph_q[lane] + 16'h2000;
      wire [      13:0] resid = {~ph_off[13], ph_off[12:0]};

      /* verilator lint_off UNUSEDSIGNAL */
      wire [GAIN_W-1:0] phi40 = pp_lo_q[lane] + {pp_hi_q[lane], 8'd0};
      /* verilator lint_on UNUSEDSIGNAL */

      assign ph_turn = phi40[GAIN_W-1:GAIN_W-PH_W];

      always @(posedge clk) begin
        pp_lo_q[lane] <= gain_q * fsq_q[lane][7:0];
        pp_hi_q[lane] <= gain_q[31:0] * fsq_q[lane][15:8];
        ph_q[lane]    <= ph_turn;
        z0_q[lane]    <= {{2{resid[13]}}, resid, 2'b00};
        case (ph_off[15:14])
          2'd0: begin
            x0_q[lane] <= X_START;
            y0_q[lane] <= 16'sd0;
          end
          2'd1: begin
            x0_q[lane] <= 16'sd0;
            y0_q[lane] <= X_START;
          end
          2'd2: begin
            x0_q[lane] <= -X_START;
            y0_q[lane] <= 16'sd0;
          end
          default: begin
            x0_q[lane] <= 16'sd0;
            y0_q[lane] <= -X_START;
          end
        endcase
      end

      dt_cdg_cordic #(
          .P        (P),
          .FRAME_LEN(FRAME_LEN),
          .TRAIN_LEN(TRAIN_LEN),
          .PILOT_GAP(PILOT_GAP)
      ) u_cordic (
          .clk      (clk),
          .cordic_x0(x0_q[lane]),
          .cordic_y0(y0_q[lane]),
          .cordic_z0(z0_q[lane]),
          .cordic_x (x14[lane]),
          .cordic_y (y14[lane])
      );

      // ---- Round to the coefficient format -------------------------------------
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [XY_W:0] sum_re = $signed(x14[lane]) + 17'sd8;
      wire signed [XY_W:0] sum_im = $signed(y14[lane]) + 17'sd8;
      /* verilator lint_on UNUSEDSIGNAL */

      assign coef_wide[(2*lane)*ROUND_W+:ROUND_W]   = sum_re[XY_W:4];
      assign coef_wide[(2*lane+1)*ROUND_W+:ROUND_W] = sum_im[XY_W:4];
    end
  endgenerate

  genvar part;
  generate
    for (part = 0; part < 4; part = part + 1) begin : g_part
      wire [ROUND_W-1:0] w = coef_wide[part*ROUND_W+:ROUND_W];
      wire ovf = (w[ROUND_W-1:DT_COEF_W-1] != {(ROUND_W - DT_COEF_W + 1) {w[ROUND_W-1]}});

      assign coef_sat[part*DT_COEF_W+:DT_COEF_W] = ovf ? {w[ROUND_W-1], {(DT_COEF_W - 1) {~w[ROUND_W-1]}}} : w[DT_COEF_W-1:0];
    end
  endgenerate

  always @(posedge clk) begin
    cdg_bank_data <= coef_sat;
  end

endmodule
