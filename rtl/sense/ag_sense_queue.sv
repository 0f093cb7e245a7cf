// Round-robin queue that lends one Hampel engine to the phase channels in turn.
module ag_sense_queue
  import ag_pkg::*;
#(
    parameter int unsigned NumReq = NumPhases,
    parameter int unsigned IdxW   = $clog2(NumReq)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [NumReq-1:0] job_i,
    output logic              start_o,
    output logic [  IdxW-1:0] chan_o
);

  `include "ag_assert.svh"

  // PENDING JOBS
  logic [NumReq-1:0] pend_q;
  logic [  IdxW-1:0] last_q;

  // ROUND ROBIN
  // Search starts just after the last grant, so a waiting channel is passed
  // over by every other channel at most once.
  logic [  IdxW-1:0] first;
  logic [NumReq-1:0] rotated;
  logic [  IdxW-1:0] offset;
  logic              any;
  logic [  IdxW-1:0] chan;
  logic [NumReq-1:0] grant;

  assign first   = last_q + 1'b1;
  assign rotated = NumReq'({pend_q, pend_q} >> first);
  assign any     = |pend_q;

  always_comb begin
    offset = '0;
    for (int i = NumReq - 1; i >= 0; i--) begin
      if (rotated[i]) begin
        offset = IdxW'(i);
      end
    end
  end

  assign chan  = first + offset;
  assign grant = any ? (NumReq'(1) << chan) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
      last_q <= IdxW'(NumReq - 1);
    end else begin
      pend_q <= (pend_q & ~grant) | job_i;
      if (any) begin
        last_q <= chan;
      end
    end
  end

  assign start_o = any;
  assign chan_o  = chan;

  // ASSERTIONS
  // A phase may queue again in the clock its previous job leaves.
  `AG_ASSERT_NEVER(queue_overflow, |(job_i & pend_q & ~grant))
  `AG_ASSERT_KNOWN(queue_pend_known, pend_q)

`ifndef SYNTHESIS
  // Every job leaves within NumReq - 1 clocks of being queued.
  int unsigned wait_q[NumReq];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NumReq; i++) begin
        wait_q[i] <= 0;
      end
    end else begin
      for (int i = 0; i < NumReq; i++) begin
        wait_q[i] <= (pend_q[i] && !grant[i]) ? wait_q[i] + 1 : 0;
      end
    end
  end

  for (genvar g = 0; g < NumReq; g++) begin : gen_wait
    `AG_ASSERT(queue_wait_bounded, pend_q[g] |-> (wait_q[g] < NumReq))
  end
`endif

endmodule
