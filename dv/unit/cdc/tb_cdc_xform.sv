// ============================================================================
// tb_cdc_xform.sv : file-driven harness for the FFT or IFFT alone
// ============================================================================
module tb_cdc_xform;
  parameter integer P = 8;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  parameter integer INVERSE = 0;
  `include "dt_params.vh"
  `include "dt_cdc.vh"

  localparam integer OUT_W = (INVERSE != 0) ? DT_CDC_W + 2 : DT_CDC_VW;
  localparam integer WATCHDOG = 100000;

  logic                          clk = 1'b0;
  logic                          rst_n = 1'b0;
  logic                          in_valid;
  logic [DT_NFFT*2*DT_CDC_W-1:0] in_data;
  wire                           out_valid;
  wire  [   DT_NFFT*2*OUT_W-1:0] out_data;

  generate
    if (INVERSE != 0) begin : g_inv
      dt_cdc_ifft #(
          .P        (P),
          .FRAME_LEN(FRAME_LEN),
          .TRAIN_LEN(TRAIN_LEN),
          .PILOT_GAP(PILOT_GAP)
      ) dut (
          .clk           (clk),
          .rst_n         (rst_n),
          .ifft_in_valid (in_valid),
          .ifft_in       (in_data),
          .ifft_out_valid(out_valid),
          .ifft_out      (out_data)
      );
    end else begin : g_fwd
      dt_cdc_fft #(
          .P        (P),
          .FRAME_LEN(FRAME_LEN),
          .TRAIN_LEN(TRAIN_LEN),
          .PILOT_GAP(PILOT_GAP)
      ) dut (
          .clk          (clk),
          .rst_n        (rst_n),
          .fft_in_valid (in_valid),
          .fft_in       (in_data),
          .fft_out_valid(out_valid),
          .fft_out      (out_data)
      );
    end
  endgenerate

  always #5 clk = ~clk;

  string  in_name;
  string  out_name;
  integer fin;
  integer fout;
  integer code;
  string  line;
  integer cycle;
  logic   v_in;

  initial begin
    if (!$value$plusargs("in=%s", in_name)) $fatal(1, "tb_cdc_xform: +in= missing");
    if (!$value$plusargs("out=%s", out_name)) $fatal(1, "tb_cdc_xform: +out= missing");
    fin = $fopen(in_name, "r");
    if (fin == 0) $fatal(1, "tb_cdc_xform: cannot open %s", in_name);
    fout = $fopen(out_name, "w");
    if (fout == 0) $fatal(1, "tb_cdc_xform: cannot open %s", out_name);

    in_valid = 1'b0;
    in_data  = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    cycle = 0;
    while (cycle < WATCHDOG) begin
      if ($fgets(line, fin) == 0) break;
      code = $sscanf(line, "%h %h", v_in, in_data);
      if (code != 2) $fatal(1, "tb_cdc_xform: bad stimulus line %0d", cycle);
      in_valid = v_in;
      $fwrite(fout, "%0d %h %h\n", cycle, out_valid, out_data);
      @(negedge clk);
      cycle = cycle + 1;
    end
    if (cycle >= WATCHDOG) $fatal(1, "tb_cdc_xform: cycle watchdog");
    $fclose(fout);
    $finish;
  end

endmodule
