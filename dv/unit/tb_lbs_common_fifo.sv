// lbs_fifo against a queue model with random backpressure and resets in mid-traffic
module tb_lbs_common_fifo;

`ifndef FIFO_DEPTH
  `define FIFO_DEPTH 4
`endif

  localparam int unsigned Depth = `FIFO_DEPTH;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned Cycles = 20000;

  typedef logic [11:0] item_t;

  logic                     clk;
  logic                     rst_n;
  logic                     in_valid;
  logic                     in_ready;
  item_t                    in_data;
  logic                     out_valid;
  logic                     out_ready;
  item_t                    out_data;
  logic        [CountW-1:0] count;

  item_t                    model       [$];
  int unsigned              in_percent;
  int unsigned              out_percent;
  int unsigned              pushes;
  int unsigned              pops;
  int unsigned              errors;
  int unsigned              cycle;

  lbs_fifo #(
      .T    (item_t),
      .DEPTH(Depth)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Watchdog
  initial begin
    #(20 * Cycles + 10000);
    $fatal(1, "watchdog: test did not finish");
  end

  // Check at each edge, then drive the next inputs
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      // The first edge of a reset that starts with the simulation may still see the start state
      if (cycle > 0 && (in_ready || out_valid)) begin
        $error("ports open in reset: in_ready=%b out_valid=%b", in_ready, out_valid);
        errors++;
      end
      model.delete();
    end else begin
      if (count != CountW'(model.size())) begin
        $error("count %0d, model holds %0d", count, model.size());
        errors++;
      end
      if (out_valid != (model.size() != 0)) begin
        $error("out_valid %b with %0d items held", out_valid, model.size());
        errors++;
      end
      if (out_valid && out_ready) begin
        if (out_data !== model[0]) begin
          $error("popped %h, expected %h", out_data, model[0]);
          errors++;
        end
        void'(model.pop_front());
        pops++;
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
        pushes++;
      end
    end

    // A presented item stays until it is taken
    if (!in_valid || in_ready || !rst_n) begin
      in_valid <= ($urandom_range(99) < in_percent);
      in_data  <= item_t'($urandom);
    end
    out_ready <= ($urandom_range(99) < out_percent);
  end

  initial begin
    errors = 0;
    pushes = 0;
    pops = 0;
    cycle = 0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    in_percent = 50;
    out_percent = 50;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Phases of load and backpressure
    for (int phase = 0; phase < 20; phase++) begin
      in_percent  = $urandom_range(100, 10);
      out_percent = $urandom_range(100, 10);
      repeat (Cycles / 20) @(posedge clk);

      // Reset in mid-traffic, released at a random phase of the clock
      if (phase % 5 == 4) begin
        #($urandom_range(9, 1));
        rst_n = 1'b0;
        repeat ($urandom_range(3, 1)) @(posedge clk);
        #($urandom_range(9, 1));
        rst_n = 1'b1;
      end
    end

    in_percent  = 0;
    out_percent = 100;
    repeat (Depth + 4) @(posedge clk);
    if (model.size() != 0) begin
      $error("%0d items never came out", model.size());
      errors++;
    end
    if (pushes < Cycles / 20) begin
      $error("only %0d items went through", pushes);
      errors++;
    end
    $display("depth %0d: %0d pushed, %0d popped", Depth, pushes, pops);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
