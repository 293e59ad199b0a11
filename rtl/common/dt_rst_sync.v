// ============================================================================
// dt_rst_sync.v : asynchronous assert, synchronous release reset
// ============================================================================
module dt_rst_sync (
    clk,
    arst_n,
    rst_sync_n
);
  parameter integer STAGES = 2;

  input wire clk;
  input wire arst_n;
  output wire rst_sync_n;

  reg [STAGES-1:0] sync_q;

  always @(posedge clk or negedge arst_n) begin
    if (!arst_n) begin
      sync_q <= {STAGES{1'b0}};
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_sync_n = sync_q[STAGES-1];

endmodule
