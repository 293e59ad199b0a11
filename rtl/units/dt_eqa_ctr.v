// ============================================================================
// dt_eqa_ctr.v : tap recentering handshake and row moves
// ============================================================================
module dt_eqa_ctr (
    clk,
    rst_n,
    eqa_centroid,
    ctl_eq_mode,
    ctl_eq_init,
    tr_shift_ack,
    fsync_move,
    fsync_move_row,
    fsync_move_dir,
    eqa_reload,
    eqa_shift_req,
    eqa_shift_dir,
    shift_apply,
    shift_skip,
    row_apply,
    row_sel,
    row_dir
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_eq.vh"
  input wire clk;
  input wire rst_n;
  input wire [DT_CENT_W-1:0] eqa_centroid;
  input wire [1:0] ctl_eq_mode;
  input wire ctl_eq_init;
  input wire tr_shift_ack;
  input wire fsync_move;
  input wire fsync_move_row;
  input wire fsync_move_dir;
  input wire eqa_reload;
  output reg eqa_shift_req;
  output reg eqa_shift_dir;
  output wire shift_apply;
  output wire shift_skip;
  output wire row_apply;
  output wire row_sel;
  output wire row_dir;

  localparam [1:0] MODE_HOLD = 2'd0;
  localparam integer SETTLE_W = 8;
  localparam integer SKIP_W = 5;
  localparam signed [DT_CENT_W-1:0] LIMIT_HI = DT_EQA_CTR_LIMIT[DT_CENT_W-1:0];
  localparam signed [DT_CENT_W-1:0] LIMIT_LO = -LIMIT_HI;

  reg                 pending;
  reg  [SETTLE_W-1:0] settle;
  reg  [  SKIP_W-1:0] skip;
  wire                adaptive;
  wire                late;
  wire                early;
  wire                request;

  assign adaptive = (ctl_eq_mode != MODE_HOLD);
  assign late = $signed(eqa_centroid) > LIMIT_HI;
  assign early = $signed(eqa_centroid) < LIMIT_LO;
  assign request = adaptive & ~ctl_eq_init & ~pending & ~eqa_shift_req &
                   (settle == {SETTLE_W{1'b0}}) & (late | early);
  assign shift_apply = tr_shift_ack & pending & ~ctl_eq_init;
  assign shift_skip = (skip != {SKIP_W{1'b0}});

  // Row move, one clock later when a recentering move takes its clock
  reg  row_held;
  reg  row_held_sel;
  reg  row_held_dir;
  wire row_want = fsync_move | row_held;

  assign row_apply = row_want & ~ctl_eq_init & ~shift_apply & ~eqa_reload;
  assign row_sel = row_held ? row_held_sel : fsync_move_row;
  assign row_dir = row_held ? row_held_dir : fsync_move_dir;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_held     <= 1'b0;
      row_held_sel <= 1'b0;
      row_held_dir <= 1'b0;
    end else begin
      row_held <= fsync_move & shift_apply & ~eqa_reload;
      if (fsync_move) begin
        row_held_sel <= fsync_move_row;
        row_held_dir <= fsync_move_dir;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eqa_shift_req <= 1'b0;
      eqa_shift_dir <= 1'b0;
      pending       <= 1'b0;
      settle        <= {SETTLE_W{1'b0}};
      skip          <= {SKIP_W{1'b0}};
    end else if (ctl_eq_init) begin
      eqa_shift_req <= 1'b0;
      pending       <= 1'b0;
      settle        <= {SETTLE_W{1'b0}};
      skip          <= {SKIP_W{1'b0}};
    end else begin
      eqa_shift_req <= request;
      if (request) begin
        eqa_shift_dir <= late;
      end

      if (eqa_shift_req) begin
        pending <= 1'b1;
      end else if (shift_apply) begin
        pending <= 1'b0;
      end

      if (shift_apply | row_apply) begin
        settle <= DT_EQA_CTR_SETTLE[SETTLE_W-1:0];
      end else if (settle != {SETTLE_W{1'b0}}) begin
        settle <= settle - 1'b1;
      end

      if (shift_apply) begin
        skip <= DT_EQA_CTR_SKIP[SKIP_W-1:0];
      end else if (skip != {SKIP_W{1'b0}}) begin
        skip <= skip - 1'b1;
      end
    end
  end

endmodule
