// FALLBACK REASONS
// Each test opens one event on the default plant in TOB, forces one reason,
// and checks the record, the gates and the recovery. No plant state gives a
// negative radicand, so FallbackRadicand is reached through a zero slope term
// in cover2_radicand instead.
localparam real FbBase = 40.0;
localparam real FbStep = 80.0;

task automatic tob_fb_begin(input int mode = TOB);
  tb_op_t op;
  tb_watchdog(2_000_000);
  op = tb_op_default();
  tob_start(op, mode);
  tob_load_slow(FbBase);
endtask

// A fallback at the trip: no override at the pins, an empty record, the
// linear loop alone.
task automatic tob_fb_at_trip(input tob_step_t step, input int reason, input string name);
  $display("%s: %s", name, tob_step_text(step));
  tob_check_logged(step, name, reason);
  tob_check_no_override(step, NumPhases, name);
  tb_check(step.entry.dir == 1'b1, $sformatf("%s: direction not logged as a step up", name));
  tob_print_latency(name);
  tob_expect_recovered(1.0, name);
endtask

// Voltage strobes stop for 12 samples at the step, so the window spans more
// than 16 W clocks when the first two samples after the gap trip.
task automatic test_tob_fb_volt_invalid();
  tob_step_t step;
  tob_fb_begin();
  @(posedge clk iff vout_stb === 1'b1);
  tb_vadc_drop(12);
  tob_step_begin(FbBase + FbStep, 0.0, 1.0, step);
  tob_step_end(1.0, NumPhases, 200.0, step);
  tob_fb_at_trip(step, TbFallbackVoltInvalid, "tob_fb_volt_invalid");
endtask

// Every current channel drops 8 strobes from 12 clocks before the step, so
// each phase's last sample is past SENSE_ISUM_AGE at the trip.
task automatic test_tob_fb_sum_invalid();
  tob_step_t step;
  tob_fb_begin();
  for (int k = 0; k < NumPhases; k++) tb_iadc_drop(k, 8);
  tb_wait_clocks(12);
  tob_step_begin(FbBase + FbStep, 0.0, 1.0, step);
  tob_step_end(1.0, NumPhases, 200.0, step);
  tob_fb_at_trip(step, TbFallbackSumInvalid, "tob_fb_sum_invalid");
endtask

// The committed input voltage headroom is above Vin - Vo.
task automatic test_tob_fb_headroom();
  tob_step_t step;
  tob_fb_begin();
  ag_reg_write(ag_reg("CBS_HEADROOM"), 11_500);
  ag_commit();
  tob_step_begin(FbBase + FbStep, 0.0, 1.0, step);
  tob_step_end(1.0, NumPhases, 200.0, step);
  tob_fb_at_trip(step, TbFallbackHeadroom, "tob_fb_headroom");
endtask

// PLANT_ESR at a third of the stage's ESR makes the current estimate read
// about three times the step, while the capacitor fit does not, so the check
// at W post-step samples ends the override.
task automatic test_tob_fb_plausibility();
  tob_step_t step;
  tob_fb_begin();
  ag_reg_write(ag_reg("PLANT_ESR"), 100);
  ag_commit();
  tb_wait_us(20.0);
  tob_step_begin(FbBase + FbStep, 0.0, 1.0, step);
  tob_step_end(1.0, NumPhases, 200.0, step);
  $display("tob_fb_plausibility: %s", tob_step_text(step));
  tob_check_logged(step, "tob_fb_plausibility", TbFallbackPlausibility);
  tb_check(step.entry.takeover != 0, "no override ran before the plausibility check");
  tob_check_latency(step, "tob_fb_plausibility");
  tob_print_latency("tob_fb_plausibility");
  tob_expect_recovered(1.0, "tob_fb_plausibility");
endtask

// An OC cut during the override aborts it with a handback and a settle
// phase. The phase limit sits below the window, so the first ramp crosses it.
task automatic test_tob_fb_oc_cut();
  localparam int OcCode = 427 + 320;  // 30 A
  tob_step_t step;
  int unsigned faults;
  tob_fb_begin();
  ag_reg_write(ag_reg("PROT_OC"), (8 << 16) | OcCode);
  ag_commit();
  watch_oc_limit = OcCode;
  tob_load_slow(120.0);
  tob_step_begin(200.0, 0.0, 1.0, step);
  tob_step_end(1.0, NumPhases, 200.0, step);
  $display("tob_fb_oc_cut: %s", tob_step_text(step));
  tob_check_logged(step, "tob_fb_oc_cut", TbFallbackProtection);
  tb_check(step.entry.takeover != 0, "no override ran before the cut");
  ag_reg_read(ag_reg("FAULT_STATUS"), faults);
  $display("tob_fb_oc_cut: FAULT_STATUS 0x%08h, %0d over-limit pairs", faults, watch_pairs_total());
  tb_check(watch_pairs_total() > 0, "no phase crossed the OC limit");
  tob_check_latency(step, "tob_fb_oc_cut");
  tob_print_latency("tob_fb_oc_cut");
endtask

// A driver fault in the first interval: the kill closes the event at once
// with FallbackProtection and the gates are off within the driver bound.
task automatic test_tob_fb_protection();
  localparam int HiccupUnits = 4;
  tob_step_t step;
  longint edge_at;
  int unsigned status;
  longint pgood_clocks;
  bit ok;
  tob_fb_begin();
  ag_reg_write(ag_reg("PROT_HICCUP"), HiccupUnits);
  ag_commit();
  tob_step_begin(FbBase + FbStep, 0.0, 1.0, step);
  tob_wait_override_edge(400, edge_at);
  tb_check(edge_at >= 0, "no override edge_at within 400 clocks of the step");
  tb_wait_clocks(8);
  ag_driver_fault(3, 1'b1);
  // a kill leaves a current-source load to pull the output below zero
  tb_load_resistor(1.0 / (FbBase + FbStep));
  tb_load(0.0, 0.0);
  tb_wait_clocks(64);
  tob_status(status);
  $display("tob_fb_protection: override edge_at %0d clocks after the step, STATUS 0x%08h 64 clocks after the fault",
           edge_at - step.step_clock, status);
  tb_check(!status[StatusEventOpen], "event still open 64 clocks after the kill");
  ag_driver_fault(3, 1'b0);
  tb_kill_disarm();
  tob_step_finish(1.0, NumPhases, 10.0, step);
  tob_check_logged(step, "tob_fb_protection", TbFallbackProtection);
  $display("tob_fb_protection: latency %0d clocks from the first sample to the first override edge",
           edge_at - step.t0);
  tb_wait_pgood(longint'(HiccupUnits) * 1024 + 200_000, pgood_clocks, ok);
  tb_check(ok, "no power good after the hiccup");
  ag_reg_write(ag_reg("FAULT_CLEAR"), 1);
  tb_wait_us(40.0);
  tob_expect_recovered(1.0, "tob_fb_protection");
  tb_load_resistor(0.0);
endtask

// Settling band of one LSB for 200 samples never holds under 2 LSB of noise,
// so the event closes at the timeout. A commit and a ramp written during the
// event wait for the close and then proceed.
task automatic test_tob_fb_not_settled();
  localparam int Timeout = 3000;  // voltage-sample periods
  tob_step_t step;
  int unsigned status;
  int unsigned vref_now;
  int unsigned pending;
  longint start;
  longint applied;
  bit moved_in_event;
  bit applied_in_event;
  tob_fb_begin();
  ag_reg_write(ag_reg("CBS_SETTLE"), (200 << 16) | 1);
  ag_reg_write(ag_reg("CBS_TIMEOUT"), Timeout);
  ag_commit();
  tob_step_begin(FbBase + FbStep, 0.0, 1.0, step);
  start = tb_clock();
  tob_status(status);
  while (!status[StatusEventOpen] && tb_clock() - start < 4000) tob_status(status);
  tb_check(status[StatusEventOpen], "no event opened");
  step.opened = tb_clock();

  // commit and ramp requests inside the event
  ag_reg_write(ag_reg("VREF_SLEW"), 1000);
  ag_reg_write(ag_reg("VREF_TARGET"), 1010);
  commit_pending = 1;
  ag_reg_write(ag_reg("COMMIT"), 1);
  moved_in_event = 0;
  applied_in_event = 0;
  while (status[StatusEventOpen] && tb_clock() - start < 200_000) begin
    ag_reg_read(ag_reg("VREF_NOW"), vref_now);
    ag_reg_read(ag_reg("COMMIT"), pending);
    tob_status(status);
    if (status[StatusEventOpen] && vref_now != 2000) moved_in_event = 1;
    if (status[StatusEventOpen] && !pending[0]) applied_in_event = 1;
  end
  step.closed = tb_clock();
  tb_check(!status[StatusEventOpen], "event still open after 200,000 clocks");
  tb_check(!moved_in_event, "reference moved while the event was open");
  tb_check(!applied_in_event, "commit applied while the event was open");
  applied = -1;
  while (applied < 0 && tb_clock() - step.closed < 2000) begin
    ag_reg_read(ag_reg("COMMIT"), pending);
    if (!pending[0]) applied = tb_clock();
  end
  commit_pending = 0;
  tb_check(applied >= 0, "commit still pending 2,000 clocks after the close");
  tob_step_finish(1.01, NumPhases, 200.0, step);
  $display("tob_fb_not_settled: %s, event open %0d clocks after the trip (timeout %0d), commit applied %0d clocks after the close",
           tob_step_text(step), step.closed - step.trip_clock, Timeout * NominalSpacing,
           applied - step.closed);
  tob_check_logged(step, "tob_fb_not_settled", TbFallbackNotSettled);
  tob_check_latency(step, "tob_fb_not_settled");
  tob_print_latency("tob_fb_not_settled");
  if (step.trip_clock >= 0)
    tb_check(step.closed - step.trip_clock >= Timeout * NominalSpacing &&
             step.closed - step.trip_clock <= Timeout * NominalSpacing + 200,
             $sformatf("closed %0d clocks after the trip, timeout %0d", step.closed - step.trip_clock,
                       Timeout * NominalSpacing));
  tb_wait_us(20.0);
  ag_reg_read(ag_reg("VREF_NOW"), vref_now);
  tb_check(vref_now == 2020, $sformatf("VREF_NOW %0d after the ramp, expected 2020", vref_now));
  tob_expect_recovered(1.01, "tob_fb_not_settled");
endtask

// FALSE TRIP
// The voltage converter reads TffOffsetLsb low for TffSamples samples while
// the load stays at FbBase. The detector trips on a droop of about 15 mV,
// which the observer reads as a step of some 50 A, while the capacitor fit
// sees no change, so the check at W post-step samples fails. The override
// has added current by then, and it must be taken off again, on the low
// sides at m2, before the handback. The output may then move by no more than
// the added current gives through the ESR plus the charge of its rise and
// fall on C, with the ripple seen before the trip on top. Without the
// removal the excess stays and the output climbs at I / C until the linear
// loop answers (18 mV/us for 18 A).
localparam int TffOffsetLsb = -30;
localparam int TffSamples = 14;
localparam int TffDepth = 16_384;  // clocks of excess current kept
localparam real TffLeftAmps = 5.0;  // excess left once the removal is over

real    tff_excess[TffDepth];
bit     tff_on = 1'b0;
longint tff_start;

always @(posedge clk) begin
  if (tff_on && tb_clock() - tff_start < TffDepth) begin
    real amps;
    amps = 0.0;
    for (int k = 0; k < NumPhases; k++) amps += tb_iph(k);
    tff_excess[tb_clock() - tff_start] = amps - tb_iload();
  end
end

task automatic test_tob_fb_false_trip();
  tb_op_t op;
  tob_step_t step;
  tb_window_t quiet;
  real ripple_v;
  real m1;
  real m2;
  real peak_amps;
  longint peak_at;
  longint override_end;
  longint left_from;
  real left_amps;
  real bound_v;
  real deviation_v;
  int total;
  int lost;
  tb_watchdog(2_000_000);
  op = tb_op_default();
  tob_start(op, TOB);
  tob_load_slow(FbBase);
  tb_measure(10.0, quiet);
  ripple_v = quiet.vmax - 1.0 > 1.0 - quiet.vmin ? quiet.vmax - 1.0 : 1.0 - quiet.vmin;

  // offset run on an unchanged load
  tff_start = tb_clock();
  tff_on = 1'b1;
  tob_step_begin(FbBase, 0.0, 1.0, step, 1'b0);
  ag_capture_arm(TRANSIENT, 4, 400);
  tb_vadc_inject(TffOffsetLsb, TffSamples);
  tob_step_follow(step);
  tb_wait_us(20.0);
  tff_on = 1'b0;
  deviation_v = tb_stats_vmax() - 1.0 > 1.0 - tb_stats_vmin() ? tb_stats_vmax() - 1.0
                                                              : 1.0 - tb_stats_vmin();
  ag_event_count(total, lost);
  if (total != step.total_before) ag_event_read((total - step.total_before - 1) & 15, step.entry);
  $display("tob_fb_false_trip: %0d events, the first: %s", total - step.total_before,
           tb_event_text(step.entry));
  tb_check(total > step.total_before, "no event for the false trip");
  tb_check(step.entry.valid && step.entry.dir && step.entry.fallback_reason == TbFallbackPlausibility,
           $sformatf("tob_fb_false_trip: logged %s, expected a step up with Plausibility",
                     tb_event_text(step.entry)));
  tb_check(step.entry.takeover != 0, "tob_fb_false_trip: no override ran before the check");

  // excess current while the override ran, and what is left at the handback
  tff_override_end(step, override_end);
  peak_amps = 0.0;
  peak_at = 0;
  for (longint c = 0; c < TffDepth && c <= override_end - tff_start; c++) begin
    if (tff_excess[c] > peak_amps) begin
      peak_amps = tff_excess[c];
      peak_at = c;
    end
  end
  m1 = op.phases * (op.vin_mv - op.vout_mv) / 1000.0 / (op.l_nh * 1e-9) * 3e-9;  // A a tick
  m2 = op.phases * op.vout_mv / 1000.0 / (op.l_nh * 1e-9) * 3e-9;
  left_from = override_end - tff_start + 16;
  left_amps = 0.0;
  for (longint c = left_from; c < left_from + watch_period && c < TffDepth; c++)
    left_amps += tff_excess[c] / watch_period;
  bound_v = op.esr_uohm * 1e-6 * peak_amps +
            peak_amps * peak_amps / 2.0 * (1.0 / m1 + 1.0 / m2) * 3e-9 / (op.c_uf * 1e-6) +
            ripple_v;
  $display("tob_fb_false_trip: override ran to %0d clocks, excess current up to %0.1f A at %0d clocks, %0.1f A over the period after it (limit %0.1f A)",
           override_end - tff_start, peak_amps, peak_at, left_amps, TffLeftAmps);
  $display("tob_fb_false_trip: output moved %0.2f mV against a bound of %0.2f mV (ripple before %0.2f mV)",
           1000.0 * deviation_v, 1000.0 * bound_v, 1000.0 * ripple_v);
  tb_check(override_end > tff_start, "tob_fb_false_trip: no override in the capture");
  tb_check(left_amps < TffLeftAmps && left_amps > -TffLeftAmps,
           $sformatf("tob_fb_false_trip: %0.1f A against the load after the override, %0.1f A were added",
                     left_amps, peak_amps));
  tb_check(deviation_v <= bound_v,
           $sformatf("tob_fb_false_trip: output moved %0.2f mV, bound %0.2f mV", 1000.0 * deviation_v,
                     1000.0 * bound_v));
  tob_expect_recovered(1.0, "tob_fb_false_trip");
endtask

// The rig clock of the last captured beat with the override running, read
// once the capture is done. The entries are printed for the record.
task automatic tff_override_end(inout tob_step_t step, output longint last);
  tb_cap_entry_t entries[$];
  int unsigned status;
  last = -1;
  ag_reg_read(ag_reg("CAP_STATUS"), status);
  if (!status[2]) return;
  ag_capture_dump(entries, 40_000);
  foreach (entries[i]) begin
    if (entries[i].override_run)
      last = tob_ts_clock_after(entries[i].ts, step.step_clock - 4096);
    if (i % 4 == 0 || i < 24)
      $display("tob_fb_false_trip: beat %0d: code %0d%s, isum %0d%s, high 0x%02h, event %0d, override %0d, duty %0d",
               i, entries[i].code, entries[i].v_ok ? "" : " suspect", entries[i].isum,
               entries[i].isum_ok ? "" : " invalid", entries[i].high, entries[i].event_open,
               entries[i].override_run, entries[i].duty_high);
  end
endtask
