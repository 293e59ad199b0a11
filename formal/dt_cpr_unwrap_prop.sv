// ============================================================================
// dt_cpr_unwrap_prop.sv : parallel unwrap against a sequential unwrap
// ============================================================================
module dt_cpr_unwrap_prop (
    clk,
    rst_n,
    unwrap_valid,
    unwrap_clear,
    unwrap_phase
);
  localparam integer P = 4;
  localparam integer TP_W = 5;

  input wire clk;
  input wire rst_n;
  input wire unwrap_valid;
  input wire unwrap_clear;
  input wire [P*TP_W-1:0] unwrap_phase;

  wire [P*2-1:0] unwrap_quad;
  wire unwrap_rough;

  dt_cpr_unwrap #(
      .P        (P),
      .FRAME_LEN(256),
      .TRAIN_LEN(16),
      .PILOT_GAP(8)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .unwrap_valid(unwrap_valid),
      .unwrap_clear(unwrap_clear),
      .unwrap_phase(unwrap_phase),
      .unwrap_full ({P{1'b1}}),
      .unwrap_quad (unwrap_quad),
      .unwrap_rough(unwrap_rough)
  );

  // ==========================================================================
  // Sequential reference
  // ==========================================================================
  // The reference keeps the unwrapped phase in 1/128 turn and moves it, lane
  // by lane, to the copy of each estimate nearest the previous phase.
  reg [6:0] ref_phase;
  reg [6:0] walk;
  reg [6:0] estimate;
  reg [6:0] offset;
  reg [P*2-1:0] ref_quad_next;
  reg [P*2-1:0] ref_quad;
  reg checked;
  integer i;

  always @(*) begin
    walk = ref_phase;
    for (i = 0; i < P; i = i + 1) begin
      estimate = {{2{unwrap_phase[i*TP_W+TP_W-1]}}, unwrap_phase[i*TP_W+:TP_W]};
      offset = ((estimate - walk + 7'd16) & 7'd31) - 7'd16;
      walk = walk + offset;
      ref_quad_next[i*2+:2] = (walk - estimate) >> 5;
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

  // ==========================================================================
  // Properties
  // ==========================================================================
  wire [6:0] dut_phase = {u_dut.carry_quad, 5'd0} + {{2{u_dut.carry_phase[TP_W-1]}}, u_dut.carry_phase};

  always @(posedge clk) begin
    if (rst_n && checked) begin
      assert (unwrap_quad == ref_quad);
      assert (dut_phase == ref_phase);
    end
  end

`ifdef FORMAL
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);
`endif

endmodule
