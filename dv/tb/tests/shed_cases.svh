// LINEAR_SHED THRESHOLDS
localparam real ShedAddAmps = 213 * AmpsPerLsb;  // PM_SHED_THRESH reset values per phase
localparam real ShedShedAmps = 85 * AmpsPerLsb;
localparam real ShedMarginAmps = 1.0;  // load per phase this far past a threshold counts as past it
localparam int ShedHandoverMax = 400;  // switching cycles, the handover has no upper bound of its own

// Regulates with every phase in LINEAR, then commits LINEAR_SHED with a
// minimum of one phase and the given dwell and handover ramp.
task automatic shed_start(input tb_op_t op, input int shed_dwell, input int ramp_cycles);
  longint pgood_clocks;
  watch_period = tb_period_ticks(op.fsw_khz);
  tb_vadc_config(0.0, 0.0, 0, 0.0, 0.0);
  tb_start(op, 30_000, pgood_clocks);
  tb_wait_us(10.0);
  ag_reg_write(ag_reg("PM_DWELL"), (shed_dwell << 16) | 4);
  ag_reg_write(ag_reg("PM_HANDOVER"), (HandoverZeroLsb << 16) | ramp_cycles);
  ag_phases_min(1);
  ag_mode(LINEAR_SHED);
  ag_commit();
endtask

// Follows the phase count once per switching period and holds every change
// against the thresholds and dwells. The load per phase is judged with the
// count that the block had before the change, leaving phase included.
task automatic shed_follow(input real duration_us, input int add_dwell, input int shed_dwell,
                           input int ramp_cycles, inout int adds, inout int sheds,
                           input int stop_at = 0);
  real history[$];
  int count_before;
  int add_run;
  int shed_run;
  longint start;
  start = watch_now;
  count_before = watch_count_live();
  add_run = 0;
  shed_run = 0;
  repeat ($rtoi(duration_us * 1000.0 / (watch_period * 3.0))) begin
    int count;
    real load;
    real share;
    tb_wait_clocks(watch_period);
    count = watch_count_live();
    load = tb_iload();

    if (count != count_before) begin
      $display("  %8.1f us: %0d -> %0d phases at %0.1f A (%0.2f A a phase before)", tb_us(),
               count_before, count, load, load / count_before);
      if (count > count_before) begin
        adds++;
        if (history.size() > 0 && history[$] < ShedAddAmps - ShedMarginAmps)
          tb_fail($sformatf("add at %0.2f A a phase, threshold %0.2f A", history[$], ShedAddAmps));
      end else begin
        int index;
        sheds++;
        // the shed was decided at least one handover ramp before the gate-off
        index = history.size() - 2 - ramp_cycles;
        if (index >= 0 && history[index] > ShedShedAmps + ShedMarginAmps)
          tb_fail($sformatf("shed decided at %0.2f A a phase, threshold %0.2f A", history[index],
                            ShedShedAmps));
      end
      add_run = 0;
      shed_run = 0;
    end

    share = load / count;
    history.push_back(share);
    add_run = share > ShedAddAmps + ShedMarginAmps && count < NumPhases ? add_run + 1 : 0;
    shed_run = share < ShedShedAmps - ShedMarginAmps && count > 1 ? shed_run + 1 : 0;
    if (add_run == add_dwell + 8)
      tb_fail($sformatf("%0d phases at %0.2f A a phase for %0d cycles without an add", count,
                        share, add_run));
    if (shed_run == shed_dwell + ShedHandoverMax)
      tb_fail($sformatf("%0d phases at %0.2f A a phase for %0d cycles without a shed", count,
                        share, shed_run));
    count_before = count;
    if (stop_at != 0 && count == stop_at) break;
  end
endtask

// One phase at about 10 A, then a step to the given load. An OC cut on the
// lone phase, or a detector trip, must add every enabled phase before the
// output reaches UV.
task automatic test_shed_step(input real step_amps);
  localparam real EdgeNs = 100.0;
  localparam real UvLevel = 0.8;
  tb_op_t op;
  int adds;
  int sheds;
  int count_before;
  int unsigned status;
  int unsigned faults;
  longint step_at;
  longint all_at;
  longint kill_at;
  string timeline;
  real vmin;
  real peak;
  real settle_us;

  tb_watchdog(1_500_000);
  op = tb_op_default();
  op.load_share = 2.0 / (RatedPhaseAmps * op.phases);
  adds = 0;
  sheds = 0;

  // Shed at 2 A, where every leaving phase is already inside the zero band,
  // then raise the load to 10 A, which one phase carries below the add threshold.
  shed_start(op, 16, 16);
  $display("shedding at %0.1f A:", tb_iload());
  shed_follow(1000.0, 4, 16, 16, adds, sheds, 1);
  tb_load(10.0, 20_000.0);
  shed_follow(80.0, 4, 16, 16, adds, sheds);
  tb_check(watch_count_live() == 1, $sformatf("%0d phases at 10 A, expected 1", watch_count_live()));
  ag_reg_read(ag_reg("STATUS"), status);
  $display("one phase: STATUS.N_ACTIVE %0d, ACTIVE 0x%02h, output %0.4f V", status[11:8],
           status[23:16], tb_vout());
  tb_check(status[11:8] == 4'd1, "STATUS.N_ACTIVE is not 1 at light load");
  tb_expect_no_fault("light load");

  // the step
  watch_clear_pairs();
  tb_stats_clear();
  tb_track_start(op.vout_mv / 1000.0, 0.01 * op.vout_mv / 1000.0);
  step_at = watch_now;
  all_at = -1;
  kill_at = -1;
  vmin = 10.0;
  tb_load(step_amps, EdgeNs);
  timeline = "";
  count_before = 1;
  for (int tick = 0; tick < 120 && kill_at < 0; tick++) begin
    int count;
    tb_wait_clocks(watch_period / 4);
    count = watch_count_live();
    if (count != count_before)
      timeline = {timeline, $sformatf(" %0d at %0.2f us,", count, (watch_now - step_at) / ClockMhz)};
    if (count == NumPhases && all_at < 0) all_at = watch_now;
    count_before = count;

    // A current-source load would pull the output far below zero once the
    // gates are off, so a kill hands the load to a resistor.
    vmin = tb_stats_vmin();
    if (watch_now - watch_any_on > 20) begin
      kill_at = watch_any_on + 1;
      tb_load_resistor(op.vout_mv / 1000.0 / step_amps);
      tb_load(0.0, 0.0);
    end
  end
  if (kill_at < 0) begin
    tb_wait_step(200.0);
    vmin = tb_stats_vmin();
  end
  peak = tb_track_peak();
  settle_us = tb_track_settle() / ClockMhz;
  ag_reg_read(ag_reg("STATUS"), status);
  ag_reg_read(ag_reg("FAULT_STATUS"), faults);

  $display("step 10 A to %0.0f A on one phase: phases%s", step_amps, timeline);
  $display("  first over-limit pair at %0.2f us, all phases at %0.2f us, gates all off at %0.2f us, output minimum %0.4f V (UV %0.3f V), settled to 1%% in %0.1f us",
           watch_first_pair < 0 ? -1.0 : (watch_first_pair - step_at) / ClockMhz,
           all_at < 0 ? -1.0 : (all_at - step_at) / ClockMhz,
           kill_at < 0 ? -1.0 : (kill_at - step_at) / ClockMhz, vmin, UvLevel,
           kill_at < 0 ? settle_us : -1.0);
  $display("  STATUS 0x%08h, FAULT_STATUS 0x%08h", status, faults);
  tb_check(kill_at < 0, "gates killed after the step");
  tb_check(vmin > UvLevel, $sformatf("output down to %0.4f V, below UV", vmin));
  tb_check(faults == 0, $sformatf("fault during the step, FAULT_STATUS 0x%08h", faults));
  tb_check(all_at >= 0, "not every enabled phase was added");
  if (watch_first_pair >= 0 && all_at >= 0)
    tb_check(all_at - watch_first_pair <= 2 * watch_period + WatchMargin,
             $sformatf("all phases %0d clocks after the first over-limit pair, bound %0d",
                       all_at - watch_first_pair, 2 * watch_period + WatchMargin));
  if (kill_at < 0) begin
    tb_check(status[StatusPgood], "no power good after the step");
    tb_check(status[11:8] == 4'(NumPhases), $sformatf("STATUS.N_ACTIVE %0d after the step",
                                                      status[11:8]));
    tb_check(settle_us < 180.0, "output not back within 1%");
  end
  tb_load_resistor(0.0);
endtask

// Adds on a slow ramp up and sheds on a slow ramp down, each within its dwell.
task automatic test_shed_ramp();
  localparam int ShedDwell = 16;
  localparam int RampCycles = 16;
  tb_op_t op;
  int adds;
  int sheds;
  int stops_from;
  int unsigned status;

  tb_watchdog(2_500_000);
  op = tb_op_default();
  op.load_share = 2.0 / (RatedPhaseAmps * op.phases);
  adds = 0;
  sheds = 0;
  shed_start(op, ShedDwell, RampCycles);
  $display("shedding at %0.1f A:", tb_iload());
  shed_follow(1000.0, 4, ShedDwell, RampCycles, adds, sheds, 1);
  tb_check(watch_count_live() == 1 && sheds == 7, $sformatf("%0d phases left after %0d sheds at 2 A",
                                                            watch_count_live(), sheds));
  adds = 0;
  sheds = 0;
  stops_from = watch_stop_phase.size();

  $display("ramp up to 175 A in 400 us:");
  tb_load(175.0, 400_000.0);
  shed_follow(450.0, 4, ShedDwell, RampCycles, adds, sheds);
  tb_check(adds == 7 && watch_count_live() == NumPhases,
           $sformatf("%0d adds on the way up, %0d phases at 175 A", adds, watch_count_live()));

  $display("ramp down to 5 A:");
  tb_load(70.0, 50_000.0);
  shed_follow(50.0, 4, ShedDwell, RampCycles, adds, sheds);
  tb_load(5.0, 1_300_000.0);
  shed_follow(1800.0, 4, ShedDwell, RampCycles, adds, sheds, 1);
  ag_reg_read(ag_reg("STATUS"), status);
  $display("shed ramp: %0d adds, %0d sheds, %0d phases at the end (STATUS.N_ACTIVE %0d)", adds,
           sheds, watch_count_live(), status[11:8]);
  tb_check(sheds == 7 && watch_count_live() == 1, "count did not shed back to one phase");
  tb_check(status[11:8] == 4'd1, "STATUS.N_ACTIVE is not 1 at the end");
  void'(watch_check_stops(stops_from, (HandoverZeroLsb + HandoverSlackLsb) * AmpsPerLsb,
                          "shed ramp"));
  tb_expect_no_fault("shed ramp");
endtask
