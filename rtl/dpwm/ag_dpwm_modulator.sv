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
  owed_t    start_ticks;
  owed_t    excess_ticks;
  carrier_t lead_ticks;  // the guard's rise into the pulse
  carrier_t floor_ticks;
  carrier_t limit_ticks;
  logic     short_zone;
  logic     skip;
  logic     stretch;

  assign lead_ticks   = (dead_lh_i == '0) ? carrier_t'(1) : carrier_t'(dead_lh_i);
  assign floor_ticks  = carrier_t'(min_on_i) + lead_ticks;
  assign limit_ticks  = floor_ticks + carrier_t'(dead_comp_i);
  assign short_zone   = full_ticks < limit_ticks;
  assign sum_ticks    = owed_t'(full_ticks) + owed_q;
  assign skip         = short_zone && (sum_ticks < owed_t'(floor_ticks));
  assign start_ticks  = short_zone ? sum_ticks : owed_t'(full_ticks);
  assign excess_ticks = start_ticks - owed_t'(limit_ticks);
  assign stretch      = short_zone && excess_ticks < 0;

  always_comb begin
    if (skip) begin
      on_ticks_d = '0;
      owed_d     = sum_ticks;
    end else if (stretch) begin
      on_ticks_d = floor_ticks;
      owed_d     = excess_ticks;
    end else begin
      on_ticks_d = carrier_t'(start_ticks - owed_t'(dead_comp_i));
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
