// lbs_reset_sync: assertion at once at any phase of the clock, release after exactly STAGES edges
module tb_lbs_common_reset;

`ifndef RESET_STAGES
  `define RESET_STAGES 2
`endif

  localparam int unsigned Stages = `RESET_STAGES;
  localparam int unsigned Trials = 200;

  logic        clk;
  logic        rst_in_n;
  logic        rst_out_n;
  int unsigned errors;
  int unsigned edges;
  int unsigned releases;

  lbs_reset_sync #(
      .STAGES(Stages)
  ) dut (
      .clk      (clk),
      .rst_in_n (rst_in_n),
      .rst_out_n(rst_out_n)
  );

  initial begin
    clk = 1'b0;
    forever #10 clk = ~clk;
  end

  initial begin
    #(200 * Trials * (Stages + 10));
    $fatal(1, "watchdog: test did not finish");
  end

  always @(posedge clk) edges++;

  initial begin
    int unsigned start;
    errors = 0;
    edges = 0;
    releases = 0;
    rst_in_n = 1'b1;
    #1 rst_in_n = 1'b0;
    #1;
    if (rst_out_n !== 1'b0) begin
      $error("output not asserted at power-on");
      errors++;
    end

    for (int trial = 0; trial < Trials; trial++) begin
      // Release between two edges and count the edges until the output follows
      @(posedge clk);
      #($urandom_range(19, 1));
      rst_in_n = 1'b1;
      start = edges;
      while (rst_out_n !== 1'b1 && edges - start <= Stages + 2) begin
        @(posedge clk);
        #1;
      end
      if (edges - start != Stages) begin
        $error("released after %0d edges, expected %0d", edges - start, Stages);
        errors++;
      end
      releases++;

      // Run, then assert at a random phase; short pulses must reset the output too
      repeat ($urandom_range(5)) @(posedge clk);
      #($urandom_range(19, 1));
      rst_in_n = 1'b0;
      #1;
      if (rst_out_n !== 1'b0) begin
        $error("output not asserted with the input");
        errors++;
      end
      if (trial % 2 == 1) begin
        #1 rst_in_n = 1'b1;
        #1;
        if (rst_out_n !== 1'b0) begin
          $error("a short pulse did not reset the output");
          errors++;
        end
        #1 rst_in_n = 1'b0;
      end
      repeat ($urandom_range(3)) @(posedge clk);
      #1;
      if (rst_out_n !== 1'b0) begin
        $error("output released while the input is asserted");
        errors++;
      end
    end

    $display("%0d stages: %0d releases checked", Stages, releases);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
