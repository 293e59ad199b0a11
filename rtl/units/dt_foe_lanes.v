// ============================================================================
// dt_foe_lanes.v : NCO phase of every lane
// ============================================================================
module dt_foe_lanes (
    clk,
    rst_n,
    lanes_freq,
    lanes_base,
    lanes_phase
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  parameter integer IDX_W = 10;
  `include "dt_params.vh"

  localparam integer NW = DT_NCO_W;

  input wire clk;
  input wire rst_n;
  input wire [NW-1:0] lanes_freq;
  input wire [NW-1:0] lanes_base;
  output reg [P*IDX_W-1:0] lanes_phase;

  // Lane l adds l times the frequency word, registered a clock ahead
  reg [P*NW-1:0] lane_offset;

  genvar gl;

  generate
    for (gl = 0; gl < P; gl = gl + 1) begin : g_phase
      wire [NW-1:0] lane_index = gl;
      wire [NW-1:0] offset = lanes_freq * lane_index;
      // Only the table index is kept, the low bits just carry into it.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [NW-1:0] phase = lanes_base + lane_offset[gl*NW+:NW];
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lane_offset[gl*NW+:NW] <= {NW{1'b0}};
          lanes_phase[gl*IDX_W+:IDX_W] <= {IDX_W{1'b0}};
        end else begin
          lane_offset[gl*NW+:NW] <= offset;
          lanes_phase[gl*IDX_W+:IDX_W] <= phase[NW-1-:IDX_W];
        end
      end
    end
  endgenerate

endmodule
