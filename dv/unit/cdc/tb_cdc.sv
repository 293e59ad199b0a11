// ============================================================================
// tb_cdc.sv : file-driven harness for dt_cdc
// ============================================================================
module tb_cdc;
  parameter integer P = 8;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"

  localparam integer WATCHDOG = 100000;

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic                      fe_valid;
  logic [  DT_SMP_BUS_W-1:0] fe_x;
  logic [  DT_SMP_BUS_W-1:0] fe_y;
  logic                      cdg_bank_we;
  logic [DT_BANK_ADDR_W-1:0] cdg_bank_addr;
  logic [DT_BANK_DATA_W-1:0] cdg_bank_data;
  logic                      cdg_swap_req;
  wire                       cdc_valid;
  wire  [  DT_SMP_BUS_W-1:0] cdc_x;
  wire  [  DT_SMP_BUS_W-1:0] cdc_y;
  wire                       cdc_edge_valid;
  wire  [ DT_EDGE_BUS_W-1:0] cdc_raw_edge;
  wire  [ DT_EDGE_BUS_W-1:0] cdc_cmp_edge;
  wire                       cdc_bank_sel;
  wire                       cdc_swap_ack;

  dt_cdc #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .fe_valid      (fe_valid),
      .fe_x          (fe_x),
      .fe_y          (fe_y),
      .cdg_bank_we   (cdg_bank_we),
      .cdg_bank_addr (cdg_bank_addr),
      .cdg_bank_data (cdg_bank_data),
      .cdg_swap_req  (cdg_swap_req),
      .cdc_valid     (cdc_valid),
      .cdc_x         (cdc_x),
      .cdc_y         (cdc_y),
      .cdc_edge_valid(cdc_edge_valid),
      .cdc_raw_edge  (cdc_raw_edge),
      .cdc_cmp_edge  (cdc_cmp_edge),
      .cdc_bank_sel  (cdc_bank_sel),
      .cdc_swap_ack  (cdc_swap_ack)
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
  logic   v_in;
  logic   we_in;
  logic   req_in;
  logic   rst_in;

  initial begin
    if (!$value$plusargs("in=%s", in_name)) $fatal(1, "tb_cdc: +in= missing");
    if (!$value$plusargs("out=%s", out_name)) $fatal(1, "tb_cdc: +out= missing");
    fin = $fopen(in_name, "r");
    if (fin == 0) $fatal(1, "tb_cdc: cannot open %s", in_name);
    fout = $fopen(out_name, "w");
    if (fout == 0) $fatal(1, "tb_cdc: cannot open %s", out_name);

    fe_valid      = 1'b0;
    fe_x          = '0;
    fe_y          = '0;
    cdg_bank_we   = 1'b0;
    cdg_bank_addr = '0;
    cdg_bank_data = '0;
    cdg_swap_req  = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    cycle = 0;
    while (cycle < WATCHDOG) begin
      if ($fgets(line, fin) == 0) break;

      // Outputs of this clock first, then the inputs sampled at its end
      $fwrite(fout, "%0d %h %h %h %h %h %h %h %h\n", cycle, cdc_valid, cdc_x, cdc_y,
              cdc_edge_valid, cdc_raw_edge, cdc_cmp_edge, cdc_bank_sel, cdc_swap_ack);
      code = $sscanf(
          line,
          "%h %h %h %h %h %h %h %h",
          v_in,
          fe_x,
          fe_y,
          we_in,
          cdg_bank_addr,
          cdg_bank_data,
          req_in,
          rst_in
      );
      if (code != 8) $fatal(1, "tb_cdc: bad stimulus line %0d", cycle);
      rst_n        = ~rst_in;
      fe_valid     = v_in;
      cdg_bank_we  = we_in;
      cdg_swap_req = req_in;
      @(negedge clk);
      cycle = cycle + 1;
    end
    if (cycle >= WATCHDOG) $fatal(1, "tb_cdc: cycle watchdog");
    $fclose(fout);
    $finish;
  end

endmodule
