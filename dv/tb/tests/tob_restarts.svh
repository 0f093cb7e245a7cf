// STARTS AND RESTARTS WITHOUT A LOAD CHANGE
// A start, a hiccup's restart or an enable toggled during an event changes no
// load, so none of them may open a transient event. A start into a pre-bias
// must run in TOB as it runs in LINEAR: no event, power good as soon, no
// fault and the output never pulled below the pre-bias.
localparam int RsHoldClocks = 2_000;
localparam int RsOvMv = 1450;
localparam int RsUvMv = 800;
localparam real RsNoiseLsb = 1.5;
localparam real RsDipV = 0.005;  // below the pre-bias, as the pre-bias start allows
localparam int RsPgoodLateClocks = 2_000;  // TOB power good after the LINEAR one
localparam real RsQuietUs = 20.0;
localparam int RsTimeoutClocks = 65_536;  // reset CBS_TIMEOUT, so that an unsettled event closes

typedef struct {
  int          events;
  bit          opened;  // EVENT_OPEN seen at a poll
  bit          pgood;
  bit          killed;
  int unsigned faults;
  longint      pgood_clocks;
  real         lowest_v;
} rs_start_t;

function automatic string rs_text(input rs_start_t result);
  return $sformatf("%0d events%s, power good %0d after %0d clocks, lowest output %0.4f V, %s, FAULT_STATUS 0x%08h",
                   result.events, result.opened ? " (EVENT_OPEN seen)" : "", result.pgood,
                   result.pgood_clocks, result.lowest_v, result.killed ? "killed" : "no kill",
                   result.faults);
endfunction

// Polls STATUS up to power good and then for the quiet time after it, and
// counts the events logged since total_before.
task automatic rs_follow(input longint limit, input int total_before, output rs_start_t result);
  int unsigned address_status;
  int unsigned status;
  int total;
  int lost;
  longint start;
  longint quiet_end;
  address_status = ag_reg("STATUS");
  result.opened = 1'b0;
  result.pgood = 1'b0;
  result.killed = 1'b0;
  result.pgood_clocks = -1;
  start = tb_clock();
  quiet_end = -1;
  while (quiet_end < 0 ? tb_clock() - start < limit : tb_clock() < quiet_end) begin
    ag_reg_read(address_status, status);
    if (status[StatusEventOpen]) result.opened = 1'b1;
    if (status[StatusKill]) result.killed = 1'b1;
    if (status[StatusPgood] && !result.pgood) begin
      result.pgood = 1'b1;
      result.pgood_clocks = tb_clock() - start;
      quiet_end = tb_clock() + longint'(RsQuietUs * ClockMhz);
    end
  end
  result.lowest_v = tb_stats_vmin();
  if (!result.pgood) begin
    int unsigned vref_now;
    ag_reg_read(ag_reg("VREF_NOW"), vref_now);
    $display("no power good after %0d clocks: output %0.4f V, VREF_NOW %0d, STATUS 0x%08h",
             tb_clock() - start, tb_vout(), vref_now, status);
  end
  ag_event_count(total, lost);
  result.events = total - total_before;
  ag_reg_read(ag_reg("FAULT_STATUS"), result.faults);
endtask

task automatic rs_print_events(input string where, input int count);
  for (int age = count - 1; age >= 0; age--) begin
    tb_event_t entry;
    if (age >= 16) continue;
    ag_event_read(age, entry);
    $display("%s: event at age %0d: %s", where, age, tb_event_text(entry));
  end
endtask

// PRE-BIASED START
// The output is held at the pre-bias with no load and the gates off for
// 2,000 clocks, with the mode and the slew committed, then CTRL.ENABLE rises.
task automatic rs_prebias_start(input int mode, input int slew_uv, input real prebias_v,
                                output rs_start_t result);
  int total_before;
  int lost;
  longint ramp_clocks;
  ag_enable(1'b0);
  tb_load(0.0, 0.0);
  tb_load_resistor(0.0);
  repeat (64) @(posedge clk);
  ag_reg_write(ag_reg("FAULT_CLEAR"), 1);
  ag_mode(mode);
  ag_reg_write(ag_reg("SEQ_SS_SLEW"), slew_uv);
  ag_commit();
  tb_plant_state(prebias_v, 0.0);
  tb_wait_clocks(RsHoldClocks);
  ag_event_count(total_before, lost);
  tb_stats_clear();
  ramp_clocks = longint'((1.0 - prebias_v) * 1e6 * ClockMhz / slew_uv);
  ag_enable(1'b1);
  rs_follow(2 * ramp_clocks + 20_000 + RsTimeoutClocks, total_before, result);
endtask

task automatic test_tob_prebias_start();
  int slews[3] = '{5_000, 10_000, 20_000};
  real levels[2] = '{0.44, 0.75};
  tb_op_t op;
  tb_watchdog(3_000_000);
  op = tb_op_default();
  op.load_share = 0.0;
  tb_plant_setup(op);
  tb_vadc_config(RsNoiseLsb, 0.0, 0, 0.0, 0.0);
  tb_program(op, slews[0]);
  ag_reg_write(ag_reg("PROT_OVUV"), (tb_code_of(RsUvMv) << 16) | tb_code_of(RsOvMv));
  ag_commit();
  foreach (slews[i]) begin
    foreach (levels[j]) begin
      rs_start_t linear;
      rs_start_t tob;
      string where;
      where = $sformatf("tob_prebias_start: SEQ_SS_SLEW %0d from %0.2f V", slews[i], levels[j]);
      rs_prebias_start(LINEAR, slews[i], levels[j], linear);
      $display("%s LINEAR: %s", where, rs_text(linear));
      rs_prebias_start(TOB, slews[i], levels[j], tob);
      $display("%s TOB: %s", where, rs_text(tob));
      rs_print_events(where, tob.events);
      tb_check(linear.pgood && !linear.killed && linear.faults[4:0] == 0 && linear.events == 0,
               $sformatf("%s: the LINEAR start failed: %s", where, rs_text(linear)));
      tb_check(tob.events == 0 && !tob.opened,
               $sformatf("%s: the TOB start opened %0d events with no load change", where,
                         tob.events));
      tb_check(linear.lowest_v > levels[j] - RsDipV && tob.lowest_v > levels[j] - RsDipV,
               $sformatf("%s: output pulled to %0.4f V in LINEAR and %0.4f V in TOB", where,
                         linear.lowest_v, tob.lowest_v));
      tb_check(!tob.pgood || tob.pgood_clocks <= linear.pgood_clocks + RsPgoodLateClocks,
               $sformatf("%s: power good %0d clocks after the enable in TOB, %0d in LINEAR",
                         where, tob.pgood_clocks, linear.pgood_clocks));
      tb_check(tob.pgood && !tob.killed && tob.faults[4:0] == 0,
               $sformatf("%s: the TOB start ended with power good %0d: %s", where, tob.pgood,
                         rs_text(tob)));
    end
  end
  ag_enable(1'b0);
endtask

// RESTARTS DURING AN EVENT
// TOB at 1.0 V, 1.5 LSB rms of voltage noise and OV at 1.45 V. A release from
// 80 A to 20 A opens an event, and its override is stopped by a driver fault
// or by CTRL.ENABLE low. The 20 A load stays, so the output sags during the
// hiccup and the restart starts below the reference held through it. The
// load is light so that the restart's own droop, about 1 LSB a sample before
// the loop has taken the load up, stays far from a trip.
localparam real RsFromAmps = 80.0;
localparam real RsToAmps = 20.0;
localparam int RsStopAfter = 40;  // clocks after EVENT_OPEN is seen

task automatic rs_restart_setup(output tb_op_t op);
  op = tb_op_default();
  op.load_share = RsFromAmps / (RatedPhaseAmps * op.phases);
  tb_vadc_config(RsNoiseLsb, 0.0, 0, 0.0, 0.0);
  tob_ov_extra_mv = RsOvMv - op.vout_mv;
  tob_start(op, TOB);
endtask

// Steps the load and waits for the event, then a little into its override.
task automatic rs_release_to_override(input string where, output int total_step,
                                      output bit opened);
  int unsigned status;
  int lost;
  longint start;
  ag_event_count(total_step, lost);
  @(posedge clk iff vout_stb === 1'b1);
  tb_load(RsToAmps, 0.0);
  start = tb_clock();
  opened = 1'b0;
  while (!opened && tb_clock() - start < 400) begin
    tob_status(status);
    opened = status[StatusEventOpen];
  end
  tb_check(opened, $sformatf("%s: no event opened on the %0.0f A to %0.0f A release", where,
                             RsFromAmps, RsToAmps));
  tb_wait_clocks(RsStopAfter);
endtask

// The event of the release, with the override it ran before the stop.
task automatic rs_check_stopped(input string where, input int total_step);
  tb_event_t entry;
  ft_event_since(total_step, 0, entry);
  $display("%s: event of the release: %s", where, tb_event_text(entry));
  tb_check(entry.valid && entry.dir == 1'b0 && entry.takeover != 0,
           $sformatf("%s: the release logged no event with an override before the stop: %s",
                     where, tb_event_text(entry)));
endtask

// HICCUP
// A driver fault on phase 3 for 16 clocks, the hiccup of 1,024 clocks
// (PROT_HICCUP 1) and the soft start after it.
localparam int RsFaultPhase = 3;
localparam int RsFaultClocks = 16;

task automatic test_tob_restart_hiccup();
  tb_op_t op;
  rs_start_t result;
  int total_step;
  int total_before;
  int lost;
  int unsigned status;
  int unsigned faults_before;
  bit opened;
  longint start;
  tb_watchdog(1_500_000);
  rs_restart_setup(op);
  ag_reg_write(ag_reg("PROT_HICCUP"), 1);
  ag_commit();
  tob_load_slow(RsFromAmps, 40.0);

  rs_release_to_override("tob_restart_hiccup", total_step, opened);
  ag_driver_fault(RsFaultPhase, 1'b1);
  tb_wait_clocks(RsFaultClocks);
  ag_driver_fault(RsFaultPhase, 1'b0);
  tb_kill_disarm();
  tob_status(status);
  $display("tob_restart_hiccup: driver fault of %0d clocks, output %0.4f V, STATUS 0x%08h",
           RsFaultClocks, tb_vout(), status);
  tb_check(status[StatusKill], "tob_restart_hiccup: no kill on the driver fault");
  rs_check_stopped("tob_restart_hiccup", total_step);
  ag_event_count(total_before, lost);
  ag_reg_read(ag_reg("FAULT_STATUS"), faults_before);

  // the restart clears KILL, then power good and the quiet time follow
  start = tb_clock();
  while (status[StatusKill] && tb_clock() - start < 4_000) tob_status(status);
  $display("tob_restart_hiccup: restart %0d clocks after the fault, output %0.4f V, load %0.1f A",
           tb_clock() - start + RsFaultClocks, tb_vout(), tb_iload());
  tb_check(!status[StatusKill], "tob_restart_hiccup: still killed 4,000 clocks after the fault");
  tb_stats_clear();
  rs_follow(200_000, total_before, result);
  $display("tob_restart_hiccup: restart: %s", rs_text(result));
  rs_print_events("tob_restart_hiccup", result.events);
  tb_check(result.events == 0 && !result.opened,
           $sformatf("tob_restart_hiccup: the restart opened %0d events with no load change",
                     result.events));
  tb_check(result.pgood, "tob_restart_hiccup: no power good after the restart");
  // the driver fault's own class and retry stay recorded
  tb_check(!result.killed && result.faults[4:0] == faults_before[4:0] &&
           result.faults[24] == faults_before[24] && result.faults[31:28] == faults_before[31:28],
           $sformatf("tob_restart_hiccup: %s after the restart, FAULT_STATUS 0x%08h, 0x%08h before it",
                     result.killed ? "killed" : "no kill", result.faults, faults_before));
endtask

// ENABLE TOGGLED
// CTRL.ENABLE is written 0 during the override and 1 again 48 clocks later.
localparam int RsOffClocks = 48;

task automatic test_tob_restart_enable();
  tb_op_t op;
  rs_start_t result;
  int total_step;
  int total_before;
  int lost;
  int unsigned status;
  bit opened;
  tb_watchdog(1_500_000);
  rs_restart_setup(op);
  tob_load_slow(RsFromAmps, 40.0);

  rs_release_to_override("tob_restart_enable", total_step, opened);
  ag_enable(1'b0);
  tb_wait_clocks(RsOffClocks);
  tob_status(status);
  tb_check(!status[StatusEventOpen], "tob_restart_enable: event still open with ENABLE low");
  ag_event_count(total_before, lost);
  $display("tob_restart_enable: ENABLE 1 after %0d clocks off, output %0.4f V, load %0.1f A",
           RsOffClocks, tb_vout(), tb_iload());
  tb_stats_clear();
  ag_enable(1'b1);
  rs_follow(200_000, total_before, result);
  rs_check_stopped("tob_restart_enable", total_step);
  $display("tob_restart_enable: restart: %s", rs_text(result));
  rs_print_events("tob_restart_enable", result.events);
  tb_check(result.events == 0 && !result.opened,
           $sformatf("tob_restart_enable: the restart opened %0d events with no load change",
                     result.events));
  tb_check(result.pgood && !result.killed && result.faults[4:0] == 0,
           $sformatf("tob_restart_enable: the restart ended with power good %0d: %s", result.pgood,
                     rs_text(result)));
endtask
