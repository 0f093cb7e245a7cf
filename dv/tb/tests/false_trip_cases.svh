// FALSE-TRIP BOUND
// No false trip may take the output more than 10 mV from the reference,
// ripple included. The outlier pairs are held to the same bound.
localparam real FtBoundV = 0.010;
localparam real FtValleyLowAmps = 10.0;  // either side of the valley's sign change,
localparam real FtValleyHighAmps = 50.0;  // near 30 A on the default plant
localparam int FtSettleUs = 30;

// The front end leaves the second sample of an equal pair above its Hampel
// threshold suspect, so no such pair trips at the reset k. The forced false
// trips raise k to its top value (15.9, a threshold of about 64 LSB) and use
// a pair of 56 LSB, above TDET_THRESH.HIGH, which then passes as valid.
localparam int FtPairLsb = 56;
localparam int FtHampelOpen = 32'h0018_04ff;  // SENSE_HAMPEL_V: k 255, floor 4, tolerance 24

task automatic ft_open_front_end();
  ag_reg_write(ag_reg("SENSE_HAMPEL_V"), FtHampelOpen);
  ag_commit();
endtask

function automatic real ft_deviation(input real vref_v);
  return tb_stats_vmax() - vref_v > vref_v - tb_stats_vmin() ? tb_stats_vmax() - vref_v
                                                             : vref_v - tb_stats_vmin();
endfunction

task automatic ft_ripple(output real ripple_v);
  tb_window_t quiet;
  tb_measure(10.0, quiet);
  ripple_v = quiet.vmax - 1.0 > 1.0 - quiet.vmin ? quiet.vmax - 1.0 : 1.0 - quiet.vmin;
endtask

task automatic ft_wait_strobes(input int count);
  repeat (count) @(posedge clk iff vout_stb === 1'b1);
endtask

// The oldest of the events logged since a count, or no entry.
task automatic ft_event_since(input int total_before, input int which, output tb_event_t entry);
  int total;
  int lost;
  entry.valid = 1'b0;
  ag_event_count(total, lost);
  if (total - total_before > which) ag_event_read((total - total_before - 1 - which) & 15, entry);
endtask

// OUTLIER PAIRS
// A full-scale pair of either sign, placed in each of four successive sample
// slots so that it meets every position of the compensator's average, at a
// light and a heavy load. No pair may kill, and the output stays within the
// false-trip bound.
task automatic test_outlier_pair(input int mode, input string name);
  real loads[2] = '{FtValleyLowAmps, 100.0};
  tb_op_t op;
  real worst;
  int pairs;
  bit killed;
  tb_watchdog(6_000_000);
  op = tb_op_default();
  tob_start(op, mode);
  worst = 0.0;
  pairs = 0;
  killed = 1'b0;
  foreach (loads[l]) begin
    real ripple_v;
    real bound_v;
    if (killed) break;
    tob_load_slow(loads[l]);
    ft_ripple(ripple_v);
    bound_v = FtBoundV;
    for (int sign = -1; sign <= 1 && !killed; sign += 2) begin
      for (int slot = 0; slot < 4 && !killed; slot++) begin
        int total_before;
        int lost;
        real deviation_v;
        tb_event_t entry;
        ag_event_count(total_before, lost);
        ft_wait_strobes(slot + 1);
        tb_stats_clear();
        tb_vadc_inject(sign * 4095, 2);
        tb_wait_us(FtSettleUs);
        deviation_v = ft_deviation(1.0);
        ft_event_since(total_before, 0, entry);
        pairs++;
        if (deviation_v > worst) worst = deviation_v;
        $display("%s: %0.0f A, pair %s full scale in slot %0d: output moved %0.2f mV (bound %0.2f mV, ripple before %0.2f mV), %s",
                 name, loads[l], sign < 0 ? "below" : "above", slot, 1000.0 * deviation_v,
                 1000.0 * bound_v, 1000.0 * ripple_v, tb_event_text(entry));
        tb_check(deviation_v <= bound_v,
                 $sformatf("%s: pair %s full scale at %0.0f A in slot %0d moved the output %0.2f mV, bound %0.2f mV",
                           name, sign < 0 ? "below" : "above", loads[l], slot,
                           1000.0 * deviation_v, 1000.0 * bound_v));
        tob_killed(1.0, $sformatf("%s: pair at %0.0f A", name, loads[l]), killed);
        if (!killed) begin
          tob_wait_closed(400_000);
          tb_wait_us(10.0);
        end
      end
    end
  end
  $display("%s: %0d full-scale pairs, largest output excursion %0.2f mV", name, pairs,
           1000.0 * worst);
  if (!killed) tob_expect_recovered(1.0, name);
endtask

// FORCED FALSE TRIP
// An equal pair above the high threshold on an unchanged load, each sign in
// turn. The droop reads as a step up and the rise as a release. The event
// must end as a false trip within the bound.
task automatic test_false_trip(input real base, input string name);
  tb_op_t op;
  int offset;
  bit killed;
  tb_watchdog(3_000_000);
  op = tb_op_default();
  tob_start(op, TOB);
  ft_open_front_end();
  offset = FtPairLsb;
  killed = 1'b0;
  for (int sign = -1; sign <= 1 && !killed; sign += 2) begin
    tob_step_t step;
    real ripple_v;
    real bound_v;
    real deviation_v;
    tob_load_slow(base);
    ft_ripple(ripple_v);
    bound_v = FtBoundV;
    tob_step_begin(base, 0.0, 1.0, step, 1'b0);
    tb_vadc_inject(sign * offset, 2);
    tob_step_follow(step);
    tb_wait_us(20.0);
    deviation_v = ft_deviation(1.0);
    ft_event_since(step.total_before, 0, step.entry);
    $display("%s: pair of %0d LSB at %0.0f A: output moved %0.2f mV (bound %0.2f mV, ripple before %0.2f mV), %s",
             name, sign * offset, base, 1000.0 * deviation_v, 1000.0 * bound_v,
             1000.0 * ripple_v, tb_event_text(step.entry));
    tb_check(step.entry.valid, $sformatf("%s: no event for a pair of %0d LSB", name,
                                         sign * offset));
    tb_check(step.entry.valid && step.entry.dir == (sign < 0) &&
             step.entry.fallback_reason == TbFallbackFalseTrip,
             $sformatf("%s: pair of %0d LSB logged %s, expected %s with FalseTrip", name,
                       sign * offset, tb_event_text(step.entry), sign < 0 ? "up" : "release"));
    tb_check(deviation_v <= bound_v,
             $sformatf("%s: pair of %0d LSB moved the output %0.2f mV, bound %0.2f mV", name,
                       sign * offset, 1000.0 * deviation_v, 1000.0 * bound_v));
    tob_killed(1.0, name, killed);
    if (!killed) tob_expect_recovered(1.0, name);
  end
endtask

// REAL STEPS
// Steps of 10% to 50% of rated current each way, with the converter's noise
// on every sample, the small ones repeated for more noise draws. None may end
// as a false trip.
task automatic test_false_trip_real_steps();
  real sizes[8] = '{20.0, 20.0, 20.0, 20.0, 40.0, 40.0, 60.0, 100.0};
  localparam real Base = 60.0;
  tb_op_t op;
  int events;
  int false_trips;
  bit killed;
  tb_watchdog(8_000_000);
  op = tb_op_default();
  tob_start(op, TOB);
  events = 0;
  false_trips = 0;
  killed = 1'b0;
  foreach (sizes[i]) begin
    for (int up = 1; up >= 0 && !killed; up--) begin
      tob_step_t step;
      real from;
      real to;
      from = up ? Base : Base + sizes[i];
      to = up ? Base + sizes[i] : Base;
      tob_load_slow(from);
      tob_step_begin(to, 0.0, 1.0, step);
      tob_step_end(1.0, op.phases, 150.0, step);
      $display("false_trip_real_steps: %s | %s", tob_step_text(step), tb_event_text(step.entry));
      if (step.entry.valid) events++;
      if (step.entry.valid && step.entry.fallback_reason == TbFallbackFalseTrip) begin
        false_trips++;
        tb_fail($sformatf("%0.0f A to %0.0f A taken for a false trip: %s", from, to,
                          tb_event_text(step.entry)));
      end
      if (sizes[i] >= 0.2 * TobRatedAmps)
        tb_check(step.entry.valid, $sformatf("no event for %0.0f A to %0.0f A", from, to));
      tob_killed(1.0, $sformatf("%0.0f A to %0.0f A", from, to), killed);
    end
    if (killed) break;
  end
  $display("false_trip_real_steps: %0d events on %0d steps, %0d taken for false trips", events,
           2 * $size(sizes), false_trips);
  if (!killed) tob_expect_recovered(1.0, "false_trip_real_steps");
endtask

// STEP AFTER A FALSE TRIP
// A real step whose first sample comes one, two or four samples after the
// sample that ends a false trip, in the direction the pair pretended. The
// detector is armed again at once, so the step gets an event of its own with
// an override.
task automatic ft_step_after(input tb_op_t op, input real from, input real to, input int after,
                             input string name, output bit killed);
  int total_before;
  int lost;
  int offset;
  int total;
  bit handled;
  offset = FtPairLsb;
  tob_load_slow(from);
  ag_event_count(total_before, lost);
  ft_wait_strobes(1);
  tb_vadc_inject(to > from ? -offset : offset, 2);
  // the pair, then the sample that ends the false trip, then the step
  ft_wait_strobes(2 + after);
  tb_stats_clear();
  tb_track_start(1.0, 0.01);
  tb_load(to, 0.0);
  tb_wait_us(5.0);
  tob_wait_closed(400_000);
  tb_wait_us(20.0);
  ag_event_count(total, lost);
  handled = 1'b0;
  for (int which = 0; which < total - total_before && which < 16; which++) begin
    tb_event_t entry;
    ft_event_since(total_before, which, entry);
    $display("%s: %0.0f A to %0.0f A, %0d samples after the false trip: event %0d: %s", name,
             from, to, after, which, tb_event_text(entry));
    if (which == 0)
      tb_check(entry.valid && entry.fallback_reason == TbFallbackFalseTrip,
               $sformatf("%s: first event %s, expected a false trip", name,
                         tb_event_text(entry)));
    else if (entry.valid && entry.takeover != 0 && entry.dir == (to > from) &&
             entry.fallback_reason == TbFallbackNone)
      handled = 1'b1;
  end
  $display("%s: peak %0.2f mV, settled in %0.2f us", name,
           1000.0 * (tb_stats_vmax() - 1.0 > 1.0 - tb_stats_vmin() ? tb_stats_vmax() - 1.0
                                                                    : tb_stats_vmin() - 1.0),
           tb_track_settle() / ClockMhz);
  tb_check(handled, $sformatf("%s: the step %0d samples after the false trip got no override of its own",
                              name, after));
  tob_killed(1.0, name, killed);
endtask

task automatic test_false_trip_then_step();
  int delays[3] = '{1, 2, 4};
  tb_op_t op;
  bit killed;
  tb_watchdog(6_000_000);
  op = tb_op_default();
  tob_start(op, TOB);
  ft_open_front_end();
  killed = 1'b0;
  foreach (delays[i]) begin
    ft_step_after(op, 40.0, 120.0, delays[i], $sformatf("step up %0d after", delays[i]), killed);
    if (killed) break;
  end
  if (!killed) ft_step_after(op, 120.0, 40.0, 1, "release 1 after", killed);
  if (!killed) tob_expect_recovered(1.0, "false_trip_then_step");
endtask

// FIRST STEP AFTER A START
// The first TOB step after a cold start, from or to a load on either side of
// the valley's sign change, scored against the ideal as the performance run
// scores it.
task automatic test_first_step(input real from, input real to, input string name);
  tb_op_t op;
  tob_step_t step;
  tob_ideal_t ideal;
  bit peak_ok;
  bit settle_ok;
  bit ok;
  bit killed;
  tb_watchdog(2_000_000);
  op = tb_op_default();
  tob_start(op, TOB);
  tob_load_slow(from);
  tob_step_begin(to, 0.0, 1.0, step);
  tob_step_end(1.0, op.phases, 150.0, step);
  ideal = tob_ideal(op, step);
  ok = tob_meets(step, ideal, peak_ok, settle_ok);
  $display("%s: %0.1f A to %0.1f A: peak %0.2f mV (ideal %0.2f), settled in %0.2f us (ideal %0.2f) | %s | latency %0d | %s | %s",
           name, step.from_a, step.to_a, 1000.0 * step.peak_v, 1000.0 * ideal.peak_v,
           step.settle_us, ideal.settle_us, tob_perf_trip_text(step), step.latency,
           tob_handback_text(step),
           ok ? "met" : $sformatf("MISS%s%s", peak_ok ? "" : " peak", settle_ok ? "" : " settling"));
  tob_check_logged(step, name, TbFallbackNone);
  tb_check(ideal.status == 0, $sformatf("%s: ideal model returned %0d", name, ideal.status));
  tb_check(peak_ok, $sformatf("%s: peak %0.2f mV against the ideal's %0.2f mV", name,
                              1000.0 * step.peak_v, 1000.0 * ideal.peak_v));
  tb_check(settle_ok, $sformatf("%s: settled in %0.2f us against the ideal's %0.2f us", name,
                                step.settle_us, ideal.settle_us));
  tob_check_latency(step, name);
  tob_killed(1.0, name, killed);
  if (!killed) tob_expect_recovered(1.0, name);
endtask

// STEP INSIDE A FALSE TRIP'S EVENT
// A real step whose first sample comes 0 to 12 samples after the pair's second
// sample, while the false trip's event waits or removes what its provisional
// added. The step must reach the gates within the latency limit, the false
// trip must log exactly one FalseTrip entry, and the step its own event.
task automatic ft_step_in_event(input real from, input real to, input int after,
                                  output int latency, output bit killed);
  int total_before;
  int total;
  int lost;
  int false_trips;
  bit handled;
  longint load_clock;
  longint t0;
  longint end_point;
  tob_load_slow(from);
  ag_event_count(total_before, lost);
  ft_wait_strobes(1);
  tb_vadc_inject(to > from ? -FtPairLsb : FtPairLsb, 2);
  ft_wait_strobes(2 + after);
  tb_load(to, 0.0);
  load_clock = tb_clock();
  ft_wait_strobes(1);
  t0 = tb_clock();
  tb_wait_us(5.0);
  tob_wait_closed(400_000);
  ag_event_count(total, lost);
  latency = -1;
  false_trips = 0;
  handled = 1'b0;
  for (int which = 0; which < total - total_before && which < 16; which++) begin
    tb_event_t entry;
    ft_event_since(total_before, which, entry);
    $display("false_trip_takeover_latency: %0.0f A to %0.0f A, %0d samples after the pair: event %0d: %s",
             from, to, after, which, tb_event_text(entry));
    if (entry.valid && entry.fallback_reason == TbFallbackFalseTrip) false_trips++;
    if (!handled && entry.valid && entry.takeover != 0 && entry.dir == (to > from) &&
        entry.fallback_reason != TbFallbackFalseTrip) begin
      longint takeover_clock;
      handled = 1'b1;
      takeover_clock = tob_ts_clock_after(entry.trip_ts, load_clock - 64) + entry.takeover;
      end_point = takeover_clock;
      // a release ends at the first high side that the override forces down
      if (to < from && (pin_high_at(takeover_clock) & tob_mask(NumPhases)) != 0) begin
        end_point = -1;
        for (longint d = takeover_clock + 1; d < takeover_clock + 400; d++) begin
          if ((pin_high_at(d - 1) & ~pin_high_at(d) & tob_mask(NumPhases)) != 0) begin
            end_point = d;
            break;
          end
        end
      end
      if (end_point >= 0) latency = int'(end_point - t0);
      tb_check(entry.dv_peak != 0, $sformatf("%0.0f A to %0.0f A %0d samples after the pair: the event's entry measured no peak",
                                             from, to, after));
    end
  end
  $display("false_trip_takeover_latency: %0.0f A to %0.0f A, %0d samples after the pair: latency %0d clocks, %0d FalseTrip entries",
           from, to, after, latency, false_trips);
  tb_check(handled, $sformatf("%0.0f A to %0.0f A %0d samples after the pair got no override of its own",
                              from, to, after));
  tb_check(after == 0 || false_trips == 1,
           $sformatf("%0.0f A to %0.0f A %0d samples after the pair: %0d FalseTrip entries", from,
                     to, after, false_trips));
  tb_check(latency >= 0 && latency <= TobLatencyLimit,
           $sformatf("%0.0f A to %0.0f A %0d samples after the pair: latency %0d clocks, limit %0d",
                     from, to, after, latency, TobLatencyLimit));
  tb_wait_us(20.0);
  tob_killed(1.0, "false_trip_takeover_latency", killed);
endtask

task automatic test_false_trip_takeover_latency();
  tb_op_t op;
  int latency;
  int worst;
  bit killed;
  tb_watchdog(12_000_000);
  op = tb_op_default();
  tob_start(op, TOB);
  ft_open_front_end();
  killed = 1'b0;
  worst = 0;
  for (int after = 0; after <= 12 && !killed; after++) begin
    ft_step_in_event(50.0, 150.0, after, latency, killed);
    if (latency > worst) worst = latency;
  end
  for (int after = 0; after <= 6 && !killed; after++) begin
    ft_step_in_event(50.0, 10.0, after, latency, killed);
    if (latency > worst) worst = latency;
  end
  $display("false_trip_takeover_latency: worst latency %0d clocks (limit %0d)", worst,
           TobLatencyLimit);
  if (!killed) tob_expect_recovered(1.0, "false_trip_takeover_latency");
endtask
