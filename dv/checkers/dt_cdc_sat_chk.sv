// ============================================================================
// dt_cdc_sat_chk.sv : saturating narrowing never wraps
// ============================================================================
module dt_cdc_sat_chk (
    clk,
    sat_wide,
    sat_out
);
  parameter integer NUM = 1;
  parameter integer IN_W = 20;
  parameter integer OUT_W = 16;

  input wire clk;
  input wire [NUM*IN_W-1:0] sat_wide;
  input wire [NUM*OUT_W-1:0] sat_out;

  localparam longint MAX = (64'sd1 <<< (OUT_W - 1)) - 1;
  localparam longint MIN = -(64'sd1 <<< (OUT_W - 1));

  // Index of the first element that is not the clamp of its full value, or -1
  function automatic int first_wrap(input logic [NUM*IN_W-1:0] wide_bus,
                                    input logic [NUM*OUT_W-1:0] out_bus);
    logic signed [IN_W-1:0] wide;
    logic signed [OUT_W-1:0] out;
    longint clamp;
    for (int idx = 0; idx < NUM; idx++) begin
      wide  = wide_bus[idx*IN_W+:IN_W];
      out   = out_bus[idx*OUT_W+:OUT_W];
      clamp = (longint'(wide) > MAX) ? MAX : (longint'(wide) < MIN) ? MIN : longint'(wide);
      if (longint'(out) != clamp) return idx;
    end
    return -1;
  endfunction

  // The stages have no reset, so the check runs on every clock
  a_clamp :
  assert property (@(posedge clk) first_wrap(sat_wide, sat_out) < 0)
  else $error("dt_cdc_sat_chk: element %0d wraps", first_wrap(sat_wide, sat_out));

endmodule
