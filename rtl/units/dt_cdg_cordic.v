// ============================================================================
// dt_cdg_cordic.v : pipelined rotation-mode CORDIC lane
// ============================================================================
module dt_cdg_cordic (
    clk,
    cordic_x0,
    cordic_y0,
    cordic_z0,
    cordic_x,
    cordic_y
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;

  localparam integer XY_W = 16;
  localparam integer Z_W = 18;
  localparam integer NITER = 14;

  input wire clk;
  input wire [XY_W-1:0] cordic_x0;
  input wire [XY_W-1:0] cordic_y0;
  input wire [Z_W-1:0] cordic_z0;
  output wire [XY_W-1:0] cordic_x;
  output wire [XY_W-1:0] cordic_y;

  // round(2^18 * atan(2^-i) / (2 pi)), angle in units of 2^-18 turn
  function [17:0] atan_step;
    input integer i;
    begin
      case (i)
        0: atan_step = 18'd32768;
        1: atan_step = 18'd19344;
        2: atan_step = 18'd10221;
        3: atan_step = 18'd5188;
        4: atan_step = 18'd2604;
        5: atan_step = 18'd1303;
        6: atan_step = 18'd652;
        7: atan_step = 18'd326;
        8: atan_step = 18'd163;
        9: atan_step = 18'd81;
        10: atan_step = 18'd41;
        11: atan_step = 18'd20;
        12: atan_step = 18'd10;
        default: atan_step = 18'd5;
      endcase
    end
  endfunction

  wire [XY_W-1:0] x_stage[0:NITER];
  wire [XY_W-1:0] y_stage[0:NITER];
  wire [ Z_W-1:0] z_stage[0:NITER];

  assign x_stage[0] = cordic_x0;
  assign y_stage[0] = cordic_y0;
  assign z_stage[0] = cordic_z0;

  genvar iter;
  generate
    for (iter = 0; iter < NITER; iter = iter + 1) begin : g_iter
      localparam signed [Z_W-1:0] STEP = atan_step(iter);

      wire signed [XY_W-1:0] x = x_stage[iter];
      wire signed [XY_W-1:0] y = y_stage[iter];
      wire signed [ Z_W-1:0] z = z_stage[iter];
      wire signed [XY_W-1:0] x_sh = x >>> iter;
      wire signed [XY_W-1:0] y_sh = y >>> iter;

      reg signed  [XY_W-1:0] x_q;
      reg signed  [XY_W-1:0] y_q;
      reg signed  [ Z_W-1:0] z_q;

      always @(posedge clk) begin
        if (!z[Z_W-1]) begin
          x_q <= x - y_sh;
          y_q <= y + x_sh;
          z_q <= z - STEP;
        end else begin
          x_q <= x + y_sh;
          y_q <= y - x_sh;
          z_q <= z + STEP;
        end
      end

      assign x_stage[iter+1] = x_q;
      assign y_stage[iter+1] = y_q;
      assign z_stage[iter+1] = z_q;
    end
  endgenerate

  assign cordic_x = x_stage[NITER];
  assign cordic_y = y_stage[NITER];

endmodule
