// RAM wrappers against an array model: random reads and writes, read data held between reads,
// reads of the word written in the same cycle, and a reset between accesses
module tb_lbs_common_ram;

`ifndef RAM_DEPTH
  `define RAM_DEPTH 64
`endif
`ifndef RAM_WIDTH
  `define RAM_WIDTH 32
`endif
`ifndef RAM_BYPASS
  `define RAM_BYPASS 1
`endif
`ifndef RAM_LATE_ADDR
  `define RAM_LATE_ADDR 0
`endif

  localparam int unsigned Depth = `RAM_DEPTH;
  localparam int unsigned Width = `RAM_WIDTH;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned Cycles = 20000;

  typedef logic [Width-1:0] word_t;

  logic                    clk;
  logic                    rst_n;
  bit                      idle;

  // Single port
  logic                    en;
  logic                    we;
  logic        [AddrW-1:0] addr;
  word_t                   wdata;
  word_t                   rdata;

  // One read and one write port
  logic                    re2;
  logic        [AddrW-1:0] raddr2;
  word_t                   rdata2;
  logic                    we2;
  logic        [AddrW-1:0] waddr2;
  word_t                   wdata2;

  word_t                   model       [Depth];
  bit                      written     [Depth];
  word_t                   model2      [Depth];
  bit                      written2    [Depth];
  word_t                   expect1;
  bit                      known1;
  word_t                   expect2;
  bit                      known2;
  int unsigned             errors;
  int unsigned             reads1;
  int unsigned             reads2;
  int unsigned             collisions;
  int unsigned             hot_percent;

  lbs_ram_1p #(
      .DEPTH(Depth),
      .WIDTH(Width)
  ) dut_1p (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  lbs_ram_1r1w #(
      .DEPTH    (Depth),
      .WIDTH    (Width),
      .BYPASS   (1'(`RAM_BYPASS)),
      .LATE_ADDR(1'(`RAM_LATE_ADDR))
  ) dut_1r1w (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (re2),
      .raddr(raddr2),
      .rdata(rdata2),
      .we   (we2),
      .waddr(waddr2),
      .wdata(wdata2)
  );

  // Shifted in a word at a time because Verilator does not clip a part-select write that runs
  // past the top bit, which leaves stray bits above Width that fail the read data compare
  function automatic word_t random_word();
    word_t word;
    word = '0;
    for (int i = 0; i < Width; i += 32) word = (word << 32) | word_t'($urandom);
    return word;
  endfunction

  // A few hot addresses make collisions and rewrites frequent
  function automatic logic [AddrW-1:0] random_addr();
    if ($urandom_range(99) < hot_percent) return AddrW'($urandom_range(3));
    return AddrW'($urandom_range(Depth - 1));
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    #(20 * Cycles + 10000);
    $fatal(1, "watchdog: test did not finish");
  end

  // Check the read data of the last read, then apply this cycle's operations to the models
  always @(posedge clk) begin
    logic [AddrW-1:0] next_raddr2;
    if (known1 && rdata !== expect1) begin
      $error("1p: read data %h, expected %h", rdata, expect1);
      errors++;
    end
    if (known2 && rdata2 !== expect2) begin
      $error("1r1w: read data %h, expected %h", rdata2, expect2);
      errors++;
    end

    if (en && !we) begin
      known1  = written[addr];
      expect1 = model[addr];
      reads1 += known1;
    end
    if (en && we) begin
      model[addr]   = wdata;
      written[addr] = 1'b1;
    end

    if (re2) begin
      known2  = written2[raddr2];
      expect2 = model2[raddr2];
      reads2 += known2;
      collisions += (we2 && waddr2 == raddr2 && known2);
    end
    if (we2) begin
      model2[waddr2]   = wdata2;
      written2[waddr2] = 1'b1;
    end

    en    <= !idle && ($urandom_range(99) < 60);
    we    <= ($urandom_range(99) < 40);
    addr  <= random_addr();
    wdata <= random_word();
    // Without the bypass no word is read in the cycle after its write
    next_raddr2 = random_addr();
    re2 <= !idle && ($urandom_range(99) < 60) && !(!`RAM_BYPASS && we2 && next_raddr2 == waddr2);
    raddr2 <= next_raddr2;
    we2    <= !idle && ($urandom_range(99) < 50);
    waddr2 <= random_addr();
    wdata2 <= random_word();
  end

  initial begin
    errors = 0;
    reads1 = 0;
    reads2 = 0;
    collisions = 0;
    known1 = 1'b0;
    known2 = 1'b0;
    hot_percent = 30;
    idle = 1'b1;
    rst_n = 1'b0;
    en = 1'b0;
    we = 1'b0;
    re2 = 1'b0;
    we2 = 1'b0;
    addr = '0;
    raddr2 = '0;
    waddr2 = '0;
    wdata = '0;
    wdata2 = '0;
    for (int i = 0; i < Depth; i++) begin
      written[i]  = 1'b0;
      written2[i] = 1'b0;
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    idle <= 1'b0;

    // The read data of the last read must hold over a reset that comes between accesses
    for (int phase = 0; phase < 4; phase++) begin
      hot_percent = (phase == 0) ? 0 : (phase == 3) ? 90 : 30;
      repeat (Cycles / 4) @(posedge clk);
      idle <= 1'b1;
      repeat (3) @(posedge clk);
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
      @(posedge clk);
      idle <= 1'b0;
    end
    en  <= 1'b0;
    re2 <= 1'b0;
    we2 <= 1'b0;
    repeat (3) @(posedge clk);

`ifdef RAM_ROWS_1P
    // The tiling of each wrapper, as the test list names it
    if (dut_1p.gen_macros.Rows != `RAM_ROWS_1P || dut_1p.gen_macros.Cols != `RAM_COLS_1P ||
        dut_1r1w.gen_macros.Rows != `RAM_ROWS_2P || dut_1r1w.gen_macros.Cols != `RAM_COLS_2P) begin
      $error("tiling %0dx%0d and %0dx%0d macros, expected %0dx%0d and %0dx%0d",
             dut_1p.gen_macros.Rows, dut_1p.gen_macros.Cols, dut_1r1w.gen_macros.Rows,
             dut_1r1w.gen_macros.Cols, `RAM_ROWS_1P, `RAM_COLS_1P, `RAM_ROWS_2P, `RAM_COLS_2P);
      errors++;
    end
`endif

    if (reads1 < Cycles / 20 || reads2 < Cycles / 20 || collisions < 10) begin
      $error("too few checks: %0d and %0d reads, %0d collisions", reads1, reads2, collisions);
      errors++;
    end
    $display("%0d x %0d: %0d single-port reads, %0d reads, %0d same-address collisions", Depth,
             Width, reads1, reads2, collisions);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
