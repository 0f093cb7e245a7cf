// CURRENT LEFT AFTER THE OVERRIDE
// At most 5 A of the current the override added may remain after its
// removal or landing (transient, Fallback during the override). The summed current less the load is averaged from the handback,
// which is the takeover plus the logged intervals, over one period of the
// summed ripple (the switching period over the phase count). Over a whole
// switching period the mean also holds the linear loop's answer to an output
// left off the reference, which after an OC cut adds 10 to 20 A within 300
// clocks whatever the removal left, so the whole period's mean is judged only
// after a plausibility landing, whose charge is solved with the fitted C_eff.
// Only events with a fallback are judged, because a clean event ends on the
// solver's end condition, whose own bound the handback tests hold.
localparam real LandLeftAmps = 5.0;

function automatic bit land_mean(input tob_step_t step, input longint from, input int span,
                                 output real mean);
  real sum;
  int count;
  mean = 0.0;
  sum = 0.0;
  count = 0;
  for (longint i = plant_ring_count - 1; i >= 0 && i > plant_ring_count - PlantRingDepth; i--) begin
    int slot;
    slot = int'(i % PlantRingDepth);
    if (plant_clock_ring[slot] < from) break;
    if (plant_clock_ring[slot] < from + span) begin
      sum += plant_isum_ring[slot] - plant_iload_ring[slot];
      count++;
    end
  end
  if (count == 0) return 1'b0;
  mean = sum / count;
  return 1'b1;
endfunction

function automatic void land_judge(input tb_op_t op, input tob_step_t step, input string where,
                                   output real left);
  int period;
  real period_mean;
  string trace;
  $display("%s: %s", where, tob_step_text(step));
  $display("%s: %s", where, tob_handback_text(step));
  left = 0.0;
  if (!step.entry.valid || step.entry.takeover == 0) begin
    tb_fail($sformatf("%s: no event with an override logged", where));
    return;
  end
  period = tb_period_ticks(op.fsw_khz);
  if (step.handback_clock < 0 ||
      !land_mean(step, step.handback_clock, period / op.phases, left) ||
      !land_mean(step, step.handback_clock, period, period_mean)) begin
    tb_fail($sformatf("%s: handback not found in the plant record", where));
    return;
  end

  // summed current less the load and output deviation every 40 clocks
  trace = "";
  for (int k = -2; k <= 8; k++) begin
    real isum;
    real iload;
    real vout;
    if (plant_at(step.handback_clock + 40 * k, isum, iload, vout))
      trace = {trace, $sformatf(" %0d:%0.1f/%0.1f", 40 * k, isum - iload,
                                1000.0 * vout - op.vout_mv)};
  end
  $display("%s: A against the load / mV from the reference, by clocks from the handback:%s",
           where, trace);
  $display("%s: %0.2f A against the load over %0d clocks from the handback (limit %0.1f A), %0.2f A over the switching period",
           where, left, period / op.phases, LandLeftAmps, period_mean);
  if (step.entry.fallback_reason == TbFallbackNone) return;
  tb_check(left <= LandLeftAmps && left >= -LandLeftAmps,
           $sformatf("%s: %0.2f A left against the load after the %s override", where, left,
                     tb_fallback_name(step.entry.fallback_reason)));
  if (step.entry.fallback_reason == TbFallbackPlausibility)
    tb_check(period_mean <= LandLeftAmps && period_mean >= -LandLeftAmps,
             $sformatf("%s: %0.2f A left against the load over the switching period after the landing",
                       where, period_mean));
endfunction

// One step judged on the current left and the kill. Returns the current
// left, and whether the converter was killed.
task automatic land_step(input tb_op_t op, input real to, input string where, output real left,
                         output bit killed, input real settle_us = 200.0);
  tob_step_t step;
  real vref_v;
  vref_v = op.vout_mv / 1000.0;
  tob_step_begin(to, 0.0, vref_v, step);
  tob_step_end(vref_v, op.phases, settle_us, step);
  tob_check_logged(step, where, -1);
  land_judge(op, step, where, left);
  tob_killed(vref_v, where, killed);
endtask

// LANDING ON A WRONG CAPACITOR FIT
// PLANT_C at half the stage's capacitor makes the fit read the release
// wrongly, so plausibility fails in the override and the event lands.
task automatic test_tob_land_cap_half();
  tb_op_t op;
  real left;
  bit killed;
  tb_watchdog(2_000_000);
  op = tb_op_default();
  tob_ov_extra_mv = 450;
  tob_start(op, TOB);
  ag_reg_write(ag_reg("PLANT_C"), 500);
  ag_commit();
  tob_load_slow(160.0, 40.0);
  land_step(op, 40.0, "tob_land_cap_half", left, killed);
  if (!killed) tob_expect_recovered(1.0, "tob_land_cap_half");
endtask

// LANDINGS OF REPEATED RELEASES ON A WRONG CAPACITOR
// The 160 A to 40 A release of tob_land_cap_half, taken four times. Every
// try that falls back on plausibility is held to the current left after its
// landing. A try without the fallback is printed only.
localparam int LandCapTries = 4;

task automatic test_tob_land_cap_zero();
  tb_op_t op;
  real worst;
  int landed;
  bit killed;
  tb_watchdog(6_000_000);
  op = tb_op_default();
  tob_ov_extra_mv = 450;
  tob_start(op, TOB);
  ag_reg_write(ag_reg("PLANT_C"), 500);
  ag_commit();
  worst = 0.0;
  landed = 0;
  killed = 1'b0;
  for (int n = 0; n < LandCapTries && !killed; n++) begin
    tob_step_t step;
    string where;
    real left;
    where = $sformatf("tob_land_cap_zero try %0d", n);
    tob_load_slow(160.0, 40.0);
    tob_step_begin(40.0, 0.0, 1.0, step);
    tob_step_end(1.0, op.phases, 200.0, step);
    tob_check_logged(step, where, -1);
    land_judge(op, step, where, left);
    if (step.entry.fallback_reason == TbFallbackPlausibility) begin
      landed++;
      if ((left < 0.0 ? -left : left) > (worst < 0.0 ? -worst : worst)) worst = left;
    end
    tob_killed(1.0, where, killed);
  end
  $display("tob_land_cap_zero: %0d of %0d tries landed, largest current left %0.2f A", landed,
           LandCapTries, worst);
  tb_check(landed > 0, "tob_land_cap_zero: no try fell back on plausibility");
  if (!killed) tob_expect_recovered(1.0, "tob_land_cap_zero");
endtask

// LANDING AFTER A RETURN READ FROM AN OUTLIER PAIR
// An equal pair 60 LSB above the true code, 80 to 155 clocks after the trip
// beat of a 30 A to 110 A step, looks like the code jumping back by the
// trip's own step inside the fit. The trip beat is taken 21 clocks after the
// first sample after the step, and each step moves the pair 5 clocks later.
localparam int LandPairLsb = 60;
localparam int LandBeatAfterFirst = 21;

task automatic test_tob_land_return_pair();
  tb_op_t op;
  real worst;
  int steps;
  bit killed;
  tb_watchdog(4_000_000);
  op = tb_op_default();
  tob_start(op, TOB);
  tob_load_slow(30.0);
  worst = 0.0;
  steps = 0;
  killed = 1'b0;
  for (int n = 0; n < 16 && !killed; n++) begin
    tob_step_t step;
    string where;
    real left;
    int delay;
    longint pair_at;
    delay = 80 + 5 * n;
    where = $sformatf("tob_land_return_pair step %0d", n);
    tob_step_begin(110.0, 0.0, 1.0, step);
    tob_find_t0(step);
    while (tb_clock() < step.t0 + LandBeatAfterFirst + delay - NominalSpacing) @(posedge clk);
    // the next strobe carries the first sample of the pair
    @(posedge clk iff vout_stb === 1'b1);
    tb_vadc_inject(LandPairLsb, 2);
    pair_at = tb_clock() + NominalSpacing;
    tob_step_follow(step);
    tob_step_finish(1.0, op.phases, 200.0, step);
    tob_check_logged(step, where, -1);
    if (step.trip_clock >= 0)
      $display("%s: pair %0d clocks after the trip beat (trip_ts plus %0d)", where,
               pair_at - (step.trip_clock + LandBeatAfterFirst), LandBeatAfterFirst);
    land_judge(op, step, where, left);
    if ((left < 0.0 ? -left : left) > (worst < 0.0 ? -worst : worst)) worst = left;
    steps++;
    tob_killed(1.0, where, killed);
    if (!killed) tob_load_slow(30.0);
  end
  $display("tob_land_return_pair: %0d steps, largest current left %0.2f A", steps, worst);
  if (!killed) tob_expect_recovered(1.0, "tob_land_return_pair");
endtask

// REMOVAL AFTER AN OC CUT
// With a phase limit of 30 A the first ramp of a 25 A to 195 A step is cut,
// and the event falls back on protection with a removal. The reset limit is
// committed again at each close so that the recovery at 195 A runs below it.
localparam int LandOcCode = 427 + 320;

task automatic test_tob_removal_oc_cut();
  tb_op_t op;
  real worst;
  int steps;
  bit killed;
  tb_watchdog(4_000_000);
  op = tb_op_default();
  tob_start(op, TOB);
  tob_load_slow(25.0);
  worst = 0.0;
  steps = 0;
  killed = 1'b0;
  for (int n = 0; n < 16 && !killed; n++) begin
    tob_step_t step;
    string where;
    real left;
    where = $sformatf("tob_removal_oc_cut step %0d", n);
    ag_reg_write(ag_reg("PROT_OC"), (8 << 16) | LandOcCode);
    ag_commit();
    watch_oc_limit = LandOcCode;
    tob_step_begin(195.0, 0.0, 1.0, step);
    tob_step_follow(step);
    ag_reg_write(ag_reg("PROT_OC"), (8 << 16) | tm_reset("PROT_OC.LIMIT"));
    ag_commit();
    watch_oc_limit = tm_reset("PROT_OC.LIMIT");
    tob_step_finish(1.0, op.phases, 200.0, step);
    tob_check_logged(step, where, TbFallbackProtection);
    land_judge(op, step, where, left);
    if ((left < 0.0 ? -left : left) > (worst < 0.0 ? -worst : worst)) worst = left;
    steps++;
    tob_killed(1.0, where, killed);
    if (!killed) tob_load_slow(25.0);
  end
  $display("tob_removal_oc_cut: %0d steps, largest current left %0.2f A", steps, worst);
endtask

// EVERY EVENT OF A STEP
// Finds the handback of each event that a step logged, the later ones
// included, by its own trip timestamp and intervals, and prints the current
// left. An event whose override ran only in the trip's own direction (no
// low-side clock after a step up, no high-side clock after a release) has
// taken nothing of the provisional off again, and is held to the 5 A. Other
// events are printed only, because the stage's L lies 7% off PLANT_L and a
// clean end condition misses the load by that share of the excursion.
task automatic land_events(input tb_op_t op, input tob_step_t step, input string where,
                           output real worst);
  int count;
  int span;
  worst = 0.0;
  span = tb_period_ticks(op.fsw_khz) / op.phases;
  count = step.total_after - step.total_before;
  for (int age = count - 1; age >= 0 && age < 16; age--) begin
    tb_event_t entry;
    longint trip;
    longint handback;
    real left;
    bit one_way;
    ag_event_read(age, entry);
    if (!entry.valid || entry.takeover == 0) begin
      $display("%s: %s, no override", where, tb_event_text(entry));
      continue;
    end
    trip = tob_ts_clock_after(entry.trip_ts, step.step_clock - 64);
    handback = trip + entry.takeover + entry.t_on_ticks + entry.t_off_ticks + entry.t_hold;
    if (handback + span > tb_clock() || !land_mean(step, handback, span, left)) begin
      $display("%s: %s, handback %0d clocks after the step not in the record yet", where,
               tb_event_text(entry), handback - step.step_clock);
      continue;
    end
    one_way = entry.dir ? entry.t_off_ticks == 0 : entry.t_on_ticks == 0;
    $display("%s: %s, handback %0d clocks after the step, %0.2f A against the load over %0d clocks%s",
             where, tb_event_text(entry), handback - step.step_clock, left, span,
             one_way ? ", override in one direction only" : "");
    if (!one_way) continue;
    if ((left < 0.0 ? -left : left) > (worst < 0.0 ? -worst : worst)) worst = left;
    tb_check(left <= LandLeftAmps && left >= -LandLeftAmps,
             $sformatf("%s: %0.2f A left against the load after event %0d, whose override ran in one direction only",
                       where, left, entry.seq));
  end
endtask
// FIRST RESULT OF THE OTHER ORDER
// The stage is 112.2 nH, 720 uF and 0.311 mOhm against the default PLANT
// values, with the detector and sequencer settings below. Releases from 92 A
// to 31 A can hand back under the load, and the droop that follows trips a
// small step up whose full result comes low first. Every event of every step
// is judged, and the test stops at a kill. Seed 1 shows it on the first release.
localparam int OrderReleases = 36;

task automatic test_tob_provisional_order();
  tb_op_t op;
  real worst;
  int releases;
  bit killed;
  tb_watchdog(3_000_000);
  op = tb_op_default();
  tob_ov_extra_mv = 450;
  tob_start(op, TOB);
  for (int k = 0; k < NumPhases; k++) tb_plant_phase(k, 112.2, TobDcrMohm);
  tb_plant_output(720.0, 0.311);
  ag_reg_write(ag_reg("TDET_THRESH"), 32'h000A002E);
  ag_reg_write(ag_reg("TDET_SLOPE"), 32'h0000FEDE);
  ag_reg_write(ag_reg("TDET_RELEASE"), 32'h0B0E0009);
  ag_reg_write(ag_reg("TDET_PLAUS"), 32'h006B0030);
  ag_reg_write(ag_reg("TDET_SECOND"), 32'h00040140);
  ag_reg_write(ag_reg("CBS_WINDOW"), 32'h06B001BE);
  ag_reg_write(ag_reg("CBS_SETTLE"), 32'h00140028);
  ag_commit();
  tob_load_slow(31.0, 40.0);
  worst = 0.0;
  releases = 0;
  killed = 1'b0;
  for (int n = 0; n < OrderReleases && !killed; n++) begin
    for (int up = 1; up >= 0 && !killed; up--) begin
      tob_step_t step;
      string where;
      real left;
      where = $sformatf("tob_provisional_order %s %0d", up ? "step" : "release", n);
      tob_step_begin(up ? 92.0 : 31.0, 0.0, 1.0, step);
      tob_step_end(1.0, op.phases, 100.0, step);
      $display("%s: %s", where, tob_step_text(step));
      land_events(op, step, where, left);
      if ((left < 0.0 ? -left : left) > (worst < 0.0 ? -worst : worst)) worst = left;
      tob_killed(1.0, where, killed);
    end
    releases++;
  end
  $display("tob_provisional_order: %0d releases, largest current left %0.2f A", releases, worst);
endtask
