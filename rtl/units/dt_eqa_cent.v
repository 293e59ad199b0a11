// ============================================================================
// dt_eqa_cent.v : tap-energy centroid with pipelined divider
// ============================================================================
module dt_eqa_cent (
    clk,
    rst_n,
    eqa_taps,
    eqa_centroid
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_eq.vh"
  input wire clk;
  input wire rst_n;
  input wire [DT_TAPS_BUS_W-1:0] eqa_taps;
  output reg [DT_CENT_W-1:0] eqa_centroid;

  localparam integer NCPX = DT_NFILT * DT_NTAP;
  localparam integer A_W = DT_EQA_NUM_W + 1;
  localparam integer DIV_W = DT_EQA_DEN_W + 1;
  localparam integer Q_W = DT_EQA_DIV_STG;

  // ==========================================================================
  // Tap energies
  // ==========================================================================
  reg [NCPX*DT_EQA_E_W-1:0] k1_energy;

  genvar gt;

  generate
    for (gt = 0; gt < NCPX; gt = gt + 1) begin : g_tap
      wire signed [DT_TAP_W-1:0] tap_re;
      wire signed [DT_TAP_W-1:0] tap_im;

      assign tap_re = eqa_taps[gt*2*DT_TAP_W+:DT_TAP_W];
      assign tap_im = eqa_taps[gt*2*DT_TAP_W+DT_TAP_W+:DT_TAP_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          k1_energy[gt*DT_EQA_E_W+:DT_EQA_E_W] <= {DT_EQA_E_W{1'b0}};
        end else begin
          k1_energy[gt*DT_EQA_E_W+:DT_EQA_E_W] <= tap_re * tap_re + tap_im * tap_im;
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Per-filter moments
  // ==========================================================================
  reg [DT_NFILT*DT_EQA_DEN_W-1:0] k2_den;
  reg [DT_NFILT*DT_EQA_NUM_W-1:0] k2_num;

  genvar gf;

  generate
    for (gf = 0; gf < DT_NFILT; gf = gf + 1) begin : g_filt
      reg [DT_EQA_DEN_W-1:0] den_sum;
      reg [DT_EQA_NUM_W-1:0] num_sum;
      integer m;

      always @(*) begin
        den_sum = {DT_EQA_DEN_W{1'b0}};
        num_sum = {DT_EQA_NUM_W{1'b0}};
        for (m = 0; m < DT_NTAP; m = m + 1) begin
          den_sum = den_sum + {{(DT_EQA_DEN_W - DT_EQA_E_W) {1'b0}},
                               k1_energy[(gf*DT_NTAP+m)*DT_EQA_E_W+:DT_EQA_E_W]};
          num_sum = num_sum + m[3:0] * {{(DT_EQA_NUM_W - DT_EQA_E_W) {1'b0}},
                                        k1_energy[(gf*DT_NTAP+m)*DT_EQA_E_W+:DT_EQA_E_W]};
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          k2_den[gf*DT_EQA_DEN_W+:DT_EQA_DEN_W] <= {DT_EQA_DEN_W{1'b0}};
          k2_num[gf*DT_EQA_NUM_W+:DT_EQA_NUM_W] <= {DT_EQA_NUM_W{1'b0}};
        end else begin
          k2_den[gf*DT_EQA_DEN_W+:DT_EQA_DEN_W] <= den_sum;
          k2_num[gf*DT_EQA_NUM_W+:DT_EQA_NUM_W] <= num_sum;
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Totals and offset from the center tap
  // ==========================================================================
  reg     [DT_EQA_DEN_W-1:0] den_total;
  reg     [         A_W-1:0] num_total;
  reg     [DT_EQA_DEN_W-1:0] k3_den;
  reg     [         A_W-1:0] k3_a;
  integer                    f;

  always @(*) begin
    den_total = {DT_EQA_DEN_W{1'b0}};
    num_total = {A_W{1'b0}};
    for (f = 0; f < DT_NFILT; f = f + 1) begin
      den_total = den_total + k2_den[f*DT_EQA_DEN_W+:DT_EQA_DEN_W];
      num_total = num_total + {1'b0, k2_num[f*DT_EQA_NUM_W+:DT_EQA_NUM_W]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k3_den <= {DT_EQA_DEN_W{1'b0}};
      k3_a   <= {A_W{1'b0}};
    end else begin
      k3_den <= den_total;
      k3_a   <= num_total - 3'd7 * {{(A_W - DT_EQA_DEN_W) {1'b0}}, den_total};
    end
  end

  // ==========================================================================
  // Dividend and divisor
  // ==========================================================================
  // The zero-divisor flags reset to 1, so that the all-zero state held in the
  // divider after reset reads as centroid 0 rather than a full quotient.
  wire [DT_EQA_DVD_W-1:0] a_scaled;
  wire [DT_EQA_DVD_W-1:0] den_ext;
  reg  [DT_EQA_DVD_W-1:0] k4_dvd;
  reg  [       DIV_W-1:0] k4_dvs;
  reg                     k4_neg;
  reg                     k4_zero;

  assign a_scaled = {k3_a, 10'b0000000000};
  assign den_ext  = {{(DT_EQA_DVD_W - DT_EQA_DEN_W) {1'b0}}, k3_den};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k4_dvd  <= {DT_EQA_DVD_W{1'b0}};
      k4_dvs  <= {DIV_W{1'b0}};
      k4_neg  <= 1'b0;
      k4_zero <= 1'b1;
    end else begin
      k4_dvd  <= k3_a[A_W-1] ? den_ext - a_scaled : den_ext + a_scaled;
      k4_dvs  <= {k3_den, 1'b0};
      k4_neg  <= k3_a[A_W-1];
      k4_zero <= (k3_den == {DT_EQA_DEN_W{1'b0}});
    end
  end

  // ==========================================================================
  // Restoring divider, one quotient bit per stage
  // ==========================================================================
  wire [DT_EQA_DVD_W-1:0] div_rem [0:Q_W];
  wire [       DIV_W-1:0] div_dvs [0:Q_W];
  wire [         Q_W-1:0] div_quo [0:Q_W];
  wire                    div_neg [0:Q_W];
  wire                    div_zero[0:Q_W];

  assign div_rem[0]  = k4_dvd;
  assign div_dvs[0]  = k4_dvs;
  assign div_quo[0]  = {Q_W{1'b0}};
  assign div_neg[0]  = k4_neg;
  assign div_zero[0] = k4_zero;

  genvar gs;

  generate
    for (gs = 0; gs < Q_W; gs = gs + 1) begin : g_div
      localparam integer BIT = Q_W - 1 - gs;

      wire [DT_EQA_DVD_W:0] shifted;
      wire [DT_EQA_DVD_W:0] trial;
      reg [DT_EQA_DVD_W-1:0] rem;
      reg [DIV_W-1:0] dvs;
      reg [Q_W-1:0] quo;
      reg neg;
      reg zero;

      assign shifted = {{(DT_EQA_DVD_W + 1 - DIV_W) {1'b0}}, div_dvs[gs]} << BIT;
      assign trial   = {1'b0, div_rem[gs]} - shifted;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rem  <= {DT_EQA_DVD_W{1'b0}};
          dvs  <= {DIV_W{1'b0}};
          quo  <= {Q_W{1'b0}};
          neg  <= 1'b0;
          zero <= 1'b1;
        end else begin
          rem  <= trial[DT_EQA_DVD_W] ? div_rem[gs] : trial[DT_EQA_DVD_W-1:0];
          dvs  <= div_dvs[gs];
          quo  <= div_quo[gs] | ({{(Q_W - 1) {1'b0}}, ~trial[DT_EQA_DVD_W]} << BIT);
          neg  <= div_neg[gs];
          zero <= div_zero[gs];
        end
      end

      assign div_rem[gs+1]  = rem;
      assign div_dvs[gs+1]  = dvs;
      assign div_quo[gs+1]  = quo;
      assign div_neg[gs+1]  = neg;
      assign div_zero[gs+1] = zero;
    end
  endgenerate

  // ==========================================================================
  // Sign and output
  // ==========================================================================
  wire [DT_CENT_W-1:0] quo_ext;

  assign quo_ext = {{(DT_CENT_W - Q_W) {1'b0}}, div_quo[Q_W]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eqa_centroid <= {DT_CENT_W{1'b0}};
    end else if (div_zero[Q_W]) begin
      eqa_centroid <= {DT_CENT_W{1'b0}};
    end else begin
      eqa_centroid <= div_neg[Q_W] ? -quo_ext : quo_ext;
    end
  end

endmodule
