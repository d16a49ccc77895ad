// Free lists of the VOQ cell buffer, one per bank.
//
// Each bank keeps its free cell indices in a ring (a circular FIFO in a one-read-one-write RAM),
// so a free and an allocation never touch the same entry and a bad entry loses one cell only.
// After reset the rings are filled with every index of their bank, one entry per cycle. A small
// prefetch FIFO per bank holds decoded indices ahead of allocation; both rings share one read
// port slot per cycle and one decoder, which is enough because there is at most one allocation
// per cycle across the two banks.
module lbs_voq_free #(
    parameter lbs_pkg::lbs_cfg_t CFG = lbs_pkg::LBS_CFG_DEFAULT,
    localparam int unsigned PtrW = lbs_pkg::cell_ptr_bits(CFG),
    localparam int unsigned IdxW = PtrW - 1
) (
    input logic clk,
    input logic rst_n,

    output logic init_done,

    // Allocation
    input  logic                 alloc_valid,
    input  logic                 alloc_bank,
    output logic [1:0]           avail,
    output logic [1:0][IdxW-1:0] head_idx,

    // Returned cells
    input  logic            free_valid,
    input  logic [PtrW-1:0] free_ptr,
    input  logic            reclaim_valid,
    input  logic [PtrW-1:0] reclaim_ptr,
    output logic            reclaim_ready,

    // Status and events
    output logic [PtrW:0] free_count,
    output logic          bank1_emptier,
    output logic          ev_sec,
    output logic          ev_ded
);

  localparam int unsigned BankCells = CFG.voq_cells / 2;
  localparam int unsigned CheckW = CFG.secded ? lbs_pkg::secded_check_bits(IdxW) : 0;
  localparam int unsigned RingW = IdxW + CheckW;
  localparam int unsigned PrefetchDepth = 4;

  typedef logic [IdxW:0] bank_count_t;

  // Initial fill
  logic [IdxW:0] init_idx_q;
  logic          init_done_q;
  logic          init_write;

  assign init_write = !init_done_q;
  assign init_done  = init_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_idx_q  <= '0;
      init_done_q <= 1'b0;
    end else if (init_write) begin
      init_idx_q  <= init_idx_q + 1'b1;
      init_done_q <= init_idx_q == (IdxW + 1)'(BankCells - 1);
    end
  end

  // Push arbitration: a free from the transmitter wins, the reclaim walker waits
  logic [1:0]           free_push;
  logic [1:0]           reclaim_push;
  logic [1:0]           push;
  logic [1:0][IdxW-1:0] push_idx;

  for (genvar b = 0; b < 2; b++) begin : gen_push
    assign free_push[b] = free_valid && (free_ptr[PtrW-1] == 1'(b));
    assign reclaim_push[b] = reclaim_valid && (reclaim_ptr[PtrW-1] == 1'(b)) && !free_push[b];
    assign push[b] = init_write || free_push[b] || reclaim_push[b];
    assign push_idx[b] = init_write ? init_idx_q[IdxW-1:0] :
                         free_push[b] ? free_ptr[IdxW-1:0] : reclaim_ptr[IdxW-1:0];
  end

  assign reclaim_ready = !free_push[reclaim_ptr[PtrW-1]];

  // Ring state
  logic        [1:0][         IdxW-1:0]           ring_wr_q;
  logic        [1:0][         IdxW-1:0]           ring_rd_q;
  bank_count_t [1:0]                              ring_count_q;
  bank_count_t [1:0]                              free_q;

  // Prefetch state
  logic        [1:0][PrefetchDepth-1:0][IdxW-1:0] prefetch_q;
  logic        [1:0][              2:0]           prefetch_count_q;
  logic        [1:0]                              inflight_q;
  logic        [1:0]                              decode_q;
  logic        [1:0]                              pop;
  logic        [1:0]                              want;
  logic        [1:0]                              issue;
  logic        [1:0][              2:0]           pending;

  // Ring read: one bank per cycle, the one further behind first
  for (genvar b = 0; b < 2; b++) begin : gen_want
    assign pending[b] = prefetch_count_q[b] + 3'(inflight_q[b]) + 3'(decode_q[b]);
    assign want[b] = init_done_q && (ring_count_q[b] != '0) && (pending[b] < 3'(PrefetchDepth));
    assign pop[b] = alloc_valid && (alloc_bank == 1'(b));
  end

  always_comb begin
    issue = 2'b00;
    if (want[0] && want[1]) begin
      if (pending[1] < pending[0]) issue[1] = 1'b1;
      else issue[0] = 1'b1;
    end else begin
      issue = want;
    end
  end

  // Ring RAMs
  logic [1:0][RingW-1:0] ring_wdata;
  logic [1:0][RingW-1:0] ring_rdata;

  for (genvar b = 0; b < 2; b++) begin : gen_ring
    if (CFG.secded) begin : gen_enc
      lbs_secded_enc #(
          .DATA_W(IdxW)
      ) u_enc (
          .data(push_idx[b]),
          .code(ring_wdata[b])
      );
    end else begin : gen_plain
      assign ring_wdata[b] = push_idx[b];
    end

    lbs_ram_1r1w #(
        .DEPTH(BankCells),
        .WIDTH(RingW)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .re   (issue[b]),
        .raddr(ring_rd_q[b]),
        .rdata(ring_rdata[b]),
        .we   (push[b]),
        .waddr(ring_wr_q[b]),
        .wdata(ring_wdata[b])
    );
  end

  // Shared decode of the entry read last cycle, registered before use
  logic             read_bank_q;
  logic [RingW-1:0] read_code;
  logic [ IdxW-1:0] read_idx;
  logic             read_sec;
  logic             read_ded;
  logic [      1:0] arrive;

  assign read_code = ring_rdata[read_bank_q];

  if (CFG.secded) begin : gen_dec
    logic single_err;
    logic double_err;

    lbs_secded_dec #(
        .DATA_W(IdxW)
    ) u_dec (
        .code      (read_code),
        .data      (read_idx),
        .single_err(single_err),
        .double_err(double_err)
    );

    assign read_sec = single_err && !double_err;
    assign read_ded = double_err;
  end else begin : gen_nodec
    assign read_idx = read_code;
    assign read_sec = 1'b0;
    assign read_ded = 1'b0;
  end

  logic            decode_sec_q;
  logic            decode_ded_q;
  logic [IdxW-1:0] decode_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_q     <= '0;
      decode_sec_q <= 1'b0;
      decode_ded_q <= 1'b0;
    end else begin
      decode_q     <= inflight_q;
      decode_sec_q <= (|inflight_q) && read_sec;
      decode_ded_q <= (|inflight_q) && read_ded;
    end
  end

  always_ff @(posedge clk) begin
    if (|inflight_q) begin
      decode_idx_q <= read_idx;
    end
  end

  for (genvar b = 0; b < 2; b++) begin : gen_arrive
    assign arrive[b] = decode_q[b] && !decode_ded_q;
  end

  // Ring pointers, prefetch FIFOs and free counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_wr_q        <= '0;
      ring_rd_q        <= '0;
      ring_count_q     <= '0;
      free_q           <= '0;
      prefetch_count_q <= '0;
      inflight_q       <= '0;
      read_bank_q      <= 1'b0;
    end else begin
      inflight_q <= issue;
      if (issue[1]) begin
        read_bank_q <= 1'b1;
      end else if (issue[0]) begin
        read_bank_q <= 1'b0;
      end

      for (int b = 0; b < 2; b++) begin
        if (push[b]) begin
          ring_wr_q[b] <= ring_wr_q[b] + 1'b1;
        end
        if (issue[b]) begin
          ring_rd_q[b] <= ring_rd_q[b] + 1'b1;
        end
        ring_count_q[b] <= ring_count_q[b] + bank_count_t'(push[b]) - bank_count_t'(issue[b]);
        free_q[b] <= free_q[b] + bank_count_t'(push[b]) - bank_count_t'(pop[b])
            - bank_count_t'(decode_q[b] && decode_ded_q);
        prefetch_count_q[b] <= prefetch_count_q[b] + 3'(arrive[b]) - 3'(pop[b]);
      end
    end
  end

  // Prefetch storage: entry 0 is the next index to hand out
  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      for (int e = 0; e < PrefetchDepth; e++) begin
        if (arrive[b] && (3'(e) == prefetch_count_q[b] - 3'(pop[b]))) begin
          prefetch_q[b][e] <= decode_idx_q;
        end else if (pop[b] && e < PrefetchDepth - 1) begin
          prefetch_q[b][e] <= prefetch_q[b][e+1];
        end
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : gen_head
    assign avail[b]    = prefetch_count_q[b] != '0;
    assign head_idx[b] = prefetch_q[b][0];
  end

  // Status
  logic [PtrW:0] free_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count_q <= '0;
    end else begin
      free_count_q <= (PtrW + 1)'(free_q[0]) + (PtrW + 1)'(free_q[1]);
    end
  end

  assign free_count    = free_count_q;
  assign bank1_emptier = free_q[1] > free_q[0];
  assign ev_sec        = decode_sec_q;
  assign ev_ded        = decode_ded_q;

`ifndef SYNTHESIS
  for (genvar b = 0; b < 2; b++) begin : gen_assert
    a_pop_avail :
    assert property (@(posedge clk) disable iff (!rst_n) pop[b] |-> avail[b]);
    a_ring_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        push[b] |-> ring_count_q[b] < bank_count_t'(BankCells));
    a_free_bound :
    assert property (@(posedge clk) disable iff (!rst_n) free_q[b] <= bank_count_t'(BankCells));
  end
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(issue[0] && issue[1]));
  a_no_free_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> init_done_q);
`endif

endmodule
