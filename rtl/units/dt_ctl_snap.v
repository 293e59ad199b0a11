// ============================================================================
// dt_ctl_snap.v : snapshot capture into a one-port RAM
// ============================================================================
module dt_ctl_snap (
    clk,
    rst_n,
    snap_start,
    snap_hold,
    snap_tap,
    snap_lane,
    snap_decim,
    snap_on_lost,
    snap_lost_evt,
    snap_rd_en,
    snap_rd_addr,
    snap_rd_data,
    snap_busy,
    snap_done,
    snap_triggered,
    snap_first,
    snap_evt_done,
    fe_valid,
    fe_x,
    fe_y,
    cdc_valid,
    cdc_x,
    cdc_y,
    tr_valid,
    tr_x,
    tr_y,
    mimo_valid,
    mimo_x,
    mimo_y,
    cpr_valid,
    cpr_x,
    cpr_y
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_regs.vh"
  `include "dt_ctl.vh"

  input wire clk;
  input wire rst_n;
  input wire snap_start;
  input wire snap_hold;
  input wire [2:0] snap_tap;
  // Only the bits that index one word are used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [7:0] snap_lane;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [3:0] snap_decim;
  input wire snap_on_lost;
  input wire snap_lost_evt;
  input wire snap_rd_en;
  input wire [DT_CTL_SNAP_AW-1:0] snap_rd_addr;
  output wire [31:0] snap_rd_data;
  output wire snap_busy;
  output wire snap_done;
  output wire snap_triggered;
  output wire [DT_CTL_SNAP_AW-1:0] snap_first;
  output wire snap_evt_done;
  input wire fe_valid;
  input wire [DT_SMP_BUS_W-1:0] fe_x;
  input wire [DT_SMP_BUS_W-1:0] fe_y;
  input wire cdc_valid;
  input wire [DT_SMP_BUS_W-1:0] cdc_x;
  input wire [DT_SMP_BUS_W-1:0] cdc_y;
  input wire tr_valid;
  input wire [DT_SMP_BUS_W-1:0] tr_x;
  input wire [DT_SMP_BUS_W-1:0] tr_y;
  input wire mimo_valid;
  input wire [DT_SYM_BUS_W-1:0] mimo_x;
  input wire [DT_SYM_BUS_W-1:0] mimo_y;
  input wire cpr_valid;
  input wire [DT_SYM_BUS_W-1:0] cpr_x;
  input wire [DT_SYM_BUS_W-1:0] cpr_y;

  localparam integer SMP_IDX_W = DT_LANE_W + 1;

  // Entry {Y.Q, Y.I, X.Q, X.I}, eight MSBs of each part
  /* verilator lint_off UNUSEDSIGNAL */
  function [31:0] entry;
    input [DT_CPX_W-1:0] x;
    input [DT_CPX_W-1:0] y;
    begin
      entry = {y[DT_CPX_W-1-:8], y[DT_SMP_W-1-:8], x[DT_CPX_W-1-:8], x[DT_SMP_W-1-:8]};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Tap and element select
  // ==========================================================================
  wire [SMP_IDX_W-1:0] smp_idx;
  wire [DT_LANE_W-1:0] sym_idx;
  reg  [         31:0] pick;
  reg                  pick_valid;
  reg  [         31:0] entry_q;
  reg                  take_q;
  reg                  busy_q;

  assign smp_idx = snap_lane[SMP_IDX_W-1:0];
  assign sym_idx = snap_lane[DT_LANE_W-1:0];

  always @(*) begin
    case (snap_tap)
      DT_SNAP_FE: begin
        pick       = entry(fe_x[smp_idx*DT_CPX_W+:DT_CPX_W], fe_y[smp_idx*DT_CPX_W+:DT_CPX_W]);
        pick_valid = fe_valid;
      end
      DT_SNAP_CDC: begin
        pick       = entry(cdc_x[smp_idx*DT_CPX_W+:DT_CPX_W], cdc_y[smp_idx*DT_CPX_W+:DT_CPX_W]);
        pick_valid = cdc_valid;
      end
      DT_SNAP_TR: begin
        pick       = entry(tr_x[smp_idx*DT_CPX_W+:DT_CPX_W], tr_y[smp_idx*DT_CPX_W+:DT_CPX_W]);
        pick_valid = tr_valid;
      end
      DT_SNAP_MIMO: begin
        pick = entry(mimo_x[sym_idx*DT_CSYM_W+:DT_CSYM_W], mimo_y[sym_idx*DT_CSYM_W+:DT_CSYM_W]);
        pick_valid = mimo_valid;
      end
      default: begin
        pick = entry(cpr_x[sym_idx*DT_CSYM_W+:DT_CSYM_W], cpr_y[sym_idx*DT_CSYM_W+:DT_CSYM_W]);
        pick_valid = cpr_valid;
      end
    endcase
  end

  // The hold comes from the register that asserts the datapath reset, so
  // neither register samples the datapath while its clears are in flight,
  // a path that is not timed.
  always @(posedge clk) begin
    if (!snap_hold) begin
      entry_q <= pick;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q <= 1'b0;
    end else begin
      take_q <= pick_valid & busy_q & ~snap_hold;
    end
  end

  // ==========================================================================
  // Decimation and entry counter
  // ==========================================================================
  reg  [DT_CTL_DECIM_W-1:0] decim_q;
  reg  [DT_CTL_SNAP_AW-1:0] addr_q;
  reg                       done_q;
  reg                       triggered_q;
  reg  [DT_CTL_SNAP_AW-2:0] post_q;
  reg  [DT_CTL_SNAP_AW-1:0] first_q;
  wire [DT_CTL_DECIM_W-1:0] decim_mask;
  wire                      store;
  wire                      last;

  // A loss-of-lock capture writes the memory as a ring until the trigger
  // and then fills its second half, so that half the entries precede it.
  assign decim_mask = ~({DT_CTL_DECIM_W{1'b1}} << snap_decim);
  assign store      = take_q & busy_q & ((decim_q & decim_mask) == {DT_CTL_DECIM_W{1'b0}});
  assign last       = store & (snap_on_lost ? triggered_q & (&post_q) : &addr_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q      <= 1'b0;
      done_q      <= 1'b0;
      decim_q     <= {DT_CTL_DECIM_W{1'b0}};
      addr_q      <= {DT_CTL_SNAP_AW{1'b0}};
      triggered_q <= 1'b0;
      post_q      <= {(DT_CTL_SNAP_AW - 1) {1'b0}};
      first_q     <= {DT_CTL_SNAP_AW{1'b0}};
    end else if (snap_start) begin
      busy_q      <= 1'b1;
      done_q      <= 1'b0;
      decim_q     <= {DT_CTL_DECIM_W{1'b0}};
      addr_q      <= {DT_CTL_SNAP_AW{1'b0}};
      triggered_q <= 1'b0;
      post_q      <= {(DT_CTL_SNAP_AW - 1) {1'b0}};
      first_q     <= {DT_CTL_SNAP_AW{1'b0}};
    end else begin
      if (busy_q && snap_on_lost && snap_lost_evt) begin
        triggered_q <= 1'b1;
      end
      if (store && triggered_q) begin
        post_q <= post_q + 1'b1;
      end
      if (take_q && busy_q) begin
        decim_q <= decim_q + 1'b1;
      end
      if (store) begin
        addr_q <= addr_q + 1'b1;
      end
      if (last) begin
        busy_q  <= 1'b0;
        done_q  <= 1'b1;
        first_q <= snap_on_lost ? addr_q + 1'b1 : {DT_CTL_SNAP_AW{1'b0}};
      end
    end
  end

  assign snap_busy     = busy_q;
  assign snap_done     = done_q;
  assign snap_triggered = triggered_q;
  assign snap_first    = first_q;
  assign snap_evt_done = last;

  // ==========================================================================
  // Memory, written by the capture and read by APB only while idle
  // ==========================================================================
  dt_ram_1p #(
      .WIDTH(32),
      .DEPTH(DT_SNAP_DEPTH)
  ) u_ram (
      .clk      (clk),
      .ram_en   (store | snap_rd_en),
      .ram_we   (store),
      .ram_addr (busy_q ? addr_q : snap_rd_addr),
      .ram_wdata(entry_q),
      .ram_rdata(snap_rd_data)
  );

endmodule
