// ============================================================================
// miter_checkers.sv : invariants and input assumptions of the miter proofs
// ============================================================================

// ---- Clocks since a reset ------------------------------------------------------------
// 0 in the reset clocks and the first clock after, then 1 and 2, where it stays.
// The count starts at 2, because the first state of a proof is not a reset.
module miter_reset_age (
    clk,
    rst_n,
    age
);
  input wire clk;
  input wire rst_n;
  output reg [1:0] age = 2'd2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) age <= 2'd0;
    else if (age != 2'd2) age <= age + 2'd1;
  end
endmodule

// ============================================================================
// dt_fsync_ts
// ============================================================================
// The captured phase can differ between the halves only until the first
// capture after a reset, and no capture is then in flight.
module dt_fsync_ts_miter_inv (
    gold_cap_phase,
    gate_cap_phase,
    pend
);
  parameter integer CAP_W = 1;
  parameter integer PEND_W = 1;
  input wire [CAP_W-1:0] gold_cap_phase;
  input wire [CAP_W-1:0] gate_cap_phase;
  input wire [PEND_W-1:0] pend;

  always @* begin
    if (gold_cap_phase != gate_cap_phase) assert (pend == {PEND_W{1'b0}});
  end
endmodule

// ============================================================================
// dt_foe
// ============================================================================
// fsync_valid is low in the second clock after a reset, which the check of
// dt_fsync below proves. The frequency word used can differ only in the first
// clock after a reset and the next phase only in the second.
module dt_foe_miter_env (
    clk,
    rst_n,
    fsync_valid,
    gold_freq_used,
    gate_freq_used,
    gold_phase_next,
    gate_phase_next
);
  parameter integer NW = 1;
  input wire clk;
  input wire rst_n;
  input wire fsync_valid;
  input wire [NW-1:0] gold_freq_used;
  input wire [NW-1:0] gate_freq_used;
  input wire [NW-1:0] gold_phase_next;
  input wire [NW-1:0] gate_phase_next;

  wire [1:0] age;

  miter_reset_age u_age (
      .clk  (clk),
      .rst_n(rst_n),
      .age  (age)
  );

  always @* begin
    if (rst_n && age == 2'd1) assume (!fsync_valid);
    if (gold_freq_used != gate_freq_used) assert (age == 2'd0);
    if (gold_phase_next != gate_phase_next) assert (age == 2'd1);
  end
endmodule

// ---- Discharge on dt_mimo and dt_fsync --------------------------------------------
// Both units share the datapath reset at the top level, and dt_mimo's valid
// drives dt_fsync's. Every other input is left free.
module dt_fsync_valid_check (
    clk,
    rst_n
);
  parameter integer P = 4;
  parameter integer FRAME_LEN = 256;
  parameter integer TRAIN_LEN = 16;
  parameter integer PILOT_GAP = 8;
  input wire clk;
  input wire rst_n;

  wire mimo_valid;
  wire fsync_valid;
  wire [1:0] age;

  dt_mimo #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_mimo (
      .clk       (clk),
      .rst_n     (rst_n),
      .mimo_valid(mimo_valid)
  );

  dt_fsync #(
      .P        (P),
      .FRAME_LEN(FRAME_LEN),
      .TRAIN_LEN(TRAIN_LEN),
      .PILOT_GAP(PILOT_GAP)
  ) u_fsync (
      .clk        (clk),
      .rst_n      (rst_n),
      .mimo_valid (mimo_valid),
      .fsync_valid(fsync_valid)
  );

  miter_reset_age u_age (
      .clk  (clk),
      .rst_n(rst_n),
      .age  (age)
  );

  always @* begin
    if (rst_n && age == 2'd1) assert (!fsync_valid);
  end
endmodule

// ============================================================================
// dt_fsync_quad
// ============================================================================
// The valid bit of stage 2 can differ only in the first clock after a reset,
// that of stage 3 only in the second. The training sum can then differ only
// until the first word of a run reloads it, so no last word is on its way
// unless a first word is ahead of it or with it.
module dt_fsync_quad_miter_inv (
    clk,
    rst_n,
    gold_s2_valid,
    gate_s2_valid,
    gold_s3_valid,
    gate_s3_valid,
    gold_acc,
    gate_acc,
    run,
    s1_first,
    s2_first,
    s3_first,
    s1_last,
    s2_last,
    s3_last,
    acc_ready
);
  parameter integer ACC_W = 1;
  input wire clk;
  input wire rst_n;
  input wire gold_s2_valid;
  input wire gate_s2_valid;
  input wire gold_s3_valid;
  input wire gate_s3_valid;
  input wire [ACC_W-1:0] gold_acc;
  input wire [ACC_W-1:0] gate_acc;
  input wire run;
  input wire s1_first;
  input wire s2_first;
  input wire s3_first;
  input wire s1_last;
  input wire s2_last;
  input wire s3_last;
  input wire acc_ready;

  wire [1:0] age;

  miter_reset_age u_age (
      .clk  (clk),
      .rst_n(rst_n),
      .age  (age)
  );

  always @* begin
    if (gold_s2_valid != gate_s2_valid) assert (age == 2'd0 && !s2_first && !s2_last);
    if (gold_s3_valid != gate_s3_valid)
      assert (age == 2'd1 && !s3_first && !s3_last && !s2_first && !s2_last);
    if (gold_acc != gate_acc) begin
      assert (!acc_ready);
      assert (!s3_last || s3_first);
      assert (!s2_last || s2_first || s3_first);
      assert (!s1_last || s1_first || s2_first || s3_first);
      assert (!run || s1_first || s2_first || s3_first);
    end
  end
endmodule

// ============================================================================
// dt_cde
// ============================================================================
// The last result stage can differ only while the scan is idle, the phase-end
// pulse only up to the first clock of a scan and the flat check one clock
// later. The peak and the coarse sum can differ only until the first round
// result of a coarse phase overwrites them, and the flat test products one
// clock longer. Flags are {round_first, refine, phase_end, last, first, valid}.
module dt_cde_miter_inv (
    state,
    round,
    flags,
    acc_flag,
    acc_last,
    r1_flag,
    r1_valid,
    r2_flag,
    gold_r2_valid,
    gate_r2_valid,
    gold_phase_done,
    gate_phase_done,
    gold_flat_check,
    gate_flat_check,
    gold_best_m,
    gate_best_m,
    gold_best_n,
    gate_best_n,
    gold_coarse_sum,
    gate_coarse_sum,
    gold_flat_lhs,
    gate_flat_lhs,
    gold_flat_rhs,
    gate_flat_rhs
);
  parameter integer FLAG_W = 6;
  parameter integer STAGES = 1;
  parameter integer M_W = 1;
  parameter integer N_W = 1;
  parameter integer SUM_W = 1;
  parameter integer LHS_W = 1;
  parameter integer RHS_W = 1;
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_COARSE = 3'd1;

  input wire [2:0] state;
  input wire [4:0] round;
  input wire [STAGES*FLAG_W-1:0] flags;
  input wire [FLAG_W-1:0] acc_flag;
  input wire acc_last;
  input wire [FLAG_W-1:0] r1_flag;
  input wire r1_valid;
  input wire [FLAG_W-1:0] r2_flag;
  input wire gold_r2_valid;
  input wire gate_r2_valid;
  input wire gold_phase_done;
  input wire gate_phase_done;
  input wire gold_flat_check;
  input wire gate_flat_check;
  input wire [M_W-1:0] gold_best_m;
  input wire [M_W-1:0] gate_best_m;
  input wire [N_W-1:0] gold_best_n;
  input wire [N_W-1:0] gate_best_n;
  input wire [SUM_W-1:0] gold_coarse_sum;
  input wire [SUM_W-1:0] gate_coarse_sum;
  input wire [LHS_W-1:0] gold_flat_lhs;
  input wire [LHS_W-1:0] gate_flat_lhs;
  input wire [RHS_W-1:0] gold_flat_rhs;
  input wire [RHS_W-1:0] gate_flat_rhs;

  // Last word of coarse round 0
  function automatic first_last(input [FLAG_W-1:0] flag);
    first_last = flag[0] && flag[2] && flag[5] && !flag[4];
  endfunction

  wire idle = (state == ST_IDLE);
  wire coarse = (state == ST_COARSE);
  wire acc_first = acc_last && first_last({acc_flag[FLAG_W-1:1], 1'b1});
  wire r1_first = r1_valid && first_last({r1_flag[FLAG_W-1:1], 1'b1});
  wire r2_first = gold_r2_valid && first_last({r2_flag[FLAG_W-1:1], 1'b1});

  // The halves start equal from any state, so the bounds on the flag pipeline
  // are asserted only once a reset has made them differ.
  wire differ = (gold_r2_valid != gate_r2_valid) || (gold_phase_done != gate_phase_done)
              || (gold_flat_check != gate_flat_check) || (gold_best_m != gate_best_m)
              || (gold_best_n != gate_best_n) || (gold_coarse_sum != gate_coarse_sum)
              || (gold_flat_lhs != gate_flat_lhs) || (gold_flat_rhs != gate_flat_rhs);

  reg pending;
  integer stage;

  always @* begin
    pending = (round == 5'd0) || acc_first || r1_first || r2_first;
    for (stage = 0; stage < STAGES; stage = stage + 1) begin
      if (first_last(flags[stage*FLAG_W+:FLAG_W])) begin
        pending = 1'b1;
        if (differ) assert (coarse && round <= stage + 1);
      end
    end
    if (differ && acc_first) assert (coarse && round <= STAGES + 1);
    if (differ && r1_first) assert (coarse && round <= STAGES + 2);
    if (differ && r2_first) assert (coarse && round <= STAGES + 3);

    if (gold_r2_valid != gate_r2_valid) assert (idle);
    if (gold_phase_done != gate_phase_done) assert (idle || (coarse && round == 5'd0));
    if (gold_flat_check != gate_flat_check) assert (idle || (coarse && round <= 5'd1));
    if (gold_best_m != gate_best_m || gold_best_n != gate_best_n
        || gold_coarse_sum != gate_coarse_sum)
      assert (idle || (coarse && pending));
    if (gold_flat_lhs != gate_flat_lhs || gold_flat_rhs != gate_flat_rhs)
      assert (idle || (coarse && round <= STAGES + 4));
  end
endmodule
