// ============================================================================
// tb_tr.sv : file-driven harness for dt_tr
// ============================================================================
module tb_tr;
  parameter integer P = 4;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_tr.vh"

  localparam integer WATCHDOG = 200000;

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  logic                     cdc_valid;
  logic [ DT_SMP_BUS_W-1:0] cdc_x;
  logic [ DT_SMP_BUS_W-1:0] cdc_y;
  logic                     cdc_edge_valid;
  logic [DT_EDGE_BUS_W-1:0] cdc_cmp_edge;
  logic [   DT_SYNTH_W-1:0] ctl_synth_base;
  logic                     ctl_tr_loop_en;
  logic [              3:0] ctl_tr_kp;
  logic [              3:0] ctl_tr_ki;
  logic [              5:0] ctl_tr_synth_lat;
  logic [    TR_RAIL_W-1:0] ctl_tr_rail;
  logic                     eqa_shift_req;
  logic                     eqa_shift_dir;
  wire                      tr_valid;
  wire  [ DT_SMP_BUS_W-1:0] tr_x;
  wire  [ DT_SMP_BUS_W-1:0] tr_y;
  wire  [  DT_TPHASE_W-1:0] tr_phase;
  wire                      tr_shift_ack;
  wire                      tr_shift_dir;
  wire  [     DT_CPX_W-1:0] tr_seam_x;
  wire  [     DT_CPX_W-1:0] tr_seam_y;
  wire                      tr_lock;
  wire  [   DT_SYNTH_W-1:0] synth_freq;

  dt_tr #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cdc_valid       (cdc_valid),
      .cdc_x           (cdc_x),
      .cdc_y           (cdc_y),
      .cdc_edge_valid  (cdc_edge_valid),
      .cdc_cmp_edge    (cdc_cmp_edge),
      .ctl_synth_base  (ctl_synth_base),
      .ctl_tr_loop_en  (ctl_tr_loop_en),
      .ctl_tr_kp       (ctl_tr_kp),
      .ctl_tr_ki       (ctl_tr_ki),
      .ctl_tr_synth_lat(ctl_tr_synth_lat),
      .ctl_tr_rail     (ctl_tr_rail),
      .eqa_shift_req   (eqa_shift_req),
      .eqa_shift_dir   (eqa_shift_dir),
      .tr_valid        (tr_valid),
      .tr_x            (tr_x),
      .tr_y            (tr_y),
      .tr_phase        (tr_phase),
      .tr_shift_ack    (tr_shift_ack),
      .tr_shift_dir    (tr_shift_dir),
      .tr_seam_x       (tr_seam_x),
      .tr_seam_y       (tr_seam_y),
      .tr_lock         (tr_lock),
      .synth_freq      (synth_freq)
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
  logic   edge_valid_in;
  logic   loop_en_in;
  logic   req_in;
  logic   dir_in;

  initial begin
    if (!$value$plusargs("in=%s", in_name)) $fatal(1, "tb_tr: +in= missing");
    if (!$value$plusargs("out=%s", out_name)) $fatal(1, "tb_tr: +out= missing");
    fin = $fopen(in_name, "r");
    if (fin == 0) $fatal(1, "tb_tr: cannot open %s", in_name);
    fout = $fopen(out_name, "w");
    if (fout == 0) $fatal(1, "tb_tr: cannot open %s", out_name);

    cdc_valid        = 1'b0;
    cdc_x            = '0;
    cdc_y            = '0;
    cdc_edge_valid   = 1'b0;
    cdc_cmp_edge     = '0;
    ctl_synth_base   = '0;
    ctl_tr_loop_en   = 1'b0;
    ctl_tr_kp        = '0;
    ctl_tr_ki        = '0;
    ctl_tr_synth_lat = '0;
    ctl_tr_rail      = '0;
    eqa_shift_req    = 1'b0;
    eqa_shift_dir    = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Each line's inputs are applied, and one clock's outputs are written
    // once they settle, so synth_freq is that of the same clock.
    cycle = 0;
    while (cycle < WATCHDOG) begin
      if ($fgets(line, fin) == 0) break;
      code = $sscanf(
          line,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h",
          valid_in,
          cdc_x,
          cdc_y,
          edge_valid_in,
          cdc_cmp_edge,
          ctl_synth_base,
          loop_en_in,
          ctl_tr_kp,
          ctl_tr_ki,
          ctl_tr_synth_lat,
          ctl_tr_rail,
          req_in,
          dir_in
      );
      if (code != 13) $fatal(1, "tb_tr: bad stimulus line %0d", cycle);
      cdc_valid      = valid_in;
      cdc_edge_valid = edge_valid_in;
      ctl_tr_loop_en = loop_en_in;
      eqa_shift_req  = req_in;
      eqa_shift_dir  = dir_in;
      #1;
      $fwrite(fout, "%0d %h %h %h %h %h %h %h %h %h %h\n", cycle, tr_valid, tr_x, tr_y, tr_phase,
              tr_shift_ack, tr_shift_dir, tr_seam_x, tr_seam_y, tr_lock, synth_freq);
      @(negedge clk);
      cycle = cycle + 1;
    end
    if (cycle >= WATCHDOG) $fatal(1, "tb_tr: cycle watchdog");
    $fclose(fout);
    $finish;
  end

endmodule
