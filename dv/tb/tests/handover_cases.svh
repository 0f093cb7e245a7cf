localparam real HandoverBandV = 0.010;  // 1% of the reference

// Follows the switching set for a time and prints every change of it.
task automatic handover_follow(input real duration_us, output int changes);
  phase_mask_t previous;
  longint start;
  changes = 0;
  previous = watch_live;
  start = watch_now;
  while (watch_now - start < longint'(duration_us * ClockMhz)) begin
    tb_wait_clocks(watch_period / 4);
    if (watch_live != previous) begin
      changes++;
      $display("  %8.2f us: switching set 0x%02h -> 0x%02h, output %0.4f V", tb_us(), previous,
               watch_live, tb_vout());
      previous = watch_live;
    end
  end
endtask

function automatic void handover_judge(input string where, input int stops_from, input real target,
                                       input real band_v = HandoverBandV);
  real low;
  real high;
  real band;
  int unsigned unused;
  band = (HandoverZeroLsb + HandoverSlackLsb) * AmpsPerLsb;
  low = tb_stats_vmin() - target;
  high = tb_stats_vmax() - target;
  $display("%s: output from %0.2f mV to %0.2f mV around %0.3f V, %0d phases gated off",
           where, 1000.0 * low, 1000.0 * high, target, watch_stop_phase.size() - stops_from);
  tb_check(low > -band_v && high < band_v,
           $sformatf("%s: output left the 1%% band (%0.2f mV, %0.2f mV)", where, 1000.0 * low,
                     1000.0 * high));
  unused = watch_check_stops(stops_from, band, where);
endfunction

// Rotation of four phases out of eight at 100 A.
task automatic test_rotate_load();
  localparam int RotateCycles = 40;
  localparam real WatchUs = 1100.0;
  tb_op_t op;
  longint pgood_clocks;
  int stops_from;
  int changes;
  int unsigned status;

  tb_watchdog(700_000);
  op = tb_op(4, 1000, 12000, 1000, 1.0);
  watch_period = tb_period_ticks(op.fsw_khz);
  ag_reg_write(ag_reg("PM_ROTATE"), RotateCycles);
  tb_start(op, 20_000, pgood_clocks);
  tb_wait_us(40.0);

  stops_from = watch_stop_phase.size();
  tb_stats_clear();
  $display("rotation every %0d cycles, 4 phases at %0.1f A:", RotateCycles, tb_iload());
  handover_follow(WatchUs, changes);
  handover_judge("rotation", stops_from, op.vout_mv / 1000.0);
  ag_reg_read(ag_reg("STATUS"), status);
  $display("rotation: %0d set changes, STATUS.ACTIVE 0x%02h, N_ACTIVE %0d", changes,
           status[23:16], status[11:8]);
  tb_check(watch_stop_phase.size() - stops_from >= 2,
           $sformatf("%0d rotations completed in %0.0f us at a %0d-cycle interval",
                     watch_stop_phase.size() - stops_from, WatchUs, RotateCycles));
  tb_check(watch_count_live() == 4 || watch_count_live() == 5,
           $sformatf("%0d phases switching with a count of 4", watch_count_live()));
  tb_expect_no_fault("rotation under load");
endtask

// A commit from 8 to 6 phases at 150 A hands two phases over in turn.
task automatic test_commit_shed_load();
  localparam real WatchUs = 900.0;
  tb_op_t op;
  longint pgood_clocks;
  int stops_from;
  int changes;
  int unsigned status;

  tb_watchdog(500_000);
  op = tb_op(8, 1000, 12000, 1000, 0.75);
  watch_period = tb_period_ticks(op.fsw_khz);
  tb_start(op, 20_000, pgood_clocks);
  tb_wait_us(40.0);

  stops_from = watch_stop_phase.size();
  tb_stats_clear();
  $display("commit of 6 phases at %0.1f A:", tb_iload());
  ag_phases(6);
  ag_commit();
  handover_follow(WatchUs, changes);
  handover_judge("commit 8 to 6", stops_from, op.vout_mv / 1000.0);
  ag_reg_read(ag_reg("STATUS"), status);
  $display("commit 8 to 6: STATUS.ACTIVE 0x%02h, N_ACTIVE %0d, %0d phases switching",
           status[23:16], status[11:8], watch_count_live());
  tb_check(watch_live == 8'h3f, $sformatf("switching set 0x%02h after the commit, expected 0x3f",
                                          watch_live));
  tb_check(status[11:8] == 4'd6, $sformatf("STATUS.N_ACTIVE %0d after the commit", status[11:8]));
  tb_expect_no_fault("commit under load");
endtask

// Rotation of four phases out of eight at 0.5 MHz and 60 A, started from a
// settled output. Each joining phase is followed for three periods from its
// first gate, and its inductor current must stay near or above zero.
task automatic test_rotate_500k();
  localparam int RotateCycles = 40;
  localparam real WatchUs = 1100.0;
  localparam int JoinPeriods = 3;
  localparam real JoinFloorAmps = -4.0;
  tb_op_t op;
  longint pgood_clocks;
  longint start;
  longint joined[NumPhases];
  real join_min[NumPhases];
  phase_mask_t previous;
  int stops_from;
  int joins;
  int unsigned status;

  tb_watchdog(900_000);
  op = tb_op(4, 500, 12000, 1500, 0.6);
  watch_period = tb_period_ticks(op.fsw_khz);
  tb_start(op, 20_000, pgood_clocks);
  tb_wait_us(40.0);

  stops_from = watch_stop_phase.size();
  tb_stats_clear();
  ag_reg_write(ag_reg("PM_ROTATE"), RotateCycles);
  ag_commit();
  $display("rotation every %0d cycles, 4 phases at %0.1f A, %0d kHz:", RotateCycles, tb_iload(),
           op.fsw_khz);
  for (int k = 0; k < NumPhases; k++) joined[k] = -1;
  joins = 0;
  previous = watch_live;
  start = watch_now;

  // set changes and the lowest current of each joining phase
  while (watch_now - start < longint'(WatchUs * ClockMhz)) begin
    tb_wait_clocks(watch_period / 16);
    for (int k = 0; k < NumPhases; k++) begin
      if (watch_live[k] && !previous[k]) begin
        joined[k] = watch_now;
        join_min[k] = tb_iph(k);
        joins++;
      end
      if (joined[k] >= 0) begin
        if (tb_iph(k) < join_min[k]) join_min[k] = tb_iph(k);
        if (watch_now - joined[k] > JoinPeriods * watch_period) begin
          $display("  %8.2f us: phase %0d joined, lowest current %0.2f A", tb_us(), k,
                   join_min[k]);
          tb_check(join_min[k] > JoinFloorAmps,
                   $sformatf("phase %0d fell to %0.2f A after it joined", k, join_min[k]));
          joined[k] = -1;
        end
      end
    end
    if (watch_live != previous) begin
      $display("  %8.2f us: switching set 0x%02h -> 0x%02h, output %0.4f V", tb_us(), previous,
               watch_live, tb_vout());
      previous = watch_live;
    end
    // a shutdown ends the watch, and the fault check below reports it
    if (watch_live == '0) break;
  end

  handover_judge("rotation at 0.5 MHz", stops_from, op.vout_mv / 1000.0,
                 0.01 * op.vout_mv / 1000.0);
  for (int k = 0; k < NumPhases; k++) begin
    $display("rotation at 0.5 MHz: phase %0d from %0.2f A to %0.2f A", k, tb_stats_imin(k),
             tb_stats_imax(k));
  end
  ag_reg_read(ag_reg("STATUS"), status);
  $display("rotation at 0.5 MHz: %0d phases joined, STATUS.ACTIVE 0x%02h, N_ACTIVE %0d", joins,
           status[23:16], status[11:8]);
  tb_check(watch_stop_phase.size() - stops_from >= 2,
           $sformatf("%0d rotations completed in %0.0f us at a %0d-cycle interval",
                     watch_stop_phase.size() - stops_from, WatchUs, RotateCycles));
  tb_check(watch_count_live() == 4 || watch_count_live() == 5,
           $sformatf("%0d phases switching with a count of 4", watch_count_live()));
  tb_expect_no_fault("rotation at 0.5 MHz");
endtask

// The rotate_500k case at another phase count or output voltage, started at
// the testbench's soft-start slew. Each joining phase is followed for three
// periods from its first gate and must stay above -4 A, and the output must
// stay within 1% of the reference.
task automatic test_rotate_slow(input int phases, input int vout_mv);
  localparam int RotateCycles = 40;
  localparam real WatchUs = 1100.0;
  localparam int JoinPeriods = 3;
  localparam real JoinFloorAmps = -4.0;
  tb_op_t op;
  longint pgood_clocks;
  longint start;
  longint joined[NumPhases];
  real join_min[NumPhases];
  phase_mask_t previous;
  string where;
  int stops_from;
  int joins;

  tb_watchdog(900_000);
  op = tb_op(phases, 500, 12000, vout_mv, 0.6);
  where = $sformatf("rotation of %0d at 0.5 MHz", phases);
  watch_period = tb_period_ticks(op.fsw_khz);
  tb_start(op, tb_soft_slew(op), pgood_clocks);
  // the one-phase designs at 0.5 MHz take up to 240 us to settle
  tb_wait_us(240.0);

  stops_from = watch_stop_phase.size();
  tb_stats_clear();
  ag_reg_write(ag_reg("PM_ROTATE"), RotateCycles);
  ag_commit();
  $display("%s: every %0d cycles at %0.1f A, %0.3f V out", where, RotateCycles, tb_iload(),
           op.vout_mv / 1000.0);
  for (int k = 0; k < NumPhases; k++) joined[k] = -1;
  joins = 0;
  previous = watch_live;
  start = watch_now;

  while (watch_now - start < longint'(WatchUs * ClockMhz)) begin
    tb_wait_clocks(watch_period / 16);
    for (int k = 0; k < NumPhases; k++) begin
      if (watch_live[k] && !previous[k]) begin
        joined[k] = watch_now;
        join_min[k] = tb_iph(k);
        joins++;
      end
      if (joined[k] >= 0) begin
        if (tb_iph(k) < join_min[k]) join_min[k] = tb_iph(k);
        if (watch_now - joined[k] > JoinPeriods * watch_period) begin
          $display("  %8.2f us: phase %0d joined, lowest current %0.2f A", tb_us(), k,
                   join_min[k]);
          tb_check(join_min[k] > JoinFloorAmps,
                   $sformatf("phase %0d fell to %0.2f A after it joined", k, join_min[k]));
          joined[k] = -1;
        end
      end
    end
    if (watch_live != previous) begin
      $display("  %8.2f us: switching set 0x%02h -> 0x%02h, output %0.4f V", tb_us(), previous,
               watch_live, tb_vout());
      previous = watch_live;
    end
    if (watch_live == '0) break;
  end

  handover_judge(where, stops_from, op.vout_mv / 1000.0, 0.01 * op.vout_mv / 1000.0);
  $display("%s: %0d phases joined", where, joins);
  tb_check(watch_stop_phase.size() - stops_from >= 2,
           $sformatf("%0d rotations completed in %0.0f us at a %0d-cycle interval",
                     watch_stop_phase.size() - stops_from, WatchUs, RotateCycles));
  tb_check(watch_count_live() == phases || watch_count_live() == phases + 1,
           $sformatf("%0d phases switching with a count of %0d", watch_count_live(), phases));
  tb_expect_no_fault(where);
endtask
