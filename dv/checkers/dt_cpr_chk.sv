// ============================================================================
// dt_cpr_chk.sv : bound assertions for dt_cpr and its unwrap
// ============================================================================
module dt_cpr_chk #(
    parameter integer P = 64,
    parameter integer FRAME_LEN = 8192,
    parameter integer TRAIN_LEN = 64,
    parameter integer PILOT_GAP = 32
) (
    input wire clk,
    input wire rst_n,
    input wire foe_valid,
    input wire [P*20-1:0] foe_x,
    input wire [P*20-1:0] foe_y,
    input wire [$clog2(FRAME_LEN/P)+$clog2(P):0] foe_tag,
    input wire ctl_cpr_en,
    input wire cpr_valid,
    input wire [P*20-1:0] cpr_x,
    input wire [P*20-1:0] cpr_y,
    input wire [$clog2(FRAME_LEN/P)+$clog2(P):0] cpr_tag,
    input wire cpr_eq_valid,
    input wire cpr_pilot_valid,
    input wire [15:0] cpr_slip_count
);
  `include "dt_params.vh"
  `include "dt_cpr.vh"

  // Cycles since reset, so that $past never reaches into reset
  reg [31:0] age;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) age <= 32'd0;
    else if (age < 32'd1000) age <= age + 32'd1;
  end

  // ==========================================================================
  // Latency of data, tag and side outputs
  // ==========================================================================
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) age > DT_LAT_CPR |-> cpr_valid == $past(
      foe_valid, DT_LAT_CPR
  ));

  a_tag_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      age > DT_LAT_CPR && cpr_valid |-> cpr_tag == $past(
      foe_tag, DT_LAT_CPR
  ));

  a_eq_latency :
  assert property (@(posedge clk) disable iff (!rst_n) age > CPR_LAT_EQ |-> cpr_eq_valid == $past(
      foe_valid && ctl_cpr_en, CPR_LAT_EQ
  ));

  // dt_cpr's share of the equalizer loop: 7 clocks from the product size
  // down to P = 16, one clock more per extra word of window wait below that
  initial begin
    a_eq_loop_share : assert (CPR_LAT_EQ == 6 + CPR_WAIT && (P < 16 || CPR_LAT_EQ == 7));
    // 9 is the select-to-taps share of dt_eqa in Design Specification section 4.7.6
    a_loop_budget : assert (P < 16 || DT_LAT_MIMO + DT_LAT_FSYNC + DT_LAT_FOE + CPR_LAT_EQ + 9
        <= DT_EQ_LOOP_MAX);
  end

  a_pilot_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      age > CPR_LAT_PERR && cpr_pilot_valid
      |-> $past(
      foe_valid && foe_tag[DT_TAG_VLD_BIT], CPR_LAT_PERR
  ));

  // A disabled word passes unchanged
  a_bypass :
  assert property (@(posedge clk) disable iff (!rst_n) age > DT_LAT_CPR && cpr_valid && $past(
      !ctl_cpr_en, DT_LAT_CPR
  ) |-> cpr_x == $past(
      foe_x, DT_LAT_CPR
  ) && cpr_y == $past(
      foe_y, DT_LAT_CPR
  ));

  // ==========================================================================
  // Saturating count
  // ==========================================================================
  a_slip_count_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) age > 1 |-> cpr_slip_count >= $past(
      cpr_slip_count
  ));

endmodule

// ============================================================================
// Parallel unwrap against a sequential unwrap
// ============================================================================
module dt_cpr_unwrap_chk #(
    parameter integer P = 64,
    parameter integer TP_W = 5
) (
    input wire clk,
    input wire rst_n,
    input wire unwrap_valid,
    input wire unwrap_clear,
    input wire [P*TP_W-1:0] unwrap_phase,
    input wire [P*2-1:0] unwrap_quad,
    input wire [TP_W-1:0] carry_phase,
    input wire [1:0] carry_quad
);
  // The reference keeps the unwrapped phase in 1/128 turn and moves it, lane
  // by lane, to the copy of each estimate nearest the previous phase.
  reg [6:0] ref_phase;
  reg [6:0] walk;
  reg [6:0] estimate;
  reg [6:0] offset;
  reg [P*2-1:0] ref_quad_next;
  reg [P*2-1:0] ref_quad;
  reg checked;

  always @(*) begin : sequential_unwrap
    integer i;
    walk = ref_phase;
    for (i = 0; i < P; i = i + 1) begin
      estimate = {{2{unwrap_phase[i*TP_W+TP_W-1]}}, unwrap_phase[i*TP_W+:TP_W]};
      offset = ((estimate - walk + 7'd16) & 7'd31) - 7'd16;
      walk = walk + offset;
      ref_quad_next[i*2+:2] = 2'((walk - estimate) >> 5);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_phase <= 7'd0;
      checked   <= 1'b0;
    end else begin
      checked <= 1'b1;
      if (unwrap_clear) ref_phase <= 7'd0;
      else if (unwrap_valid) ref_phase <= walk;
    end
  end

  always @(posedge clk) ref_quad <= ref_quad_next;

  wire [6:0] carry = {carry_quad, 5'd0} + {{2{carry_phase[TP_W-1]}}, carry_phase};

  a_unwrap_equal :
  assert property (@(posedge clk) disable iff (!rst_n) checked |-> unwrap_quad == ref_quad);

  a_carry_equal :
  assert property (@(posedge clk) disable iff (!rst_n) checked |-> carry == ref_phase);

endmodule

bind dt_cpr dt_cpr_chk #(
    .P        (P),
    .FRAME_LEN(FRAME_LEN),
    .TRAIN_LEN(TRAIN_LEN),
    .PILOT_GAP(PILOT_GAP)
) u_dt_cpr_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .foe_valid      (foe_valid),
    .foe_x          (foe_x),
    .foe_y          (foe_y),
    .foe_tag        (foe_tag),
    .ctl_cpr_en     (ctl_cpr_en),
    .cpr_valid      (cpr_valid),
    .cpr_x          (cpr_x),
    .cpr_y          (cpr_y),
    .cpr_tag        (cpr_tag),
    .cpr_eq_valid   (cpr_eq_valid),
    .cpr_pilot_valid(cpr_pilot_valid),
    .cpr_slip_count (cpr_slip_count)
);

bind dt_cpr_unwrap dt_cpr_unwrap_chk #(
    .P(P)
) u_dt_cpr_unwrap_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .unwrap_valid(unwrap_valid),
    .unwrap_clear(unwrap_clear),
    .unwrap_phase(unwrap_phase),
    .unwrap_quad (unwrap_quad),
    .carry_phase (carry_phase),
    .carry_quad  (carry_quad)
);
