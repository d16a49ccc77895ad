// SECDED encoder and decoder against a textbook extended Hamming model, over several widths
module tb_lbs_common_secded;

  localparam int unsigned NumWidths = 11;
  localparam int unsigned Widths[NumWidths] = '{1, 4, 8, 11, 26, 57, 64, 120, 247, 1024, 2100};
  localparam int unsigned Words = 40;

  int unsigned errors;
  int unsigned done_count;
  int unsigned checks;

  initial begin
    errors = 0;
    done_count = 0;
    checks = 0;
  end

  for (genvar w = 0; w < NumWidths; w++) begin : gen_width
    localparam int unsigned DataW = Widths[w];
    localparam int unsigned CodeW = DataW + lbs_pkg::secded_check_bits(DataW);

    logic [DataW-1:0] data;
    logic [CodeW-1:0] code;
    logic [CodeW-1:0] received;
    logic [DataW-1:0] decoded;
    logic             single_err;
    logic             double_err;

    lbs_secded_enc #(
        .DATA_W(DataW)
    ) dut_enc (
        .data(data),
        .code(code)
    );

    lbs_secded_dec #(
        .DATA_W(DataW)
    ) dut_dec (
        .code      (received),
        .data      (decoded),
        .single_err(single_err),
        .double_err(double_err)
    );

    // Textbook construction: positions 1 to n, check bits at powers of two, data bits at the
    // others in order, then the overall parity over all n positions
    function automatic logic [CodeW-1:0] model_encode(logic [DataW-1:0] word);
      int unsigned hamming_bits;
      int unsigned total;
      int unsigned next_data;
      logic [4095:0] positions;
      logic [CodeW-1:0] result;
      hamming_bits = 0;
      while ((1 << hamming_bits) < DataW + hamming_bits + 1) hamming_bits++;
      total = DataW + hamming_bits;
      positions = '0;
      next_data = 0;
      for (int unsigned p = 1; p <= total; p++) begin
        if ((p & (p - 1)) != 0) begin
          positions[p] = word[next_data];
          next_data++;
        end
      end
      for (int unsigned j = 0; j < hamming_bits; j++) begin
        for (int unsigned p = 1; p <= total; p++) begin
          if ((p & (1 << j)) != 0 && (p & (p - 1)) != 0) begin
            positions[1<<j] ^= positions[p];
          end
        end
      end
      result = '0;
      result[DataW-1:0] = word;
      for (int unsigned j = 0; j < hamming_bits; j++) begin
        result[DataW+j] = positions[1<<j];
      end
      result[CodeW-1] = 1'b0;
      for (int unsigned p = 1; p <= total; p++) result[CodeW-1] ^= positions[p];
      return result;
    endfunction

    function automatic logic [DataW-1:0] random_data();
      logic [DataW-1:0] word;
      for (int unsigned i = 0; i < DataW; i++) word[i] = 1'($urandom);
      return word;
    endfunction

    task automatic expect_result(string what, logic [DataW-1:0] want, logic want_single,
                                 logic want_double, logic check_data);
      #1;
      checks++;
      if (single_err !== want_single || double_err !== want_double ||
          (check_data && decoded !== want)) begin
        $error("width %0d, %s: single %b double %b, data %s", DataW, what, single_err, double_err,
               (decoded === want) ? "right" : "wrong");
        errors++;
      end
    endtask

    initial begin
      logic [CodeW-1:0] expected;
      int unsigned first;
      int unsigned second;
      #10;
      for (int n = 0; n < Words; n++) begin
        data = (n == 0) ? '0 : (n == 1) ? '1 : random_data();
        #1;
        expected = model_encode(data);
        if (code !== expected) begin
          $error("width %0d: code %h, model %h", DataW, code, expected);
          errors++;
        end

        // Clean word
        received = code;
        expect_result("clean word", data, 1'b0, 1'b0, 1'b1);

        // Every single flip, data and check bits alike
        for (int unsigned b = 0; b < CodeW; b++) begin
          received = code;
          received[b] = ~received[b];
          expect_result($sformatf("flip of bit %0d", b), data, 1'b1, 1'b0, 1'b1);
        end

        // Random double flips
        for (int t = 0; t < 64 && CodeW > 1; t++) begin
          first  = $urandom_range(CodeW - 1);
          second = $urandom_range(CodeW - 1);
          if (first == second) second = (first + 1) % CodeW;
          received = code;
          received[first] = ~received[first];
          received[second] = ~received[second];
          expect_result($sformatf("flips of bits %0d and %0d", first, second), data, 1'b0, 1'b1,
                        1'b0);
        end
      end
      done_count++;
    end
  end

  initial begin
    #100000000;
    $fatal(1, "watchdog: test did not finish");
  end

  initial begin
    wait (done_count == NumWidths);
    $display("%0d widths, %0d decoder checks", NumWidths, checks);
    if (checks < NumWidths * Words) begin
      $error("only %0d checks ran", checks);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
