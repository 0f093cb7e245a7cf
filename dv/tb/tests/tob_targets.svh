// LATENCY
// Steps of 20% to 100% of rated current both ways on the default plant, each
// in one tick, judged against 48 clocks from the first sample.
task automatic test_tob_latency();
  real sizes[5] = '{40.0, 60.0, 100.0, 150.0, 200.0};
  tb_op_t op;
  bit killed;
  tb_watchdog(4_000_000);
  op = tb_op_default();
  tob_start(op, TOB);
  foreach (sizes[i]) begin
    real base;
    tob_step_t up;
    tob_step_t down;
    base = (TobRatedAmps - sizes[i]) / 2.0;
    tob_load_slow(base);
    tob_step_begin(base + sizes[i], 0.0, 1.0, up);
    tob_step_end(1.0, op.phases, 150.0, up);
    $display("latency step up: %s", tob_step_text(up));
    tob_check_logged(up, "latency step up", TbFallbackNone);
    tob_check_latency(up, $sformatf("%0.0f A step up", sizes[i]));
    tob_killed(1.0, $sformatf("%0.0f A step up", sizes[i]), killed);
    if (killed) break;
    tob_step_begin(base, 0.0, 1.0, down);
    tob_step_end(1.0, op.phases, 150.0, down);
    $display("latency release: %s", tob_step_text(down));
    tob_check_logged(down, "latency release", TbFallbackNone);
    tob_check_latency(down, $sformatf("%0.0f A release", sizes[i]));
    tob_killed(1.0, $sformatf("%0.0f A steps", sizes[i]), killed);
    if (killed) break;
  end
  tob_print_latency("tob_latency");
  if (!killed) tob_expect_recovered(1.0, "tob_latency");
endtask

// PERFORMANCE
// One shard of the 200 seeded steps. Directions alternate, the size is
// uniform in 20 to 200 A, 10% to 100% of rated current (every fifth step in
// 150 to 200 A), and the start level is uniform over the levels that keep
// both ends in 0 to 200 A. Each
// step is judged against the ideal response taking over at the detector
// model's trip. The 95% target allows 10 misses in 200, which the shards
// share as 2, 2 and then 1 each.
localparam int PerfSteps = 25;
localparam int PerfShards = 8;

function automatic int tob_perf_allowed(input int shard);
  return shard < 2 ? 2 : 1;
endfunction

function automatic string tob_perf_trip_text(input tob_step_t step);
  string text;
  if (step.model_tripped)
    text = $sformatf("model pair at %0d, beat at %0d", step.model_trip_clock - step.t0,
                     step.model_beat_clock - step.t0);
  else text = "model did not trip";
  if (step.trip_clock >= 0) begin
    text = {text, $sformatf(", design pair at %0d", step.trip_clock - step.t0)};
    if (step.model_tripped)
      text = {text, $sformatf(" (%0d against the model)", step.trip_clock - step.model_trip_clock)};
  end else begin
    text = {text, ", no design trip"};
  end
  if (step.takeover_clock >= 0)
    text = {text, $sformatf(", design takeover %0d after the ideal's",
                            step.takeover_clock - tob_ideal_takeover(step))};
  return text;
endfunction

task automatic test_tob_perf(input int shard, input string label = "tob_perf");
  tb_op_t op;
  int misses;
  int peak_misses;
  int settle_misses;
  int fallbacks;
  int untripped;
  int allowed;
  int allowed_total;
  int steps_run;
  int worst_up;
  int worst_down;
  string missed[$];
  real sizes[PerfSteps];
  real starts[PerfSteps];
  bit killed;

  // The draw comes first, because the bus tasks take their idle cycles from
  // the same random state and the number of polls depends on the design.
  for (int i = 0; i < PerfSteps; i++) begin
    sizes[i] = i % 5 == 0 ? 150.0 + $urandom_range(500, 0) / 10.0
                          : 20.0 + $urandom_range(1800, 0) / 10.0;
    starts[i] = $urandom_range(int'((TobRatedAmps - sizes[i]) * 10.0), 0) / 10.0;
  end

  tb_watchdog(8_000_000);
  op = tb_op_default();
  tob_start(op, TOB);
  misses = 0;
  peak_misses = 0;
  settle_misses = 0;
  fallbacks = 0;
  untripped = 0;
  allowed = tob_perf_allowed(shard);
  allowed_total = 0;
  for (int k = 0; k < PerfShards; k++) allowed_total += tob_perf_allowed(k);
  steps_run = 0;
  worst_up = -1;
  worst_down = -1;
  killed = 0;

  for (int i = 0; i < PerfSteps; i++) begin
    real size;
    real from;
    real to;
    bit up;
    bit peak_ok;
    bit settle_ok;
    bit ok;
    tob_step_t step;
    tob_ideal_t ideal;
    string where;
    string verdict;
    up = i % 2 == 0;
    size = sizes[i];
    from = up ? starts[i] : size + starts[i];
    to = up ? from + size : from - size;
    where = $sformatf("shard %0d step %0d", shard, i);
    tob_load_slow(from);
    tob_step_begin(to, 0.0, 1.0, step);
    tob_step_end(1.0, op.phases, 150.0, step);
    ideal = tob_ideal(op, step);
    ok = tob_meets(step, ideal, peak_ok, settle_ok);
    verdict = ok ? "met" : $sformatf("MISS%s%s", peak_ok ? "" : " peak", settle_ok ? "" : " settling");
    $display("%s: %0.1f A to %0.1f A: peak %0.2f mV (ideal %0.2f), settled in %0.2f us (ideal %0.2f) | %s | latency %0d | %s | %s",
             where, step.from_a, step.to_a, 1000.0 * step.peak_v, 1000.0 * ideal.peak_v,
             step.settle_us, ideal.settle_us, tob_perf_trip_text(step), step.latency,
             tob_handback_text(step), verdict);
    $display("%s: t_on %0d t_off %0d t_hold %0d, ideal %0.0f %0.0f %0.0f", where,
             step.entry.t_on_ticks, step.entry.t_off_ticks, step.entry.t_hold, ideal.t_on_ticks,
             ideal.t_off_ticks, ideal.t_hold_ticks);
    if (!ok) begin
      misses++;
      if (!peak_ok) peak_misses++;
      if (!settle_ok) settle_misses++;
      missed.push_back($sformatf("%s, %0.1f A to %0.1f A, %s: peak %0.2f mV against %0.2f mV, settling %0.2f us against %0.2f us; %s; %s",
                                 where, step.from_a, step.to_a, verdict, 1000.0 * step.peak_v,
                                 1000.0 * ideal.peak_v, step.settle_us, ideal.settle_us,
                                 tob_perf_trip_text(step), tob_handback_text(step)));
    end
    if (!step.model_tripped) untripped++;
    if (step.latency >= 0 && size >= 0.2 * TobRatedAmps) begin
      if (up && step.latency > worst_up) worst_up = step.latency;
      if (!up && step.latency > worst_down) worst_down = step.latency;
    end
    if (ideal.status != 0) tb_fail($sformatf("%s: ideal model returned %0d", where, ideal.status));
    if (step.entry.valid && step.entry.fallback_reason != TbFallbackNone) begin
      fallbacks++;
      tb_fail($sformatf("%s: fallback %s on a clean step", where,
                        tb_fallback_name(step.entry.fallback_reason)));
    end
    if (size >= 0.2 * TobRatedAmps && step.opened < 0)
      tb_fail($sformatf("%s: no event for a step of %0.1f A", where, size));
    tob_check_latency(step, where);
    steps_run++;
    tob_killed(1.0, where, killed);
    if (killed) break;
  end

  // steps that a kill left unrun count as misses
  misses += PerfSteps - steps_run;
  foreach (missed[k]) $display("%s_%0d miss: %s", label, shard, missed[k]);
  $display("%s_%0d: %0d steps run of %0d, %0d misses (%0d peak, %0d settling, %0d not run), %0d allowed for this shard of %0d in %0d shards; %0d steps without a model trip; %0d fallbacks",
           label, shard, steps_run, PerfSteps, misses, peak_misses, settle_misses, PerfSteps - steps_run,
           allowed, allowed_total, PerfShards, untripped, fallbacks);
  $display("%s_%0d: worst latency %0d clocks on steps up, %0d on releases (limit %0d)", label,
           shard, worst_up, worst_down, TobLatencyLimit);
  tb_check(misses <= allowed, $sformatf("%0d misses against the %0d allowed in this shard", misses,
                                        allowed));
  tob_print_latency($sformatf("%s_%0d", label, shard));
  if (!killed) tob_expect_recovered(1.0, $sformatf("%s_%0d", label, shard));
endtask

// DR-01
// A full-load release to 0 A, or a 0 to 100% step, with every sample inside
// the sense range and the phase currents inside the window.
task automatic tob_full_step(input tb_op_t op, input real from, input real to,
                             input int coef_fsw_khz, input int coef_vin_mv, input string name);
  tob_step_t step;
  tob_ideal_t ideal;
  int unsigned faults;
  real vref_v;
  tb_window_t steady;
  tb_watchdog(2_000_000);
  vref_v = op.vout_mv / 1000.0;
  // the stage's own overshoot on a full release at 0.5 V is about 0.5 V
  tob_ov_extra_mv = 800;
  tob_start(op, TOB, coef_fsw_khz, coef_vin_mv);
  if (tob_window_programmed) tob_program_window();
  tob_load_slow(from, 40.0);
  tb_measure(10.0, steady);
  $display("%s: output %0.4f to %0.4f V at %0.1f A before the step", name, steady.vmin, steady.vmax,
           tb_iload());
  tob_step_begin(to, 0.0, vref_v, step);
  tob_step_end(vref_v, op.phases, 200.0, step);
  ideal = tob_ideal(op, step);
  $display("%s: %s | ideal peak %0.2f mV, settled in %0.2f us", name, tob_step_text(step),
           1000.0 * ideal.peak_v, ideal.settle_us);
  tob_check_logged(step, name, -1);
  tb_check(step.entry.fallback_reason != TbFallbackSumInvalid,
           $sformatf("%s: fallback SumInvalid", name));
  tb_check(step.entry.fallback_reason == TbFallbackNone,
           $sformatf("%s: fallback %s", name, tb_fallback_name(step.entry.fallback_reason)));
  ag_reg_read(ag_reg("FAULT_STATUS"), faults);
  tb_check(faults[4:0] == 0, $sformatf("%s: FAULT_STATUS 0x%08h", name, faults));
  tob_check_window(op, step, name);
  tob_check_latency(step, name);
  tob_print_latency(name);
  tob_expect_recovered(vref_v, name);
endtask

task automatic test_tob_dr01_release_1v0();
  tob_full_step(tb_op(8, 1000, 12000, 1000, 0.2), TobRatedAmps, 0.0, 0, 0, "tob_dr01_release_1v0");
endtask

task automatic test_tob_dr01_release_0v5();
  tob_full_step(tb_op(8, 1000, 12000, 500, 0.2), TobRatedAmps, 0.0, 0, 0, "tob_dr01_release_0v5");
endtask

// The case file has no 0.5 MHz point at 5 V and 1.5 V. The compensator runs
// at the sample rate whatever the switching frequency, so the loop takes the
// set designed for 1 MHz at the same input and output.
task automatic test_tob_dr01_step_5v();
  tb_op_t op;
  op = tb_op(8, 500, 5000, 1500, 0.0);
  tob_window_for_ripple(op);
  tob_full_step(op, 0.0, TobRatedAmps, 1000, 5000, "tob_dr01_step_5v");
endtask

// DR-02
// A release whose t_off is cut at T_OFF_MAX: logged as saturated, a re-solve
// at the end of the cut, no OV, and the output recovers.
task automatic test_tob_dr02_cut();
  localparam int TOffMax = 200;
  tb_op_t op;
  tob_step_t step;
  int unsigned faults;
  tb_watchdog(2_000_000);
  op = tb_op_default();
  tob_start(op, TOB);
  ag_reg_write(ag_reg("CBS_TMAX"), (TOffMax << 16) | TobTimeMax);
  ag_commit();
  tob_t_off_max = TOffMax;
  tob_load_slow(160.0);
  tob_step_begin(10.0, 0.0, 1.0, step);
  tob_step_end(1.0, op.phases, 200.0, step);
  $display("tob_dr02_cut: %s", tob_step_text(step));
  tob_check_logged(step, "cut release", TbFallbackSaturated);
  tb_check(step.entry.t_off_ticks > TOffMax,
           $sformatf("t_off %0d: no low-side time after the cut interval", step.entry.t_off_ticks));
  ag_reg_read(ag_reg("FAULT_STATUS"), faults);
  tb_check(!faults[1], "OV after a cut release");
  tb_check(step.vmax < 1.2, $sformatf("output reached %0.4f V", step.vmax));
  tob_check_latency(step, "cut release");
  tob_print_latency("tob_dr02_cut");
  tob_expect_recovered(1.0, "tob_dr02_cut");
endtask

// The current-limited step of tob_limited_12v_1v5 with T_HOLD_MAX at 600
// ticks, well under its hold of about 2,100: logged as saturated, the cut hold
// runs to its maximum and is re-solved at its end, no fault, and the output
// recovers.
task automatic test_tob_dr02_hold_cut();
  localparam int THoldMax = 600;
  tb_op_t op;
  tob_step_t step;
  int unsigned faults;
  real vref_v;
  tb_watchdog(2_000_000);
  op = tb_op(8, 500, 12000, 1500, 0.0);
  vref_v = op.vout_mv / 1000.0;
  tob_start(op, TOB);
  ag_reg_write(ag_reg("CBS_THOLD"), THoldMax);
  ag_commit();
  tob_load_slow(0.0, 40.0);
  tob_step_begin(TobRatedAmps, 0.0, vref_v, step);
  tob_step_end(vref_v, op.phases, 200.0, step);
  $display("tob_dr02_hold_cut: %s", tob_step_text(step));
  $display("tob_dr02_hold_cut: %s", tob_handback_text(step));
  tob_check_logged(step, "cut hold", TbFallbackSaturated);
  tb_check(step.entry.t_hold >= THoldMax,
           $sformatf("t_hold %0d: the cut hold ended before its maximum of %0d", step.entry.t_hold,
                     THoldMax));
  ag_reg_read(ag_reg("FAULT_STATUS"), faults);
  tb_check(faults[4:0] == 0 && faults[15:8] == 0,
           $sformatf("FAULT_STATUS 0x%08h after a cut hold", faults));
  tob_check_latency(step, "cut hold");
  tob_print_latency("tob_dr02_hold_cut");
  tob_expect_recovered(vref_v, "tob_dr02_hold_cut");
endtask
