// ESTIMATOR SET-UP
// The stage gets the real L and C, the block the values of op. The loop
// starts in LINEAR as in every closed-loop test, then takes the mode.
localparam real PestBase = 40.0;
localparam real PestStep = 80.0;
localparam int  PestEvents = 12;  // events given to the estimator to converge
localparam real PestTolerance = 0.10;  // of the real values after PestEvents
localparam real PestGain = 0.9;  // adaptive response error against the TOB one

typedef struct {
  int l16;  // PEST_L, nH in sixteenths
  int c16;
  int used;
  int ignored;
} pest_state_t;

task automatic pest_read(output pest_state_t state);
  int unsigned value;
  ag_reg_read(ag_reg("PEST_L"), value);
  state.l16 = int'(value[19:0]);
  ag_reg_read(ag_reg("PEST_C"), value);
  state.c16 = int'(value[19:0]);
  ag_reg_read(ag_reg("PEST_COUNT"), value);
  state.used = int'(value[15:0]);
  state.ignored = int'(value[31:16]);
endtask

function automatic string pest_text(input pest_state_t state);
  return $sformatf("PEST_L %0.2f nH, PEST_C %0.1f uF, used %0d, ignored %0d", state.l16 / 16.0,
                   state.c16 / 16.0, state.used, state.ignored);
endfunction

task automatic pest_start(input tb_op_t given, input tb_op_t real_op, input int mode);
  longint pgood_clocks;
  bit ok;
  watch_period = tb_period_ticks(given.fsw_khz);
  tob_t_off_max = TobTimeMax;
  tob_t_on_max = TobTimeMax;
  tb_plant_setup(real_op);
  tb_program(given, tb_soft_slew(given));
  ag_enable(1'b1);
  tb_wait_pgood(2 * longint'(given.vout_mv) * 1000 * longint'(ClockMhz) / tb_soft_slew(given) +
                20_000, pgood_clocks, ok);
  if (!ok) tb_fail($sformatf("no power good within %0d clocks", pgood_clocks));
  tb_load(tb_op_load(given), 1000.0);
  tb_wait_us(20.0);
  ag_reg_write(ag_reg("PROT_OVUV"), (tb_code_of(given.vout_mv * 0.8) << 16) |
                                    tb_code_of(tob_ov_mv(given)));
  ag_mode(mode);
  ag_commit();
  tb_wait_us(5.0);
  tb_ts_calibrate();
  tob_load_slow(PestBase);
endtask

// The targets that the estimator rule forms from the stage, for reading a
// run. The first interval is taken as the high side for a step up and the
// low side for a release, the deviations from the strobes at the takeover and
// at the end of the logged intervals, and the slope from the stage's summed
// current at the strobes inside the first interval. Printed only.
function automatic void pest_targets(input tb_op_t real_op, input pest_state_t state,
                                     input tob_step_t step, input string where);
  longint start;
  longint stop;
  longint first_end;
  longint a;
  longint b;
  longint z;
  int vref_code;
  real dv_start;
  real dv_end;
  real observed;
  real predicted;
  real l_eff;
  real c_eff;
  int first;
  if (!step.entry.valid || step.takeover_clock < 0 || step.entry.fallback_reason != TbFallbackNone)
    return;
  vref_code = real_op.vout_mv * 2;
  l_eff = state.l16 / 16.0;
  c_eff = state.c16 / 16.0;
  first = step.entry.dir ? step.entry.t_on_ticks : step.entry.t_off_ticks;
  start = step.takeover_clock;
  first_end = start + first;
  stop = start + step.entry.t_on_ticks + step.entry.t_hold + step.entry.t_off_ticks;
  a = vlog_at_or_after(start);
  b = vlog_at_or_after(first_end + 1) - 1;
  z = vlog_at_or_after(stop);
  if (a < 0 || b <= a || z < 0) begin
    $display("%s: first interval of %0d ticks holds fewer than two strobes", where, first);
    return;
  end
  dv_start = vref_code - vlog_code[a % VlogDepth];
  dv_end = vref_code - vlog_code[z % VlogDepth];
  observed = (vlog_amps[b % VlogDepth] - vlog_amps[a % VlogDepth]) /
             (vlog_clock[b % VlogDepth] - vlog_clock[a % VlogDepth]);
  predicted = step.entry.dir ? real_op.phases * (real_op.vin_mv - real_op.vout_mv) * 3.0e-3 / l_eff
                             : -real_op.phases * real_op.vout_mv * 3.0e-3 / l_eff;
  $display("%s: from the stage, slope %0.3f A/tick against %0.3f planned (L target %0.1f nH), deviation %0.0f then %0.0f LSB (C target %0s)",
           where, observed, predicted, observed != 0.0 ? l_eff * predicted / observed : -1.0,
           dv_start, dv_end, dv_start - dv_end != 0.0 && (dv_start / (dv_start - dv_end)) > 0.0 ?
           $sformatf("%0.0f uF", c_eff * dv_start / (dv_start - dv_end)) : "none");
endfunction

// One step of PestStep up or down from PestBase, judged against the ideal
// response of the real plant with the design's own takeover. The peak error
// is relative to the ideal's peak, and the interval error sums the logged
// t_on and t_off errors relative to the ideal's t_on + t_off. Settling is
// printed only, because the 1% band crossing moves with the ripple.
typedef struct {
  real peak;
  real times;
} pest_error_t;

task automatic pest_step(input tb_op_t real_op, input bit up, input string where,
                         output pest_error_t error, output tob_step_t step);
  tob_ideal_t ideal;
  real peak;
  real ideal_peak;
  real span;
  pest_state_t state;
  pest_read(state);
  tob_step_begin(up ? PestBase + PestStep : PestBase, 0.0, 1.0, step, 1'b0);
  tob_step_end(1.0, real_op.phases, 150.0, step);
  ideal = tob_ideal(real_op, step);
  peak = step.peak_v < 0.0 ? -step.peak_v : step.peak_v;
  ideal_peak = ideal.peak_v < 0.0 ? -ideal.peak_v : ideal.peak_v;
  error.peak = (peak > ideal_peak ? peak - ideal_peak : ideal_peak - peak) / ideal_peak;
  span = ideal.t_on_ticks + ideal.t_off_ticks;
  error.times = ((step.entry.t_on_ticks > ideal.t_on_ticks ? step.entry.t_on_ticks - ideal.t_on_ticks
                                                           : ideal.t_on_ticks - step.entry.t_on_ticks) +
                 (step.entry.t_off_ticks > ideal.t_off_ticks ? step.entry.t_off_ticks - ideal.t_off_ticks
                                                             : ideal.t_off_ticks - step.entry.t_off_ticks)) /
                (span > 1.0 ? span : 1.0);
  if (ideal.status != 0) tb_fail($sformatf("%s: ideal model returned %0d", where, ideal.status));
  pest_targets(real_op, state, step, where);
  $display("%s: %s | ideal peak %0.2f mV, settled in %0.2f us, t_on %0.0f t_off %0.0f | errors %0.3f peak, %0.3f times | %s",
           where, tob_step_text(step), 1000.0 * ideal.peak_v, ideal.settle_us, ideal.t_on_ticks,
           ideal.t_off_ticks, error.peak, error.times, tb_event_text(step.entry));
endtask

// Two pairs, so that one noisy event weighs less.
task automatic pest_pair(input tb_op_t real_op, input string where, output pest_error_t error);
  error.peak = 0.0;
  error.times = 0.0;
  for (int i = 0; i < 4; i++) begin
    pest_error_t step_error;
    tob_step_t step;
    pest_step(real_op, i % 2 == 0, $sformatf("%s step %0d", where, i), step_error, step);
    error.peak += step_error.peak;
    error.times += step_error.times;
  end
endtask

// CONVERGENCE
// The stage's L and C are 20 to 30% away from PLANT_L and PLANT_C. Two step
// pairs in TOB with the wrong values, PestEvents events in TOB_ADAPTIVE, then
// the same pairs again. The estimates end within PestTolerance of the real
// values. The pairs' interval error and peak error against the ideal each
// fall by PestGain at least.
task automatic pest_converge(input int l_real, input int c_real, input string name);
  tb_op_t given;
  tb_op_t real_op;
  pest_state_t state;
  pest_error_t tob_error;
  pest_error_t adaptive_error;
  real l_err;
  real c_err;
  tb_watchdog(6_000_000);
  given = tb_op_default();
  real_op = given;
  real_op.l_nh = l_real;
  real_op.c_uf = c_real;
  $display("%s: stage L %0d nH C %0d uF, PLANT_L %0d PLANT_C %0d", name, l_real, c_real,
           given.l_nh, given.c_uf);
  pest_start(given, real_op, TOB);
  pest_read(state);
  $display("%s: after reset %s", name, pest_text(state));
  tb_check(state.l16 == given.l_nh * 16 && state.c16 == given.c_uf * 16,
           $sformatf("%s: %s after reset", name, pest_text(state)));
  pest_pair(real_op, {name, " TOB"}, tob_error);

  ag_mode(TOB_ADAPTIVE);
  ag_commit();
  for (int i = 0; i < PestEvents; i++) begin
    pest_error_t error;
    tob_step_t step;
    pest_step(real_op, i % 2 == 0, $sformatf("%s event %0d", name, i), error, step);
    pest_read(state);
    $display("%s: after event %0d %s", name, i, pest_text(state));
    tb_check(state.l16 >= 60 * 16 && state.l16 <= 240 * 16 && state.c16 >= 500 * 16 &&
             state.c16 <= 2000 * 16, $sformatf("%s: %s outside the bounds", name,
                                               pest_text(state)));
  end
  l_err = (state.l16 / 16.0 - l_real) / l_real;
  c_err = (state.c16 / 16.0 - c_real) / c_real;
  $display("%s: after %0d events L off by %0.1f%%, C off by %0.1f%% (limit %0.0f%%)", name,
           PestEvents, 100.0 * l_err, 100.0 * c_err, 100.0 * PestTolerance);
  tb_check(l_err <= PestTolerance && l_err >= -PestTolerance,
           $sformatf("%s: PEST_L %0.2f nH against the stage's %0d nH", name, state.l16 / 16.0,
                     l_real));
  tb_check(c_err <= PestTolerance && c_err >= -PestTolerance,
           $sformatf("%s: PEST_C %0.1f uF against the stage's %0d uF", name, state.c16 / 16.0,
                     c_real));
  tb_check(state.used >= PestEvents / 2, $sformatf("%s: %s", name, pest_text(state)));

  pest_pair(real_op, {name, " TOB_ADAPTIVE"}, adaptive_error);
  $display("%s: error against the ideal in TOB with the wrong values %0.3f peak, %0.3f times; in TOB_ADAPTIVE after %0d events %0.3f peak, %0.3f times",
           name, tob_error.peak, tob_error.times, PestEvents, adaptive_error.peak,
           adaptive_error.times);
  tb_check(adaptive_error.peak <= PestGain * tob_error.peak,
           $sformatf("%s: TOB_ADAPTIVE peak error %0.3f, TOB with the wrong values %0.3f", name,
                     adaptive_error.peak, tob_error.peak));
  tb_check(adaptive_error.times <= PestGain * tob_error.times,
           $sformatf("%s: TOB_ADAPTIVE interval error %0.3f, TOB with the wrong values %0.3f",
                     name, adaptive_error.times, tob_error.times));
  tob_expect_recovered(1.0, name);
endtask

task automatic test_pest_converge_hi_lo();
  pest_converge(150, 780, "pest_converge_hi_lo");
endtask

task automatic test_pest_converge_lo_hi();
  pest_converge(94, 1280, "pest_converge_lo_hi");
endtask

// BOUNDS
// The stage has the default L and C. The block is given a third of them,
// then one and a half times them, with bounds that keep the real values out
// of reach. Three times C ended in an overvoltage kill, so the lower bounds
// are taken at one and a half times. The plausibility check is opened wide,
// so that the capacitor fit of the wrong C does not end every event. The
// estimates move toward the stage, stop at the bound and never pass either
// bound.
task automatic pest_bounds_case(input tb_op_t real_op, input int l_given, input int c_given,
                                input int l_min, input int l_max, input int c_min,
                                input int c_max, input string where);
  pest_state_t state;
  pest_state_t first;
  int edge_l;
  int edge_c;
  ag_reg_write(ag_reg("PEST_L_BOUNDS"), (l_max << 16) | l_min);
  ag_reg_write(ag_reg("PEST_C_BOUNDS"), (c_max << 16) | c_min);
  ag_plant(l_given, c_given, real_op.esr_uohm, real_op.vin_mv);
  ag_commit();
  pest_read(first);
  $display("%s: PLANT_L %0d PLANT_C %0d, bounds %0d..%0d nH and %0d..%0d uF: %s", where, l_given,
           c_given, l_min, l_max, c_min, c_max, pest_text(first));
  tb_check(first.l16 == l_given * 16 && first.c16 == c_given * 16,
           $sformatf("%s: %s after the commit", where, pest_text(first)));
  for (int i = 0; i < 8; i++) begin
    pest_error_t error;
    tob_step_t step;
    bit killed;
    pest_step(real_op, i % 2 == 0, $sformatf("%s event %0d", where, i), error, step);
    pest_read(state);
    $display("%s: after event %0d %s", where, i, pest_text(state));
    tob_killed(1.0, where, killed);
    if (killed) break;
    tb_check(state.l16 >= l_min * 16 && state.l16 <= l_max * 16 && state.c16 >= c_min * 16 &&
             state.c16 <= c_max * 16, $sformatf("%s: %s outside the bounds", where,
                                                pest_text(state)));
  end
  edge_l = l_given < real_op.l_nh ? l_max : l_min;
  edge_c = c_given < real_op.c_uf ? c_max : c_min;
  $display("%s: L %0s its bound %0d, C %0s its bound %0d after %0d used events", where,
           state.l16 == edge_l * 16 ? "at" : "not at", edge_l,
           state.c16 == edge_c * 16 ? "at" : "not at", edge_c, state.used - first.used);
  tb_check(state.used > first.used, $sformatf("%s: no event used, %s", where, pest_text(state)));
  tb_check(l_given < real_op.l_nh ? state.l16 > first.l16 : state.l16 < first.l16,
           $sformatf("%s: L did not move toward the stage, %s", where, pest_text(state)));
  tb_check(c_given < real_op.c_uf ? state.c16 > first.c16 : state.c16 < first.c16,
           $sformatf("%s: C did not move toward the stage, %s", where, pest_text(state)));
endtask

task automatic test_pest_bounds();
  tb_op_t given;
  tb_watchdog(6_000_000);
  given = tb_op_default();
  pest_start(given, given, TOB_ADAPTIVE);
  ag_reg_write(ag_reg("TDET_PLAUS"), 32'h7fff_00ff);
  pest_bounds_case(given, 40, 333, 20, 80, 150, 600, "a third");
  pest_bounds_case(given, 180, 1500, 150, 500, 1200, 5000, "one and a half times");
  tob_expect_recovered(1.0, "pest_bounds");
endtask

// IGNORED EVENTS
// After one clean event has moved the estimates, a fallback at the trip
// (headroom), a plausibility fault and a second step each leave them alone
// and count in PEST_COUNT.IGNORED. When the recovery trips again, the extra
// events are printed and the check falls back to the counts of the log.
task automatic pest_expect_ignored(input pest_state_t prior, input int total_before,
                                   input string where);
  pest_state_t after;
  int total;
  int lost;
  pest_read(after);
  ag_event_count(total, lost);
  $display("%s: %s, %0d events logged", where, pest_text(after), total - total_before);
  if (total - total_before == 1) begin
    tb_check(after.l16 == prior.l16 && after.c16 == prior.c16 && after.used == prior.used &&
             after.ignored == prior.ignored + 1,
             $sformatf("%s: %s, before %s", where, pest_text(after), pest_text(prior)));
  end else begin
    tb_check(after.ignored > prior.ignored,
             $sformatf("%s: %s, before %s", where, pest_text(after), pest_text(prior)));
    if (after.used == prior.used)
      tb_check(after.l16 == prior.l16 && after.c16 == prior.c16,
               $sformatf("%s: %s, before %s", where, pest_text(after), pest_text(prior)));
  end
endtask

task automatic test_pest_ignored();
  tb_op_t given;
  tb_op_t real_op;
  pest_state_t state;
  pest_state_t prior;
  tob_step_t step;
  pest_error_t error;
  int total;
  int lost;
  longint edge_at;
  tb_watchdog(4_000_000);
  given = tb_op_default();
  real_op = given;
  real_op.l_nh = 150;
  real_op.c_uf = 1250;
  pest_start(given, real_op, TOB_ADAPTIVE);

  pest_step(real_op, 1'b1, "clean event", error, step);
  pest_read(state);
  $display("clean event: %s", pest_text(state));
  tb_check(state.used >= 1 && (state.l16 != given.l_nh * 16 || state.c16 != given.c_uf * 16),
           $sformatf("clean event: %s", pest_text(state)));
  pest_step(real_op, 1'b0, "clean release", error, step);

  // fallback at the trip
  ag_reg_write(ag_reg("CBS_HEADROOM"), 11_500);
  ag_commit();
  pest_read(prior);
  ag_event_count(total, lost);
  pest_step(real_op, 1'b1, "headroom fallback", error, step);
  tob_check_logged(step, "headroom fallback", TbFallbackHeadroom);
  pest_expect_ignored(prior, total, "headroom fallback");
  ag_reg_write(ag_reg("CBS_HEADROOM"), 1000);
  ag_commit();
  tob_load_slow(PestBase);

  // plausibility fault
  ag_reg_write(ag_reg("PLANT_ESR"), 100);
  ag_commit();
  tb_wait_us(20.0);
  pest_read(prior);
  ag_event_count(total, lost);
  pest_step(real_op, 1'b1, "plausibility fault", error, step);
  tob_check_logged(step, "plausibility fault", TbFallbackPlausibility);
  pest_expect_ignored(prior, total, "plausibility fault");
  ag_reg_write(ag_reg("PLANT_ESR"), 300);
  ag_commit();
  tob_load_slow(PestBase);

  // second step inside the first
  pest_read(prior);
  ag_event_count(total, lost);
  tob_step_begin(100.0, 0.0, 1.0, step, 1'b0);
  tob_wait_override_edge(400, edge_at);
  tb_check(edge_at >= 0, "second step: no override edge within 400 clocks of the first step");
  tb_wait_clocks(40);
  tb_load(160.0, 0.0);
  step.to_a = 160.0;
  tob_step_end(1.0, real_op.phases, 200.0, step);
  $display("second step: %s | %s", tob_step_text(step), tb_event_text(step.entry));
  pest_expect_ignored(prior, total, "second step");
  tob_load_slow(PestBase);
  tob_expect_recovered(1.0, "pest_ignored");
endtask

// RELOAD
// PEST_CTRL.RESET and a commit that changes PLANT_L or PLANT_C load the
// committed values. A commit that changes neither keeps the estimates.
task automatic test_pest_reload();
  tb_op_t given;
  tb_op_t real_op;
  pest_state_t state;
  pest_error_t error;
  tob_step_t step;
  tb_watchdog(4_000_000);
  given = tb_op_default();
  real_op = given;
  real_op.l_nh = 150;
  real_op.c_uf = 1250;
  pest_read(state);
  tb_check(state.l16 == 32'h780 && state.c16 == 32'h3e80 && state.used == 0 && state.ignored == 0,
           $sformatf("after reset: %s", pest_text(state)));
  pest_start(given, real_op, TOB_ADAPTIVE);
  for (int i = 0; i < 4; i++) pest_step(real_op, i % 2 == 0, $sformatf("event %0d", i), error, step);
  pest_read(state);
  $display("after 4 events: %s", pest_text(state));
  tb_check(state.l16 != given.l_nh * 16 && state.c16 != given.c_uf * 16,
           $sformatf("after 4 events: %s", pest_text(state)));

  ag_reg_write(ag_reg("PEST_CTRL"), 1);
  tb_wait_clocks(4);
  pest_read(state);
  tb_check(state.l16 == given.l_nh * 16 && state.c16 == given.c_uf * 16,
           $sformatf("PEST_CTRL.RESET: %s", pest_text(state)));

  for (int i = 0; i < 2; i++) pest_step(real_op, i % 2 == 0, $sformatf("event %0d", i + 4), error, step);
  pest_read(state);
  tb_check(state.l16 != given.l_nh * 16 || state.c16 != given.c_uf * 16,
           $sformatf("after 2 more events: %s", pest_text(state)));
  begin
    pest_state_t kept;
    kept = state;
    ag_reg_write(ag_reg("CBS_SETTLE"), 32'h0020_0015);
    ag_commit();
    pest_read(state);
    tb_check(state.l16 == kept.l16 && state.c16 == kept.c16,
             $sformatf("commit without PLANT_L or PLANT_C: %s, before %s", pest_text(state),
                       pest_text(kept)));
  end
  ag_reg_write(ag_reg("PLANT_L"), 130);
  ag_commit();
  pest_read(state);
  tb_check(state.l16 == 130 * 16 && state.c16 == given.c_uf * 16,
           $sformatf("commit of PLANT_L 130: %s", pest_text(state)));
  pest_step(real_op, 1'b1, "event 6", error, step);
  ag_reg_write(ag_reg("PLANT_C"), 1100);
  ag_commit();
  pest_read(state);
  tb_check(state.l16 == 130 * 16 && state.c16 == 1100 * 16,
           $sformatf("commit of PLANT_C 1100: %s", pest_text(state)));
  pest_step(real_op, 1'b0, "event 7", error, step);
  tob_expect_recovered(1.0, "pest_reload");
endtask

// RESET AGAINST THE TRIP
// PEST_CTRL.RESET is held like a commit from the trip beat on, so a reset
// whose pulse lands in the trip-beat clock or later must leave the values
// that the plant terms use alone until the event closes, and take effect
// then. A reset before the beat reloads at once, and the event then runs on
// the committed values. The trip beat is internal, so the write is aimed at
// the beat that the detector's latency gives for a trip on samples 0 and 1
// (21 clocks after the strobe of sample 0), and the aim follows the error of
// the last event until every clock of the window has been hit.
localparam int PrrFirst = -6;
localparam int PrrLast = 8;
localparam int PrrEventsMax = 60;
localparam int PrrTripLatency = 21;  // strobe of the pair's first sample to the trip beat

task automatic prr_event(input real to_amps, output tob_step_t step);
  tob_step_begin(to_amps, 0.0, 1.0, step, 1'b0);
  tob_step_end(1.0, NumPhases, 200.0, step);
endtask

task automatic test_pest_reset_race();
  tb_op_t given;
  tb_op_t real_op;
  pest_state_t state;
  pest_state_t during;
  tob_step_t step;
  longint start;
  longint latency;
  bit up;
  bit hit[PrrFirst:PrrLast];
  int error;
  int committed_l16;
  int committed_c16;
  tb_watchdog(80_000_000);
  given = tb_op_default();
  real_op = given;
  real_op.l_nh = 150;
  real_op.c_uf = 1250;
  committed_l16 = given.l_nh * 16;
  committed_c16 = given.c_uf * 16;
  pest_start(given, real_op, TOB_ADAPTIVE);

  // clocks from the start of a write to its pulse; a zero writes nothing
  start = tb_clock();
  ag_reg_write(ag_reg("PEST_CTRL"), 0);
  latency = evw_last_edge - start;
  $display("pest_reset_race: a register write pulses %0d clocks after it starts", latency);

  up = 1'b1;
  error = 0;
  foreach (hit[offset]) hit[offset] = 1'b0;
  for (int events = 0; events < PrrEventsMax; events++) begin
    pest_state_t old;
    longint target;
    longint pulse;
    longint trip_beat;
    int unsigned status;
    int aim;
    int landed;
    bit seen_open;
    string name;

    // next clock of the window not yet hit
    aim = PrrLast + 1;
    for (int offset = PrrLast; offset >= PrrFirst; offset--) if (!hit[offset]) aim = offset;
    if (aim > PrrLast) break;

    // estimates away from the committed values
    pest_read(old);
    for (int i = 0; i < 4 && old.l16 == committed_l16 && old.c16 == committed_c16; i++) begin
      prr_event(up ? PestBase + PestStep : PestBase, step);
      up = !up;
      pest_read(old);
    end
    if (old.l16 == committed_l16 && old.c16 == committed_c16) begin
      tb_fail($sformatf("pest_reset_race: estimates still at the committed values, %s",
                        pest_text(old)));
      break;
    end

    // step with the reset aimed at the clock
    tob_step_begin(up ? PestBase + PestStep : PestBase, 0.0, 1.0, step, 1'b0);
    target = step.step_clock + NominalSpacing - 1 + PrrTripLatency + aim - error;
    while (tb_clock() < target - latency) @(posedge clk);
    ag_reg_write(ag_reg("PEST_CTRL"), 1);
    pulse = evw_last_edge;
    seen_open = 1'b0;
    start = tb_clock();
    while (!seen_open && tb_clock() - start < 400) begin
      tob_status(status);
      seen_open = status[StatusEventOpen];
    end
    if (seen_open) pest_read(during);
    tob_step_end(1.0, NumPhases, 200.0, step);
    tb_wait_clocks(200);
    pest_read(state);
    up = !up;

    trip_beat = step.trip_clock + PrrTripLatency;
    landed = int'(pulse - trip_beat);
    name = $sformatf("pest_reset_race: reset %0d clocks from the trip beat", landed);
    $display("%s: before %s, in the event %s, after %s, %s", name, pest_text(old),
             pest_text(during), pest_text(state), tb_event_text(step.entry));
    if (!step.entry.valid || step.trip_clock < 0 || !seen_open) begin
      tb_fail($sformatf("%s: no event seen", name));
      continue;
    end
    error += landed - aim;
    if (landed >= PrrFirst && landed <= PrrLast) hit[landed] = 1'b1;

    // before the beat the reload is at once, from the beat on it waits for the close
    if (landed < 0) begin
      tb_check(during.l16 == committed_l16 && during.c16 == committed_c16,
               $sformatf("%s: the event runs on %s, the reset came before it", name,
                         pest_text(during)));
    end else begin
      tb_check(during.l16 == old.l16 && during.c16 == old.c16,
               $sformatf("%s: the event runs on %s, before it %s", name, pest_text(during),
                         pest_text(old)));
      tb_check(state.l16 == committed_l16 && state.c16 == committed_c16,
               $sformatf("%s: after the close %s, the committed values are %0d and %0d", name,
                         pest_text(state), committed_l16, committed_c16));
    end
  end
  foreach (hit[offset])
    tb_check(hit[offset], $sformatf("pest_reset_race: no reset landed %0d clocks from a trip beat",
                                    offset));
  tob_expect_recovered(1.0, "pest_reset_race");
endtask
