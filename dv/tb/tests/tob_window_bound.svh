// PHASE WINDOW DURING AN EVENT
// A phase may pass CBS_WINDOW by at most 1.0 A from the takeover to the
// handback (transient, Current window). The window check of the bench judges
// every event that is read from the log, so these tests read every entry and
// add the kill and the event count.

// Start at a point that the coefficient file lacks, on the coefficients of a
// neighbouring point, then commit the mode and the protection codes. The
// voltage noise is 1.5 LSB rms.
task automatic bound_start(input tb_op_t op, input tb_op_t coef_op, input int phases_word,
                           input int ov_mv, input int uv_mv, input int mode = TOB);
  longint pgood_clocks;
  bit ok;
  tb_vadc_config(1.5, 0.0, 0, 0.0, 0.0);
  watch_period = tb_period_ticks(op.fsw_khz);
  tob_model_c_uf = op.c_uf;
  tob_model_esr_uohm = op.esr_uohm;
  tob_t_off_max = TobTimeMax;
  tob_t_on_max = TobTimeMax;
  tb_plant_setup(op);
  ag_plant(op.l_nh, op.c_uf, op.esr_uohm, op.vin_mv);
  ag_reg_write(ag_reg("PHASES"), phases_word);
  ag_mode(LINEAR);
  ag_reg_write(ag_reg("DPWM_PERIOD"), tb_period_ticks(op.fsw_khz));
  tb_coef_program(coef_op, 0);
  ag_reg_write(ag_reg("PROT_OVUV"), (tb_code_of(op.vout_mv * 0.8) << 16) |
                                    tb_code_of(op.vout_mv * 1.2));
  ag_reg_write(ag_reg("SEQ_SS_SLEW"), tb_soft_slew(op));
  ag_reg_write(ag_reg("VREF_TARGET"), op.vout_mv);
  ag_commit();
  ag_enable(1'b1);
  tb_wait_pgood(2 * longint'(op.vout_mv) * 1000 * longint'(ClockMhz) / tb_soft_slew(op) + 20_000,
                pgood_clocks, ok);
  if (!ok) tb_fail($sformatf("no power good within %0d clocks", pgood_clocks));
  tb_load(tb_op_load(op), 1000.0);
  tb_wait_us(20.0);
  ag_reg_write(ag_reg("PROT_OVUV"), (tb_code_of(uv_mv) << 16) |
                                    (tb_code_of(ov_mv) > 4095 ? 4095 : tb_code_of(ov_mv)));
  ag_mode(mode);
  ag_commit();
  tb_wait_us(5.0);
  tb_ts_calibrate();
endtask

task automatic bound_window(input int max_code, input int min_code);
  tob_window_max_code = max_code;
  tob_window_min_code = min_code;
  tob_window_programmed = 1'b1;
  tob_window_amps();
  tob_program_window();
  $display("CBS_WINDOW I_MAX %0d (%0.2f A), I_MIN %0d (%0.2f A)", max_code, tob_window_max_amps,
           min_code, tob_window_min_amps);
endtask

// One stepped load change, followed to its handback and judged on the kill.
// Every entry the step logged is read, so the window check judges each one.
// The settling wait is cut at 100 us, because the window check places an
// entry by its trip timestamp, which wraps after 65,536 clocks.
task automatic bound_step(input tb_op_t op, input real to, input string where, output int events,
                          output bit killed);
  tob_step_t step;
  real vref_v;
  real phase_hi;
  real phase_lo;
  vref_v = op.vout_mv / 1000.0;
  tob_step_begin(to, 0.0, vref_v, step);
  tob_step_end(vref_v, op.phases, 100.0, step);
  events = step.total_after - step.total_before;
  phase_hi = -1e9;
  phase_lo = 1e9;
  for (int k = 0; k < op.phases; k++) begin
    if (step.imax[k] > phase_hi) phase_hi = step.imax[k];
    if (step.imin[k] < phase_lo) phase_lo = step.imin[k];
  end
  $display("%s: %s", where, tob_step_text(step));
  if (step.entry.valid) $display("%s: %s", where, tb_event_text(step.entry));
  $display("%s: %s", where, tob_handback_text(step));
  $display("%s: %0d events, phase currents %0.2f to %0.2f A from the step to the settle, window %0.2f to %0.2f A",
           where, events, phase_lo, phase_hi, win_min_amps(), win_max_amps());
  for (int age = events - 2; age >= 0 && age < 16; age--) begin
    tb_event_t other;
    ag_event_read(age, other);
    $display("%s: later event: %s", where, tb_event_text(other));
  end
  tob_killed(vref_v, where, killed);
endtask

// ONE PHASE
// At one phase the sampled sum is the phase's own current, ripple included.
// The load moves 12 A (128 current LSB) between 8 A and 20 A. Each step may
// open one event, and none opens while the load holds still.
localparam int OneLowSteps = 4;

task automatic test_tob_window_one_phase();
  tb_op_t op;
  int total;
  int lost;
  int quiet_before;
  int quiet_after;
  int events;
  bit killed;
  tb_watchdog(3_000_000);
  op = tb_op(1, 500, 10000, 1400, 8.0 / RatedPhaseAmps);
  bound_start(op, tb_op(1, 500, 12000, 1500, 0.0), 'h101, 2100, 1120);
  $display("tob_window_one_phase: CBS_WINDOW at reset, I_MAX %0.2f A", win_max_amps());
  killed = 1'b0;
  for (int n = 0; n < 2 * OneLowSteps && !killed; n++) begin
    string where;
    where = $sformatf("tob_window_one_phase step %0d", n);
    bound_step(op, n % 2 == 0 ? 20.0 : 8.0, where, events, killed);
    tb_check(events <= 1, $sformatf("%s: %0d events for one load step", where, events));
    if (killed) break;
    ag_event_count(quiet_before, lost);
    tb_wait_us(40.0);
    ag_event_count(quiet_after, lost);
    tb_check(quiet_after == quiet_before,
             $sformatf("%s: %0d events in 40 us on a constant load", where,
                       quiet_after - quiet_before));
  end
  ag_event_count(total, lost);
  $display("tob_window_one_phase: %0d events in all, %0d lost", total, lost);
endtask

// HOLD AT THE WINDOW
// Six phases at 1.33 MHz with a window that binds at the new load. Each step
// up follows 60,000 clocks at 30 A and holds at I_MAX, and the load then
// ramps back over 30,000 clocks, which opens no event.
localparam int HoldRampClocks = 30_000;
localparam int HoldWaitClocks = 60_000;
localparam int HoldSteps = 6;

task automatic test_tob_hold_drift_ramp();
  tb_op_t op;
  int events;
  bit killed;
  tb_watchdog(3_000_000);
  op = tb_op(6, 1328, 12000, 1000, 30.0 / (6 * RatedPhaseAmps));
  bound_start(op, tb_op(8, 1000, 12000, 1000, 0.0), 'h106, 1450, 600);
  bound_window(285, -4);
  killed = 1'b0;
  for (int n = 0; n < HoldSteps && !killed; n++) begin
    string where;
    where = $sformatf("tob_hold_drift_ramp step %0d", n);
    tb_wait_clocks(HoldWaitClocks);
    bound_step(op, 128.0, where, events, killed);
    if (killed) break;
    tb_load(30.0, HoldRampClocks * ClockPs / 1000.0);
    tb_wait_clocks(HoldRampClocks);
    tob_wait_closed(400_000);
  end
  if (!killed) tob_expect_recovered(1.0, "tob_hold_drift_ramp");
endtask

// A release from 128 A to 30 A at six phases and 1 MHz, with I_MIN close
// below the valley of the new load and the protection codes of the ramp case.
// The start is at 128 A, and each release follows 60,000 clocks there.
localparam int HoldReleases = 3;
localparam int HoldHighClocks = 60_000;

task automatic test_tob_hold_drift_release();
  tb_op_t op;
  int events;
  bit killed;
  tb_watchdog(3_000_000);
  op = tb_op(6, 998, 12000, 1000, 128.0 / (6 * RatedPhaseAmps));
  bound_start(op, tb_op(8, 1000, 12000, 1000, 0.0), 'h106, 1450, 600);
  bound_window(295, -14);
  tb_wait_clocks(HoldHighClocks);
  killed = 1'b0;
  for (int n = 0; n < HoldReleases && !killed; n++) begin
    if (n > 0) tob_load_slow(128.0, HoldHighClocks / ClockMhz);
    bound_step(op, 30.0, $sformatf("tob_hold_drift_release release %0d", n), events, killed);
  end
  if (!killed) tob_expect_recovered(1.0, "tob_hold_drift_release");
endtask

// WINDOW BEFORE THE FULL RESULT
// Steps up of 10 A a phase at four and eight phases and at 0.5, 1 and 2 MHz.
// I_MAX sits 1.5 A above the new load's ripple peak, so the window fits the
// load, while the provisional's CbsLatency + 8 high-side clocks add about 15 A
// a phase on the default stage and reach past it.
localparam real EarlyStepAmps = 9.0;  // a phase
localparam real EarlyRoomAmps = 1.0;

task automatic test_tob_window_provisional();
  int points[6][2] = '{'{8, 2000}, '{8, 1000}, '{8, 500}, '{4, 2000}, '{4, 1000}, '{4, 500}};
  int bank;
  bit killed;
  tb_watchdog(3_000_000);
  tob_start(tb_op_default(), TOB);
  bank = 0;
  killed = 1'b0;
  foreach (points[p]) begin
    tb_op_t op;
    string where;
    real low;
    real high;
    int events;
    if (killed) break;
    op = tb_op(points[p][0], points[p][1], 12000, 1000, 0.0);
    low = EarlyStepAmps * op.phases;
    high = 2.0 * EarlyStepAmps * op.phases;
    where = $sformatf("tob_window_provisional %0d phases %0d kHz", op.phases, op.fsw_khz);
    bank = 1 - bank;
    watch_period = tb_period_ticks(op.fsw_khz);
    ag_phases(op.phases);
    ag_reg_write(ag_reg("DPWM_PERIOD"), tb_period_ticks(op.fsw_khz));
    tb_coef_program(op, bank);
    bound_window($rtoi($ceil((2.0 * EarlyStepAmps + tob_ripple_half(op) + EarlyRoomAmps) /
                             AmpsPerLsb)), tob_window_min_code);
    tob_load_slow(low, 40.0);
    bound_step(op, high, where, events, killed);
  end
endtask
