// ============================================================================
// dt_rx_chk.sv : top-level stream, APB and frame-tag checker
// ============================================================================
module dt_rx_chk (
    clk,
    rst_n,
    rst_sync_n,
    dp_rst_n,
    synth_freq,
    m_axis_tvalid,
    m_axis_tuser,
    m_axis_tlast,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    pstrb,
    pready,
    fsync_valid,
    fsync_tag,
    foe_valid,
    foe_tag,
    cpr_valid,
    cpr_tag
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire rst_sync_n;
  input wire dp_rst_n;
  input wire [DT_SYNTH_W-1:0] synth_freq;
  input wire m_axis_tvalid;
  input wire [DT_TUSER_W-1:0] m_axis_tuser;
  input wire m_axis_tlast;
  input wire [DT_APB_ADDR_W-1:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  input wire pready;
  input wire fsync_valid;
  input wire [DT_TAG_W-1:0] fsync_tag;
  input wire foe_valid;
  input wire [DT_TAG_W-1:0] foe_tag;
  input wire cpr_valid;
  input wire [DT_TAG_W-1:0] cpr_tag;

  // ==========================================================================
  // Decoded fields
  // ==========================================================================
  wire                 beat_sof = m_axis_tuser[DT_TUSER_SOF];
  wire                 beat_abort = m_axis_tuser[DT_TUSER_ABORT];
  wire [DT_CNT_W-1:0]  beat_count = m_axis_tuser[DT_TUSER_CNT_LSB+:DT_CNT_W];
  wire [DT_TS_W-1:0]   beat_ts = m_axis_tuser[DT_TUSER_TS_LSB+:DT_TS_W];
  wire                 beat_stamped = m_axis_tuser[DT_TUSER_TS_VALID];

  wire                 fsync_tag_vld = fsync_tag[DT_TAG_VLD_BIT];
  wire [DT_WIDX_W-1:0] fsync_idx = fsync_tag[DT_TAG_IDX_LSB+:DT_WIDX_W];
  wire [DT_LANE_W-1:0] fsync_lane = fsync_tag[DT_TAG_LANE_LSB+:DT_LANE_W];
  wire [DT_WIDX_W-1:0] fsync_idx_next =
      (fsync_idx == DT_WIDX_W'(DT_NWORD - 1)) ? '0 : fsync_idx + 1'b1;

  // Random initial state leaves a flop with an asynchronous reset unreset
  // until the first clock edge, because no reset edge occurs at time 0, so
  // checking starts at the third edge of the simulation.
  reg [1:0] sim_edges;
  initial sim_edges = 2'd0;
  always @(posedge clk) if (sim_edges != 2'd3) sim_edges <= sim_edges + 2'd1;
  wire checking = (sim_edges == 2'd3);

  // Clocks since the datapath reset was released, saturating
  localparam integer AGE_MAX = DT_LAT_FOE + DT_LAT_CPR + 4;
  reg [7:0] dp_age;

  always @(posedge clk) begin
    if (!dp_rst_n) dp_age <= 8'd0;
    else if (dp_age < 8'(AGE_MAX)) dp_age <= dp_age + 8'd1;
  end

  wire foe_settled = dp_age > 8'(DT_LAT_FOE);
  wire cpr_settled = dp_age > 8'(DT_LAT_FOE + DT_LAT_CPR);

  // ==========================================================================
  // Resets
  // ==========================================================================
  axis_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!checking) !dp_rst_n |-> !m_axis_tvalid)
  else $error("m_axis_tvalid high during a datapath reset");

  synth_zero_in_reset :
  assert property (@(posedge clk) disable iff (!checking) !dp_rst_n |-> synth_freq == '0)
  else $error("synth_freq %h during a datapath reset", synth_freq);

  apb_stalled_in_reset :
  assert property (@(posedge clk) disable iff (!checking) !rst_sync_n |-> !pready)
  else $error("pready high while the register file is in reset");

  // ==========================================================================
  // AXI4-Stream beats
  // ==========================================================================
  abort_beat_format :
  assert property (@(posedge clk) disable iff (!dp_rst_n || !checking)
      m_axis_tvalid && beat_abort |-> m_axis_tlast && !beat_sof && beat_count == '0)
  else $error("abort beat with tlast %0d sof %0d count %0d", m_axis_tlast, beat_sof, beat_count);

  beat_count_range :
  assert property (@(posedge clk) disable iff (!dp_rst_n || !checking)
      m_axis_tvalid && !beat_abort |-> beat_count != '0 && beat_count <= DT_CNT_W'(P))
  else $error("beat count %0d", beat_count);

  timestamp_on_marker_only :
  assert property (@(posedge clk) disable iff (!dp_rst_n || !checking)
      m_axis_tvalid && !(beat_sof && beat_stamped) |-> beat_ts == '0 && !(beat_stamped && !beat_sof))
  else $error("timestamp %h with TS_VALID %0d on SOF %0d", beat_ts, beat_stamped, beat_sof);

  // ==========================================================================
  // APB4 transfers
  // ==========================================================================
  apb_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n || !checking)
      psel && !penable |=> psel && penable)
  else $error("APB setup phase not followed by an access phase");

  apb_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n || !checking)
      penable |-> psel)
  else $error("penable without psel");

  apb_stable_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n || !checking)
      psel && penable && !pready |=> psel && penable && $stable(paddr) && $stable(pwrite)
      && $stable(pwdata) && $stable(pstrb))
  else $error("APB request changed during wait states");

  // ==========================================================================
  // Frame tags
  // ==========================================================================
  foe_valid_latency :
  assert property (@(posedge clk) disable iff (!dp_rst_n || !checking)
      foe_settled |-> foe_valid == $past(fsync_valid, DT_LAT_FOE))
  else $error("foe_valid does not follow fsync_valid by %0d clocks", DT_LAT_FOE);

  foe_tag_latency :
  assert property (@(posedge clk) disable iff (!dp_rst_n || !checking)
      foe_settled && foe_valid |-> foe_tag == $past(fsync_tag, DT_LAT_FOE))
  else $error("foe_tag %h does not follow fsync_tag", foe_tag);

  cpr_valid_latency :
  assert property (@(posedge clk) disable iff (!dp_rst_n || !checking)
      cpr_settled |-> cpr_valid == $past(foe_valid, DT_LAT_CPR))
  else $error("cpr_valid does not follow foe_valid by %0d clocks", DT_LAT_CPR);

  cpr_tag_latency :
  assert property (@(posedge clk) disable iff (!dp_rst_n || !checking)
      cpr_settled && cpr_valid |-> cpr_tag == $past(foe_tag, DT_LAT_CPR))
  else $error("cpr_tag %h does not follow foe_tag", cpr_tag);

  tag_index_range :
  assert property (@(posedge clk) disable iff (!dp_rst_n || !checking)
      fsync_valid && fsync_tag_vld |-> {1'b0, fsync_idx} < (DT_WIDX_W + 1)'(DT_NWORD))
  else $error("frame tag index %0d", fsync_idx);

  tag_index_counts :
  assert property (@(posedge clk) disable iff (!dp_rst_n || !checking)
      fsync_valid && fsync_tag_vld && $past(fsync_valid) && $past(fsync_tag_vld)
      |-> fsync_idx == $past(fsync_idx_next) && fsync_lane == $past(fsync_lane))
  else $error("frame tag %h does not follow %h", fsync_tag, $past(fsync_tag));

endmodule

bind dt_rx dt_rx_chk #(
    .P        (P),
    .FRAME_LEN(FRAME_LEN),
    .TRAIN_LEN(TRAIN_LEN),
    .PILOT_GAP(PILOT_GAP)
) u_rx_chk (
    .*
);
