// ============================================================================
// tb_cpr.sv : file-driven harness for dt_cpr
// ============================================================================
module tb_cpr;
  parameter integer P = 8;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_cpr.vh"

  localparam integer WATCHDOG = 100000;

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  logic                     foe_valid;
  logic [ DT_SYM_BUS_W-1:0] foe_x;
  logic [ DT_SYM_BUS_W-1:0] foe_y;
  logic [     DT_TAG_W-1:0] foe_tag;
  logic [              3:0] fsync_quad;
  logic                     fsync_quad_valid;
  logic                     ctl_mod16;
  logic                     ctl_cpr_en;
  logic [CPR_LEVEL_W-1:0]   ctl_eq_dd_level;
  wire                      cpr_valid;
  wire  [ DT_SYM_BUS_W-1:0] cpr_x;
  wire  [ DT_SYM_BUS_W-1:0] cpr_y;
  wire  [     DT_TAG_W-1:0] cpr_tag;
  wire                      cpr_eq_valid;
  wire  [ DT_TPI_BUS_W-1:0] cpr_test_phase;
  wire  [DT_DERR_BUS_W-1:0] cpr_dec_err;
  wire                      cpr_pilot_valid;
  wire  [DT_PERR_BUS_W-1:0] cpr_pilot_err;
  wire                      cpr_lock;
  wire  [             15:0] cpr_slip_count;
  wire  [             15:0] cpr_err_power_x;
  wire  [             15:0] cpr_err_power_y;

  dt_cpr #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .foe_valid       (foe_valid),
      .foe_x           (foe_x),
      .foe_y           (foe_y),
      .foe_tag         (foe_tag),
      .fsync_quad      (fsync_quad),
      .fsync_quad_valid(fsync_quad_valid),
      .ctl_mod16       (ctl_mod16),
      .ctl_cpr_en      (ctl_cpr_en),
      .ctl_eq_dd_level (ctl_eq_dd_level),
      .cpr_valid       (cpr_valid),
      .cpr_x           (cpr_x),
      .cpr_y           (cpr_y),
      .cpr_tag         (cpr_tag),
      .cpr_eq_valid    (cpr_eq_valid),
      .cpr_test_phase  (cpr_test_phase),
      .cpr_dec_err     (cpr_dec_err),
      .cpr_pilot_valid (cpr_pilot_valid),
      .cpr_pilot_err   (cpr_pilot_err),
      .cpr_lock        (cpr_lock),
      .cpr_slip_count  (cpr_slip_count),
      .cpr_err_power_x (cpr_err_power_x),
      .cpr_err_power_y (cpr_err_power_y)
  );

  always #5 clk = ~clk;

  // ==========================================================================
  // Stimulus in, one line per clock; outputs out, one line per clock
  // ==========================================================================
  string  in_name;
  string  out_name;
  integer fin;
  integer fout;
  integer code;
  string  line;
  integer cycle;
  logic   valid_in;
  logic   quad_valid_in;
  logic   mod16_in;
  logic   en_in;
  logic   rst_in;

  initial begin
    if (!$value$plusargs("in=%s", in_name)) $fatal(1, "tb_cpr: +in= missing");
    if (!$value$plusargs("out=%s", out_name)) $fatal(1, "tb_cpr: +out= missing");
    fin = $fopen(in_name, "r");
    if (fin == 0) $fatal(1, "tb_cpr: cannot open %s", in_name);
    fout = $fopen(out_name, "w");
    if (fout == 0) $fatal(1, "tb_cpr: cannot open %s", out_name);

    foe_valid        = 1'b0;
    foe_x            = '0;
    foe_y            = '0;
    foe_tag          = '0;
    fsync_quad       = '0;
    fsync_quad_valid = 1'b0;
    ctl_mod16        = 1'b0;
    ctl_cpr_en       = 1'b0;
    ctl_eq_dd_level  = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    cycle = 0;
    while (cycle < WATCHDOG) begin
      if ($fgets(line, fin) == 0) break;

      // Outputs of this clock first, then the inputs sampled at its end
      $fwrite(fout, "%0d %h %h %h %h %h %h %h %h %h %h %h %h %h\n", cycle, cpr_valid, cpr_x,
              cpr_y, cpr_tag, cpr_eq_valid, cpr_test_phase, cpr_dec_err, cpr_pilot_valid,
              cpr_pilot_err, cpr_lock, cpr_slip_count, cpr_err_power_x, cpr_err_power_y);
      code = $sscanf(
          line,
          "%h %h %h %h %h %h %h %h %h %h",
          valid_in,
          foe_x,
          foe_y,
          foe_tag,
          fsync_quad,
          quad_valid_in,
          mod16_in,
          en_in,
          ctl_eq_dd_level,
          rst_in
      );
      if (code != 10) $fatal(1, "tb_cpr: bad stimulus line %0d", cycle);
      rst_n            = ~rst_in;
      foe_valid        = valid_in;
      fsync_quad_valid = quad_valid_in;
      ctl_mod16        = mod16_in;
      ctl_cpr_en       = en_in;
      @(negedge clk);
      cycle = cycle + 1;
    end
    if (cycle >= WATCHDOG) $fatal(1, "tb_cpr: cycle watchdog");
    $fclose(fout);
    $finish;
  end

endmodule
