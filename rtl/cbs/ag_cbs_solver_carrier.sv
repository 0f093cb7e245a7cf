// Carrier positions of every phase and the reciprocal of the switching period.
module ag_cbs_solver_carrier
  import ag_pkg::*;
#(
    localparam int unsigned InvTW = 21  // 1 / T, cycles per tick, Q0.28
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  phase_mask_t                  cstart_i,
    input  phase_mask_t                  active_i,
    input  period_t                      period_i,
    output period_t     [NumPhases-1:0]  position_o,  // ticks since the last carrier start
    output phase_mask_t                  take_o,      // active with a carrier position below T
    output period_t                      period_o,    // clamped period
    output logic        [    InvTW-1:0]  inv_period_o,
    output logic                         inv_ok_o     // inv_period_o was made from period_o
);

  `include "ag_assert.svh"

  localparam period_t PeriodMin = period_t'(167);
  localparam period_t PeriodMax = period_t'(667);
  localparam int unsigned RecipLatency = 8;
  localparam int unsigned RecipFracW = 24;
  localparam int unsigned ShiftW = $clog2(PeriodW);

  // POSITIONS
  // A phase is at position 0 in the clock of its carrier start. A count stops
  // at its top value, so a phase without carrier starts never reads as taking
  // part.
  period_t [NumPhases-1:0] position_q;
  period_t [NumPhases-1:0] position;

  always_comb begin
    for (int p = 0; p < NumPhases; p++) begin
      if (cstart_i[p]) begin
        position[p] = '0;
      end else if (position_q[p] != '1) begin
        position[p] = position_q[p] + period_t'(1);
      end else begin
        position[p] = position_q[p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      position_q <= '1;
    end else begin
      position_q <= position;
    end
  end

  // PERIOD
  period_t period_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_q <= PeriodMin;
    end else if (period_i < PeriodMin) begin
      period_q <= PeriodMin;
    end else if (period_i > PeriodMax) begin
      period_q <= PeriodMax;
    end else begin
      period_q <= period_i;
    end
  end

  // RECIPROCAL OF THE PERIOD
  // The reciprocal runs in the background. It is used only once the period has
  // held still for the whole pipeline, so it was made from that period.
  logic [RecipFracW:0] recip;
  logic [ ShiftW-1:0] shift;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                recip_valid;
  logic                recip_zero;
  /* verilator lint_on UNUSEDSIGNAL */

  ag_newton_recip #(
      .InW  (PeriodW),
      .FracW(RecipFracW)
  ) u_recip_period (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(1'b1),
      .x_i    (period_q),
      .valid_o(recip_valid),
      .recip_o(recip),
      .shift_o(shift),
      .zero_o (recip_zero)
  );

  period_t [RecipLatency-1:0] period_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_line_q <= '0;
    end else begin
      period_line_q <= {period_line_q[RecipLatency-2:0], period_q};
    end
  end

  // 1 / T = recip 2^(shift - 9 - 24), here in Q0.28
  logic [RecipFracW+PeriodW:0] inv_wide;
  logic [           InvTW-1:0] inv_q;
  logic                        inv_ok_q;
  logic                        steady;

  always_comb begin
    steady = 1'b1;
    for (int s = 0; s < RecipLatency; s++) begin
      steady &= period_line_q[s] == period_q;
    end
  end

  assign inv_wide = ((RecipFracW + PeriodW + 1)'(recip) << shift) >> 5;

  // The period is at least 167 ticks, so the reciprocal is below 2^21 in Q0.28.
  logic unused_inv;

  assign unused_inv = ^inv_wide[RecipFracW+PeriodW:InvTW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_q    <= '0;
      inv_ok_q <= 1'b0;
    end else begin
      inv_q    <= InvTW'(inv_wide);
      inv_ok_q <= steady;
    end
  end

  // OUTPUTS
  always_comb begin
    for (int p = 0; p < NumPhases; p++) begin
      take_o[p] = active_i[p] && (position[p] < period_q) && inv_ok_q;
    end
  end

  assign position_o   = position;
  assign period_o     = period_q;
  assign inv_period_o = inv_q;
  assign inv_ok_o     = inv_ok_q;

  // ASSERTIONS
  `AG_ASSERT(InvRange_A, inv_ok_q |-> inv_q >= InvTW'(1 << 18))

endmodule
