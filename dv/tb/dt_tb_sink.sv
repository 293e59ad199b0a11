// ============================================================================
// dt_tb_sink.sv : FEC sink with superframe framing checks
// ============================================================================
module dt_tb_sink #(
    parameter integer P = 64,
    parameter integer FRAME_LEN = 8192,
    parameter integer TRAIN_LEN = 64,
    parameter integer PILOT_GAP = 32,
    parameter integer TUSER_W = 58
) (
    input logic        clk,
    input logic        active,
    input logic        hard_reset,
    input longint      cycle,
    input logic        m_axis_tvalid,
    input logic        m_axis_tready,
    input logic [TUSER_W-1:0] m_axis_tuser,
    input logic        m_axis_tlast
);
  `include "dt_params.vh"

  // ==========================================================================
  // Expected beats of one superframe
  // ==========================================================================
  int beat_count[DT_NWORD];
  int n_beats;

  initial begin
    int count;
    int symbol;
    n_beats = 0;
    for (int word = 0; word < DT_NWORD; word++) begin
      count = 0;
      for (int lane = 0; lane < P; lane++) begin
        symbol = word * P + lane;
        if (symbol >= TRAIN_LEN && symbol % PILOT_GAP != 0) count++;
      end
      if (count > 0) begin
        beat_count[n_beats] = count;
        n_beats++;
      end
    end
  end

  // ==========================================================================
  // Framing state and counters
  // ==========================================================================
  int     beats;
  int     dropped;
  int     sofs;
  int     aborts;
  int     completed;
  int     errors;
  bit     open;
  int     beat_index;
  longint last_beat;
  longint last_sof;
  bit     sof_spacing_known;

  initial begin
    beats = 0;
    dropped = 0;
    sofs = 0;
    aborts = 0;
    completed = 0;
    errors = 0;
    open = 1'b0;
    beat_index = 0;
    last_beat = -1;
    last_sof = -1;
    sof_spacing_known = 1'b0;
  end

  function automatic void report(string message);
    errors++;
    $display("[%0d] ERROR sink: %s", cycle, message);
  endfunction

  wire                sof = m_axis_tuser[DT_TUSER_SOF];
  wire                abort = m_axis_tuser[DT_TUSER_ABORT];
  wire [DT_CNT_W-1:0] count = m_axis_tuser[DT_TUSER_CNT_LSB+:DT_CNT_W];
  wire                stamped = m_axis_tuser[DT_TUSER_TS_VALID];
  wire [ DT_TS_W-1:0] stamp = m_axis_tuser[DT_TUSER_TS_LSB+:DT_TS_W];

  // A hard reset also resets the FEC side, so an open superframe is dropped
  // without an abort beat.
  always @(posedge clk) begin
    if (hard_reset) begin
      open = 1'b0;
      sof_spacing_known = 1'b0;
    end else if (active && m_axis_tvalid) begin
      beats++;
      if (!m_axis_tready) dropped++;

      // Timestamp fields
      if ((!sof || abort) && (stamped || stamp != 0))
        report($sformatf("timestamp field %0d with TS_VALID %0d off a marker", stamp, stamped));
      if (sof && !stamped && stamp != 0)
        report($sformatf("marker without TS_VALID carries timestamp %0d", stamp));

      if (abort) begin
        aborts++;
        if (!open) report("abort beat with no superframe open");
        if (sof || !m_axis_tlast || count != 0)
          report($sformatf("abort beat with sof %0d tlast %0d count %0d", sof, m_axis_tlast,
                           count));
        open = 1'b0;
        sof_spacing_known = 1'b0;
      end else if (sof) begin
        sofs++;
        if (open) report($sformatf("marker after beat %0d of an open superframe", beat_index));
        // A later marker follows a re-acquisition and is not checked
        if (sof_spacing_known && cycle - last_sof != DT_NWORD && cycle - last_sof < 2 * DT_NWORD)
          report($sformatf("marker %0d clocks after the previous one, expected %0d",
                           cycle - last_sof, DT_NWORD));
        open = 1'b1;
        beat_index = 0;
        last_sof = cycle;
      end else begin
        if (!open) report("beat outside a superframe");
        else begin
          beat_index++;
          if (cycle != last_beat + 1)
            report($sformatf("beat %0d delayed by %0d clocks", beat_index,
                             cycle - last_beat - 1));
        end
      end

      if (open) begin
        if (beat_index >= n_beats) report($sformatf("beat %0d past the superframe", beat_index));
        else if (count != beat_count[beat_index])
          report($sformatf("beat %0d count %0d, expected %0d", beat_index, count,
                           beat_count[beat_index]));
        if (m_axis_tlast != (beat_index == n_beats - 1))
          report($sformatf("beat %0d tlast %0d", beat_index, m_axis_tlast));
        if (m_axis_tlast) begin
          open = 1'b0;
          completed++;
          sof_spacing_known = 1'b1;
        end
      end
      last_beat = cycle;
    end
  end

endmodule
