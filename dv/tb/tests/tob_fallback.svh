// FALLBACK REASONS
// Each test opens one event on the default plant in TOB, forces one reason,
// and checks the record, the gates and the recovery. A negative radicand has
// no test: on either side of the switching curve the radicand is a sum of
// non-negative terms, so no state reaches it outside rounding at the curve.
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
