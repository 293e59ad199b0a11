// ============================================================================
// dt_tr_cordic.v : pipelined vectoring CORDIC for the clock tone
// ============================================================================
module dt_tr_cordic (
    clk,
    rst_n,
    cordic_in_valid,
    cordic_in_x,
    cordic_in_y,
    cordic_valid,
    cordic_z,
    cordic_mag
);
  `include "dt_tr.vh"

  localparam [TR_Z_W-1:0] HALF_TURN = TR_HALF_TURN[TR_Z_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire cordic_in_valid;
  input wire [TR_CORDIC_W-1:0] cordic_in_x;
  input wire [TR_CORDIC_W-1:0] cordic_in_y;
  output wire cordic_valid;
  output wire [TR_Z_W-1:0] cordic_z;
  output wire [TR_CORDIC_W-1:0] cordic_mag;

  reg [TR_CORDIC_W-1:0] x_q[0:TR_ITER];
  reg [TR_CORDIC_W-1:0] y_q[0:TR_ITER];
  reg [TR_Z_W-1:0] z_q[0:TR_ITER];
  reg [TR_ITER:0] valid_q;

  // ---- Half-turn pre-rotation ----------------------------------------------------
  always @(posedge clk) begin
    if (cordic_in_x[TR_CORDIC_W-1]) begin
      x_q[0] <= -cordic_in_x;
      y_q[0] <= -cordic_in_y;
      z_q[0] <= HALF_TURN;
    end else begin
      x_q[0] <= cordic_in_x;
      y_q[0] <= cordic_in_y;
      z_q[0] <= {TR_Z_W{1'b0}};
    end
  end

  // ---- Iterations --------------------------------------------------------------------
  genvar i;
  generate
    for (i = 0; i < TR_ITER; i = i + 1) begin : g_iter
      localparam [3:0] ITER = i;
      wire [TR_Z_W-1:0] angle;
      wire signed [TR_CORDIC_W-1:0] x_shift = $signed(x_q[i]) >>> i;
      wire signed [TR_CORDIC_W-1:0] y_shift = $signed(y_q[i]) >>> i;
      wire y_neg = y_q[i][TR_CORDIC_W-1];

      dt_tr_atan_rom u_atan (
          .rom_iter(ITER),
          .rom_data(angle)
      );

      always @(posedge clk) begin
        if (y_neg) begin
          x_q[i+1] <= x_q[i] - y_shift;
          y_q[i+1] <= y_q[i] + x_shift;
          z_q[i+1] <= z_q[i] - angle;
        end else begin
          x_q[i+1] <= x_q[i] + y_shift;
          y_q[i+1] <= y_q[i] - x_shift;
          z_q[i+1] <= z_q[i] + angle;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= {(TR_ITER + 1) {1'b0}};
    else valid_q <= {valid_q[TR_ITER-1:0], cordic_in_valid};
  end

  assign cordic_valid = valid_q[TR_ITER];
  assign cordic_z = z_q[TR_ITER];
  assign cordic_mag = x_q[TR_ITER];

endmodule
