// ============================================================================
// dt_eqa_energy.v : block error energy over the error samples
// ============================================================================
module dt_eqa_energy (
    clk,
    energy_sq,
    energy_blk
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"
  `include "dt_eq.vh"

  localparam integer NERR = 2 * P;

  input wire clk;
  input wire [NERR*DT_EQA_ESQ_W-1:0] energy_sq;
  output reg [DT_EQA_BLK_E_W-1:0] energy_blk;

  reg     [NERR*DT_EQA_ESQ_W-1:0] s2_esq;
  reg     [   DT_EQA_BLK_E_W-1:0] blk_e_sum;
  integer                         r;

  always @(posedge clk) begin
    s2_esq <= energy_sq;
  end

  always @(*) begin
    blk_e_sum = {DT_EQA_BLK_E_W{1'b0}};
    for (r = 0; r < NERR; r = r + 1) begin
      blk_e_sum = blk_e_sum + {{(DT_EQA_BLK_E_W - DT_EQA_ESQ_W) {1'b0}},
                               s2_esq[r*DT_EQA_ESQ_W+:DT_EQA_ESQ_W]};
    end
  end

  always @(posedge clk) begin
    energy_blk <= blk_e_sum;
  end

endmodule
