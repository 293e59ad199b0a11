// ============================================================================
// dt_cdc_chk.sv : bound assertions for dt_cdc
// ============================================================================
module dt_cdc_chk #(
    parameter int P        = 64,
    parameter int NPAIR    = 128,
    parameter int ADDR_W   = 7,
    parameter int DATA_W   = 48,
    parameter int LAT      = 24,
    parameter int EDGE_LAT = 12
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    fe_valid,
    input logic                    cdg_bank_we,
    input logic [      ADDR_W-1:0] cdg_bank_addr,
    input logic [      DATA_W-1:0] cdg_bank_data,
    input logic                    cdg_swap_req,
    input logic                    cdc_valid,
    input logic                    cdc_edge_valid,
    input logic                    cdc_bank_sel,
    input logic                    cdc_swap_ack,
    input logic [NPAIR*DATA_W-1:0] bank_coef
);

  localparam logic [DATA_W-1:0] UNITY_PAIR = {12'd0, 12'd1024, 12'd0, 12'd1024};

  int unsigned since_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < 1000) since_reset <= since_reset + 1;
  end

  // ==========================================================================
  // Valid latency
  // ==========================================================================
  logic [LAT:1] fe_valid_dly;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fe_valid_dly <= '0;
    else fe_valid_dly <= {fe_valid_dly[LAT-1:1], fe_valid};
  end

  a_valid_lat :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset >= LAT |-> cdc_valid == fe_valid_dly[LAT]);

  a_edge_lat :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset >= EDGE_LAT |-> cdc_edge_valid == fe_valid_dly[EDGE_LAT]);

  // ==========================================================================
  // Reference banks
  // ==========================================================================
  // Written from the swap rule alone: a request is held while writes go on
  // and served at the first clock without a write.
  logic [DATA_W-1:0] ref_bank [2][NPAIR];
  logic              ref_sel;
  logic              ref_pend;
  logic              ref_ack;
  logic              serve;

  assign serve = (ref_pend || cdg_swap_req) && !cdg_bank_we;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_sel  <= 1'b0;
      ref_pend <= 1'b0;
      ref_ack  <= 1'b0;
      for (int b = 0; b < 2; b++) begin
        for (int a = 0; a < NPAIR; a++) ref_bank[b][a] <= UNITY_PAIR;
      end
    end else begin
      if (cdg_bank_we) ref_bank[!ref_sel][cdg_bank_addr] <= cdg_bank_data;
      ref_pend <= (ref_pend || cdg_swap_req) && !serve;
      ref_sel  <= ref_sel ^ serve;
      ref_ack  <= serve;
    end
  end

  logic [NPAIR*DATA_W-1:0] ref_active;

  always_comb begin
    for (int a = 0; a < NPAIR; a++) ref_active[a*DATA_W+:DATA_W] = ref_bank[ref_sel][a];
  end

  // ==========================================================================
  // Swap handshake and one bank per block
  // ==========================================================================
  a_sel :
  assert property (@(posedge clk) disable iff (!rst_n) cdc_bank_sel == ref_sel);

  a_ack :
  assert property (@(posedge clk) disable iff (!rst_n) cdc_swap_ack == ref_ack);

  a_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cdg_swap_req && cdg_bank_we |=> !cdc_swap_ack);

  // Every coefficient that the multiply reads in a clock comes from the
  // active bank, and the active bank changes only with an acknowledge.
  a_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) bank_coef == ref_active);

  a_bank_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset >= 1 && !cdc_swap_ack |-> $stable(
      bank_coef
  ));

  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_reset >= 1 |-> cdc_swap_ack == (cdc_bank_sel != $past(
      cdc_bank_sel
  )));

endmodule

// ============================================================================
// Binds
// ============================================================================
bind dt_cdc dt_cdc_chk #(
    .P       (P),
    .NPAIR   (DT_NFFT / 2),
    .ADDR_W  (DT_BANK_ADDR_W),
    .DATA_W  (DT_BANK_DATA_W),
    .LAT     (DT_LAT_CDC),
    .EDGE_LAT(DT_CDC_EDGE_LAT)
) u_cdc_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .fe_valid      (fe_valid),
    .cdg_bank_we   (cdg_bank_we),
    .cdg_bank_addr (cdg_bank_addr),
    .cdg_bank_data (cdg_bank_data),
    .cdg_swap_req  (cdg_swap_req),
    .cdc_valid     (cdc_valid),
    .cdc_edge_valid(cdc_edge_valid),
    .cdc_bank_sel  (cdc_bank_sel),
    .cdc_swap_ack  (cdc_swap_ack),
    .bank_coef     (bank_coef)
);

bind dt_cdc dt_cdc_sat_chk #(
    .NUM  (2 * DT_NFFT * 2),
    .IN_W (BMUL_WIDE_W),
    .OUT_W(DT_CDC_W)
) u_bmul_sat_chk (
    .clk     (clk),
    .sat_wide(bmul_wide),
    .sat_out (bmul_sat)
);

bind dt_cdc dt_cdc_sat_chk #(
    .NUM  (2 * 2 * DT_NEDGE * 2),
    .IN_W (RAW_WIDE_W),
    .OUT_W(DT_BIN_W)
) u_raw_sat_chk (
    .clk     (clk),
    .sat_wide(raw_wide),
    .sat_out (raw_sat)
);

bind dt_cdc dt_cdc_sat_chk #(
    .NUM  (2 * DT_NSMP * 2),
    .IN_W (OUT_WIDE_W),
    .OUT_W(DT_SMP_W)
) u_out_sat_chk (
    .clk     (clk),
    .sat_wide(out_wide),
    .sat_out (out_sat)
);

bind dt_cdc_rot dt_cdc_sat_chk #(
    .NUM  (DT_NFFT * 2),
    .IN_W (WIDE_W),
    .OUT_W(DT_CDC_W)
) u_rot_sat_chk (
    .clk     (clk),
    .sat_wide(rot_wide),
    .sat_out (rot_sat)
);
