// lbs_reset_ctrl: isolation, reset and release cycles of a lone reset driven with the clock
`timescale 1ps / 1ps

module tb_lbs_common_reset_ctrl;

  localparam int unsigned Trials = 300;

  // Cycles after the first low (or high) cycle of the request
  localparam int unsigned IsolateAt = 3;
  localparam int unsigned ResetAt = 6;
  localparam int unsigned ReleaseAt = 3;
  localparam int unsigned LiftAt = 6;

  logic clk = 1'b0;
  always #5 clk = !clk;

  logic por_n;
  logic rst_req_n;
  logic rst_out_n;
  logic iso;
  int unsigned errors = 0;
  longint cycle = 0;

  lbs_reset_ctrl dut (
      .clk      (clk),
      .por_n    (por_n),
      .rst_req_n(rst_req_n),
      .rst_out_n(rst_out_n),
      .iso      (iso)
  );

  // Cycle k is the one after the k-th rising edge
  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string message);
    errors++;
    if (errors <= 10) $error("cycle %0d: %s", cycle, message);
  endtask

  // Outputs of the cycle that began at the last rising edge
  task automatic expect_outputs(logic expected_iso, logic expected_rst_n, string what);
    #1;
    if (iso !== expected_iso || rst_out_n !== expected_rst_n) begin
      fail($sformatf(
           "%s: iso %b rst_out_n %b, expected %b %b",
           what,
           iso,
           rst_out_n,
           expected_iso,
           expected_rst_n
           ));
    end
  endtask

  initial begin
    int unsigned hold;
    int unsigned gap;

    por_n = 1'b0;
    rst_req_n = 1'b1;
    repeat (3) @(posedge clk);
    expect_outputs(1'b1, 1'b0, "power-on");
    por_n <= 1'b1;
    repeat (12) @(posedge clk);
    expect_outputs(1'b0, 1'b1, "after power-on");

    for (int trial = 0; trial < Trials; trial++) begin
      hold = $urandom_range(40, 4);
      gap  = $urandom_range(30, LiftAt + 2);

      // The request is first low in the cycle after this edge, cycle 0 below
      @(posedge clk);
      rst_req_n <= 1'b0;
      for (int k = 0; k < int'(hold); k++) begin
        @(posedge clk);
        if (k == int'(hold) - 1) rst_req_n <= 1'b1;
        // The edge just taken starts cycle k + 1
        if (k + 1 < int'(IsolateAt)) expect_outputs(1'b0, 1'b1, "before isolation");
        else if (k + 1 < int'(ResetAt)) expect_outputs(1'b1, 1'b1, "isolated before the reset");
        else expect_outputs(1'b1, 1'b0, "in reset");
      end

      // The request is first high in cycle 0 below. A request shorter than the isolation
      // lead still reaches the reset, so the release counts from whichever comes later.
      for (int k = 1; k <= int'(LiftAt) + 1; k++) begin
        @(posedge clk);
        if (hold < ResetAt && int'(hold) + k < int'(ResetAt)) continue;
        if (k < int'(ReleaseAt)) expect_outputs(1'b1, 1'b0, "in reset after the request rose");
        else if (k < int'(LiftAt)) expect_outputs(1'b1, 1'b1, "released, still isolated");
        else expect_outputs(1'b0, 1'b1, "running again");
      end
      repeat (gap) @(posedge clk);
      expect_outputs(1'b0, 1'b1, "between requests");
    end

    if (errors == 0) $display("TEST PASSED reset_ctrl: %0d lone resets", Trials);
    else $error("TEST FAILED reset_ctrl with %0d errors", errors);
    $finish;
  end

endmodule
