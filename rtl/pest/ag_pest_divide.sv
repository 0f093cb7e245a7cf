// Restoring shift-subtract divider, one quotient bit per clock, saturating.
module ag_pest_divide #(
    parameter int unsigned DividendW = 48,
    parameter int unsigned DivisorW = 16,
    parameter int unsigned QuotW = 24,
    localparam int unsigned StepW = $clog2(QuotW + 1)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 start_i,
    input  logic [DividendW-1:0] dividend_i,
    input  logic [ DivisorW-1:0] divisor_i,
    output logic                 busy_o,
    output logic                 done_o,
    output logic [    QuotW-1:0] quotient_o
);

  `include "ag_assert.svh"

  localparam int unsigned HeadW = DividendW - QuotW;  // dividend bits above the quotient
  localparam int unsigned RemW = DivisorW + 1;

  typedef enum logic [1:0] {
    StepIdle  = 2'd0,
    StepShift = 2'd1,
    StepDone  = 2'd2
  } step_e;

  step_e                step_q;
  logic  [   StepW-1:0] count_q;
  logic  [    RemW-1:0] rem_q;
  logic  [   QuotW-1:0] low_q;  // dividend bits still to shift in
  logic  [   QuotW-1:0] quot_q;
  logic  [DivisorW-1:0] divisor_q;

  // LOAD
  // A quotient that would not fit in QuotW bits is known from the head alone,
  // so it saturates without running the steps.
  logic  [   HeadW-1:0] head;
  logic                 overflow;

  assign head     = dividend_i[DividendW-1:QuotW];
  assign overflow = (divisor_i == '0) || (head >= HeadW'(divisor_i));

  // SHIFT AND SUBTRACT
  logic [RemW-1:0] trial;
  logic [RemW-1:0] diff;
  logic            fits;

  assign trial = {rem_q[RemW-2:0], low_q[QuotW-1]};
  assign fits  = trial >= RemW'(divisor_q);
  assign diff  = trial - RemW'(divisor_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q    <= StepIdle;
      count_q   <= '0;
      rem_q     <= '0;
      low_q     <= '0;
      quot_q    <= '0;
      divisor_q <= '0;
    end else begin
      case (step_q)
        StepIdle: begin
          if (start_i) begin
            divisor_q <= divisor_i;
            low_q     <= dividend_i[QuotW-1:0];
            if (overflow) begin
              quot_q <= '1;
              step_q <= StepDone;
            end else begin
              rem_q   <= RemW'(head);
              quot_q  <= '0;
              count_q <= StepW'(QuotW);
              step_q  <= StepShift;
            end
          end
        end
        StepShift: begin
          rem_q   <= fits ? diff : trial;
          quot_q  <= {quot_q[QuotW-2:0], fits};
          low_q   <= {low_q[QuotW-2:0], 1'b0};
          count_q <= count_q - 1'b1;
          if (count_q == StepW'(1)) begin
            step_q <= StepDone;
          end
        end
        StepDone: begin
          step_q <= StepIdle;
        end
        // verilator coverage_off
        // Only the unused encoding of the three steps leads here.
        default: begin
          step_q <= StepIdle;
        end
        // verilator coverage_on
      endcase
    end
  end

  assign busy_o     = step_q != StepIdle;
  assign done_o     = step_q == StepDone;
  assign quotient_o = quot_q;

  // CHECKS
  `AG_ASSERT_NEVER(StartWhileBusy, start_i && busy_o)
  `AG_ASSERT(RemainderBelowDivisor, step_q == StepShift |-> rem_q < RemW'(divisor_q))
  `AG_ASSERT_KNOWN(StepKnown, step_q)
  `AG_COVER(Saturated, step_q == StepIdle && start_i && overflow)

endmodule
