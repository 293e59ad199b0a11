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

  // The stages have no reset, so the check runs on every clock
  genvar idx;
  generate
    for (idx = 0; idx < NUM; idx = idx + 1) begin : g_elem
      wire signed [IN_W-1:0] wide = sat_wide[idx*IN_W+:IN_W];
      wire signed [OUT_W-1:0] out = sat_out[idx*OUT_W+:OUT_W];
      wire signed [63:0] wide64 = 64'(wide);
      wire signed [63:0] clamp = (wide64 > MAX) ? MAX : (wide64 < MIN) ? MIN : wide64;

      a_clamp :
      assert property (@(posedge clk) 64'(out) == clamp)
      else $error("dt_cdc_sat_chk: element %0d wide %0d out %0d", idx, wide, out);
    end
  endgenerate

endmodule
