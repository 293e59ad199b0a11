// ============================================================================
// tb_foe.sv : file-driven harness for dt_foe
// ============================================================================
module tb_foe;
  parameter integer P = 4;
  parameter integer FRAME_LEN = 256;
  parameter integer TRAIN_LEN = 16;
  parameter integer PILOT_GAP = 8;
  `include "dt_params.vh"

  localparam integer WATCHDOG = 200000;

  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;

  // ==========================================================================
  // Driven inputs
  // ==========================================================================
  logic                       fsync_valid;
  logic [   DT_SYM_BUS_W-1:0] fsync_x;
  logic [   DT_SYM_BUS_W-1:0] fsync_y;
  logic [       DT_TAG_W-1:0] fsync_tag;
  logic                       fsync_lagged;
  logic                       ctl_foe_en;
  logic                       ctl_foe_pll_en;

  // ==========================================================================
  // Recorded outputs
  // ==========================================================================
  wire  [       DT_NCO_W-1:0] foe_nco_freq;
  wire                        foe_coarse_done;
  wire                        foe_lock;

  // ==========================================================================
  // Outputs left open
  // ==========================================================================
  wire                        foe_valid;
  wire  [   DT_SYM_BUS_W-1:0] foe_x;
  wire  [   DT_SYM_BUS_W-1:0] foe_y;
  wire  [       DT_TAG_W-1:0] foe_tag;
  wire  [DT_PHASOR_BUS_W-1:0] foe_phasor;

  dt_foe #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .fsync_valid    (fsync_valid),
      .fsync_x        (fsync_x),
      .fsync_y        (fsync_y),
      .fsync_tag      (fsync_tag),
      .cpr_pilot_valid(1'b0),
      .cpr_pilot_err  ({DT_PERR_BUS_W{1'b0}}),
      .fsync_lagged   (fsync_lagged),
      .ctl_foe_en     (ctl_foe_en),
      .ctl_foe_pll_en (ctl_foe_pll_en),
      .ctl_foe_kp     (4'd6),
      .ctl_foe_ki     (4'd4),
      .foe_valid      (foe_valid),
      .foe_x          (foe_x),
      .foe_y          (foe_y),
      .foe_tag        (foe_tag),
      .foe_phasor     (foe_phasor),
      .foe_nco_freq   (foe_nco_freq),
      .foe_coarse_done(foe_coarse_done),
      .foe_lock       (foe_lock)
  );

  always #5 clk = ~clk;

  // ==========================================================================
  // Stimulus in, one line per clock; outputs out, one line per clock
  // ==========================================================================
  // A line is applied just after a falling edge and the outputs are recorded
  // 2 time units later, so a line and its row describe the same clock.
  string  in_name;
  string  out_name;
  integer fin;
  integer fout;
  integer code;
  string  line;
  integer cycle;

  initial begin
    if (!$value$plusargs("in=%s", in_name)) $fatal(1, "tb_foe: +in= missing");
    if (!$value$plusargs("out=%s", out_name)) $fatal(1, "tb_foe: +out= missing");
    fin = $fopen(in_name, "r");
    if (fin == 0) $fatal(1, "tb_foe: cannot open %s", in_name);
    fout = $fopen(out_name, "w");
    if (fout == 0) $fatal(1, "tb_foe: cannot open %s", out_name);

    fsync_valid    = 1'b0;
    fsync_x        = '0;
    fsync_y        = '0;
    fsync_tag      = '0;
    fsync_lagged   = 1'b0;
    ctl_foe_en     = 1'b0;
    ctl_foe_pll_en = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    cycle = 0;
    while (cycle < WATCHDOG) begin
      if ($fgets(line, fin) == 0) break;
      code = $sscanf(line, "%h %h %h %h %h %h %h", fsync_valid, fsync_lagged, ctl_foe_en,
                     ctl_foe_pll_en, fsync_tag, fsync_x, fsync_y);
      if (code != 7) $fatal(1, "tb_foe: bad stimulus line %0d", cycle);
      #2;
      $fwrite(fout, "%0d %h %h %h\n", cycle, foe_coarse_done, foe_lock, foe_nco_freq);
      @(negedge clk);
      cycle = cycle + 1;
    end
    if (cycle >= WATCHDOG) $fatal(1, "tb_foe: cycle watchdog");
    $fclose(fout);
    $finish;
  end

endmodule
