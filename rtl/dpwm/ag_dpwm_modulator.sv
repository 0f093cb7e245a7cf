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
    input  logic    [    DeadW-1:0] dead_lh_i,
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

  // PULSE SKIPPING
  // The guard holds the high side for at least min_on after it rises dead_lh
  // (at least one tick) into the pulse, so every on-time below min_on plus that
  // lead gives the same pulse. Such an on-time is not started but carried into
  // the next carrier start, so that the mean duty has no floor at light load.
  // Skipping looks at the on-time before the dead-time compensation, because a
  // skipped cycle has no dead time. Skipping on the compensated value would
  // take that dead time from a phase with a negative current every cycle and
  // hold it below zero.
  //
  // A pulse that the compensation would take below that floor is started at
  // the floor, and the ticks it gains are owed by the next starts, which may
  // skip for them. Without the debt every on-time up to the floor plus the
  // compensation gave the same pulse, and at no load and 0.5 V out the output
  // wandered by more than 1%. The carry and the debt are dropped at a start
  // that is long enough for its whole compensation.
  localparam int unsigned OwedW = CarrierW + 2;

  typedef logic signed [OwedW-1:0] owed_t;

  owed_t    owed_q;
  owed_t    owed_d;
  owed_t    sum_ticks;
  owed_t    excess_ticks;
  owed_t    sum_pulse;
  owed_t    full_pulse;
  carrier_t lead_ticks;  // the guard's rise into the pulse
  carrier_t floor_ticks;
  carrier_t limit_ticks;
  logic     short_zone;
  logic     skip;
  logic     stretch;

  assign lead_ticks  = (dead_lh_i == '0) ? carrier_t'(1) : carrier_t'(dead_lh_i);
  assign floor_ticks = carrier_t'(min_on_i) + lead_ticks;
  assign limit_ticks = floor_ticks + carrier_t'(dead_comp_i);
  assign short_zone  = full_ticks < limit_ticks;
  assign sum_ticks   = owed_t'(full_ticks) + owed_q;
  assign skip        = short_zone && (sum_ticks < owed_t'(floor_ticks));

  // Both starts are formed beside the zone compare and picked after it, to
  // keep the compare off the subtracts. The excess only counts in the zone.
  assign excess_ticks = sum_ticks - owed_t'(limit_ticks);
  assign stretch      = short_zone && excess_ticks < 0;
  assign sum_pulse    = sum_ticks - owed_t'(dead_comp_i);
  assign full_pulse   = owed_t'(full_ticks) - owed_t'(dead_comp_i);

  always_comb begin
    if (skip) begin
      on_ticks_d = '0;
      owed_d     = sum_ticks;
    end else if (stretch) begin
      on_ticks_d = floor_ticks;
      owed_d     = excess_ticks;
    end else begin
      on_ticks_d = carrier_t'(short_zone ? sum_pulse : full_pulse);
      owed_d     = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dither_acc_q <= '0;
      on_ticks_q   <= '0;
      owed_q       <= '0;
    end else if (cstart_next_i) begin
      dither_acc_q <= dither_acc_d;
      on_ticks_q   <= on_ticks_d;
      owed_q       <= owed_d;
    end else if (!enable_i) begin
      dither_acc_q <= '0;
      owed_q       <= '0;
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
  trimmed_t                      trimmed_new;
  trimmed_t                      trimmed_kept;
  logic        [OnTimeFracW-1:0] hold_frac_new;
  dither_sum_t                   hold_sum;

  assign trimmed_new  = trimmed_t'({2'b00, hold_time_i}) + trimmed_t'(signed'(hold_trim_i));
  assign trimmed_kept = trimmed_t'({2'b00, hold_time_i}) + trimmed_t'(signed'(hold_trim_q));

  // The accumulator moves only at a carrier start, which always takes the new trim.
  always_comb begin
    if (trimmed_new < 0) begin
      hold_frac_new = '0;
    end else if (trimmed_new > trimmed_t'({2'b00, OnTimeMax})) begin
      hold_frac_new = OnTimeMax[OnTimeFracW-1:0];
    end else begin
      hold_frac_new = trimmed_new[OnTimeFracW-1:0];
    end
  end

  assign hold_sum = dither_sum_t'(hold_acc_q) + dither_sum_t'(hold_frac_new);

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
  logic [PartialW-1:0] hold_comp_q;
  logic [PartialW-1:0] hold_comp;

  assign hold_comp = hold_start_i ? partial_comp_i : hold_comp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_comp_q <= '0;
    end else if (cstart_next_i) begin
      hold_comp_q <= PartialW'(dead_comp_i);
    end else if (hold_start_i) begin
      hold_comp_q <= partial_comp_i;
    end
  end

  // HOLD REQUEST
  // The high side is asked for while carrier < ticks - comp, where ticks is the
  // clamped hold on-time in whole ticks plus the dither carry. This is tested
  // as carrier + comp - carry < ticks, and in the clamp's middle range as
  // 16 (carrier + comp - carry + 1) <= trimmed, so that no add waits for the
  // clamp. Both trims are tried and the carrier start picks one last, because
  // its decode arrives late.
  localparam int unsigned RestW = CarrierW + 3;
  localparam int unsigned MarginW = TrimmedW + 5;
  localparam logic signed [RestW-1:0] TicksMax = RestW'(OnTimeMax >> OnTimeFracW);

  typedef logic signed [RestW-1:0] rest_t;
  typedef logic signed [MarginW-1:0] margin_t;

  rest_t   rest;
  margin_t rest_scaled;
  margin_t margin_new;
  margin_t margin_kept;
  logic    hold_high_new;
  logic    hold_high_kept;

  assign rest = rest_t'(carrier_q) + rest_t'(signed'(hold_comp)) - rest_t'(hold_carry_q);
  assign rest_scaled = (margin_t'(rest) + margin_t'(1)) <<< OnTimeFracW;
  assign margin_new = margin_t'(hold_time_i) + margin_t'(signed'(hold_trim_i)) - rest_scaled;
  assign margin_kept = margin_t'(hold_time_i) + margin_t'(signed'(hold_trim_q)) - rest_scaled;

  function automatic logic hold_covers(trimmed_t trimmed, rest_t rest_ticks, margin_t margin);
    if (trimmed < 0) begin
      return rest_ticks < 0;
    end else if (trimmed > trimmed_t'({2'b00, OnTimeMax})) begin
      return rest_ticks < TicksMax;
    end else begin
      return margin >= 0;
    end
  endfunction

  assign hold_high_new  = hold_covers(trimmed_new, rest, margin_new);
  assign hold_high_kept = hold_covers(trimmed_kept, rest, margin_kept);

  // REQUESTS
  assign high_o      = armed_q & (carrier_q < on_ticks_q);
  assign hold_high_o = (cstart_next_i || hold_first_i) ? hold_high_new : hold_high_kept;
  assign carrier_o   = carrier_q;

  // CHECKS
  `AG_ASSERT_NEVER(CarrierOverflow, armed_q && (carrier_q == CarrierTop))

endmodule
