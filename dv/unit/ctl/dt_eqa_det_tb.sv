// ============================================================================
// dt_eqa_det_tb.sv : tap sets in, engine delay and DGD out
// ============================================================================
module dt_eqa_det_tb;
  localparam integer TAPS_W = 4 * 15 * 2 * 12;
  localparam integer MAX_SETS = 256;

  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  logic              start = 1'b0;
  logic [TAPS_W-1:0] taps = '0;
  logic              done_delay;
  logic              done_dgd;
  logic              busy_delay;
  logic              busy_dgd;
  logic [      15:0] delay;
  logic [      15:0] curv;
  logic [      15:0] unused_curv;
  logic [      15:0] dgd;
  logic [      15:0] unused_delay;
  logic [      15:0] unused_dgd;
  logic [TAPS_W-1:0] sets[MAX_SETS];
  string             stim;
  string             resp;
  int                count;
  int                fd;
  int                clocks_delay;
  int                clocks_dgd;

  dt_eqa_det #(
      .P        (4),
      .FRAME_LEN(256),
      .TRAIN_LEN(16),
      .PILOT_GAP(8),
      .WITH_DGD (0)
  ) u_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .det_start(start),
      .det_abort(1'b0),
      .det_taps (taps),
      .det_busy (busy_delay),
      .det_done (done_delay),
      .det_delay(delay),
      .det_curv (curv),
      .det_dgd  (unused_dgd)
  );

  dt_eqa_det #(
      .P        (4),
      .FRAME_LEN(256),
      .TRAIN_LEN(16),
      .PILOT_GAP(8),
      .WITH_DGD (1)
  ) u_dgd (
      .clk      (clk),
      .rst_n    (rst_n),
      .det_start(start),
      .det_abort(1'b0),
      .det_taps (taps),
      .det_busy (busy_dgd),
      .det_done (done_dgd),
      .det_delay(unused_delay),
      .det_curv (unused_curv),
      .det_dgd  (dgd)
  );

  always #5 clk = ~clk;

  // Each set is started in one clock and changed in the next, so that a
  // result that read the bus after the start clock would show it
  initial begin
    if (!$value$plusargs("stim=%s", stim) || !$value$plusargs("resp=%s", resp) ||
        !$value$plusargs("count=%d", count)) begin
      $fatal(1, "missing +stim, +resp or +count");
    end
    $readmemh(stim, sets);
    fd = $fopen(resp, "w");
    @(negedge clk) rst_n = 1'b1;
    for (int n = 0; n < count; n++) begin
      @(negedge clk);
      taps  = sets[n];
      start = 1'b1;
      @(negedge clk);
      start = 1'b0;
      taps  = ~sets[n];
      clocks_delay = 0;
      clocks_dgd = 0;
      for (int k = 1; k < 200 && !(done_dgd && clocks_delay > 0); k++) begin
        @(posedge clk);
        #1;
        if (done_delay && clocks_delay == 0) clocks_delay = k;
        if (done_dgd && clocks_dgd == 0) clocks_dgd = k;
      end
      $fwrite(fd, "%0d %0d %0d %0d %0d %0d %0d\n", $signed(delay), dgd, clocks_delay, clocks_dgd,
              busy_delay, busy_dgd, $signed(curv));
    end
    $fclose(fd);
    $finish;
  end
endmodule
