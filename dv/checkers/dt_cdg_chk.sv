// ============================================================================
// dt_cdg_chk.sv : bound assertions for dt_cdg
// ============================================================================
module dt_cdg_chk #(
    parameter int P      = 64,
    parameter int ADDR_W = 7,
    parameter int FILL   = 149,
    parameter int BUDGET = 256
) (
    input logic              clk,
    input logic              rst_n,
    input logic              ctl_cd_load,
    input logic              cdc_swap_ack,
    input logic              cdg_bank_we,
    input logic [ADDR_W-1:0] cdg_bank_addr,
    input logic              cdg_swap_req,
    input logic              cdg_busy
);

  localparam logic [ADDR_W-1:0] LAST_PAIR = '1;

  // Clocks since the last load, saturating
  int unsigned since_load;
  logic        loaded;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_load <= 0;
      loaded     <= 1'b0;
    end else if (ctl_cd_load) begin
      since_load <= 1;
      loaded     <= 1'b1;
    end else if (since_load < 100000) begin
      since_load <= since_load + 1;
    end
  end

  // ==========================================================================
  // Fill time
  // ==========================================================================
  initial begin
    if (FILL > BUDGET) $error("dt_cdg_chk: fill of %0d clocks exceeds %0d", FILL, BUDGET);
  end

  a_req_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      cdg_swap_req |-> loaded && since_load == FILL);

  a_req_made :
  assert property (@(posedge clk) disable iff (!rst_n)
      loaded && since_load == FILL |-> cdg_swap_req);

  a_write_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      cdg_bank_we |-> loaded && since_load >= FILL - 2 * P && since_load < FILL);

  // ==========================================================================
  // Write order and busy
  // ==========================================================================
  a_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      cdg_bank_we && cdg_bank_addr != LAST_PAIR && !ctl_cd_load
      |=> cdg_bank_we && cdg_bank_addr == $past(
      cdg_bank_addr
  ) + 1'b1);

  a_req_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cdg_swap_req |=> !cdg_swap_req);

  a_busy_rise :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_cd_load |=> cdg_busy);

  a_busy_cover :
  assert property (@(posedge clk) disable iff (!rst_n) cdg_bank_we || cdg_swap_req |-> cdg_busy);

  a_busy_ack :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      cdg_busy
  ) |-> $past(
      cdc_swap_ack
  ) && !$past(
      ctl_cd_load
  ));

endmodule

// ============================================================================
// Binds
// ============================================================================
bind dt_cdg dt_cdg_chk #(
    .P     (P),
    .ADDR_W(DT_BANK_ADDR_W),
    .FILL  (21 + 2 * P),
    .BUDGET(256)
) u_cdg_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .ctl_cd_load  (ctl_cd_load),
    .cdc_swap_ack (cdc_swap_ack),
    .cdg_bank_we  (cdg_bank_we),
    .cdg_bank_addr(cdg_bank_addr),
    .cdg_swap_req (cdg_swap_req),
    .cdg_busy     (cdg_busy)
);

bind dt_cdg dt_cdc_sat_chk #(
    .NUM  (4),
    .IN_W (ROUND_W),
    .OUT_W(DT_COEF_W)
) u_coef_sat_chk (
    .clk     (clk),
    .sat_wide(coef_wide),
    .sat_out (coef_sat)
);
