// Reset synchronizer
module lbs_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_in_n,
    output logic rst_out_n
);

  logic [STAGES-1:0] sync_q;

  if (STAGES < 2) begin : gen_bad_stages
    $error("lbs_reset_sync needs at least two stages");
  end

  // Assert at once, release after STAGES rising edges
  always_ff @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_out_n = sync_q[STAGES-1];

`ifndef SYNTHESIS
  assert property (@(posedge clk) !rst_in_n |-> !rst_out_n)
  else $error("reset output released while the input is asserted");

  assert property (@(posedge clk) $rose(rst_out_n) |-> rst_in_n && $past(rst_in_n, STAGES))
  else $error("reset output released before %0d clean cycles", STAGES);
`endif

endmodule
