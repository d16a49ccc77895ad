// lbs_crc32 against a bit-serial model of the polynomial, with a known answer
module tb_lbs_common_crc;

`ifndef CRC_WIDTH
  `define CRC_WIDTH 2048
`endif
`ifndef CRC_STAGES
  `define CRC_STAGES 2
`endif

  localparam int unsigned Width = `CRC_WIDTH;
  localparam int unsigned Stages = `CRC_STAGES;
  localparam int unsigned Words = 3000;

  // CRC-32/BZIP2 check value of the ASCII string "123456789"
  localparam logic [71:0] CheckString = "123456789";
  localparam logic [31:0] CheckValue = 32'hfc89_1918;

  typedef struct {
    logic [31:0] crc;
    int unsigned cycle;
  } expect_t;

  logic                    clk;
  logic                    rst_n;
  logic                    in_valid;
  logic        [Width-1:0] data;
  logic                    out_valid;
  logic        [     31:0] crc;
  logic                    check_in_valid;
  logic                    check_out_valid;
  logic        [     31:0] check_crc;

  expect_t                 pending         [$];
  int unsigned             cycle;
  int unsigned             errors;
  int unsigned             results;
  int unsigned             check_results;
  int unsigned             valid_percent;

  lbs_crc32 #(
      .DATA_W(Width),
      .STAGES(Stages)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .data     (data),
      .out_valid(out_valid),
      .crc      (crc)
  );

  lbs_crc32 #(
      .DATA_W(72),
      .STAGES(Stages)
  ) dut_check (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (check_in_valid),
      .data     (CheckString),
      .out_valid(check_out_valid),
      .crc      (check_crc)
  );

  // Bit-serial reference, most significant bit first
  function automatic logic [31:0] serial_crc(logic [Width-1:0] word, int unsigned bits);
    logic [31:0] state;
    logic feedback;
    state = 32'hffff_ffff;
    for (int i = int'(bits) - 1; i >= 0; i--) begin
      feedback = state[31] ^ word[i];
      state = {state[30:0], 1'b0} ^ (feedback ? 32'h04c1_1db7 : 32'h0);
    end
    return state ^ 32'hffff_ffff;
  endfunction

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int i = 0; i < Width; i += 32) begin
      word[i+:32] = $urandom;
    end
    case ($urandom_range(
        9
    ))
      0: word = '0;
      1: word = '1;
      default: ;
    endcase
    return word;
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    #(20 * Words + 100000);
    $fatal(1, "watchdog: test did not finish");
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      pending.delete();
      if (cycle > 0 && (out_valid || check_out_valid)) begin
        $error("valid output in reset");
        errors++;
      end
    end else begin
      if (out_valid) begin
        if (pending.size() == 0) begin
          $error("CRC result with no word outstanding");
          errors++;
        end else begin
          if (crc !== pending[0].crc) begin
            $error("CRC %h, expected %h", crc, pending[0].crc);
            errors++;
          end
          if (cycle - pending[0].cycle != Stages) begin
            $error("CRC latency %0d, expected %0d", cycle - pending[0].cycle, Stages);
            errors++;
          end
          void'(pending.pop_front());
          results++;
        end
      end
      if (check_out_valid) begin
        if (check_crc !== CheckValue) begin
          $error("CRC of \"123456789\" is %h, expected %h", check_crc, CheckValue);
          errors++;
        end
        check_results++;
      end
      if (in_valid) begin
        pending.push_back('{crc: serial_crc(data, Width), cycle: cycle});
      end
    end

    in_valid <= ($urandom_range(99) < valid_percent);
    data <= random_word();
    check_in_valid <= ($urandom_range(99) < 5);
  end

  initial begin
    errors = 0;
    results = 0;
    check_results = 0;
    cycle = 0;
    valid_percent = 70;
    in_valid = 1'b0;
    check_in_valid = 1'b0;
    data = '0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;

    // The reference itself must give the published check value
    if (serial_crc(Width'(CheckString), 72) !== CheckValue) begin
      $error("reference CRC of \"123456789\" is %h, expected %h", serial_crc(
             Width'(CheckString), 72), CheckValue);
      errors++;
    end

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int phase = 0; phase < 4; phase++) begin
      valid_percent = (phase == 1) ? 100 : $urandom_range(90, 20);
      repeat (Words / 4) @(posedge clk);

      // Reset with results in flight
      if (phase == 2) begin
        #2 rst_n = 1'b0;
        repeat (2) @(posedge clk);
        #3 rst_n = 1'b1;
      end
    end
    valid_percent = 0;
    repeat (Stages + 3) @(posedge clk);

    if (pending.size() != 0) begin
      $error("%0d words never gave a CRC", pending.size());
      errors++;
    end
    if (results < Words / 5 || check_results == 0) begin
      $error("only %0d results and %0d check results", results, check_results);
      errors++;
    end
    $display("%0d-bit words, %0d stages: %0d results, %0d check results", Width, Stages, results,
             check_results);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
