// ============================================================================
// dt_cpr_pilot.v : pilot lanes and known pilots from the frame tag
// ============================================================================
module dt_cpr_pilot (
    clk,
    rst_n,
    pilot_tag,
    pilot_lane,
    pilot_present,
    pilot_bits
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_cpr.vh"

  localparam integer SW = CPR_SYM_IDX_W + 1;
  localparam integer LANE_W = (DT_LANE_W > 0) ? DT_LANE_W : 1;

  input wire clk;
  input wire rst_n;
  input wire [DT_TAG_W-1:0] pilot_tag;
  output reg [CPR_NSLOT*LANE_W-1:0] pilot_lane;
  output reg [CPR_NSLOT-1:0] pilot_present;
  output reg [CPR_NSLOT*4-1:0] pilot_bits;


  // ==========================================================================
  // Slot positions
  // ==========================================================================
  // Candidate slot j sits at lane base + j*PILOT_GAP, where base aligns the
  // word with the pilot grid of the superframe. The grid runs through the
  // training, whose symbols there are known as well.
  reg [SW-1:0] word_start;
  reg [SW-1:0] start_lane;
  reg [SW-1:0] base;
  reg [SW-1:0] lane;
  reg [SW-1:0] symbol;
  // Only the pilot index bits of the offset are read
  /* verilator lint_off UNUSEDSIGNAL */
  reg [SW-1:0] offset;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [CPR_PIDX_W-1:0] pilot_index;
  reg [CPR_NSLOT*LANE_W-1:0] lane_next;
  reg [CPR_NSLOT-1:0] present_next;
  reg [CPR_NSLOT*4-1:0] bits_next;

  always @(*) begin : slot_positions
    integer j;
    word_start = {{(SW - DT_WIDX_W) {1'b0}}, pilot_tag[DT_TAG_IDX_LSB+:DT_WIDX_W]} << DT_LANE_W;
    start_lane = {{(SW - LANE_W) {1'b0}}, pilot_tag[DT_TAG_LANE_LSB+:LANE_W]};
    base = (start_lane - word_start) & (PILOT_GAP[SW-1:0] - 1'b1);
    for (j = 0; j < CPR_NSLOT; j = j + 1) begin
      lane = base + j[SW-1:0] * PILOT_GAP[SW-1:0];
      symbol = (word_start + lane - start_lane) & (FRAME_LEN[SW-1:0] - 1'b1);
      offset = symbol - TRAIN_LEN[SW-1:0];
      pilot_index = offset[CPR_GAP_W+:CPR_PIDX_W];
      present_next[j] = pilot_tag[DT_TAG_VLD_BIT] && (lane < P[SW-1:0]);
      lane_next[j*LANE_W+:LANE_W] = lane[LANE_W-1:0];
      if (present_next[j] && (symbol < TRAIN_LEN[SW-1:0])) begin
        bits_next[j*4+:2]   = CPR_TRAIN_X[symbol[CPR_TIDX_W-1:0]*2+:2];
        bits_next[j*4+2+:2] = CPR_TRAIN_Y[symbol[CPR_TIDX_W-1:0]*2+:2];
      end else if (present_next[j]) begin
        bits_next[j*4+:2]   = CPR_PILOT_X[pilot_index*2+:2];
        bits_next[j*4+2+:2] = CPR_PILOT_Y[pilot_index*2+:2];
      end else begin
        bits_next[j*4+:4] = 4'd0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilot_lane    <= {(CPR_NSLOT * LANE_W) {1'b0}};
      pilot_present <= {CPR_NSLOT{1'b0}};
    end else begin
      pilot_lane    <= lane_next;
      pilot_present <= present_next;
    end
  end

  always @(posedge clk) begin
    pilot_bits <= bits_next;
  end

endmodule
