// Trailing-edge modulator of one phase with sigma-delta dither of the on-time fraction.
module ag_dpwm_modulator
  import ag_pkg::*;
#(
    parameter int unsigned HoldTrimW = 9,
    parameter int unsigned PartialW  = DeadW + 3
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  duty_t                   duty_i,
    input  period_t                 period_ahead_i,  // in force three cycles later
    input  logic                    cstart_next_i,
    input  logic                    dither_en_i,
    input  logic                    enable_i,
    input  logic                    release_i,       // override ends at this edge
    input  logic    [ MinTimeW-1:0] min_on_i,
    input  ontime_t                 hold_time_i,
    input  logic                    hold_i,          // the override runs its hold
    input  logic    [HoldTrimW-1:0] hold_trim_i,     // signed, Q.4 ticks
    input  logic                    hold_first_i,    // first cycle of a hold
    input  logic    [      DeadW:0] dead_comp_i,     // dead time the current hands to the high side
    input  logic                    hold_start_i,    // first hold cycle after a low interval
    input  logic    [ PartialW-1:0] partial_comp_i,  // signed, for the pulse the hold starts in
    output logic                    high_o,
    output logic                    hold_high_o,
    output logic    [    PeriodW:0] carrier_o
);

  `include "ag_assert.svh"

  localparam int unsigned CarrierW = PeriodW + 1;  // a cycle across a period change is under 1,300
  localparam int unsigned ProductW = DutyW + PeriodW;
  localparam int unsigned OnTimeShift = DutyW - OnTimeFracW;
  localparam int unsigned RemainW = CarrierW + 1;
  localparam period_t PeriodReset = period_t'(167);  // the carrier's period after reset

  typedef logic [CarrierW-1:0] carrier_t;
  typedef logic [ProductW-1:0] product_t;
  typedef logic [RemainW-1:0] remain_t;
  typedef logic [OnTimeFracW:0] dither_sum_t;

  // ON-TIME PRODUCT
  // Every phase keeps its own copy of the period, because one register feeding
  // all eight multipliers missed the clock on its fanout. The keep attribute
  // stops synthesis from joining the equal copies again.
  (* keep *)period_t  period_q;
  ontime_t  on_time_q;
  product_t on_product;

  assign on_product = product_t'(duty_i) * product_t'(period_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_q  <= PeriodReset;
      on_time_q <= '0;
    end else begin
      period_q  <= period_ahead_i;
      on_time_q <= ontime_t'(on_product >> OnTimeShift);
    end
  end

  // DITHER AND LATCH
  logic        [OnTimeFracW-1:0] dither_acc_q;
  logic        [OnTimeFracW-1:0] dither_acc_d;
  dither_sum_t                   dither_sum;
  logic                          dither_carry;
  carrier_t                      on_ticks_q;
  carrier_t                      on_ticks_d;

  assign dither_sum   = dither_sum_t'(dither_acc_q) + dither_sum_t'(on_time_q[OnTimeFracW-1:0]);
  assign dither_carry = dither_en_i & dither_sum[OnTimeFracW];
  // A disabled phase holds the accumulator at zero, so every run dithers as
  // the first one after reset.
  assign dither_acc_d = (dither_en_i && enable_i) ? dither_sum[OnTimeFracW-1:0] : '0;

  // DEAD-TIME COMPENSATION
  carrier_t full_ticks;

  assign full_ticks = carrier_t'(on_time_q[OnTimeW-1:OnTimeFracW]) + carrier_t'(dither_carry);

  function automatic carrier_t less_comp(input carrier_t ticks, input carrier_t comp);
    return (ticks > comp) ? ticks - comp : '0;
  endfunction

  // PULSE SKIPPING
  // An on-time below the minimum on-time is not started but carried into the
  // next carrier start, because the guard would stretch it to the minimum and
  // put a floor under the mean duty at light load. The carry is only added to
  // another short on-time, so a pulse at or above the minimum is never skipped.
  // Skipping looks at the on-time before the dead-time compensation, because a
  // skipped cycle has no dead time. Skipping on the compensated value would
  // take that dead time from a phase with a negative current every cycle and
  // hold it below zero. The pulse that starts is compensated down to min_on.
  carrier_t sum_ticks;
  carrier_t start_ticks;
  carrier_t less_ticks;
  carrier_t skip_ticks_q;
  carrier_t skip_ticks_d;
  logic     full_short;
  logic     sum_short;

  assign sum_ticks    = full_ticks + skip_ticks_q;
  assign full_short   = full_ticks < carrier_t'(min_on_i);
  assign sum_short    = sum_ticks < carrier_t'(min_on_i);
  assign start_ticks  = full_short ? sum_ticks : full_ticks;
  assign less_ticks   = less_comp(start_ticks, carrier_t'(dead_comp_i));
  assign skip_ticks_d = (full_short && sum_short) ? sum_ticks : '0;

  always_comb begin
    if (full_short && sum_short) begin
      on_ticks_d = '0;
    end else if (less_ticks < carrier_t'(min_on_i)) begin
      on_ticks_d = carrier_t'(min_on_i);
    end else begin
      on_ticks_d = less_ticks;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dither_acc_q <= '0;
      on_ticks_q   <= '0;
      skip_ticks_q <= '0;
    end else if (cstart_next_i) begin
      dither_acc_q <= dither_acc_d;
      on_ticks_q   <= on_ticks_d;
      skip_ticks_q <= skip_ticks_d;
    end else if (!enable_i) begin
      dither_acc_q <= '0;
      skip_ticks_q <= '0;
    end
  end

  // CARRIER
  // A phase without carrier starts (idle, or added since the last capture)
  // holds its carrier at the top value.
  localparam carrier_t CarrierTop = '1;

  carrier_t carrier_q;
  carrier_t carrier_d;

  always_comb begin
    if (cstart_next_i) begin
      carrier_d = '0;
    end else if (carrier_q == CarrierTop) begin
      carrier_d = carrier_q;
    end else begin
      carrier_d = carrier_q + carrier_t'(1);
    end
  end

  // PULSE ARMING
  // A pulse is armed only at its carrier start. When an override ends, the rest
  // of the pulse is kept only if it still covers the minimum on-time. The rest is
  // measured from carrier_q + 1, not carrier_d, to keep the carrier start decode
  // off this path. A carrier start arms in any case.
  logic armed_q;
  logic armed_d;
  logic rest_short;

  assign rest_short = remain_t'(on_ticks_q) < remain_t'(carrier_q) + remain_t'(min_on_i) + remain_t'(1);
  assign armed_d = cstart_next_i | (armed_q & enable_i & !(release_i & rest_short));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carrier_q <= '0;
      armed_q   <= 1'b0;
    end else begin
      carrier_q <= carrier_d;
      armed_q   <= armed_d;
    end
  end

  // HOLD ON-TIME
  // A hold can last thousands of ticks, so its on-time fraction is dithered
  // like the modulator's, by an accumulator of its own that moves at every
  // carrier start. A truncated hold ran up to a tick a cycle short of the
  // modulator at the same duty. The trim is taken at the carrier start and
  // kept for the cycle, and it is dropped when the hold ends, so the next hold
  // starts without the loop's part. A pulse that the hold starts part-way
  // through takes it in the hold's first cycle.
  localparam int unsigned TrimmedW = OnTimeW + 2;
  localparam ontime_t OnTimeMax = '1;

  typedef logic signed [TrimmedW-1:0] trimmed_t;

  logic        [OnTimeFracW-1:0] hold_acc_q;
  logic                          hold_carry_q;
  logic        [  HoldTrimW-1:0] hold_trim_q;
  logic        [  HoldTrimW-1:0] trim_now;
  trimmed_t                      trimmed;
  ontime_t                       hold_on;
  dither_sum_t                   hold_sum;
  carrier_t                      hold_ticks;

  assign trim_now = (cstart_next_i || hold_first_i) ? hold_trim_i : hold_trim_q;
  assign trimmed  = trimmed_t'({2'b00, hold_time_i}) + trimmed_t'(signed'(trim_now));

  always_comb begin
    if (trimmed < 0) begin
      hold_on = '0;
    end else if (trimmed > trimmed_t'({2'b00, OnTimeMax})) begin
      hold_on = OnTimeMax;
    end else begin
      hold_on = ontime_t'(trimmed);
    end
  end

  assign hold_sum   = dither_sum_t'(hold_acc_q) + dither_sum_t'(hold_on[OnTimeFracW-1:0]);
  assign hold_ticks = carrier_t'(hold_on[OnTimeW-1:OnTimeFracW]) + carrier_t'(hold_carry_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_acc_q   <= '0;
      hold_carry_q <= 1'b0;
      hold_trim_q  <= '0;
    end else begin
      if (cstart_next_i) begin
        hold_acc_q   <= dither_en_i ? hold_sum[OnTimeFracW-1:0] : '0;
        hold_carry_q <= dither_en_i & hold_sum[OnTimeFracW];
      end
      if (cstart_next_i || hold_first_i) begin
        hold_trim_q <= hold_trim_i;
      end else if (!hold_i) begin
        hold_trim_q <= '0;
      end
    end
  end

  // HOLD COMPENSATION
  // The compensation of the hold's pulse is taken at the carrier start and
  // kept for the cycle, because later samples lie on the pulse itself. A hold
  // that starts part-way through the pulse after a low interval gives that
  // pulse a new low-to-high edge, and it takes the compensation formed for
  // it, which can lengthen the pulse.
  localparam int unsigned HoldEndW = CarrierW + 2;

  typedef logic signed [HoldEndW-1:0] hold_end_t;

  logic      [PartialW-1:0] hold_comp_q;
  logic      [PartialW-1:0] hold_comp;
  hold_end_t                hold_end;

  assign hold_comp = hold_start_i ? partial_comp_i : hold_comp_q;
  assign hold_end  = hold_end_t'({2'b00, hold_ticks}) - hold_end_t'(signed'(hold_comp));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_comp_q <= '0;
    end else if (cstart_next_i) begin
      hold_comp_q <= PartialW'(dead_comp_i);
    end else if (hold_start_i) begin
      hold_comp_q <= partial_comp_i;
    end
  end

  // REQUESTS
  assign high_o      = armed_q & (carrier_q < on_ticks_q);
  assign hold_high_o = hold_end_t'({2'b00, carrier_q}) < hold_end;
  assign carrier_o   = carrier_q;

  // CHECKS
  `AG_ASSERT_NEVER(CarrierOverflow, armed_q && (carrier_q == CarrierTop))

endmodule
