// Fixed delay line for operands that wait for a later stage.
module ag_cbs_solver_delay #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] data_i,
    output logic [Width-1:0] data_o
);

  `include "ag_assert.svh"

  logic [Width-1:0] line_q[Depth];

  always_ff @(posedge clk_i) begin
    line_q[0] <= data_i;
    for (int s = 1; s < Depth; s++) begin
      line_q[s] <= line_q[s-1];
    end
  end

  assign data_o = line_q[Depth-1];

  // ASSERTIONS
  `AG_ASSERT(DelayKnown_A, !$isunknown(data_i) |-> ##Depth !$isunknown(data_o))

endmodule
