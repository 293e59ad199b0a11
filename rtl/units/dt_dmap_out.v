// ============================================================================
// dt_dmap_out.v : LLR stream gating, abort beats and drop count
// ============================================================================
module dt_dmap_out (
    clk,
    rst_n,
    beat_valid,
    beat_first,
    beat_marker,
    beat_last,
    beat_count,
    beat_data,
    fsync_ts,
    fsync_ts_valid,
    ctl_llr_en,
    ctl_drop_clear,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tuser,
    m_axis_tlast,
    dmap_sf_open,
    dmap_drop_count,
    dmap_drop_evt
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"

  input wire clk;
  input wire rst_n;
  input wire beat_valid;
  input wire beat_first;
  input wire beat_marker;
  input wire beat_last;
  input wire [DT_CNT_W-1:0] beat_count;
  input wire [DT_TDATA_W-1:0] beat_data;
  input wire [DT_TS_W-1:0] fsync_ts;
  input wire fsync_ts_valid;
  input wire ctl_llr_en;
  input wire ctl_drop_clear;
  output reg m_axis_tvalid;
  input wire m_axis_tready;
  output reg [DT_TDATA_W-1:0] m_axis_tdata;
  output reg [DT_TUSER_W-1:0] m_axis_tuser;
  output reg m_axis_tlast;
  output reg dmap_sf_open;
  output reg [DT_CNT16_W-1:0] dmap_drop_count;
  output reg dmap_drop_evt;

  // ==========================================================================
  // Timestamp of the latest training
  // ==========================================================================
  // A timestamp belongs to the first marker after it. Every marker uses it
  // up, sent or not, so a superframe whose training gave none is never sent
  // with the one before.
  reg [DT_TS_W-1:0] timestamp;
  reg               fresh;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timestamp <= {DT_TS_W{1'b0}};
      fresh     <= 1'b0;
    end else if (fsync_ts_valid) begin
      timestamp <= fsync_ts;
      fresh     <= 1'b1;
    end else if (beat_valid && beat_marker) begin
      fresh <= 1'b0;
    end
  end

  // ==========================================================================
  // Beat selection
  // ==========================================================================
  wire abort = dmap_sf_open && !ctl_llr_en;
  wire start = beat_valid && beat_first && ctl_llr_en;
  wire carry_on = beat_valid && !beat_first && dmap_sf_open && ctl_llr_en;
  wire send = start || carry_on;

  reg [DT_TUSER_W-1:0] user_next;

  always @(*) begin
    user_next = {DT_TUSER_W{1'b0}};
    if (abort) begin
      user_next[DT_TUSER_ABORT] = 1'b1;
    end else if (send) begin
      user_next[DT_TUSER_SOF] = start;
      user_next[DT_TUSER_CNT_LSB+:DT_CNT_W] = beat_count;
      if (start && fresh) begin
        user_next[DT_TUSER_TS_LSB+:DT_TS_W] = timestamp;
        user_next[DT_TUSER_TS_VALID] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_tvalid <= 1'b0;
      m_axis_tlast  <= 1'b0;
      m_axis_tuser  <= {DT_TUSER_W{1'b0}};
      dmap_sf_open  <= 1'b0;
    end else begin
      m_axis_tvalid <= abort || send;
      m_axis_tlast  <= abort || (send && beat_last);
      m_axis_tuser  <= user_next;
      if (abort) dmap_sf_open <= 1'b0;
      else if (send) dmap_sf_open <= !beat_last;
    end
  end

  always @(posedge clk) begin
    m_axis_tdata <= (send && !abort) ? beat_data : {DT_TDATA_W{1'b0}};
  end

  // ==========================================================================
  // Drops
  // ==========================================================================
  wire drop = m_axis_tvalid && !m_axis_tready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmap_drop_evt   <= 1'b0;
      dmap_drop_count <= {DT_CNT16_W{1'b0}};
    end else begin
      dmap_drop_evt <= drop;
      if (ctl_drop_clear) dmap_drop_count <= {DT_CNT16_W{1'b0}};
      else if (drop && !(&dmap_drop_count)) dmap_drop_count <= dmap_drop_count + 1'b1;
    end
  end

endmodule
