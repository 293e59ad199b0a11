// ============================================================================
// dt_cpr_unwrap.v : parallel prefix unwrap of quarter-turn estimates
// ============================================================================
module dt_cpr_unwrap (
    clk,
    rst_n,
    unwrap_valid,
    unwrap_clear,
    unwrap_phase,
    unwrap_full,
    unwrap_quad,
    unwrap_rough,
    unwrap_rough_many
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_cpr.vh"

  localparam integer LEVELS = $clog2(P);

  input wire clk;
  input wire rst_n;
  input wire unwrap_valid;
  input wire unwrap_clear;
  input wire [P*CPR_TP_W-1:0] unwrap_phase;
  input wire [P-1:0] unwrap_full;
  output reg [P*2-1:0] unwrap_quad;
  output reg unwrap_rough;
  output reg unwrap_rough_many;


  // ==========================================================================
  // Quadrant steps
  // ==========================================================================
  reg [CPR_TP_W-1:0] carry_phase;
  reg [1:0] carry_quad;

  reg signed [CPR_TP_W:0] phase_now;
  reg signed [CPR_TP_W:0] phase_before;
  reg signed [CPR_TP_W:0] diff;
  reg signed [CPR_TP_W:0] wrapped;
  reg [P*2-1:0] step;
  reg [P-1:0] rough_lane;
  reg [LEVELS:0] rough_count;

  always @(*) begin : quadrant_steps
    integer i;
    for (i = 0; i < P; i = i + 1) begin
      phase_now = ext_phase(unwrap_phase[i*CPR_TP_W+:CPR_TP_W]);
      phase_before = (i == 0) ? ext_phase(carry_phase) :
          ext_phase(unwrap_phase[(i-1)*CPR_TP_W+:CPR_TP_W]);
      diff = phase_now - phase_before;
      if (diff < -6'sd16) begin
        step[i*2+:2] = 2'd1;
        wrapped = {~diff[CPR_TP_W], diff[CPR_TP_W-1:0]};
      end else if (diff > 6'sd15) begin
        step[i*2+:2] = 2'd3;
        wrapped = {~diff[CPR_TP_W], diff[CPR_TP_W-1:0]};
      end else begin
        step[i*2+:2] = 2'd0;
        wrapped = diff;
      end
      rough_lane[i] = unwrap_full[i] && ((wrapped >= $signed(CPR_ROUGH[CPR_TP_W:0])) ||
                                         (wrapped <= -$signed(CPR_ROUGH[CPR_TP_W:0])));
    end
    step[1:0] = step[1:0] + carry_quad;
  end

  // Rough lane count
  always @(*) begin : rough_lanes
    integer i;
    rough_count = {(LEVELS + 1) {1'b0}};
    for (i = 0; i < P; i = i + 1) rough_count = rough_count + {{LEVELS{1'b0}}, rough_lane[i]};
  end

  // ==========================================================================
  // Prefix sum modulo 4
  // ==========================================================================
  wire [P*2-1:0] level[0:LEVELS];

  assign level[0] = step;

  genvar lv;
  genvar ln;
  generate
    for (lv = 0; lv < LEVELS; lv = lv + 1) begin : g_level
      for (ln = 0; ln < P; ln = ln + 1) begin : g_lane
        if (ln >= (1 << lv)) begin : g_add
          assign level[lv+1][ln*2+:2] = level[lv][ln*2+:2] + level[lv][(ln-(1<<lv))*2+:2];
        end else begin : g_pass
          assign level[lv+1][ln*2+:2] = level[lv][ln*2+:2];
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Carry and outputs
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_phase <= {CPR_TP_W{1'b0}};
      carry_quad  <= 2'd0;
    end else if (unwrap_clear) begin
      carry_phase <= {CPR_TP_W{1'b0}};
      carry_quad  <= 2'd0;
    end else if (unwrap_valid) begin
      carry_phase <= unwrap_phase[(P-1)*CPR_TP_W+:CPR_TP_W];
      carry_quad  <= level[LEVELS][(P-1)*2+:2];
    end
  end

  always @(posedge clk) begin
    unwrap_quad <= level[LEVELS];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unwrap_rough      <= 1'b0;
      unwrap_rough_many <= 1'b0;
    end else begin
      unwrap_rough      <= |rough_lane;
      unwrap_rough_many <= rough_count >= CPR_ROUGH_LANES[LEVELS:0];
    end
  end

  function automatic signed [CPR_TP_W:0] ext_phase;
    input [CPR_TP_W-1:0] value;
    begin
      ext_phase = {value[CPR_TP_W-1], value};
    end
  endfunction

endmodule
