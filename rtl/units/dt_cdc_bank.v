// ============================================================================
// dt_cdc_bank.v : double-buffered CD coefficient banks and swap control
// ============================================================================
module dt_cdc_bank (
    clk,
    rst_n,
    bank_we,
    bank_addr,
    bank_data,
    swap_req,
    bank_coef,
    bank_sel,
    swap_ack
);
  parameter integer P = 64;
  parameter integer FRAME_LEN = 8192;
  parameter integer TRAIN_LEN = 64;
  parameter integer PILOT_GAP = 32;
  `include "dt_params.vh"

  localparam integer NPAIR = DT_NFFT / 2;
  localparam [DT_BANK_DATA_W-1:0] UNITY_PAIR = {12'd0, 12'd1024, 12'd0, 12'd1024};

  input wire clk;
  input wire rst_n;
  input wire bank_we;
  input wire [DT_BANK_ADDR_W-1:0] bank_addr;
  input wire [DT_BANK_DATA_W-1:0] bank_data;
  input wire swap_req;
  output wire [NPAIR*DT_BANK_DATA_W-1:0] bank_coef;
  output wire bank_sel;
  output wire swap_ack;

  // ==========================================================================
  // Swap control
  // ==========================================================================
  // A request is held while writes go on and performed at the first clock
  // without a write.
  reg  pend_q;
  reg  sel_q;
  reg  ack_q;
  wire swap_now = (pend_q | swap_req) & ~bank_we;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= 1'b0;
      sel_q  <= 1'b0;
      ack_q  <= 1'b0;
    end else begin
      pend_q <= (pend_q | swap_req) & bank_we;
      sel_q  <= sel_q ^ swap_now;
      ack_q  <= swap_now;
    end
  end

  assign bank_sel = sel_q;
  assign swap_ack = ack_q;

  // ==========================================================================
  // Banks
  // ==========================================================================
  // Every pair keeps its own copy of the select to limit fanout. All copies
  // change on the same clock edge as sel_q.
  genvar pair;
  generate
    for (pair = 0; pair < NPAIR; pair = pair + 1) begin : g_pair
      localparam [DT_BANK_ADDR_W-1:0] ADDR = pair;

      reg  [DT_BANK_DATA_W-1:0] bank0_q;
      reg  [DT_BANK_DATA_W-1:0] bank1_q;
      reg                       sel_copy_q;
      wire                      hit = bank_we & (bank_addr == ADDR);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sel_copy_q <= 1'b0;
        end else begin
          sel_copy_q <= sel_copy_q ^ swap_now;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bank0_q <= UNITY_PAIR;
          bank1_q <= UNITY_PAIR;
        end else begin
          if (hit & sel_copy_q) begin
            bank0_q <= bank_data;
          end
          if (hit & ~sel_copy_q) begin
            bank1_q <= bank_data;
          end
        end
      end

      assign bank_coef[pair*DT_BANK_DATA_W+:DT_BANK_DATA_W] = sel_copy_q ? bank1_q : bank0_q;
    end
  endgenerate

endmodule
