// ============================================================================
// tb_cdg.sv : file-driven harness for dt_cdg with the dt_cdc banks
// ============================================================================
module tb_cdg;
  parameter integer P = 8;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"

  localparam integer WATCHDOG = 100000;

  logic                           clk = 1'b0;
  logic                           rst_n = 1'b0;
  logic [            DT_CD_W-1:0] ctl_cd_value;
  logic                           ctl_cd_load;
  wire                            cdc_swap_ack;
  wire                            cdc_bank_sel;
  wire                            cdg_bank_we;
  wire  [     DT_BANK_ADDR_W-1:0] cdg_bank_addr;
  wire  [     DT_BANK_DATA_W-1:0] cdg_bank_data;
  wire                            cdg_swap_req;
  wire                            cdg_busy;
  wire  [DT_NFFT*2*DT_COEF_W-1:0] bank_coef;

  dt_cdg #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctl_cd_value (ctl_cd_value),
      .ctl_cd_load  (ctl_cd_load),
      .cdc_swap_ack (cdc_swap_ack),
      .cdg_bank_we  (cdg_bank_we),
      .cdg_bank_addr(cdg_bank_addr),
      .cdg_bank_data(cdg_bank_data),
      .cdg_swap_req (cdg_swap_req),
      .cdg_busy     (cdg_busy)
  );

  dt_cdc_bank #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_bank (
      .clk      (clk),
      .rst_n    (rst_n),
      .bank_we  (cdg_bank_we),
      .bank_addr(cdg_bank_addr),
      .bank_data(cdg_bank_data),
      .swap_req (cdg_swap_req),
      .bank_coef(bank_coef),
      .bank_sel (cdc_bank_sel),
      .swap_ack (cdc_swap_ack)
  );

  always #5 clk = ~clk;

  string  in_name;
  string  out_name;
  integer fin;
  integer fout;
  integer code;
  string  line;
  integer cycle;
  logic   load_in;
  logic   rst_in;

  initial begin
    if (!$value$plusargs("in=%s", in_name)) $fatal(1, "tb_cdg: +in= missing");
    if (!$value$plusargs("out=%s", out_name)) $fatal(1, "tb_cdg: +out= missing");
    fin = $fopen(in_name, "r");
    if (fin == 0) $fatal(1, "tb_cdg: cannot open %s", in_name);
    fout = $fopen(out_name, "w");
    if (fout == 0) $fatal(1, "tb_cdg: cannot open %s", out_name);

    ctl_cd_value = '0;
    ctl_cd_load  = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    cycle = 0;
    while (cycle < WATCHDOG) begin
      if ($fgets(line, fin) == 0) break;
      $fwrite(fout, "%0d %h %h %h %h %h %h %h\n", cycle, cdg_bank_we, cdg_bank_addr, cdg_bank_data,
              cdg_swap_req, cdg_busy, cdc_swap_ack, bank_coef);
      code = $sscanf(line, "%h %h %h", load_in, ctl_cd_value, rst_in);
      if (code != 3) $fatal(1, "tb_cdg: bad stimulus line %0d", cycle);
      rst_n       = ~rst_in;
      ctl_cd_load = load_in;
      @(negedge clk);
      cycle = cycle + 1;
    end
    if (cycle >= WATCHDOG) $fatal(1, "tb_cdg: cycle watchdog");
    $fclose(fout);
    $finish;
  end

endmodule
