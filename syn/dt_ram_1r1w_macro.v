// ============================================================================
// dt_ram_1r1w_macro.v : RAM wrapper tiled from ASAP7 register files
// ============================================================================
// Read by syn/synth.tcl in place of rtl/common/dt_ram_1r1w.v when SYN_RAM is
// set, so that the paths at the RAM pins are timed against the macro's model.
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
  localparam integer MACRO_W = 46;
  localparam integer MACRO_ADDR_W = 5;
  localparam integer TILES = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam integer PAD_W = TILES * MACRO_W - WIDTH;

  input wire clk;
  input wire ram_we;
  input wire [ADDR_W-1:0] ram_waddr;
  input wire [WIDTH-1:0] ram_wdata;
  input wire ram_re;
  input wire [ADDR_W-1:0] ram_raddr;
  output wire [WIDTH-1:0] ram_rdata;

  // ---- Padding -------------------------------------------------------------
  wire [TILES*MACRO_W-1:0] wdata_pad;
  wire [TILES*MACRO_W-1:0] rdata_pad;
  wire [ MACRO_ADDR_W-1:0] waddr_pad;
  wire [ MACRO_ADDR_W-1:0] raddr_pad;

  assign wdata_pad = {{PAD_W{1'b0}}, ram_wdata};
  assign waddr_pad = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, ram_waddr};
  assign raddr_pad = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, ram_raddr};
  assign ram_rdata = rdata_pad[WIDTH-1:0];

  // ---- Macro tiles -----------------------------------------------------------
  genvar t;
  generate
    for (t = 0; t < TILES; t = t + 1) begin : g_tile
      fakeregfile_32x46 u_macro (
          .rdata_out(rdata_pad[t*MACRO_W+:MACRO_W]),
          .raddr_in (raddr_pad),
          .ren_in   (ram_re),
          .wdata_in (wdata_pad[t*MACRO_W+:MACRO_W]),
          .waddr_in (waddr_pad),
          .wen_in   (ram_we),
          .wmask_in ({MACRO_W{1'b1}}),
          .rclk     (clk),
          .wclk     (clk)
      );
    end
  endgenerate

endmodule
