// ============================================================================
// dt_cpr_confirm.v : slip confirmation and quadrant turn of the output
// ============================================================================
module dt_cpr_confirm (
    clk,
    rst_n,
    confirm_en,
    confirm_off_prev,
    confirm_hold,
    confirm_decided,
    confirm_offset,
    confirm_lane,
    confirm_next_lane,
    confirm_turned_x,
    confirm_turned_y,
    confirm_quad_x,
    confirm_quad_y,
    confirm_raw_x,
    confirm_raw_y,
    confirm_x,
    confirm_y,
    confirm_slip_count
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_cpr.vh"

  localparam integer LAST = DT_LAT_CPR - 1;
  localparam integer D_OUT = CPR_LAT_EQ + 2;
  localparam integer K = CPR_LOOK;
  localparam integer NS = CPR_NSLOT;
  localparam integer LANE_W = (DT_LANE_W > 0) ? DT_LANE_W : 1;
  localparam integer GAP_LANE = PILOT_GAP % P;

  input wire clk;
  input wire rst_n;
  input wire confirm_en;
  input wire [3:0] confirm_off_prev;
  input wire confirm_hold;
  input wire [NS-1:0] confirm_decided;
  input wire [NS*4-1:0] confirm_offset;
  input wire [NS*LANE_W-1:0] confirm_lane;
  input wire [LANE_W-1:0] confirm_next_lane;
  input wire [DT_SYM_BUS_W-1:0] confirm_turned_x;
  input wire [DT_SYM_BUS_W-1:0] confirm_turned_y;
  input wire [P*2-1:0] confirm_quad_x;
  input wire [P*2-1:0] confirm_quad_y;
  input wire [DT_SYM_BUS_W-1:0] confirm_raw_x;
  input wire [DT_SYM_BUS_W-1:0] confirm_raw_y;
  output reg [DT_SYM_BUS_W-1:0] confirm_x;
  output reg [DT_SYM_BUS_W-1:0] confirm_y;
  output wire [DT_CNT16_W-1:0] confirm_slip_count;

  // ==========================================================================
  // Confirmation by the next pilot
  // ==========================================================================
  // Decisions wait A clocks, so that those of the word K later are at hand.
  reg [3:0] off_prev_d[D_OUT+1:LAST];
  reg [LAST:D_OUT+1] hold_d;
  reg [NS-1:0] decided_d[D_OUT+1:LAST];
  reg [NS*4-1:0] offset_d[D_OUT+1:LAST];
  wire next_word_decided;
  wire [3:0] next_word_offset;

  // The flags are reset, because the slip count adds up what they qualify
  always @(posedge clk or negedge rst_n) begin : decision_flags
    integer s;
    if (!rst_n) begin
      hold_d <= {(LAST - D_OUT) {1'b0}};
      for (s = D_OUT + 1; s <= LAST; s = s + 1) begin
        decided_d[s] <= {NS{1'b0}};
      end
    end else begin
      hold_d[D_OUT+1]    <= confirm_hold;
      decided_d[D_OUT+1] <= confirm_decided;
      for (s = D_OUT + 2; s <= LAST; s = s + 1) begin
        hold_d[s]    <= hold_d[s-1];
        decided_d[s] <= decided_d[s-1];
      end
    end
  end

  always @(posedge clk) begin : decision_delay
    integer s;
    off_prev_d[D_OUT+1] <= confirm_off_prev;
    offset_d[D_OUT+1]   <= confirm_offset;
    for (s = D_OUT + 2; s <= LAST; s = s + 1) begin
      off_prev_d[s] <= off_prev_d[s-1];
      offset_d[s]   <= offset_d[s-1];
    end
  end

  // First pilot slot of the word K later
  wire [LANE_W-1:0] next_word_lane = confirm_next_lane;

  generate
    if (LAST - K == D_OUT) begin : g_next_now
      assign next_word_decided = confirm_decided[0];
      assign next_word_offset  = confirm_offset[3:0];
    end else begin : g_next_held
      assign next_word_decided = decided_d[LAST-K][0];
      assign next_word_offset  = offset_d[LAST-K][3:0];
    end
  endgenerate

  reg [1:0] applied_x;
  reg [1:0] applied_y;
  reg hold_last;
  reg [1:0] run_x;
  reg [1:0] run_y;
  reg [NS*4-1:0] lane_run;
  reg next_decided;
  reg [3:0] next_offset;
  reg [3:0] changes;
  reg [DT_CNT16_W:0] count_sum;
  reg [DT_CNT16_W-1:0] slip_count;

  always @(*) begin : confirm
    integer j;
    if (hold_d[LAST] || hold_last) begin
      run_x = off_prev_d[LAST][1:0];
      run_y = off_prev_d[LAST][3:2];
    end else begin
      run_x = applied_x;
      run_y = applied_y;
    end
    changes = 4'd0;
    for (j = 0; j < NS; j = j + 1) begin
      // Only the symbol PILOT_GAP later can deny a change. A pilot that moved
      // lane with a lost symbol is not that symbol.
      if ({{(32 - LANE_W) {1'b0}}, confirm_lane[j*LANE_W+:LANE_W]} + PILOT_GAP < P) begin
        if (j < NS - 1) begin
          next_decided = decided_d[LAST][j+1];
          next_offset  = offset_d[LAST][(j+1)*4+:4];
        end else begin
          next_decided = 1'b0;
          next_offset  = 4'd0;
        end
      end else begin
        next_decided = next_word_decided
            && next_word_lane == confirm_lane[j*LANE_W+:LANE_W] + GAP_LANE[LANE_W-1:0];
        next_offset = next_word_offset;
      end
      if (decided_d[LAST][j]) begin
        if (offset_d[LAST][j*4+:2] != run_x
            && (!next_decided || next_offset[1:0] == offset_d[LAST][j*4+:2])) begin
          run_x   = offset_d[LAST][j*4+:2];
          changes = changes + 4'd1;
        end
        if (offset_d[LAST][j*4+2+:2] != run_y
            && (!next_decided || next_offset[3:2] == offset_d[LAST][j*4+2+:2])) begin
          run_y   = offset_d[LAST][j*4+2+:2];
          changes = changes + 4'd1;
        end
      end
      lane_run[j*4+:4] = {run_y, run_x};
    end
    count_sum = {1'b0, slip_count} + {{(DT_CNT16_W - 3) {1'b0}}, changes};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      applied_x  <= 2'd0;
      applied_y  <= 2'd0;
      hold_last  <= 1'b1;
      slip_count <= {DT_CNT16_W{1'b0}};
    end else begin
      hold_last <= hold_d[LAST];
      if (!confirm_en) begin
        applied_x <= 2'd0;
        applied_y <= 2'd0;
      end else begin
        applied_x <= run_x;
        applied_y <= run_y;
      end
      if (count_sum[DT_CNT16_W]) slip_count <= {DT_CNT16_W{1'b1}};
      else slip_count <= count_sum[DT_CNT16_W-1:0];
    end
  end

  assign confirm_slip_count = slip_count;

  // ==========================================================================
  // Quadrant turn and output
  // ==========================================================================
  reg [1:0] lane_off_x;
  reg [1:0] lane_off_y;

  // Each lane takes the offset after the last pilot at or before it
  always @(*) begin : lane_turn
    integer i;
    integer j;
    for (i = 0; i < P; i = i + 1) begin
      if (hold_d[LAST] || hold_last) begin
        lane_off_x = off_prev_d[LAST][1:0];
        lane_off_y = off_prev_d[LAST][3:2];
      end else begin
        lane_off_x = applied_x;
        lane_off_y = applied_y;
      end
      for (j = 0; j < NS; j = j + 1) begin
        if (decided_d[LAST][j] && (confirm_lane[j*LANE_W+:LANE_W] <= i[LANE_W-1:0])) begin
          lane_off_x = lane_run[j*4+:2];
          lane_off_y = lane_run[j*4+2+:2];
        end
      end
      if (confirm_en) begin
        confirm_x[i*DT_CSYM_W+:DT_CSYM_W] =
            quarter_turn(confirm_turned_x[i*DT_CSYM_W+:DT_CSYM_W], confirm_quad_x[i*2+:2] + lane_off_x);
        confirm_y[i*DT_CSYM_W+:DT_CSYM_W] =
            quarter_turn(confirm_turned_y[i*DT_CSYM_W+:DT_CSYM_W], confirm_quad_y[i*2+:2] + lane_off_y);
      end else begin
        confirm_x[i*DT_CSYM_W+:DT_CSYM_W] = confirm_raw_x[i*DT_CSYM_W+:DT_CSYM_W];
        confirm_y[i*DT_CSYM_W+:DT_CSYM_W] = confirm_raw_y[i*DT_CSYM_W+:DT_CSYM_W];
      end
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic [DT_SYM_W-1:0] neg_sat;
    input [DT_SYM_W-1:0] value;
    begin
      if (value == {1'b1, {(DT_SYM_W - 1) {1'b0}}}) neg_sat = {1'b0, {(DT_SYM_W - 1) {1'b1}}};
      else neg_sat = -value;
    end
  endfunction

  // sym * (-j)^turn
  function automatic [DT_CSYM_W-1:0] quarter_turn;
    input [DT_CSYM_W-1:0] sym;
    input [1:0] turn;
    reg [DT_SYM_W-1:0] part_i;
    reg [DT_SYM_W-1:0] part_q;
    begin
      part_i = sym[DT_SYM_W-1:0];
      part_q = sym[DT_CSYM_W-1:DT_SYM_W];
      case (turn)
        2'd0:    quarter_turn = {part_q, part_i};
        2'd1:    quarter_turn = {neg_sat(part_i), part_q};
        2'd2:    quarter_turn = {neg_sat(part_q), neg_sat(part_i)};
        default: quarter_turn = {part_i, neg_sat(part_q)};
      endcase
    end
  endfunction

endmodule
