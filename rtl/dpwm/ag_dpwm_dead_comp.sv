// Dead time that each phase's current hands to the high side, taken from its on-time.
module ag_dpwm_dead_comp
  import ag_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             enable_i,
    input  logic    [    DeadW-1:0]          dead_hl_i,
    input  logic    [    DeadW-1:0]          dead_lh_i,
    input  period_t                          period_i,
    input  duty_t                            duty_ff_i,
    input  slope_t                           slope_down_i,
    input  ival_t   [NumPhases-1:0]          iph_avg_i,
    output logic    [NumPhases-1:0][DeadW:0] comp_o
);

  `include "ag_assert.svh"

  localparam int unsigned OnProductW = DutyW + PeriodW;
  localparam int unsigned RippleW = SlopeW + PeriodW;
  localparam int unsigned CompareW = IValW + 1;

  typedef logic [RippleW-1:0] ripple_t;
  typedef logic signed [CompareW-1:0] compare_t;

  localparam ripple_t HalfMax = ripple_t'((1 << (IValW - 1)) - 1);

  // The guard holds a dead time of 0 for one cycle
  function automatic logic [DeadW:0] at_least_one(input logic [DeadW-1:0] ticks);
    return (ticks == '0) ? (DeadW + 1)'(1) : {1'b0, ticks};
  endfunction

  // HALF RIPPLE
  // The ripple is the down slope times the off-time, (1 - D) P. The terms move
  // only with Vin, the reference and the period, so registered stages are in
  // time for every carrier start. D is registered before its multiply to keep
  // the load on the plant terms, which the solver's own multiply also reads,
  // to one flop.
  logic    [OnProductW-1:0] on_product;
  duty_t                    duty_q;
  period_t                  period_q;
  period_t                  on_q;
  period_t                  off_q;
  slope_t                   slope_q;
  ripple_t                  ripple;
  ripple_t                  half;
  ival_t                    half_q;

  assign on_product = OnProductW'(duty_q) * OnProductW'(period_i);
  assign ripple     = ripple_t'(slope_q) * ripple_t'(off_q);
  assign half       = ripple >> (SlopeFracW + 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      duty_q   <= '0;
      period_q <= '0;
      on_q     <= '0;
      off_q    <= '0;
      slope_q  <= '0;
      half_q   <= '0;
    end else begin
      duty_q   <= duty_ff_i;
      period_q <= period_i;
      on_q     <= period_t'(on_product >> DutyW);
      off_q    <= period_q - on_q;
      slope_q  <= slope_down_i;
      half_q   <= (half > HalfMax) ? ival_t'(HalfMax) : ival_t'(half);
    end
  end

  // EDGES PER PHASE
  // Valley below zero: the low-to-high dead time goes to the high side.
  // Peak below zero: the high-to-low one too.
  logic     [NumPhases-1:0][DeadW:0] comp_q;
  compare_t                          half_wide;

  assign half_wide = compare_t'(half_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      comp_q <= '0;
    end else begin
      for (int p = 0; p < NumPhases; p++) begin
        compare_t amps;
        logic     valley_negative;
        logic     peak_negative;
        amps            = compare_t'(iph_avg_i[p]);
        valley_negative = enable_i && amps < half_wide;
        peak_negative   = enable_i && amps + half_wide < 0;
        comp_q[p] <= (valley_negative ? at_least_one(
            dead_lh_i
        ) : '0) + (peak_negative ? at_least_one(
            dead_hl_i
        ) : '0);
      end
    end
  end

  assign comp_o = comp_q;

  // CHECKS
  `AG_ASSERT_KNOWN(CompKnown, comp_q)
  `AG_ASSERT_NEVER(CompPastBothEdges, comp_q[0] > (DeadW + 1)'(2 * ((1 << DeadW) - 1)))
  `AG_COVER(CoverValleyNegative, comp_q[0] != '0)

endmodule
