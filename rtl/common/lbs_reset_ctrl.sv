// Reset sequencer of one reset domain. A reset of this domain alone is synchronized as a request,
// the domain is isolated first and its internal reset asserts LEAD cycles later, on a clock edge,
// so nothing in the running domain sees it change between edges. The release is synchronous and
// isolation lifts TRAIL cycles after it. Power-on (both external resets low) asserts at once.
module lbs_reset_ctrl #(
    parameter int unsigned LEAD  = 2,
    parameter int unsigned TRAIL = 2
) (
    input  logic clk,
    input  logic por_n,
    input  logic rst_req_n,
    output logic rst_out_n,
    output logic iso
);

  localparam int unsigned CountW = $clog2((LEAD > TRAIL ? LEAD : TRAIL) + 1);

  typedef enum logic [1:0] {
    RUN,
    ISOLATE,
    RESET,
    RELEASE
  } state_e;

  state_e state;
  logic [CountW-1:0] count;
  logic request;

  lbs_sync #(
      .STAGES(2),
      .RESET_VALUE(1'b1)
  ) u_request_sync (
      .clk  (clk),
      .rst_n(por_n),
      .in   (~rst_req_n),
      .out  (request)
  );

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      state     <= RESET;
      count     <= '0;
      rst_out_n <= 1'b0;
      iso       <= 1'b1;
    end else begin
      unique case (state)
        RUN: begin
          if (request) begin
            state <= ISOLATE;
            count <= CountW'(LEAD);
            iso   <= 1'b1;
          end
        end
        ISOLATE: begin
          if (count == '0) begin
            state     <= RESET;
            rst_out_n <= 1'b0;
          end else begin
            count <= count - 1'b1;
          end
        end
        RESET: begin
          if (!request) begin
            state     <= RELEASE;
            count     <= CountW'(TRAIL);
            rst_out_n <= 1'b1;
          end
        end
        RELEASE: begin
          if (request) begin
            state     <= RESET;
            rst_out_n <= 1'b0;
          end else if (count == '0) begin
            state <= RUN;
            iso   <= 1'b0;
          end else begin
            count <= count - 1'b1;
          end
        end
        default: begin
          state     <= RESET;
          rst_out_n <= 1'b0;
          iso       <= 1'b1;
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  // reset only while isolated
  assert property (@(posedge clk) disable iff (!por_n) !rst_out_n |-> iso);
  // isolation leads the reset
  assert property (@(posedge clk) disable iff (!por_n) $fell(rst_out_n) |-> $past(iso));
  // isolation outlasts the release
  assert property (@(posedge clk) disable iff (!por_n) $rose(rst_out_n) |=> iso);
`endif

endmodule
