// ============================================================================
// dt_ram_1r1w.v : one-read one-write RAM wrapper, behavioral model
// ============================================================================
module dt_ram_1r1w (
    clk,
    ram_we,
    ram_waddr,
    ram_wdata,
    ram_re,
    ram_raddr,
    ram_rdata
);
  parameter integer WIDTH = 32;
  parameter integer DEPTH = 32;
  localparam integer ADDR_W = $clog2(DEPTH);

  input wire clk;
  input wire ram_we;
  input wire [ADDR_W-1:0] ram_waddr;
  input wire [WIDTH-1:0] ram_wdata;
  input wire ram_re;
  input wire [ADDR_W-1:0] ram_raddr;
  output reg [WIDTH-1:0] ram_rdata;

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // A read of the address being written returns the old word
  always @(posedge clk) begin
    if (ram_we) begin
      mem[ram_waddr] <= ram_wdata;
    end
    if (ram_re) begin
      ram_rdata <= mem[ram_raddr];
    end
  end

endmodule
