// ============================================================================
// dt_dmap_chk.sv : bound assertions for dt_dmap and its stream
// ============================================================================
module dt_dmap_chk #(
    parameter integer P = 64,
    parameter integer FRAME_LEN = 8192,
    parameter integer TRAIN_LEN = 64,
    parameter integer PILOT_GAP = 32
) (
    input wire clk,
    input wire rst_n,
    input wire cpr_valid,
    input wire [$clog2(FRAME_LEN/P)+$clog2(P):0] cpr_tag,
    input wire m_axis_tvalid,
    input wire m_axis_tready,
    input wire [2*P*4*5-1:0] m_axis_tdata,
    input wire [3+$clog2(P)+1+48-1:0] m_axis_tuser,
    input wire m_axis_tlast,
    input wire ctl_drop_clear,
    input wire ctl_llr_en,
    input wire dmap_sf_open,
    input wire [15:0] dmap_drop_count,
    input wire dmap_drop_evt
);
  `include "dt_params.vh"
  `include "dt_cpr.vh"
  `include "dt_dmap.vh"

  // The marker leaves this many clocks after the word with index 0 enters,
  // plus one for a late start lane. With the upstream latencies this is
  // DMAP_LAT_ADC_MARKER from the ADC word that held training symbol 0.
  localparam integer MARKER_BASE = DMAP_FIRST_WORD + 1 + 2 + DT_LAT_DMAP;

  reg [31:0] age;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) age <= 32'd0;
    else if (age < 32'd1000) age <= age + 32'd1;
  end

  wire sof = m_axis_tuser[DT_TUSER_SOF];
  wire abort = m_axis_tuser[DT_TUSER_ABORT];
  wire [DT_CNT_W-1:0] count = m_axis_tuser[DT_TUSER_CNT_LSB+:DT_CNT_W];
  wire [DT_TS_W-1:0] stamp = m_axis_tuser[DT_TUSER_TS_LSB+:DT_TS_W];
  wire stamped = m_axis_tuser[DT_TUSER_TS_VALID];

  // ==========================================================================
  // AXI4-Stream invariants
  // ==========================================================================
  a_last_on_beat :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tlast |-> m_axis_tvalid);

  a_abort_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && abort |-> m_axis_tlast && count == 0 && !sof && m_axis_tdata == 0);

  a_stamp_on_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !(sof && stamped) |-> stamp == 0 && !(stamped && !sof));


  a_marker_closed :
  assert property (@(posedge clk) disable iff (!rst_n) age > 1 && m_axis_tvalid && sof |-> !$past(
      dmap_sf_open
  ));

  a_beat_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      age > 1 && m_axis_tvalid && !sof && !abort |-> $past(
      dmap_sf_open
  ));

  // After an abort only a marker may open the stream again
  reg aborted;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) aborted <= 1'b0;
    else if (m_axis_tvalid && abort) aborted <= 1'b1;
    else if (m_axis_tvalid && sof) aborted <= 1'b0;
  end

  a_quiet_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) aborted && m_axis_tvalid |-> sof);

  // A marker needs LLRs enabled from its aligned word 0 to its own aligned
  // word, which is DT_LAT_DMAP clocks before the beat.
  reg [7:0] enabled_run;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) enabled_run <= 8'd0;
    else if (!ctl_llr_en) enabled_run <= 8'd0;
    else if (enabled_run != 8'hFF) enabled_run <= enabled_run + 8'd1;
  end

  a_marker_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      age > DT_LAT_DMAP && m_axis_tvalid && sof |-> $past(
      enabled_run, DT_LAT_DMAP - 1
  ) > 8'(DMAP_FIRST_WORD));

  // LLRs saturate symmetrically, so -16 never appears
  function automatic logic llr_in_range(input logic [2*P*4*5-1:0] data);
    llr_in_range = 1'b1;
    for (int n = 0; n < 2 * P * 4; n++) begin
      if (data[n*5+:5] == 5'b10000) llr_in_range = 1'b0;
    end
  endfunction

  a_llr_range :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> llr_in_range(
      m_axis_tdata
  ));

  // ==========================================================================
  // Drops
  // ==========================================================================
  a_drop_event :
  assert property (@(posedge clk) disable iff (!rst_n) age > 1 |-> dmap_drop_evt == $past(
      m_axis_tvalid && !m_axis_tready
  ));

  a_drop_count_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) age > 1 && !$past(
      ctl_drop_clear
  ) |-> dmap_drop_count >= $past(
      dmap_drop_count
  ));

  // ==========================================================================
  // Marker latency
  // ==========================================================================
  function automatic integer late_lane(input integer lane);
    integer shifted;
    begin
      shifted   = 2 * lane - DT_GRID_DLY_SMP + 2 * P * DMAP_GRID_WORDS;
      late_lane = shifted / (2 * P);
    end
  endfunction

  wire tag_valid = cpr_valid && cpr_tag[DT_TAG_VLD_BIT];
  wire start_word = tag_valid && cpr_tag[DT_TAG_IDX_LSB+:DT_WIDX_W] == 0;
  wire start_late = late_lane(32'(cpr_tag[DT_TAG_LANE_LSB+:DT_LANE_W])) != 0;

  a_marker_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      age > MARKER_BASE + 1 && m_axis_tvalid && sof
      |-> $past(
      start_word && !start_late, MARKER_BASE
  ) || $past(
      start_word && start_late, MARKER_BASE + 1
  ));

endmodule

// ============================================================================
// One noise estimate at a time
// ============================================================================
module dt_dmap_scale_chk (
    input wire clk,
    input wire rst_n,
    input wire start_estimate,
    input wire [2:0] engine
);
  a_estimate_done :
  assert property (@(posedge clk) disable iff (!rst_n) start_estimate |-> engine == 3'd0);
endmodule

bind dt_dmap dt_dmap_chk #(
    .P        (P),
    .FRAME_LEN(FRAME_LEN),
    .TRAIN_LEN(TRAIN_LEN),
    .PILOT_GAP(PILOT_GAP)
) u_dt_dmap_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cpr_valid      (cpr_valid),
    .cpr_tag        (cpr_tag),
    .m_axis_tvalid  (m_axis_tvalid),
    .m_axis_tready  (m_axis_tready),
    .m_axis_tdata   (m_axis_tdata),
    .m_axis_tuser   (m_axis_tuser),
    .m_axis_tlast   (m_axis_tlast),
    .ctl_drop_clear (ctl_drop_clear),
    .ctl_llr_en     (ctl_llr_en),
    .dmap_sf_open   (dmap_sf_open),
    .dmap_drop_count(dmap_drop_count),
    .dmap_drop_evt  (dmap_drop_evt)
);

bind dt_dmap_scale dt_dmap_scale_chk u_dt_dmap_scale_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .start_estimate(start_estimate),
    .engine        (engine)
);
