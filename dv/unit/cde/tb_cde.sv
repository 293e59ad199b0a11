// ============================================================================
// tb_cde.sv : file-driven harness for dt_cde
// ============================================================================
module tb_cde;
  parameter integer P = 4;
  parameter integer FRAME_LEN = 256;
  parameter integer TRAIN_LEN = 16;
  parameter integer PILOT_GAP = 8;
  `include "dt_params.vh"

  localparam integer WATCHDOG = 200000;

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  logic                     cdc_edge_valid;
  logic [DT_EDGE_BUS_W-1:0] cdc_raw_edge;
  logic                     ctl_cde_start;
  logic [              3:0] ctl_cde_blocks;
  logic [              7:0] ctl_cde_flat_ratio;
  wire                      cde_busy;
  wire                      cde_done;
  wire                      cde_fail;
  wire  [      DT_CD_W-1:0] cde_cd_value;

  dt_cde #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cdc_edge_valid    (cdc_edge_valid),
      .cdc_raw_edge      (cdc_raw_edge),
      .ctl_cde_start     (ctl_cde_start),
      .ctl_cde_blocks    (ctl_cde_blocks),
      .ctl_cde_flat_ratio(ctl_cde_flat_ratio),
      .cde_busy          (cde_busy),
      .cde_done          (cde_done),
      .cde_fail          (cde_fail),
      .cde_cd_value      (cde_cd_value)
  );

  always #5 clk = ~clk;

  string  in_name;
  string  out_name;
  integer fin;
  integer fout;
  integer code;
  string  line;
  integer cycle;
  logic   valid_in;
  logic   start_in;
  logic   rst_in;

  // ---- Stimulus lines ------------------------------------------------------------
  // One line per clock: reset, start, blocks, ratio, valid and the edge word.
  // The outputs written with a line are those sampled at the same clock edge.
  initial begin
    if (!$value$plusargs("in=%s", in_name)) $fatal(1, "tb_cde: +in= missing");
    if (!$value$plusargs("out=%s", out_name)) $fatal(1, "tb_cde: +out= missing");
    fin = $fopen(in_name, "r");
    if (fin == 0) $fatal(1, "tb_cde: cannot open %s", in_name);
    fout = $fopen(out_name, "w");
    if (fout == 0) $fatal(1, "tb_cde: cannot open %s", out_name);

    cdc_edge_valid     = 1'b0;
    cdc_raw_edge       = '0;
    ctl_cde_start      = 1'b0;
    ctl_cde_blocks     = 4'd0;
    ctl_cde_flat_ratio = 8'd0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    cycle = 0;
    while (cycle < WATCHDOG) begin
      if ($fgets(line, fin) == 0) break;
      code = $sscanf(line, "%h %h %h %h %h %h", rst_in, start_in, ctl_cde_blocks, ctl_cde_flat_ratio,
                     valid_in, cdc_raw_edge);
      if (code != 6) $fatal(1, "tb_cde: bad stimulus line %0d", cycle);
      rst_n          = ~rst_in;
      ctl_cde_start  = start_in;
      cdc_edge_valid = valid_in;
      $fwrite(fout, "%0d %h %h %h %h\n", cycle, cde_busy, cde_done, cde_fail, cde_cd_value);
      @(negedge clk);
      cycle = cycle + 1;
    end
    if (cycle >= WATCHDOG) $fatal(1, "tb_cde: cycle watchdog");
    $fclose(fout);
    $finish;
  end

endmodule
