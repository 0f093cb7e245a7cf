// MODE CHANGES UNDER LOAD
// Every ordered pair of the four modes at 100 A. The duty is read through
// TELEM_DUTY between reads of STATUS, so each compensator update is seen, and
// the apply is the first read that shows the new mode. The change across the
// apply must be no larger than the loop's largest step in the 10 us before it
// plus 1 LSB, the output must keep its mean within 2 mV and stay inside 1%,
// the apply must come within one switching period of the write, and no event
// opens.
task automatic tob_duty_trace(input longint clocks, inout int duty[$], inout longint at[$],
                              inout int mode_seen[$]);
  longint start;
  start = tb_clock();
  while (tb_clock() - start < clocks) begin
    int unsigned value;
    int unsigned status;
    ag_reg_read(ag_reg("TELEM_DUTY"), value);
    ag_reg_read(ag_reg("STATUS"), status);
    duty.push_back(int'(value[15:0]));
    at.push_back(tb_clock());
    mode_seen.push_back(int'(status[25:24]));
  end
endtask

task automatic test_tob_mode_pairs();
  string names[4] = '{"LINEAR", "LINEAR_SHED", "TOB", "TOB_ADAPTIVE"};
  tb_op_t op;
  int total_before;
  int total_after;
  int lost;
  tb_watchdog(6_000_000);
  op = tb_op_default();
  op.load_share = 0.5;
  tob_start(op, LINEAR);
  ag_event_count(total_before, lost);
  for (int from = 0; from < 4; from++) begin
    for (int to = 0; to < 4; to++) begin
      int duty[$];
      longint at[$];
      int mode_seen[$];
      int apply;
      int step_max;
      int across;
      longint write_at;
      real mean_before;
      real mean_after;
      tb_window_t window;
      string where;
      if (from == to) continue;
      where = $sformatf("%s to %s", names[from], names[to]);
      ag_mode(from);
      ag_commit();
      tb_wait_us(15.0 + $urandom_range(300, 0) / 100.0);
      tb_stats_clear();
      tob_duty_trace(longint'(10.0 * ClockMhz), duty, at, mode_seen);
      mean_before = tb_stats_vmean();
      ag_mode(to);
      commit_pending = 1;
      ag_reg_write(ag_reg("COMMIT"), 1);
      write_at = tb_clock();
      tb_stats_clear();
      tob_duty_trace(longint'(10.0 * ClockMhz), duty, at, mode_seen);
      mean_after = tb_stats_vmean();
      window.vmin = tb_stats_vmin();
      window.vmax = tb_stats_vmax();
      shadow_committed = shadow_written;
      commit_pending = 0;

      apply = -1;
      foreach (mode_seen[i]) if (apply < 0 && mode_seen[i] == to) apply = i;
      step_max = 0;
      across = -1;
      if (apply > 0) begin
        int prior;
        int next;
        for (int i = 1; i < apply; i++) begin
          int change;
          change = duty[i] - duty[i-1];
          if (change < 0) change = -change;
          if (change > step_max) step_max = change;
        end
        // last value before the apply against the first update after it
        prior = duty[apply - 1];
        next = -1;
        for (int i = apply; i < duty.size() && next < 0; i++) if (duty[i] != prior) next = duty[i];
        if (next < 0) next = prior;
        across = next > prior ? next - prior : prior - next;
      end
      $display("%s: applied %0d clocks after the write, duty moved %0d LSB across it (largest loop step before %0d), output mean %0.4f V before and %0.4f V after, %0.4f to %0.4f V after",
               where, apply < 0 ? -1 : at[apply] - write_at, across, step_max,
               mean_before, mean_after, window.vmin, window.vmax);
      tb_check(apply > 0, $sformatf("%s: mode never seen in STATUS.MODE", where));
      // the apply waits for the next wrap, and the reads see it within a few clocks
      tb_check(apply > 0 && at[apply] - write_at <= watch_period + 24,
               $sformatf("%s: applied %0d clocks after the write, period %0d", where,
                         apply > 0 ? at[apply] - write_at : -1, watch_period));
      tb_check(across >= 0 && across <= step_max + 1, $sformatf("%s: duty bump of %0d LSB", where,
                                                                across));
      tb_check(mean_after - mean_before < 0.002 && mean_before - mean_after < 0.002,
               $sformatf("%s: output mean moved %0.2f mV", where,
                         1000.0 * (mean_after - mean_before)));
      tb_check(window.vmin > 0.99 && window.vmax < 1.01,
               $sformatf("%s: output left 1%% after the change", where));
    end
  end
  ag_event_count(total_after, lost);
  tb_check(total_after == total_before, $sformatf("%0d events logged during the mode changes",
                                                  total_after - total_before));
  tb_expect_no_fault("tob_mode_pairs");
endtask
