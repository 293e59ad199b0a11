// ============================================================================
// dt_ctl_chk.sv : bound assertions for dt_ctl
// ============================================================================
module dt_ctl_chk #(
    parameter int P         = 64,
    parameter int TIME_W    = 42,
    parameter int TIMEOUT_W = 24,
    parameter int NTIMEOUT  = 12,
    parameter bit [3:0] SEQ_IDLE       = 4'd0,
    parameter bit [3:0] SEQ_CD_SCAN    = 4'd2,
    parameter bit [3:0] SEQ_CD_LOAD    = 4'd3,
    parameter bit [3:0] SEQ_TIMING     = 4'd4,
    parameter bit [3:0] SEQ_CMA        = 4'd5,
    parameter bit [3:0] SEQ_RDE        = 4'd6,
    parameter bit [3:0] SEQ_FRAME_SRCH = 4'd7,
    parameter bit [3:0] SEQ_COARSE     = 4'd8,
    parameter bit [3:0] SEQ_PLL        = 4'd9,
    parameter bit [3:0] SEQ_CARRIER    = 4'd10,
    parameter bit [3:0] SEQ_DD         = 4'd11,
    parameter bit [3:0] SEQ_FRAME_LOCK = 4'd12,
    parameter bit [3:0] SEQ_LOCKED     = 4'd13
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_snap,
    input logic                   psel,
    input logic                   penable,
    input logic                   pwrite,
    input logic                   pready,
    input logic                   pslverr,
    input logic                   irq,
    input logic [            4:0] irq_status,
    input logic [            4:0] irq_enable,
    input logic [     TIME_W-1:0] ctl_symtime,
    input logic [            3:0] state,
    input logic [NTIMEOUT*TIMEOUT_W-1:0] timeouts,
    input logic                   ctl_llr_en,
    input logic                   ctl_dp_reset,
    input logic                   dmap_sf_open,
    input logic [            3:0] drain,
    input logic                   ctl_cde_start,
    input logic                   ctl_cd_load,
    input logic                   snap_rd_en,
    input logic                   snap_busy,
    input logic                   fsync_found,
    input logic                   fsync_lagged,
    input logic                   fsync_lock,
    input logic                   fsync_ts_valid
);
  function automatic bit in_acq(input logic [3:0] st);
    return st >= SEQ_CD_SCAN && st <= SEQ_FRAME_LOCK;
  endfunction

  // TIMEOUTn of each timed state, from the timeout table of the dt_ctl section
  function automatic int timeout_of(input logic [3:0] st);
    case (st)
      SEQ_CD_SCAN:    return 1;
      SEQ_CD_LOAD:    return 2;
      SEQ_TIMING:     return 3;
      SEQ_CMA:        return 4;
      SEQ_FRAME_SRCH: return 5;
      SEQ_CARRIER:    return 6;
      SEQ_FRAME_LOCK: return 7;
      SEQ_RDE:        return 8;
      SEQ_COARSE:     return 9;
      SEQ_PLL:        return 10;
      SEQ_DD:         return 11;
      default:        return -1;
    endcase
  endfunction

  wire access = psel & penable;

  // ==========================================================================
  // APB
  // ==========================================================================
  a_reg_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) access && !in_snap |-> pready);

  a_snap_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && in_snap && !pwrite && !pready |=> access && pready);

  a_err_only_on_complete :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> access && pready);

  a_snap_write_err :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && pready && pwrite && in_snap |-> pslverr);

  a_snap_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) snap_rd_en |-> !snap_busy);

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable));

  // ==========================================================================
  // Time base and pulses
  // ==========================================================================
  logic started;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) started <= 1'b0;
    else started <= 1'b1;
  end

  a_symtime_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      started |-> ctl_symtime == $past(ctl_symtime) + TIME_W'(P));

  a_cde_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_cde_start |=> !ctl_cde_start);

  a_cd_load_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_cd_load |=> !ctl_cd_load);

  // ==========================================================================
  // LLR gate and soft reset
  // ==========================================================================
  a_llr_only_locked :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_llr_en |-> state == SEQ_LOCKED);

  a_llr_off_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_dp_reset |-> !ctl_llr_en);

  // The reset rises after the gate has been low for at least four clocks
  a_reset_after_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(ctl_dp_reset) |-> !$past(ctl_llr_en, 1) && !$past(ctl_llr_en, 2) &&
                               !$past(ctl_llr_en, 3) && !$past(ctl_llr_en, 4));

  // An open superframe delays the reset until the drain limit
  a_reset_waits_for_close :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(ctl_dp_reset) && $past(dmap_sf_open) |-> $past(drain) == 4'd15);

  // LOCKED is entered only with a training stamped in frame lock
  a_locked_at_stamp :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == SEQ_FRAME_LOCK ##1 state == SEQ_LOCKED |->
          $past(fsync_lock) && $past(fsync_ts_valid));

  // ==========================================================================
  // Sequencer progress bound
  // ==========================================================================
  // Clocks spent in the current state and in the current attempt, both
  // counting the present clock
  logic [ 3:0] prev_state_q;
  logic [31:0] state_count_q;
  logic [31:0] acq_count_q;
  logic [31:0] state_clocks;
  logic [31:0] acq_clocks;
  logic [31:0] bound;
  logic        held_q;
  logic [NTIMEOUT*TIMEOUT_W-1:0] start_timeouts_q;
  logic        held;

  assign state_clocks = (state != prev_state_q) ? 32'd1 : state_count_q + 1;
  assign acq_clocks   = in_acq(state) ? acq_count_q + 1 : 32'd0;
  assign held         = held_q && timeouts == start_timeouts_q;

  always_comb begin
    bound = 0;
    for (int i = 1; i < NTIMEOUT; i++) bound += 32'(timeouts[i*TIMEOUT_W+:TIMEOUT_W]) + 1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_state_q     <= SEQ_IDLE;
      state_count_q    <= 0;
      acq_count_q      <= 0;
      held_q           <= 1'b0;
      start_timeouts_q <= '0;
    end else begin
      prev_state_q  <= state;
      state_count_q <= state_clocks;
      acq_count_q   <= acq_clocks;
      if (in_acq(state)) begin
        held_q <= held;
      end else begin
        held_q           <= 1'b1;
        start_timeouts_q <= timeouts;
      end
    end
  end

  // COARSE is entered only from FRAME_SRCH, on a training found and not lagged
  a_coarse_after_search :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == SEQ_COARSE && $past(state) != SEQ_COARSE |->
          $past(state) == SEQ_FRAME_SRCH && $past(fsync_found) && !$past(fsync_lagged));

  // Checked only while software leaves the TIMEOUT registers alone
  a_acq_bound :
  assert property (@(posedge clk) disable iff (!rst_n) held |-> acq_clocks <= bound);

  for (genvar s = 1; s < NTIMEOUT; s++) begin : g_state
    a_state_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        timeout_of(state) == s && held |->
            state_clocks <= 32'(timeouts[s*TIMEOUT_W+:TIMEOUT_W]) + 1);
  end

endmodule

bind dt_ctl dt_ctl_chk #(
    .P             (P),
    .TIME_W        (DT_TIME_W),
    .TIMEOUT_W     (DT_CTL_TIMEOUT_W),
    .NTIMEOUT      (DT_CTL_NTIMEOUT),
    .SEQ_IDLE      (DT_SEQ_IDLE),
    .SEQ_CD_SCAN   (DT_SEQ_CD_SCAN),
    .SEQ_CD_LOAD   (DT_SEQ_CD_LOAD),
    .SEQ_TIMING    (DT_SEQ_TIMING),
    .SEQ_CMA       (DT_SEQ_CMA),
    .SEQ_RDE       (DT_SEQ_RDE),
    .SEQ_FRAME_SRCH(DT_SEQ_FRAME_SRCH),
    .SEQ_COARSE    (DT_SEQ_COARSE),
    .SEQ_PLL       (DT_SEQ_PLL),
    .SEQ_CARRIER   (DT_SEQ_CARRIER),
    .SEQ_DD        (DT_SEQ_DD),
    .SEQ_FRAME_LOCK(DT_SEQ_FRAME_LOCK),
    .SEQ_LOCKED    (DT_SEQ_LOCKED)
) u_ctl_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_snap       (paddr[12]),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .pready        (pready),
    .pslverr       (pslverr),
    .irq           (irq),
    .irq_status    (u_regs.irq_status_q),
    .irq_enable    (u_regs.irq_enable_q),
    .ctl_symtime   (ctl_symtime),
    .state         (u_seq.state_q),
    .timeouts      (u_regs.timeouts_q),
    .ctl_llr_en    (ctl_llr_en),
    .ctl_dp_reset  (ctl_dp_reset),
    .dmap_sf_open  (dmap_sf_open),
    .drain         (drain_q),
    .ctl_cde_start (ctl_cde_start),
    .ctl_cd_load   (ctl_cd_load),
    .snap_rd_en    (u_regs.reg_snap_rd_en),
    .snap_busy     (u_snap.busy_q),
    .fsync_found   (fsync_found),
    .fsync_lagged  (fsync_lagged),
    .fsync_lock    (fsync_lock),
    .fsync_ts_valid(fsync_ts_valid)
);
