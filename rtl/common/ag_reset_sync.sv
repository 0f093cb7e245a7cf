// Reset synchronizer with asynchronous assertion and a held synchronous release.
module ag_reset_sync #(
  parameter int unsigned Stages = 2,
  parameter int unsigned Copies = 1  // of the last stage
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  output logic [Copies-1:0] rst_no
);

`include "ag_assert.svh"

  logic [Stages-2:0] chain_q;

  // The last stage has a copy for each reset net, so that the layout can place
  // every copy beside the registers it releases. All copies load the same
  // stage in the same clock, so every net is released on the same edge. The
  // copies are kept apart, because synthesis would join equal registers.
  (* keep *) logic [Copies-1:0] release_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_q   <= '0;
      release_q <= '0;
    end else begin
      chain_q   <= (Stages - 1)'({chain_q, 1'b1});
      release_q <= {Copies{chain_q[Stages-2]}};
    end
  end

  assign rst_no = release_q;

  `AG_ASSERT_KNOWN(ResetOutKnown, rst_no)
  `AG_ASSERT(CopiesEqual, rst_no == {Copies{rst_no[0]}})

endmodule
