// ============================================================================
// dt_fe_sat_prop.sv : front-end narrowings saturate, never wrap
// ============================================================================
module dt_fe_sat_prop #(
    parameter integer NSMP         = 8,
    parameter integer V_W          = 12,
    parameter integer V_FULL_W     = 17,
    parameter integer O_W          = 10,
    parameter integer O_FULL_W     = 18,
    parameter integer DC_W         = 24,
    parameter integer GAIN_W       = 16,
    parameter integer RHO_W        = 16,
    parameter integer CROSS_W      = 16,
    parameter integer SUM_W        = 33,
    parameter integer CROSS_FULL_W = 19
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       v_valid,
    input wire                       o_valid,
    input wire [4*NSMP*V_FULL_W-1:0] v_full,
    input wire [     4*NSMP*V_W-1:0] v_bus,
    input wire [4*NSMP*O_FULL_W-1:0] o_full,
    input wire [     4*NSMP*O_W-1:0] o_bus,
    input wire [                2:0] loop_en,
    input wire                       dc_update,
    input wire                       og_update,
    input wire [          4*SUM_W-1:0] dc_full,
    input wire [           4*DC_W-1:0] dc_q,
    input wire [          4*SUM_W-1:0] gain_full,
    input wire [         4*GAIN_W-1:0] gain_q,
    input wire [          2*SUM_W-1:0] rho_full,
    input wire [          2*RHO_W-1:0] rho_q,
    input wire [   2*CROSS_FULL_W-1:0] cross_full,
    input wire [        2*CROSS_W-1:0] cross_q
);

  // True when y is x clamped to the w-bit range
  function automatic sat_ok(input signed [63:0] y, input signed [63:0] x, input integer w,
                            input unsigned_range);
    reg signed [63:0] hi;
    reg signed [63:0] lo;
    begin
      hi = unsigned_range ? (64'sd1 <<< w) - 1 : (64'sd1 <<< (w - 1)) - 1;
      lo = unsigned_range ? 64'sd0 : -(64'sd1 <<< (w - 1));
      if (x > hi) sat_ok = (y == hi);
      else if (x < lo) sat_ok = (y == lo);
      else sat_ok = (y == x);
    end
  endfunction

  // Previous clock
  reg                       past_ok;
  reg                       v_valid_q;
  reg                       o_valid_q;
  reg                       dc_en_q;
  reg                       gain_en_q;
  reg                       rho_en_q;
  reg [4*NSMP*V_FULL_W-1:0] v_full_q;
  reg [4*NSMP*O_FULL_W-1:0] o_full_q;
  reg [        4*SUM_W-1:0] dc_full_q;
  reg [        4*SUM_W-1:0] gain_full_q;
  reg [        2*SUM_W-1:0] rho_full_q;
  reg [ 2*CROSS_FULL_W-1:0] cross_full_q;

  initial past_ok = 1'b0;

  // A check needs both clocks out of reset, as disable iff does in the checker
  always @(posedge clk) begin
    past_ok      <= rst_n;
    v_valid_q    <= v_valid;
    o_valid_q    <= o_valid;
    dc_en_q      <= dc_update && loop_en[0];
    gain_en_q    <= og_update && loop_en[1];
    rho_en_q     <= og_update && loop_en[2];
    v_full_q     <= v_full;
    o_full_q     <= o_full;
    dc_full_q    <= dc_full;
    gain_full_q  <= gain_full;
    rho_full_q   <= rho_full;
    cross_full_q <= cross_full;
  end

  // Sample narrowings
  genvar k;
  generate
    for (k = 0; k < 4 * NSMP; k = k + 1) begin : g_smp
      always @(posedge clk) begin
        if (past_ok && rst_n && v_valid_q)
          a_v_sat : assert (sat_ok($signed(v_bus[k*V_W+:V_W]),
                                   $signed(v_full_q[k*V_FULL_W+:V_FULL_W]), V_W, 1'b0));
        if (past_ok && rst_n && o_valid_q)
          a_o_sat : assert (sat_ok($signed(o_bus[k*O_W+:O_W]),
                                   $signed(o_full_q[k*O_FULL_W+:O_FULL_W]), O_W, 1'b0));
      end
    end
  endgenerate

  // Loop narrowings
  genvar l;
  generate
    for (l = 0; l < 4; l = l + 1) begin : g_lane
      always @(posedge clk) begin
        if (past_ok && rst_n && dc_en_q)
          a_dc_sat : assert (sat_ok($signed(dc_q[l*DC_W+:DC_W]),
                                    $signed(dc_full_q[l*SUM_W+:SUM_W]), DC_W, 1'b0));
        if (past_ok && rst_n && gain_en_q)
          a_gain_sat : assert (sat_ok($signed({1'b0, gain_q[l*GAIN_W+:GAIN_W]}),
                                      $signed(gain_full_q[l*SUM_W+:SUM_W]), GAIN_W, 1'b1));
      end
    end
    for (l = 0; l < 2; l = l + 1) begin : g_pol
      always @(posedge clk) begin
        if (past_ok && rst_n && rho_en_q)
          a_rho_sat : assert (sat_ok($signed(rho_q[l*RHO_W+:RHO_W]),
                                     $signed(rho_full_q[l*SUM_W+:SUM_W]), RHO_W, 1'b0));
        if (past_ok && rst_n)
          a_cross_sat : assert (sat_ok($signed(cross_q[l*CROSS_W+:CROSS_W]),
                                       $signed(cross_full_q[l*CROSS_FULL_W+:CROSS_FULL_W]),
                                       CROSS_W, 1'b0));
      end
    end
  endgenerate

endmodule

bind dt_fe dt_fe_sat_prop #(
    .NSMP        (DT_NSMP),
    .V_W         (DT_FE_V_W),
    .V_FULL_W    (DT_FE_DC_W + 1 - DT_FE_U_SHIFT),
    .O_W         (DT_SMP_W),
    .O_FULL_W    (DT_FE_GAIN_W + 2 + DT_FE_V_W - DT_FE_GAIN_FRAC),
    .DC_W        (DT_FE_DC_W),
    .GAIN_W      (DT_FE_GAIN_W),
    .RHO_W       (DT_FE_RHO_W),
    .CROSS_W     (DT_FE_CROSS_W),
    .SUM_W       (33),
    .CROSS_FULL_W(DT_FE_GAIN_W + 1 + DT_FE_RHO_W - DT_FE_RHO_FRAC)
) u_fe_sat_prop (
    .clk       (clk),
    .rst_n     (rst_n),
    .v_valid   (valid_q[3]),
    .o_valid   (valid_q[5]),
    .v_full    ({g_lane[3].u_lane.v_full, g_lane[2].u_lane.v_full,
                 g_lane[1].u_lane.v_full, g_lane[0].u_lane.v_full}),
    .v_bus     (v_bus),
    .o_full    (o_full),
    .o_bus     (o_q),
    .loop_en   (ctl_fe_loop_en),
    .dc_update (u_loop.dc_update),
    .og_update (u_loop.og_update),
    .dc_full   (u_loop.dc_full),
    .dc_q      (u_loop.dc_q),
    .gain_full (u_loop.gain_full),
    .gain_q    (u_loop.gain_q),
    .rho_full  (u_loop.rho_full),
    .rho_q     (u_loop.rho_q),
    .cross_full(u_loop.cross_full),
    .cross_q   (u_loop.cross_q)
);
