// ============================================================================
// dt_foe_fine.v : pilot-aided fine frequency loop filter
// ============================================================================
module dt_foe_fine (
    clk,
    rst_n,
    fine_en,
    fine_pilot_valid,
    fine_pilot_err,
    fine_kp,
    fine_ki,
    fine_int,
    fine_prop
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  input wire clk;
  input wire rst_n;
  input wire fine_en;
  input wire fine_pilot_valid;
  // Only the lowest pilot of a word is used. A bus that carries every pilot
  // of the word has unread upper elements.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [DT_PERR_BUS_W-1:0] fine_pilot_err;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [3:0] fine_kp;
  input wire [3:0] fine_ki;
  output reg [DT_NCO_W-1:0] fine_int;
  output reg [DT_NCO_W-1:0] fine_prop;

  localparam integer EW = DT_ERR_W;
  localparam integer CEW = 2 * EW;
  localparam integer PROD_W = 2 * EW;
  localparam integer EPS_W = PROD_W + 1;
  localparam integer USED_W = DT_NPOL * CEW;
  localparam integer NW = DT_NCO_W;
  localparam integer INT_LIMIT = 1 << 20;
  localparam integer INT_LIMIT_NEG = -INT_LIMIT;
  localparam integer INT_LIMIT_M1 = INT_LIMIT - 1;
  localparam signed [NW:0] INT_MAX = INT_LIMIT_M1[NW:0];
  localparam signed [NW:0] INT_MIN = INT_LIMIT_NEG[NW:0];

  // ==========================================================================
  // Phase step between pilots
  // ==========================================================================
  // Im(e * conj(e_prev)) summed over both polarizations
  reg         [       USED_W-1:0] prev_err;
  reg                             have_prev;
  reg signed  [        EPS_W-1:0] eps;
  reg                             eps_valid;
  wire signed [        EPS_W-1:0] step_sum;
  wire        [DT_NPOL*EPS_W-1:0] step_pol;

  genvar gp;

  generate
    for (gp = 0; gp < DT_NPOL; gp = gp + 1) begin : g_pol
      wire signed [EW-1:0] new_i = fine_pilot_err[gp*CEW+:EW];
      wire signed [EW-1:0] new_q = fine_pilot_err[gp*CEW+EW+:EW];
      wire signed [EW-1:0] old_i = prev_err[gp*CEW+:EW];
      wire signed [EW-1:0] old_q = prev_err[gp*CEW+EW+:EW];
      wire signed [PROD_W-1:0] turn = new_q * old_i - new_i * old_q;
      assign step_pol[gp*EPS_W+:EPS_W] = {turn[PROD_W-1], turn};
    end
  endgenerate

  assign step_sum = step_pol[0+:EPS_W] + step_pol[EPS_W+:EPS_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_err  <= {USED_W{1'b0}};
      have_prev <= 1'b0;
      eps       <= {EPS_W{1'b0}};
      eps_valid <= 1'b0;
    end else if (!fine_en) begin
      have_prev <= 1'b0;
      eps_valid <= 1'b0;
    end else begin
      eps_valid <= fine_pilot_valid & have_prev;
      if (fine_pilot_valid) begin
        prev_err  <= fine_pilot_err[USED_W-1:0];
        have_prev <= 1'b1;
        eps       <= step_sum;
      end
    end
  end

  // ==========================================================================
  // Proportional and integral paths
  // ==========================================================================
  wire signed [NW-1:0] eps_ext = {{(NW - EPS_W) {eps[EPS_W-1]}}, eps};
  wire signed [NW-1:0] int_step = eps_ext >>> fine_ki;
  wire signed [NW-1:0] prop_next = eps_ext >>> fine_kp;
  wire signed [NW:0] int_old = {fine_int[NW-1], fine_int};
  wire signed [NW:0] int_add = {int_step[NW-1], int_step};
  wire signed [NW:0] int_sum = int_old + int_add;
  wire        [NW-1:0] int_sat = (int_sum > INT_MAX) ? INT_MAX[NW-1:0]
                                : (int_sum < INT_MIN) ? INT_MIN[NW-1:0] : int_sum[NW-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fine_int  <= {NW{1'b0}};
      fine_prop <= {NW{1'b0}};
    end else if (!fine_en) begin
      fine_int  <= {NW{1'b0}};
      fine_prop <= {NW{1'b0}};
    end else if (eps_valid) begin
      fine_int  <= int_sat;
      fine_prop <= prop_next;
    end
  end

endmodule
