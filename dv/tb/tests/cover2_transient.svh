// NO SOLUTION AT THE TRIP
// The plant terms take Vin from the latest valid input voltage code, and
// slope_up is zero when Vo is not below Vin. With CBS_HEADROOM at 0 the
// headroom check passes at Vin equal to Vo, so the solver finds no solution
// and the event must fall back with FallbackRadicand. One code lower the
// headroom check must take the event first.
localparam int C2VinEqualCode = 250;  // 1000 mV, the reference of the default point
localparam int C2TermsClocks = 2_000;  // several Vin strobes and plant-term refreshes
localparam int C2VinRangeLow = 200;  // below the reset LO of 250, so code 249 is in range

// The input voltage converter is held at a code of the test's choice while
// the stage itself stays at 12 V, so the loop keeps regulating.
vincode_t c2_vin_code_forced;

task automatic c2_vin_code_hold(input int code);
  @(posedge clk iff vin_stb === 1'b1);
  c2_vin_code_forced = VinCodeW'(code);
  force vin_code = c2_vin_code_forced;
  tb_wait_clocks(C2TermsClocks);
endtask

task automatic c2_vin_code_free();
  release vin_code;
  tb_wait_clocks(C2TermsClocks);
endtask

task automatic c2_headroom_step(input int vin_code_held, input int reason, input string name);
  tob_step_t step;
  bit killed;
  c2_vin_code_hold(vin_code_held);
  tob_step_begin(FbBase + FbStep, 0.0, 1.0, step);
  tob_step_end(1.0, NumPhases, 200.0, step);
  c2_vin_code_free();
  $display("%s: Vin code %0d (%0d mV) against Vo 1000 mV: %s", name, vin_code_held,
           4 * vin_code_held, tob_step_text(step));
  tob_check_logged(step, name, reason);
  if (reason == TbFallbackHeadroom) tob_check_no_override(step, NumPhases, name);
  tob_killed(1.0, name, killed);
  if (!killed) tob_expect_recovered(1.0, name);
  tob_load_slow(FbBase);
endtask

task automatic test_cover2_radicand();
  int unsigned telemetry;
  tob_fb_begin();
  ag_reg_write(ag_reg("SENSE_VIN_RANGE"), (4000 << 16) | C2VinRangeLow);
  ag_reg_write(ag_reg("CBS_HEADROOM"), 0);
  ag_commit();

  // the block must see the held code as its latest valid Vin
  c2_vin_code_hold(C2VinEqualCode);
  ag_reg_read(ag_reg("TELEM_V"), telemetry);
  tb_check(telemetry[27:16] == 12'(C2VinEqualCode),
           $sformatf("TELEM_V Vin code %0d with %0d held at the port", telemetry[27:16],
                     C2VinEqualCode));
  c2_vin_code_free();

  c2_headroom_step(C2VinEqualCode - 1, TbFallbackHeadroom, "cover2_radicand, Vin below Vo");
  c2_headroom_step(C2VinEqualCode, TbFallbackRadicand, "cover2_radicand, Vin equal to Vo");
endtask

// PLAUSIBILITY WITH NO MARGIN
// With TDET_PLAUS at zero the check at W post-step samples faults whenever
// the capacitor fit and the observer differ at all, so an event in either
// direction must fall back with FallbackPlausibility after its override began
// and then recover.
task automatic c2_plaus_step(input real to_amps, input int reason, input string name);
  tob_step_t step;
  bit killed;
  tob_step_begin(to_amps, 0.0, 1.0, step);
  tob_step_end(1.0, NumPhases, 200.0, step);
  $display("%s: %s", name, tob_step_text(step));
  tob_check_logged(step, name, reason);
  tb_check(step.entry.takeover != 0, $sformatf("%s: no override ran before the check", name));
  tob_killed(1.0, name, killed);
  if (!killed) tob_expect_recovered(1.0, name);
endtask

task automatic test_cover2_plausibility();
  tob_fb_begin();
  ag_reg_write(ag_reg("TDET_PLAUS"), 0);
  ag_commit();
  c2_plaus_step(FbBase + FbStep, TbFallbackPlausibility, "cover2_plausibility, step up");

  // After a fallback in a release the linear loop takes what the override
  // has not yet removed, so the release is kept at 40 A, below an OV kill.
  tob_load_slow(FbBase + FbBase);
  c2_plaus_step(FbBase, TbFallbackPlausibility, "cover2_plausibility, release");
endtask

// DISABLE AND RESET INSIDE AN EVENT
// A commit written during the override waits for the close. Writing
// CTRL.ENABLE 0 then drops run, so the event must close at once with
// FallbackProtection, and the pending commit is applied one clock after the
// CTRL write. The load goes to a resistor that draws the same current, since
// the gates stay off.
task automatic c2_load_to_resistor();
  real amps;
  amps = tb_iload() > 1.0 ? tb_iload() : 1.0;
  tb_load_resistor(1.0 / amps);
  tb_load(0.0, 0.0);
endtask

// The resistor takes the output down first, so the restart is a cold start
// with no load, in LINEAR, before TOB is committed again.
task automatic c2_restart_tob();
  bit ok;
  longint pgood_clocks;
  tb_wait_us(60.0);
  tb_load_resistor(0.0);
  ag_enable(1'b1);
  tb_wait_pgood(400_000, pgood_clocks, ok);
  tb_check(ok, $sformatf("no power good within %0d clocks of the restart", pgood_clocks));
  ag_mode(TOB);
  ag_commit();
  tob_load_slow(FbBase);
endtask

task automatic test_cover2_event_abort();
  tb_op_t op;
  tob_step_t step;
  longint edge_at;
  int unsigned status;
  int unsigned value;
  int total;
  int lost;
  tb_event_t entry;

  tob_fb_begin();
  op = tb_op_default();

  // a commit during the override, then the disable
  tob_step_begin(FbBase + FbStep, 0.0, 1.0, step, 1'b0);
  tob_wait_override_edge(400, edge_at);
  tb_check(edge_at >= 0, "no override edge within 400 clocks of the step");
  ag_mode(LINEAR);
  ag_reg_write(ag_reg("COMMIT"), 1);
  tob_status(status);
  tb_check(status[StatusEventOpen] && status[StatusCommitPending],
           $sformatf("STATUS 0x%08h after a commit written in the override", status));
  ag_enable(1'b0);
  c2_load_to_resistor();
  tb_wait_clocks(16);
  tb_check((pwmh | pwml) === '0, "gates still on 16 clocks after the disable");
  tob_status(status);
  $display("cover2_event_abort: STATUS 0x%08h after the disable", status);
  tb_check(!status[StatusEventOpen], "event still open after CTRL.ENABLE went to 0");
  tb_check(!status[StatusCommitPending], "commit still pending after CTRL.ENABLE went to 0");
  tb_check(status[25:24] == 2'(LINEAR), $sformatf("committed mode %0d, LINEAR written",
                                                  status[25:24]));
  ag_event_count(total, lost);
  tb_check(total == step.total_before + 1, $sformatf("EVT_COUNT.TOTAL %0d, %0d before the step",
                                                   total, step.total_before));
  ag_event_read(0, entry);
  $display("cover2_event_abort: %s", tb_event_text(entry));
  tb_check(entry.valid && entry.dir && entry.fallback_reason == TbFallbackProtection,
           $sformatf("entry after the disable: %s", tb_event_text(entry)));
  tb_check(entry.takeover != 0, "no override logged before the disable");

  // back in TOB, then a reset inside the override of the next event
  c2_restart_tob();
  tob_step_begin(FbBase + FbStep, 0.0, 1.0, step, 1'b0);
  tob_wait_override_edge(400, edge_at);
  tb_check(edge_at >= 0, "no override edge within 400 clocks of the second step");
  tb_wait_clocks($urandom_range(30, 0));
  tb_reset(3);
  c2_load_to_resistor();
  tb_wait_clocks(4);
  tob_status(status);
  ag_event_count(total, lost);
  ag_event_read(0, entry);
  $display("cover2_event_abort: after the reset STATUS 0x%08h, EVT_COUNT %0d/%0d, %s", status,
           total, lost, tb_event_text(entry));
  tb_check(status == 32'h00ff_0800, $sformatf("STATUS 0x%08h after reset", status));
  tb_check(total == 0 && lost == 0, "EVT_COUNT not zero after reset");
  tb_check(!entry.valid && entry.seq == 0, "event entry left after reset");
  ag_reg_read(ag_reg("MODE"), value);
  tb_check(value == 0, $sformatf("MODE 0x%08h after reset", value));
  ag_reg_read(ag_reg("CAP_STATUS"), value);
  tb_check(value == 0, $sformatf("CAP_STATUS 0x%08h after reset", value));
  tb_check((pwmh | pwml) === '0, "gates on after reset");

  // software brings it back, and the log starts again at 1
  tb_wait_us(60.0);
  tb_load_resistor(0.0);
  tob_start(op, TOB);
  tob_load_slow(FbBase);
  tob_step_begin(FbBase + FbStep, 0.0, 1.0, step);
  tob_step_end(1.0, NumPhases, 200.0, step);
  $display("cover2_event_abort, after reset: %s", tob_step_text(step));
  tb_check(step.total_before == 0, $sformatf("%0d events counted before the first step",
                                             step.total_before));
  tob_check_logged(step, "cover2_event_abort, after reset", -1);
  tob_expect_recovered(1.0, "cover2_event_abort, after reset");
endtask

// RANDOM STEPS WITH TRAFFIC AND A RESET
// Steps of random size, direction and edge in TOB, while a second process
// reads status, telemetry and the log in random order. Every event must be
// logged once with the next sequence number and its direction, with no kill,
// and the output must come back. One step, drawn at random, has a reset
// asserted inside its event, after which the log counts from zero again.
bit c2_traffic_on = 1'b0;
int c2_traffic_reads = 0;

task automatic c2_traffic();
  string names[6] = '{"STATUS", "TELEM_V", "TELEM_I", "TELEM_DUTY", "EVT_COUNT", "VREF_NOW"};
  int offsets[6];
  int unsigned value;
  foreach (names[i]) offsets[i] = ag_reg(names[i]);
  while (c2_traffic_on) begin
    if (rst_n === 1'b1) begin
      ag_reg_read(offsets[$urandom_range(5, 0)], value);
      c2_traffic_reads++;
    end
    tb_wait_clocks($urandom_range(400, 100));
  end
endtask

task automatic test_cover2_tob_random();
  localparam int Steps = 10;
  tb_op_t op;
  tob_step_t step;
  real from_a[Steps];
  real to_a[Steps];
  real edge_ns[Steps];
  int reset_at;
  int expected_total;
  bit killed;
  int total;
  int lost;
  int unsigned status;

  tb_watchdog(3_000_000);
  // the draw comes first, because the bus tasks take their idle cycles from
  // the same random state
  for (int i = 0; i < Steps; i++) begin
    real size;
    size = 30.0 + $urandom_range(130, 0);
    from_a[i] = 10.0 + $urandom_range(int'(190.0 - size), 0);
    to_a[i] = from_a[i] + size;
    if ($urandom_range(1, 0)) begin
      real swap;
      swap = from_a[i];
      from_a[i] = to_a[i];
      to_a[i] = swap;
    end
    edge_ns[i] = $urandom_range(1, 0) ? 0.0 : 3.0 * $urandom_range(60, 1);
  end
  reset_at = $urandom_range(Steps - 2, 2);

  op = tb_op_default();
  tob_start(op, TOB);
  expected_total = 0;
  c2_traffic_on = 1'b1;
  fork
    c2_traffic();
  join_none

  for (int i = 0; i < Steps; i++) begin
    string name;
    name = $sformatf("cover2_tob_random, step %0d", i);
    tob_load_slow(from_a[i]);
    if (i == reset_at) begin
      tob_step_begin(to_a[i], edge_ns[i], 1.0, step, 1'b0);
      tb_wait_clocks(60 + $urandom_range(200, 0));
      tob_status(status);
      $display("%s: %0.0f A to %0.0f A, reset %0d clocks after the step, STATUS 0x%08h", name,
               from_a[i], to_a[i], tb_clock() - step.step_clock, status);
      tb_check(status[StatusEventOpen], $sformatf("%s: no event open at the reset", name));
      tb_reset($urandom_range(8, 1));
      c2_load_to_resistor();
      tb_wait_clocks(4);
      ag_event_count(total, lost);
      tob_status(status);
      tb_check(total == 0 && lost == 0 && !status[StatusEventOpen] && !status[StatusRun],
               $sformatf("%s: EVT_COUNT %0d/%0d, STATUS 0x%08h after the reset", name, total,
                         lost, status));
      tb_wait_us(60.0);
      tb_load_resistor(0.0);
      tob_start(op, TOB);
      expected_total = 0;
      continue;
    end
    tob_step_begin(to_a[i], edge_ns[i], 1.0, step);
    tob_step_end(1.0, NumPhases, 200.0, step);
    $display("%s: %0.0f ns edge, %s", name, edge_ns[i], tob_step_text(step));
    tb_check(step.total_before == expected_total,
             $sformatf("%s: EVT_COUNT.TOTAL %0d, %0d events so far", name, step.total_before,
                       expected_total));
    tob_check_logged(step, name, -1);
    tb_check(step.entry.fallback_reason != TbFallbackProtection,
             $sformatf("%s: protection fallback without a fault", name));
    expected_total = step.total_after;
    tob_killed(1.0, name, killed);
    if (killed) break;
    tob_expect_recovered(1.0, name);
  end
  c2_traffic_on = 1'b0;
  $display("cover2_tob_random: %0d reads from the traffic process, reset in step %0d",
           c2_traffic_reads, reset_at);
  tb_check(c2_traffic_reads > 200, "too little bus traffic");
endtask

// SECOND STEP IN THE SETTLE PHASE
// CBS_SETTLE asks for 255 samples inside the band, so the event is still
// settling when a second step of 60 A comes 1,200 clocks after the first.
// The sequencer must open the run again with a fresh solve: the override
// moves the phases together once more, and one entry is logged with the
// first trip, no fallback and the estimate of the whole step.
task automatic test_cover2_second_settle();
  localparam int SettleCount = 255;
  tb_op_t op;
  tob_step_t step;
  longint edge_at;
  longint second_at;
  longint again;
  int unsigned status;
  tb_watchdog(2_000_000);
  op = tb_op_default();
  tob_start(op, TOB);
  ag_reg_write(ag_reg("CBS_SETTLE"), (SettleCount << 16) | TobSettleBand);
  ag_commit();
  tob_load_slow(40.0);

  tob_step_begin(100.0, 0.0, 1.0, step);
  tob_wait_override_edge(400, edge_at);
  tb_check(edge_at >= 0, "no override edge within 400 clocks of the first step");
  while (tb_clock() - step.step_clock < 1_200) @(posedge clk);
  tob_status(status);
  tb_check(status[StatusEventOpen], $sformatf("no event open for the second step, STATUS 0x%08h",
                                              status));
  tb_check(pin_first_coincident(step.step_clock + 900, tb_clock() - 2, op.phases) < 0,
           "the first override still runs when the second step comes");
  tb_load(160.0, 0.0);
  second_at = tb_clock();
  step.to_a = 160.0;
  tob_step_end(1.0, op.phases, 200.0, step);
  again = pin_first_coincident(second_at, second_at + 2_000, op.phases);
  $display("cover2_second_settle: %s, override again %0d clocks after the second step",
           tob_step_text(step), again < 0 ? -1 : again - second_at);
  tb_check(again >= 0, "no override after the second step in the settle phase");
  tb_check(step.total_after - step.total_before == 1,
           $sformatf("%0d entries for a second step in the settle phase",
                     step.total_after - step.total_before));
  tob_check_logged(step, "cover2_second_settle", TbFallbackNone);
  tob_check_estimate(step, "cover2_second_settle");
  tb_check(step.trip_clock >= 0 && step.trip_clock < second_at,
           $sformatf("trip_ts of the entry at %0d, second step at %0d", step.trip_clock,
                     second_at));
  tob_expect_recovered(1.0, "cover2_second_settle");
endtask

// KILLS AFTER THE OVERRIDE
// A driver fault first in the removal that follows a plausibility fallback,
// then in the settle phase of a clean event. Either kill must close the event
// at once, with the gates off within the driver bound. The first reason
// recorded stays in the log, so the removal case logs FallbackPlausibility
// and the settle case FallbackProtection. On the default plant chk comes with
// the 20th sample after the first one, so 208 clocks after that sample the
// removal runs and the event of an 80 A step still has its low sides on.
task automatic c2_kill_at(input int reason, input longint after_t0, input string name);
  localparam int HiccupUnits = 4;
  tob_step_t step;
  int unsigned status;
  longint pgood_clocks;
  bit ok;
  tob_step_begin(FbBase + FbStep, 0.0, 1.0, step);
  tob_find_t0(step);
  while (tb_clock() < step.t0 + after_t0) @(posedge clk);
  tob_status(status);
  tb_check(status[StatusEventOpen], $sformatf("%s: no event open at the fault", name));
  ag_driver_fault(5, 1'b1);
  tb_load_resistor(1.0 / (FbBase + FbStep));
  tb_load(0.0, 0.0);
  tb_wait_clocks(64);
  tob_status(status);
  $display("%s: fault %0d clocks after the first sample, STATUS 0x%08h 64 clocks later", name,
           after_t0, status);
  tb_check(!status[StatusEventOpen], $sformatf("%s: event still open 64 clocks after the kill",
                                               name));
  ag_driver_fault(5, 1'b0);
  tb_kill_disarm();
  tob_step_finish(1.0, NumPhases, 10.0, step);
  tob_check_logged(step, name, reason);
  tb_wait_pgood(longint'(HiccupUnits) * 1024 + 200_000, pgood_clocks, ok);
  tb_check(ok, $sformatf("%s: no power good after the hiccup", name));
  ag_reg_write(ag_reg("FAULT_CLEAR"), 1);
  tb_wait_us(40.0);

  // the current source takes over the resistor's current at the reference
  tb_load(FbBase + FbStep, 0.0);
  tb_load_resistor(0.0);
  tob_load_slow(FbBase);
endtask

task automatic test_cover2_late_kill();
  localparam int SettleCount = 255;
  tob_fb_begin();
  ag_reg_write(ag_reg("PROT_HICCUP"), 4);
  ag_reg_write(ag_reg("TDET_PLAUS"), 0);
  ag_commit();
  c2_kill_at(TbFallbackPlausibility, 208, "cover2_late_kill, removal");

  ag_reg_write(ag_reg("TDET_PLAUS"), (tm_reset("TDET_PLAUS.ABS") << 16) |
                                     tm_reset("TDET_PLAUS.REL"));
  ag_reg_write(ag_reg("CBS_SETTLE"), (SettleCount << 16) | TobSettleBand);
  ag_commit();
  c2_kill_at(TbFallbackProtection, 1_200, "cover2_late_kill, settle");
  tob_expect_recovered(1.0, "cover2_late_kill");
endtask
