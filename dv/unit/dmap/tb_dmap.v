// ============================================================================
// tb_dmap.v : file-driven harness for dt_dmap
// ============================================================================
`timescale 1ns / 1ps

module tb_dmap;
  parameter integer P = 4;
  parameter integer FRAME_LEN = 256;
  parameter integer TRAIN_LEN = 16;
  parameter integer PILOT_GAP = 8;
  `include "dt_params.vh"
  `include "dt_cpr.vh"
  `include "dt_dmap.vh"

  localparam integer WATCHDOG   = 100000;
  localparam integer RESET_CLKS = 4;

  reg                     clk = 1'b0;
  reg                     rst_n = 1'b0;
  reg                     cpr_valid;
  reg  [DT_SYM_BUS_W-1:0] cpr_x;
  reg  [DT_SYM_BUS_W-1:0] cpr_y;
  reg  [    DT_TAG_W-1:0] cpr_tag;
  reg  [     DT_TS_W-1:0] fsync_ts;
  reg                     fsync_ts_valid;
  reg                     ctl_llr_en;
  reg                     ctl_mod16;
  reg                     ctl_drop_clear;
  reg                     m_axis_tready;
  wire                    m_axis_tvalid;
  wire [  DT_TDATA_W-1:0] m_axis_tdata;
  wire [  DT_TUSER_W-1:0] m_axis_tuser;
  wire                    m_axis_tlast;
  wire                    dmap_sf_open;
  wire [  DT_CNT16_W-1:0] dmap_drop_count;
  wire                    dmap_drop_evt;
  wire [  DT_CNT16_W-1:0] dmap_noise_var_x;
  wire [  DT_CNT16_W-1:0] dmap_noise_var_y;
  wire [  DMAP_AMP_W-1:0] dmap_amp_x;
  wire [  DMAP_AMP_W-1:0] dmap_amp_y;
  wire [  DT_CNT16_W-1:0] dmap_pilot_err_x;
  wire [  DT_CNT16_W-1:0] dmap_pilot_err_y;

  dt_dmap #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cpr_valid       (cpr_valid),
      .cpr_x           (cpr_x),
      .cpr_y           (cpr_y),
      .cpr_tag         (cpr_tag),
      .fsync_ts        (fsync_ts),
      .fsync_ts_valid  (fsync_ts_valid),
      .ctl_llr_en      (ctl_llr_en),
      .ctl_mod16       (ctl_mod16),
      .ctl_drop_clear  (ctl_drop_clear),
      .m_axis_tvalid   (m_axis_tvalid),
      .m_axis_tready   (m_axis_tready),
      .m_axis_tdata    (m_axis_tdata),
      .m_axis_tuser    (m_axis_tuser),
      .m_axis_tlast    (m_axis_tlast),
      .dmap_sf_open    (dmap_sf_open),
      .dmap_drop_count (dmap_drop_count),
      .dmap_drop_evt   (dmap_drop_evt),
      .dmap_noise_var_x(dmap_noise_var_x),
      .dmap_noise_var_y(dmap_noise_var_y),
      .dmap_amp_x      (dmap_amp_x),
      .dmap_amp_y      (dmap_amp_y),
      .dmap_pilot_err_x(dmap_pilot_err_x),
      .dmap_pilot_err_y(dmap_pilot_err_y)
  );

  always #5 clk = ~clk;

  // ==========================================================================
  // Stimulus in, one line per clock; outputs out, one row per clock
  // ==========================================================================
  reg     [       8*512-1:0] in_name;
  reg     [       8*512-1:0] out_name;
  integer                    fin;
  integer                    fout;
  integer                    code;
  integer                    cycle;
  reg                        valid_in;
  reg     [DT_SYM_BUS_W-1:0] x_in;
  reg     [DT_SYM_BUS_W-1:0] y_in;
  reg     [    DT_TAG_W-1:0] tag_in;
  reg     [     DT_TS_W-1:0] ts_in;
  reg                        ts_valid_in;
  reg                        llr_en_in;
  reg                        mod16_in;
  reg                        clear_in;
  reg                        ready_in;

  initial begin
    if (!$value$plusargs("in=%s", in_name)) begin
      $display("tb_dmap: error: +in= missing");
      $finish;
    end
    if (!$value$plusargs("out=%s", out_name)) begin
      $display("tb_dmap: error: +out= missing");
      $finish;
    end
    fin = $fopen(in_name, "r");
    fout = $fopen(out_name, "w");
    if (fin == 0 || fout == 0) begin
      $display("tb_dmap: error: cannot open the stimulus or response file");
      $finish;
    end

    // Reset from the simulator's unknown start
    cpr_valid      = 1'b0;
    cpr_x          = {DT_SYM_BUS_W{1'b0}};
    cpr_y          = {DT_SYM_BUS_W{1'b0}};
    cpr_tag        = {DT_TAG_W{1'b0}};
    fsync_ts       = {DT_TS_W{1'b0}};
    fsync_ts_valid = 1'b0;
    ctl_llr_en     = 1'b0;
    ctl_mod16      = 1'b0;
    ctl_drop_clear = 1'b0;
    m_axis_tready  = 1'b1;
    repeat (RESET_CLKS) @(negedge clk);
    rst_n = 1'b1;

    // Outputs of this clock first, then the inputs that its rising edge takes
    cycle = 0;
    while (cycle < WATCHDOG) begin
      code = $fscanf(fin, "%h %h %h %h %h %h %h %h %h %h\n", valid_in, x_in, y_in, tag_in, ts_in,
                     ts_valid_in, llr_en_in, mod16_in, clear_in, ready_in);
      if (code <= 0) begin
        $fclose(fout);
        $finish;
      end
      if (code != 10) begin
        $display("tb_dmap: error: bad stimulus line %0d", cycle);
        $finish;
      end

      $fwrite(fout, "%0d %b %h %b", cycle, m_axis_tvalid, dmap_drop_count, dmap_drop_evt);
      if (m_axis_tvalid !== 1'b0)
        $fwrite(fout, " %h %h %b", m_axis_tdata, m_axis_tuser, m_axis_tlast);
      $fwrite(fout, "\n");

      cpr_valid      = valid_in;
      cpr_x          = x_in;
      cpr_y          = y_in;
      cpr_tag        = tag_in;
      fsync_ts       = ts_in;
      fsync_ts_valid = ts_valid_in;
      ctl_llr_en     = llr_en_in;
      ctl_mod16      = mod16_in;
      ctl_drop_clear = clear_in;
      m_axis_tready  = ready_in;
      @(negedge clk);
      cycle = cycle + 1;
    end
    $display("tb_dmap: error: cycle watchdog at %0d", cycle);
    $finish;
  end

endmodule
