// ============================================================================
// dt_ram_1p.v : one-port RAM wrapper, behavioral model
// ============================================================================
module dt_ram_1p (
    clk,
    ram_en,
    ram_we,
    ram_addr,
    ram_wdata,
    ram_rdata
);
  parameter integer WIDTH = 32;
  parameter integer DEPTH = 1024;
  localparam integer ADDR_W = $clog2(DEPTH);

  input wire clk;
  input wire ram_en;
  input wire ram_we;
  input wire [ADDR_W-1:0] ram_addr;
  input wire [WIDTH-1:0] ram_wdata;
  output reg [WIDTH-1:0] ram_rdata;

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // Read-first on a write, like the macro
  always @(posedge clk) begin
    if (ram_en) begin
      ram_rdata <= mem[ram_addr];
      if (ram_we) begin
        mem[ram_addr] <= ram_wdata;
      end
    end
  end

endmodule
