// ============================================================================
// dt_cdc_bank_prop.sv : property wrapper, one bank per block
// ============================================================================
module dt_cdc_bank_prop (
    clk,
    rst_n,
    bank_we,
    bank_addr,
    bank_data,
    swap_req
);
  parameter integer P = 4;
  parameter integer FRAME_LEN = 256;
  parameter integer TRAIN_LEN = 16;
  parameter integer PILOT_GAP = 8;
  `include "dt_params.vh"

  localparam integer NPAIR = DT_NFFT / 2;
  localparam [DT_BANK_DATA_W-1:0] UNITY_PAIR = {12'd0, 12'd1024, 12'd0, 12'd1024};

  input wire clk;
  input wire rst_n;
  input wire bank_we;
  input wire [DT_BANK_ADDR_W-1:0] bank_addr;
  input wire [DT_BANK_DATA_W-1:0] bank_data;
  input wire swap_req;

  wire [NPAIR*DT_BANK_DATA_W-1:0] bank_coef;
  wire                            bank_sel;
  wire                            swap_ack;

  dt_cdc_bank #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_bank (
      .clk      (clk),
      .rst_n    (rst_n),
      .bank_we  (bank_we),
      .bank_addr(bank_addr),
      .bank_data(bank_data),
      .swap_req (swap_req),
      .bank_coef(bank_coef),
      .bank_sel (bank_sel),
      .swap_ack (swap_ack)
  );

  // ==========================================================================
  // Start in reset
  // ==========================================================================
  reg init = 1'b1;

  always @(posedge clk) init <= 1'b0;

  always @(*) begin
    if (init) assume (!rst_n);
  end

  // ==========================================================================
  // Reference record of both banks
  // ==========================================================================
  // Kept from the swap rule alone: writes go to the bank that is not active,
  // and a request is served at the first clock without a write.
  wire [NPAIR*DT_BANK_DATA_W-1:0] ref_active;
  reg                             ref_sel;
  reg                             ref_pend;
  reg                             ref_ack;
  wire                            serve = (ref_pend | swap_req) & ~bank_we;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_sel  <= 1'b0;
      ref_pend <= 1'b0;
      ref_ack  <= 1'b0;
    end else begin
      ref_pend <= (ref_pend | swap_req) & ~serve;
      ref_sel  <= ref_sel ^ serve;
      ref_ack  <= serve;
    end
  end

  genvar pair;
  generate
    for (pair = 0; pair < NPAIR; pair = pair + 1) begin : g_ref
      localparam [DT_BANK_ADDR_W-1:0] ADDR = pair;

      reg [DT_BANK_DATA_W-1:0] ref0;
      reg [DT_BANK_DATA_W-1:0] ref1;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ref0 <= UNITY_PAIR;
          ref1 <= UNITY_PAIR;
        end else if (bank_we && bank_addr == ADDR) begin
          if (ref_sel) ref0 <= bank_data;
          else ref1 <= bank_data;
        end
      end

      assign ref_active[pair*DT_BANK_DATA_W+:DT_BANK_DATA_W] = ref_sel ? ref1 : ref0;
    end
  endgenerate

  // ==========================================================================
  // Properties
  // ==========================================================================
  // The multiply reads bank_coef in one stage, so a block is filtered with
  // one bank exactly when every coefficient of bank_coef is the active bank's.
  reg [NPAIR*DT_BANK_DATA_W-1:0] coef_prev;
  reg                            sel_prev;
  reg                            run_prev;

  always @(posedge clk) begin
    coef_prev <= bank_coef;
    sel_prev  <= bank_sel;
    run_prev  <= rst_n;
  end

  always @(posedge clk) begin
    if (rst_n && !init) begin
      assert (bank_coef == ref_active);
      assert (bank_sel == ref_sel);
      assert (swap_ack == ref_ack);
      if (run_prev) begin
        assert (swap_ack || bank_coef == coef_prev);
        assert (swap_ack == (bank_sel != sel_prev));
      end
    end
  end

endmodule
