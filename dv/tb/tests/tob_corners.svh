// CORNER CASES IN TOB

// A step 20 us into a 1.0 V to 1.1 V ramp at 2 mV/us. The ramp waits while
// the event is open and then completes.
task automatic test_tob_step_in_ramp();
  localparam real SlewMvPerUs = 2.0;
  tb_op_t op;
  tob_step_t step;
  int unsigned status;
  int unsigned vref_now;
  int unsigned held;
  longint go_at;
  longint done_at;
  bit moved_in_event;
  real ramp_us;
  real event_us;
  tb_watchdog(2_000_000);
  op = tb_op_default();
  tob_start(op, TOB);
  ag_vref_ramp(1100, SlewMvPerUs);
  go_at = tb_clock();
  ramp_us = 100.0 / SlewMvPerUs;
  tb_wait_us(20.0);
  tob_step_begin(FbBase + FbStep, 0.0, 1.04, step);
  tob_status(status);
  moved_in_event = 0;
  held = 0;
  while (tb_clock() - step.step_clock < 4000 && !status[StatusEventOpen]) tob_status(status);
  tb_check(status[StatusEventOpen], "no event during the ramp");
  step.opened = tb_clock();
  ag_reg_read(ag_reg("VREF_NOW"), held);
  while (status[StatusEventOpen] && tb_clock() - step.opened < 300_000) begin
    ag_reg_read(ag_reg("VREF_NOW"), vref_now);
    tob_status(status);
    if (status[StatusEventOpen] && vref_now != held) moved_in_event = 1;
  end
  step.closed = tb_clock();
  event_us = (step.closed - step.opened) / ClockMhz;
  done_at = -1;
  while (done_at < 0 && tb_clock() - go_at < longint'(3.0 * ramp_us * ClockMhz)) begin
    repeat (64) @(posedge clk);
    tob_status(status);
    if (!status[StatusRampBusy]) done_at = tb_clock();
  end
  ag_reg_read(ag_reg("VREF_NOW"), vref_now);
  $display("tob_step_in_ramp: event open %0.2f us with the reference held at %0d, ramp done %0.1f us after the write (ideal %0.1f us plus the event), VREF_NOW %0d",
           event_us, held, (done_at - go_at) / ClockMhz, ramp_us, vref_now);
  tb_check(!moved_in_event, "the reference moved while the event was open");
  tb_check(done_at > 0 && (done_at - go_at) / ClockMhz <= 1.1 * (ramp_us + event_us) + 2.0,
           "ramp not done within 10% of its time plus the event");
  tb_check(vref_now == 2200, "VREF_NOW not on target after the ramp");
  tob_step_finish(1.1, NumPhases, 100.0, step);
  tob_check_logged(step, "step in ramp", TbFallbackNone);
  tob_check_latency(step, "step in ramp");
  tob_print_latency("tob_step_in_ramp");
  tob_expect_recovered(1.1, "tob_step_in_ramp");
endtask

// A 130 A release at 5 V in.
task automatic test_tob_release_5v();
  tb_op_t op;
  tob_step_t step;
  tob_ideal_t ideal;
  tb_watchdog(2_000_000);
  op = tb_op(8, 1000, 5000, 1000, 0.2);
  tob_start(op, TOB);
  tob_load_slow(150.0);
  tob_step_begin(20.0, 0.0, 1.0, step);
  tob_step_end(1.0, op.phases, 200.0, step);
  ideal = tob_ideal(op, step);
  $display("tob_release_5v: %s | ideal peak %0.2f mV, settled in %0.2f us", tob_step_text(step),
           1000.0 * ideal.peak_v, ideal.settle_us);
  tob_check_logged(step, "release at 5 V", TbFallbackNone);
  tob_check_window(op, step, "release at 5 V");
  tob_check_latency(step, "release at 5 V");
  tb_check(step.vmax < 1.2, $sformatf("output reached %0.4f V", step.vmax));
  tob_print_latency("tob_release_5v");
  tob_expect_recovered(1.0, "tob_release_5v");
endtask

// A 60 A step, and 60 A more while the first override runs. The detector's
// second-step rule takes the total, so the entry's estimate is about 120 A.
task automatic test_tob_second_step();
  tb_op_t op;
  tob_step_t step;
  longint edge_at;
  longint start;
  tb_watchdog(2_000_000);
  op = tb_op_default();
  tob_start(op, TOB);
  tob_load_slow(40.0);
  tob_step_begin(100.0, 0.0, 1.0, step);
  tob_wait_override_edge(400, edge_at);
  tb_check(edge_at >= 0, "no override edge_at within 400 clocks of the first step");
  tb_wait_clocks(40);
  tb_load(160.0, 0.0);
  step.to_a = 160.0;
  tob_step_end(1.0, op.phases, 200.0, step);
  $display("tob_second_step: %s, second step %0d clocks after the first override edge_at",
           tob_step_text(step), 40);
  tb_check(step.total_after - step.total_before >= 1, "no event logged");
  if (step.total_after - step.total_before == 1) begin
    tob_check_logged(step, "second step", TbFallbackNone);
    tob_check_estimate(step, "second step");
  end else begin
    tb_fail($sformatf("%0d events for a second step inside the first", step.total_after -
                      step.total_before));
  end
  tob_check_window(op, step, "second step");
  tob_check_latency(step, "second step");
  tob_print_latency("tob_second_step");
  tob_expect_recovered(1.0, "tob_second_step");
endtask

// Six phases rotating every 40 cycles at 100 A. The step lands while a
// handover runs (seven phases switching), and the rotation goes on after.
task automatic test_tob_rotate_detect();
  tb_op_t op;
  tob_step_t step;
  int starts_before;
  int live;
  longint start;
  tb_watchdog(3_000_000);
  op = tb_op_default();
  tob_start(op, TOB);
  ag_phases(6);
  ag_reg_write(ag_reg("PM_ROTATE"), 40);
  ag_commit();
  tob_load_slow(100.0, 40.0);
  start = tb_clock();
  while (watch_count_live() != 7 && tb_clock() - start < 200_000) @(posedge clk);
  live = watch_count_live();
  tb_check(live == 7, $sformatf("no handover seen, %0d phases live", live));
  starts_before = watch_starts;
  tob_step_begin(160.0, 0.0, 1.0, step);
  tob_step_end(1.0, 6, 200.0, step);
  $display("tob_rotate_detect: %s, %0d phases live at the step", tob_step_text(step), live);
  tob_check_logged(step, "step in a handover", TbFallbackNone);
  op.phases = 6;
  tob_check_window(op, step, "step in a handover");
  tob_check_latency(step, "step in a handover");
  // a rotation starts every 40 cycles plus the 50 to 70 cycles of its handover
  tb_wait_us(200.0);
  $display("tob_rotate_detect: %0d phase starts in 200 us after the step",
           watch_starts - starts_before);
  tb_check(watch_starts - starts_before >= 1, "rotation stopped after the event");
  tob_print_latency("tob_rotate_detect");
  tob_expect_recovered(1.0, "tob_rotate_detect");
endtask

// A commit from 8 to 6 phases written during an event waits for the close.
task automatic test_tob_commit_in_event();
  tb_op_t op;
  tob_step_t step;
  int unsigned status;
  int unsigned pending;
  longint start;
  longint applied;
  bit applied_in_event;
  bit fewer_in_event;
  tb_watchdog(2_000_000);
  op = tb_op_default();
  tob_start(op, TOB);
  tob_load_slow(40.0);
  tob_step_begin(120.0, 0.0, 1.0, step);
  start = tb_clock();
  tob_status(status);
  while (!status[StatusEventOpen] && tb_clock() - start < 4000) tob_status(status);
  tb_check(status[StatusEventOpen], "no event opened");
  step.opened = tb_clock();
  ag_phases(6);
  commit_pending = 1;
  ag_reg_write(ag_reg("COMMIT"), 1);
  applied_in_event = 0;
  fewer_in_event = 0;
  while (status[StatusEventOpen] && tb_clock() - start < 300_000) begin
    ag_reg_read(ag_reg("COMMIT"), pending);
    tob_status(status);
    if (status[StatusEventOpen] && !pending[0]) applied_in_event = 1;
    if (status[StatusEventOpen] && status[11:8] != 4'd8) fewer_in_event = 1;
  end
  step.closed = tb_clock();
  applied = -1;
  while (applied < 0 && tb_clock() - step.closed < 4000) begin
    ag_reg_read(ag_reg("COMMIT"), pending);
    if (!pending[0]) applied = tb_clock();
  end
  shadow_committed = shadow_written;
  commit_pending = 0;
  $display("tob_commit_in_event: event open %0.2f us, commit applied %0d clocks after the close",
           (step.closed - step.opened) / ClockMhz, applied - step.closed);
  tb_check(!applied_in_event, "commit applied while the event was open");
  tb_check(!fewer_in_event, "phase count changed while the event was open");
  tb_check(applied >= 0, "commit still pending 4,000 clocks after the close");
  tob_step_finish(1.0, 8, 200.0, step);
  tob_check_logged(step, "commit in an event", TbFallbackNone);
  tob_check_latency(step, "commit in an event");

  // the two leaving phases hand over one after the other, 50 to 70 cycles each
  start = tb_clock();
  tob_status(status);
  while (status[11:8] != 4'd6 && tb_clock() - start < 100_000) begin
    repeat (64) @(posedge clk);
    tob_status(status);
  end
  tb_check(status[11:8] == 4'd6, $sformatf("STATUS.N_ACTIVE %0d after the commit", status[11:8]));
  tob_print_latency("tob_commit_in_event");
  tob_expect_recovered(1.0, "tob_commit_in_event");
endtask

// During an event phase 2 saturates at its top code and the voltage
// converter sticks. The sensor fault kills the gates, which closes the event.
task automatic test_tob_sat_stuck_event();
  localparam int StuckLimit = 64;
  localparam int HiccupUnits = 4;
  tb_op_t op;
  tob_step_t step;
  longint edge_at;
  longint start;
  int unsigned faults;
  longint pgood_clocks;
  bit ok;
  tb_watchdog(2_000_000);
  op = tb_op_default();
  tob_start(op, TOB);
  ag_reg_write(ag_reg("SENSE_STUCK"), (2048 << 16) | StuckLimit);
  ag_reg_write(ag_reg("PROT_HICCUP"), HiccupUnits);
  ag_commit();
  watch_v_stuck_limit = StuckLimit;
  tob_load_slow(40.0);
  tob_step_begin(120.0, 0.0, 1.0, step);
  tob_wait_override_edge(400, edge_at);
  tb_check(edge_at >= 0, "no override edge_at within 400 clocks of the step");
  watch_arm_sensor = 1'b1;
  tb_vadc_stuck(100_000);
  mdl_iadc_set(2, 1.0, 0.0, 0, 700);
  watch_check_kill("saturated phase 2 and stuck Vout in an event", NumPhases);
  tb_load_resistor(1.0 / 120.0);
  tb_load(0.0, 0.0);
  watch_disarm();
  tb_vadc_stuck(0);
  mdl_iadc_set(2, 1.0, 0.0, 0, 0);
  tob_step_follow(step, 100, 10_000);
  tob_step_finish(1.0, NumPhases, 5.0, step);
  tob_check_logged(step, "sensor fault in an event", TbFallbackProtection);
  $display("tob_sat_stuck_event: latency %0d clocks from the first sample to the first override edge",
           edge_at - step.t0);
  ag_reg_read(ag_reg("FAULT_STATUS"), faults);
  tb_check(faults[3], $sformatf("no sensor fault, FAULT_STATUS 0x%08h", faults));
  tb_wait_pgood(longint'(HiccupUnits) * 1024 + 200_000, pgood_clocks, ok);
  tb_check(ok, "no power good after the hiccup");
  ag_reg_write(ag_reg("FAULT_CLEAR"), 1);
  tb_wait_us(40.0);
  tob_expect_recovered(1.0, "tob_sat_stuck_event");
  tb_load_resistor(0.0);
endtask
