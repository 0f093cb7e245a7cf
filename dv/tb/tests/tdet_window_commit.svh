// FIT WINDOW LOWERED DURING A FIT
// LINEAR at 30 A with TDET_RELEASE.WINDOW 8. A 50 A step trips the detector
// and starts a capacitor fit of 2 W samples, and a commit that lowers W to 4,
// 5 or 6 lands while the fit runs. The fit must still close (transient,
// Deviation and slope), which the bench sees as the detector armed again: the
// release that follows must trip it.
//
// A commit lands one clock after a wrap, so the step is placed that many
// clocks ahead of a wrap, taken from phase 0's high-side rise, and the COMMIT
// write follows at once. The tries move the step from 40 to 140 clocks ahead.
localparam real TwBaseAmps = 30.0;
localparam real TwStepAmps = 50.0;
localparam int TwTries = 11;

function automatic int tw_release(input int window);
  return (window << 24) | 32'h0010_0008;  // COUNT 16, BAND 8
endfunction

task automatic tw_trip_seen(output bit tripped);
  int unsigned status;
  ag_reg_read(ag_reg("CAP_STATUS"), status);
  tripped = status[1];
endtask

task automatic tw_case(input int ahead, input int window, input int period);
  longint last_rise;
  longint rise;
  longint step_at;
  bit tripped_up;
  bit tripped_down;

  ag_reg_write(ag_reg("TDET_RELEASE"), tw_release(8));
  ag_commit();
  ag_reg_write(ag_reg("TDET_RELEASE"), tw_release(window));
  tdet_capture_arm();
  tb_wait_us(2.0);

  // phase 0 rises at the wrap
  last_rise = watch_rise[0];
  while (watch_rise[0] == last_rise) @(posedge clk);
  rise = watch_rise[0];
  while (tb_clock() < rise + period - ahead) @(posedge clk);
  tb_load(TwBaseAmps + TwStepAmps, 0.0);
  step_at = tb_clock();
  ag_commit();
  $display("tdet_window_commit: WINDOW %0d, step %0d clocks ahead of a wrap, commit seen applied %0d clocks after the step",
           window, ahead, tb_clock() - step_at);
  tb_wait_us(40.0);
  tw_trip_seen(tripped_up);

  tdet_capture_arm();
  tb_wait_us(2.0);
  tb_load(TwBaseAmps, 0.0);
  tb_wait_us(40.0);
  tw_trip_seen(tripped_down);
  $display("tdet_window_commit: WINDOW 8 to %0d at the wrap %0d clocks after a step up: trip on the step %0s, trip on the release after it %0s",
           window, ahead, tripped_up ? "seen" : "not seen", tripped_down ? "seen" : "not seen");
  tb_check(tripped_up, $sformatf("WINDOW %0d, %0d clocks: no trip on the 50 A step", window, ahead));
  tb_check(tripped_down,
           $sformatf("WINDOW %0d, %0d clocks: no trip on the release after it, so the fit never closed",
                     window, ahead));
endtask

task automatic test_tdet_window_commit();
  tb_op_t op;
  longint pgood_clocks;
  tb_watchdog(2_000_000);
  op = tb_op_default();
  op.load_share = TwBaseAmps / (RatedPhaseAmps * op.phases);
  tb_start(op, tb_soft_slew(op), pgood_clocks);
  tb_wait_us(30.0);
  for (int i = 0; i < TwTries; i++)
    tw_case(40 + 10 * i, 4 + i % 3, tb_period_ticks(op.fsw_khz));
  tb_expect_no_fault("tdet_window_commit");
endtask
