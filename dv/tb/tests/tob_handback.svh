// HANDBACK BOUND
// The end condition of a solve carries the total ripple at the end instant, so
// the summed inductor current at the handback differs from the load by at most
// half the summed ripple, plus the noise of the working load. That load is a
// mean of eight observed samples, and each carries the voltage noise through
// 1/ESR, so three standard deviations of the mean are added.
localparam real TobVoltNoiseLsb = 2.0;  // converter noise of the bench, rms

// Peak-to-peak ripple of the summed current of N interleaved phases
function automatic real tob_total_ripple(input tb_op_t op);
  real vin;
  real duty;
  real share;
  int whole;
  vin = op.vin_mv / 1000.0;
  duty = real'(op.vout_mv) / real'(op.vin_mv);
  whole = $rtoi($floor(op.phases * duty));
  share = op.phases * duty - whole;
  return vin / (op.l_nh * 1e-9 * op.fsw_khz * 1e3) * share * (1.0 - share) / op.phases;
endfunction

function automatic real tob_handback_bound(input tb_op_t op);
  real load_noise;
  load_noise = TobVoltNoiseLsb * 0.5e-3 / (op.esr_uohm * 1e-6) / $sqrt(8.0);
  return 0.5 * tob_total_ripple(op) + 3.0 * load_noise;
endfunction

task automatic tob_handback_step(input tb_op_t op, input real to, input string where);
  tob_step_t step;
  tob_ideal_t ideal;
  real vref_v;
  real bound;
  real error;
  bit killed;
  vref_v = op.vout_mv / 1000.0;
  bound = tob_handback_bound(op);
  tob_step_begin(to, 0.0, vref_v, step);
  tob_step_end(vref_v, op.phases, 200.0, step);
  ideal = tob_ideal(op, step);
  $display("%s: %s | ideal peak %0.2f mV, settled in %0.2f us", where, tob_step_text(step),
           1000.0 * ideal.peak_v, ideal.settle_us);
  $display("%s: %s, bound %0.2f A (half of %0.2f A summed ripple and the load noise)", where,
           tob_handback_text(step), bound, tob_total_ripple(op));
  tob_check_logged(step, where, TbFallbackNone);
  tob_check_latency(step, where);
  if (step.handback_clock < 0) begin
    tb_fail($sformatf("%s: no handback found", where));
  end else begin
    error = step.handback_isum - step.handback_iload;
    tb_check(error <= bound && error >= -bound,
             $sformatf("%s: summed current %0.2f A off the load at the handback, bound %0.2f A",
                       where, error, bound));
  end
  tob_killed(vref_v, where, killed);
endtask

// One and eight phases at 12 V to 1.0 V and 1 MHz, a step up and its release.
// One phase steps over its whole rated current, because a smaller step moves
// the output through the ESR by less than TDET_THRESH.LOW.
task automatic test_tob_handback(input int phases, input real low_share, input real high_share);
  tb_op_t op;
  real low;
  real high;
  string name;
  tb_watchdog(3_000_000);
  op = tb_op(phases, 1000, 12000, 1000, 0.2);
  name = $sformatf("tob_handback_%0dph", phases);
  low = low_share * RatedPhaseAmps * phases;
  high = high_share * RatedPhaseAmps * phases;
  tob_start(op, TOB);
  tob_load_slow(low);
  tob_handback_step(op, high, $sformatf("%s step up", name));
  tob_load_slow(high);
  tob_handback_step(op, low, $sformatf("%s release", name));
  tob_print_latency(name);
  tob_expect_recovered(op.vout_mv / 1000.0, name);
endtask

// CURRENT-LIMITED STEP
// A full-load step at 12 V to 1.5 V and 0.5 MHz. Each phase's ripple is about
// 22 A peak to peak, so the peak that the balance needs leaves the window and
// the solver must give the ramp, hold and ramp solution.

// The ramp ends are rounded to ticks, so a phase may pass the window by about
// four ticks of its high-side slope.
localparam real TobWindowSlackAmps = 1.0;

task automatic test_tob_limited_12v_1v5();
  tb_op_t op;
  tob_step_t step;
  tob_ideal_t ideal;
  int unsigned faults;
  real vref_v;
  real worst_hi;
  real worst_lo;
  string name;
  name = "tob_limited_12v_1v5";
  tb_watchdog(2_000_000);
  op = tb_op(8, 500, 12000, 1500, 0.0);
  vref_v = op.vout_mv / 1000.0;
  tob_start(op, TOB);
  tob_load_slow(0.0, 40.0);
  tob_step_begin(TobRatedAmps, 0.0, vref_v, step);
  tob_step_end(vref_v, op.phases, 200.0, step);
  ideal = tob_ideal(op, step);
  $display("%s: %s | ideal peak %0.2f mV, settled in %0.2f us, t_hold %0.0f", name,
           tob_step_text(step), 1000.0 * ideal.peak_v, ideal.settle_us, ideal.t_hold_ticks);
  $display("%s: %s", name, tob_handback_text(step));
  tob_check_logged(step, name, TbFallbackNone);
  tb_check(step.entry.t_hold > 0,
           $sformatf("%s: t_hold %0d logged, a current-limited solution needs a hold", name,
                     step.entry.t_hold));
  ag_reg_read(ag_reg("FAULT_STATUS"), faults);
  tb_check(faults[4:0] == 0 && faults[15:8] == 0,
           $sformatf("%s: FAULT_STATUS 0x%08h", name, faults));

  // every phase inside the programmed window
  worst_hi = -1e9;
  worst_lo = 1e9;
  for (int k = 0; k < op.phases; k++) begin
    if (step.imax[k] > worst_hi) worst_hi = step.imax[k];
    if (step.imin[k] < worst_lo) worst_lo = step.imin[k];
    tb_check(step.code_min[k] >= 1 && step.code_max[k] <= 1022,
             $sformatf("%s: phase %0d current codes %0d to %0d reach the sense range ends", name, k,
                       step.code_min[k], step.code_max[k]));
  end
  $display("%s: phase currents %0.2f to %0.2f A, window %0.2f to %0.2f A", name, worst_lo,
           worst_hi, tob_window_min_amps, tob_window_max_amps);
  tb_check(worst_hi <= tob_window_max_amps + TobWindowSlackAmps &&
           worst_lo >= tob_window_min_amps - TobWindowSlackAmps,
           $sformatf("%s: phase currents %0.2f to %0.2f A leave the window %0.2f to %0.2f A", name,
                     worst_lo, worst_hi, tob_window_min_amps, tob_window_max_amps));
  tob_check_latency(step, name);
  tob_print_latency(name);
  tob_expect_recovered(vref_v, name);
endtask

// OBSERVER DURING THE OVERRIDE
// The observer's load current has no register or capture field, so the test
// recomputes it with the detector model from a capture of the beats the
// detector saw, and holds it against the stage's load at each timestamp. The
// 256 entries before the trip let the model's capacitor voltage settle from
// its start value. The bound is on the mean of eight samples, which is what
// the sequencer works with. It holds three standard deviations of that mean
// from the voltage noise and one clock of the summed high-side slope for the
// alignment of the summed current. Near the step the observer also takes the
// capacitor's discharge before the first sample for load current, up to
// dt / (ESR C) of the step, and that share decays with ESR C, so the bound
// adds it at the oldest sample of each mean.
localparam int ObserverPre = 256;
localparam int ObserverPost = 512;
localparam int ObserverMean = 8;

function automatic real tob_observer_bound(input tb_op_t op);
  real slope_a;
  slope_a = op.phases * (op.vin_mv - op.vout_mv) / 1000.0 / (op.l_nh * 1e-9) * ClockPs * 1e-12;
  return 3.0 * TobVoltNoiseLsb * 0.5e-3 / (op.esr_uohm * 1e-6) / $sqrt(real'(ObserverMean)) +
         slope_a;
endfunction

// share of the step the observer may still read as capacitor current
function automatic real tob_observer_edge(input tb_op_t op, input tob_step_t step,
                                          input longint clock);
  real tau;
  real size;
  tau = op.esr_uohm * 1e-6 * op.c_uf * 1e-6 / (ClockPs * 1e-12);
  size = step.to_a > step.from_a ? step.to_a - step.from_a : step.from_a - step.to_a;
  return size * NominalSpacing / tau * $exp(-real'(clock - step.step_clock) / tau);
endfunction

task automatic tob_observer_step(input tb_op_t op, input real to, input string where);
  tob_step_t step;
  tb_cap_entry_t entries[$];
  real errors[$];
  longint clocks[$];
  real worst_sample;
  real worst_mean;
  real worst_excess;
  longint worst_at;
  real bound;
  int vref_code;
  int compared;
  vref_code = op.vout_mv * 2;
  bound = tob_observer_bound(op);
  ag_capture_arm(TRANSIENT, ObserverPre, ObserverPost);
  tob_step_begin(to, 0.0, op.vout_mv / 1000.0, step, 1'b0);
  tob_step_end(op.vout_mv / 1000.0, op.phases, 200.0, step);
  $display("%s: %s", where, tob_step_text(step));
  tob_check_logged(step, where, TbFallbackNone);
  ag_capture_dump(entries, 100_000);
  if (entries.size() == 0 || !tb_ts_known()) begin
    tb_fail($sformatf("%s: no capture of the event", where));
    return;
  end

  // model observer over every captured beat
  tm_init();
  tm_config(tm_reset("TDET_THRESH.HIGH"), tm_reset("TDET_THRESH.LOW"), tm_reset("TDET_SLOPE.MIN"),
            tm_reset("TDET_RELEASE.BAND"), tm_reset("TDET_RELEASE.COUNT"),
            tm_reset("TDET_RELEASE.WINDOW"), tm_reset("TDET_PLAUS.REL"), tm_reset("TDET_PLAUS.ABS"),
            tm_reset("TDET_SECOND.STEP"), tm_reset("TDET_SECOND.COUNT"));
  tm_plant(real'(op.c_uf), real'(op.esr_uohm));
  worst_sample = 0.0;
  worst_mean = 0.0;
  worst_excess = -1e9;
  worst_at = -1;
  compared = 0;
  foreach (entries[i]) begin
    int dev, slope, win_ok, i_load, trip, dir_up, trip_ts, i_base, di_cur, chk, di_cap;
    int plaus, margin, held, second, di_second;
    real slope_exact;
    tm_beat(1, entries[i].v_ok, entries[i].code, entries[i].ts, vref_code, entries[i].isum,
            entries[i].isum_ok, 0, 0, dev, slope, win_ok, i_load, trip, dir_up, trip_ts, i_base,
            di_cur, chk, di_cap, plaus, margin, held, second, di_second, slope_exact);
    if (entries[i].override_run && entries[i].v_ok && entries[i].isum_ok) begin
      real isum;
      real iload;
      real vout;
      real error;
      longint clock;
      clock = tob_ts_clock_after(entries[i].ts, step.step_clock - 4096);
      if (!plant_at(clock, isum, iload, vout)) continue;
      error = i_load * AmpsPerLsb - iload;
      errors.push_back(error);
      clocks.push_back(clock);
      compared++;
      if ((error < 0.0 ? -error : error) > (worst_sample < 0.0 ? -worst_sample : worst_sample))
        worst_sample = error;
      if (errors.size() >= ObserverMean) begin
        real mean;
        real excess;
        mean = 0.0;
        for (int j = errors.size() - ObserverMean; j < errors.size(); j++) mean += errors[j];
        mean /= ObserverMean;
        excess = (mean < 0.0 ? -mean : mean) -
                 tob_observer_edge(op, step, clocks[clocks.size() - ObserverMean]);
        if (excess > worst_excess) begin
          worst_excess = excess;
          worst_mean = mean;
          worst_at = clock;
        end
      end
    end
  end
  $display("%s: %0d override samples, largest single observer error %0.2f A. The mean of %0d closest to its bound is %0.2f A, ending %0d clocks after the takeover, with %0.2f A left of the bound (%0.2f A and the step term).",
           where, compared, worst_sample, ObserverMean, worst_mean,
           worst_at - step.takeover_clock, bound - worst_excess, bound);
  tb_check(compared >= ObserverMean,
           $sformatf("%s: only %0d captured samples in the override", where, compared));
  tb_check(worst_excess <= bound,
           $sformatf("%s: observer mean error %0.2f A in the override, %0.2f A over its bound",
                     where, worst_mean, worst_excess - bound));
endtask

task automatic test_tob_observer();
  tb_op_t op;
  bit killed;
  tb_watchdog(3_000_000);
  op = tb_op_default();
  tob_start(op, TOB);
  tob_load_slow(40.0);
  tob_observer_step(op, 160.0, "tob_observer step up");
  tob_killed(1.0, "tob_observer step up", killed);
  if (killed) return;
  tob_load_slow(160.0);
  tob_observer_step(op, 40.0, "tob_observer release");
  tob_expect_recovered(1.0, "tob_observer");
endtask
