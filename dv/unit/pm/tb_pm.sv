module tb_pm;
  import ag_pkg::*;

  localparam int Period = 167;
  localparam int SampleSpacing = 8;
  localparam int WatchdogClocks = 2_000_000;
  localparam real LoopRate = 0.1;  // per cycle, common current towards the load
  localparam real ResistivePull = 0.002;  // per cycle, towards the open-loop share
  localparam real DutyGain = 0.02;  // current LSB per cycle per duty LSB
  localparam real DeadStep = 785.0;  // duty LSB, 2 ticks of dead time in the period
  localparam real DeadWidth = 12.0;  // current LSB over which the valley crosses zero

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // DUT
  cfg_core_t                   cfg_core;
  cfg_pm_t                     cfg;
  logic                        commit;
  logic                        run;
  duty_t                       duty;
  logic                        duty_update;
  isample_t    [NumPhases-1:0] iph;
  phase_mask_t                 cstart;
  logic                        wrap;
  phase_mask_t                 oc;
  logic                        event_open;
  duty_t       [NumPhases-1:0] phase_duty;
  phase_mask_t                 active;
  phase_mask_t                 carry;
  phase_idx_t  [NumPhases-1:0] slot;
  phase_cnt_t                  n_slots;
  phase_cnt_t                  n_active;
  isum_val_t   [NumPhases-1:0] deviation;

  ag_phase_mgr dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_core_i   (cfg_core),
      .cfg_i        (cfg),
      .commit_i     (commit),
      .run_i        (run),
      .duty_i       (duty),
      .duty_update_i(duty_update),
      .iph_i        (iph),
      .cstart_i     (cstart),
      .wrap_i       (wrap),
      .oc_i         (oc),
      .trip_i       (1'b0),
      .event_open_i (event_open),
      .override_busy_i(event_open),  // an override only runs inside an event
      .phase_duty_o (phase_duty),
      .active_o     (active),
      .carry_o      (carry),
      .slot_o       (slot),
      .n_slots_o    (n_slots),
      .n_active_o   (n_active),
      .deviation_o  (deviation)
  );

  // CARRIER MODEL
  int unsigned master = 0;
  int unsigned clocks = 0;

  always_comb begin
    wrap   = run && master == 0;
    cstart = '0;
    for (int p = 0; p < NumPhases; p++) begin
      if (run && active[p] && n_slots != 0
          && master == (int'(slot[p]) * Period) / int'(n_slots)) begin
        cstart[p] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    clocks <= clocks + 1;
    master <= (!run || master == Period - 1) ? 0 : master + 1;
    if (clocks > WatchdogClocks) $fatal(1, "watchdog");
  end

  // CURRENT MODEL
  // Each phase moves once per own cycle. The voltage loop pulls the mean of the
  // active phases to the load quickly, the winding resistance pulls each phase
  // slowly towards its open-loop share (the equal share plus its offset), and
  // the phase's duty against the mean duty adds a drift. A phase starts at its
  // open-loop share when run rises and at zero when it joins later.
  real current[NumPhases];
  real offset[NumPhases];
  real load = 0.0;
  int position[NumPhases];
  int ripple_scale = 1;  // sample ripple of plus or minus 10 LSB times this
  bit dead_time = 1'b0;
  phase_mask_t blind = '0;  // phases whose samples are all suspect

  // While its valley current is positive, a phase loses the low-to-high dead
  // time from its duty. Once the valley turns negative, the high-side diode
  // conducts in the dead time and the phase gets the whole duty.
  function automatic real effective_duty(int p);
    real half_ripple;
    real share;
    if (!dead_time) return real'(phase_duty[p]);
    half_ripple = 10.0 * ripple_scale;
    share = (current[p] - (half_ripple - DeadWidth)) / DeadWidth;
    if (share > 1.0) share = 1.0;
    if (share < 0.0) share = 0.0;
    return real'(phase_duty[p]) - DeadStep * share;
  endfunction

  initial begin
    for (int p = 0; p < NumPhases; p++) begin
      current[p]  = 0.0;
      offset[p]   = 0.0;
      position[p] = 0;
    end
  end

  always @(posedge clk) begin
    real mean_duty;
    real mean_current;
    real duty_now[NumPhases];
    int n;
    mean_duty = 0.0;
    mean_current = 0.0;
    n = 0;
    for (int p = 0; p < NumPhases; p++) begin
      duty_now[p] = effective_duty(p);
      if (active[p]) begin
        mean_duty += duty_now[p];
        mean_current += current[p];
        n++;
      end
    end
    if (n > 0) begin
      mean_duty /= n;
      mean_current /= n;
    end
    for (int p = 0; p < NumPhases; p++) begin
      if (!active[p]) begin
        current[p]  <= 0.0;
        position[p] <= 0;
      end else if (!run) begin
        current[p]  <= load / n + offset[p];
        position[p] <= 0;
      end else if (cstart[p]) begin
        current[p] <= current[p] + LoopRate * (load / n - mean_current)
            + ResistivePull * (load / n + offset[p] - current[p])
            + DutyGain * (duty_now[p] - mean_duty);
        position[p] <= 0;
      end else begin
        position[p] <= position[p] + 1;
      end
    end
  end

  // Samples with a symmetric ripple, one in sixteen suspect
  int unsigned seed;
  always @(posedge clk) begin
    for (int p = 0; p < NumPhases; p++) begin
      int ripple;
      int value;
      ripple = position[p] < Period / 2 ? position[p] / 4 - 10 : 10 - (position[p] - Period / 2) / 4;
      value = $rtoi(current[p] + (current[p] < 0 ? -0.5 : 0.5)) + ripple_scale * ripple +
          ($urandom() % 3) - 1;
      if (value > 1023) value = 1023;
      if (value < -1024) value = -1024;
      iph[p].beat <= rst_n && ((clocks + p) % SampleSpacing == 0);
      iph[p].ok   <= ($urandom() % 16) != 0 && !blind[p];
      iph[p].why  <= '0;
      iph[p].amps <= ival_t'(value);
      iph[p].ts   <= ts_t'(clocks);
    end
  end

  // AVERAGE SCOREBOARD
  // Mirrors the documented window rules and the reciprocal arithmetic.
  longint      sb_sum               [NumPhases];
  int          sb_count             [NumPhases];
  bit          sb_open              [NumPhases];
  bit          sb_dirty             [NumPhases];
  int          sb_expect            [NumPhases] [$];
  phase_mask_t last_active;
  phase_idx_t  last_slot            [NumPhases];
  phase_cnt_t  last_n_slots;
  int          averages_checked = 0;
  int          errors = 0;

  function automatic int model_average(longint sum, int count);
    longint recip;
    longint prod;
    recip = (2 * 65536 + count) / (2 * count);
    prod  = sum * recip + 32768;
    return int'(prod >>> 16);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NumPhases; p++) begin
        bit taint;
        bit take;
        taint = event_open || (active[p] != last_active[p]) || (slot[p] != last_slot[p])
            || (n_slots != last_n_slots);
        take = iph[p].beat && iph[p].ok;
        if (!run || !active[p]) begin
          sb_sum[p]   = 0;
          sb_count[p] = 0;
          sb_open[p]  = 0;
          sb_dirty[p] = 0;
          sb_expect[p].delete();
        end else if (cstart[p]) begin
          if (sb_open[p] && !sb_dirty[p] && !taint && sb_count[p] != 0) begin
            sb_expect[p].push_back(model_average(sb_sum[p], sb_count[p]));
          end
          sb_sum[p]   = take ? longint'(iph[p].amps) : 0;
          sb_count[p] = take ? 1 : 0;
          sb_open[p]  = 1;
          sb_dirty[p] = taint;
        end else begin
          if (take && sb_count[p] < 255) begin
            sb_sum[p] += longint'(iph[p].amps);
            sb_count[p]++;
          end
          if (taint) sb_dirty[p] = 1;
        end
        last_slot[p] <= slot[p];
      end
      last_active  <= active;
      last_n_slots <= n_slots;

      if (dut.avg_valid_clean && active[dut.avg_phase]) begin
        int p;
        p = int'(dut.avg_phase);
        if (sb_expect[p].size() == 0) begin
          $error("phase %0d: unexpected cycle average %0d", p, dut.avg_fresh);
          errors++;
        end else begin
          int want;
          want = sb_expect[p].pop_front();
          if (int'(dut.avg_fresh) != want) begin
            $error("phase %0d: cycle average %0d, model %0d", p, dut.avg_fresh, want);
            errors++;
          end
          averages_checked++;
        end
      end
    end
  end

  // INVARIANTS
  // Active phases form one window modulo eight, slots are unique except for the
  // pair that shares a slot during a rotation, and idle phases carry duty_i.
  duty_t duty_last;
  int    idle_clocks [NumPhases];
  always @(posedge clk) begin
    duty_last <= duty;
    for (int p = 0; p < NumPhases; p++) idle_clocks[p] <= active[p] ? 0 : idle_clocks[p] + 1;
    if (rst_n) begin
      int shared;
      int edges;
      shared = 0;
      edges  = 0;
      for (int p = 0; p < NumPhases; p++) begin
        if (active[p] != active[(p+1)%NumPhases]) edges++;
        if (idle_clocks[p] >= 2 && phase_duty[p] != duty_last) begin
          $error("idle phase %0d duty %0d, expected %0d", p, phase_duty[p], duty_last);
          errors++;
        end
        for (int q = p + 1; q < NumPhases; q++) begin
          if (active[p] && active[q] && slot[p] == slot[q]) shared++;
        end
      end
      if (edges > 2) begin
        $error("active set %b is not one window", active);
        errors++;
      end
      if (shared > 1 || (shared == 1 && int'(n_slots) != int'(n_active) - 1)) begin
        $error("slots not unique: active %b n_slots %0d", active, n_slots);
        errors++;
      end
      if (carry != active) begin
        $error("carry %b differs from active %b", carry, active);
        errors++;
      end
    end
  end

  // TRIM SCOREBOARD
  // Mirrors the balance loop arithmetic on the checked averages. It runs only
  // in tests without a handover or a change of the window, where averages of
  // different phases arrive far enough apart for the mean to have settled.
  localparam int MeanShift = 15;
  localparam int TrimFracBits = 15;
  localparam int ProportionalGain = 8;  // duty LSB per current LSB
  localparam int TrimLatency = 4;  // clocks from an average to phase_duty

  bit     trim_check_on = 1'b0;
  bit     model_have           [NumPhases];
  int     model_avg            [NumPhases];
  longint model_acc            [NumPhases];
  int     model_trim           [NumPhases];
  int     model_trim_next      [NumPhases];
  int     model_trim_wait      [NumPhases];
  int     trims_checked = 0;

  function automatic int mean_recip(int n);
    int table_k[8] = '{32768, 16384, 10923, 8192, 6554, 5461, 4681, 4096};
    return table_k[n-1];
  endfunction

  function automatic longint clamp(longint value, longint limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  function automatic int model_trim_update(int p, int average);
    longint sum;
    int     n;
    longint mean;
    longint error;
    longint limit;
    sum = 0;
    n   = 0;
    for (int q = 0; q < NumPhases; q++) begin
      if (active[q] && model_have[q]) begin
        sum += model_avg[q];
        n++;
      end
    end
    if (!model_have[p] || n == 0) return model_trim[p];
    mean = clamp((sum * mean_recip(n) + (1 << (MeanShift - 1))) >>> MeanShift, 1023);
    if (mean < -1024) mean = -1024;
    error = mean - average;
    limit = longint'(cfg.bal_trim_max);
    model_acc[p] = clamp(model_acc[p] + (error <<< (TrimFracBits - int'(cfg.bal_shift))),
                         limit <<< TrimFracBits);
    return int'(clamp((model_acc[p] >>> TrimFracBits) + ProportionalGain * error, limit));
  endfunction

  always @(posedge clk) begin
    if (rst_n && trim_check_on) begin
      for (int p = 0; p < NumPhases; p++) begin
        if (!active[p]) begin
          model_have[p] = 0;
          model_acc[p] = 0;
          model_trim[p] = 0;
          model_trim_wait[p] = 0;
        end else if (!run) begin
          // Run low clears the trims one clock later, and the duty follows a clock after that.
          model_have[p] = 0;
          model_acc[p]  = 0;
          if (model_trim_wait[p] > 2 || (model_trim_wait[p] == 0 && model_trim[p] != 0)) begin
            model_trim_next[p] = 0;
            model_trim_wait[p] = 2;
          end else if (model_trim_wait[p] > 0) begin
            model_trim_next[p] = 0;
            model_trim_wait[p]--;
            if (model_trim_wait[p] == 0) model_trim[p] = 0;
          end
        end else if (model_trim_wait[p] > 0) begin
          model_trim_wait[p]--;
          if (model_trim_wait[p] == 0) model_trim[p] = model_trim_next[p];
        end
        if (model_trim_wait[p] == 0 && active[p]) begin
          int want;
          want = int'(duty_last) + model_trim[p];
          if (want < 0) want = 0;
          if (want > 65535) want = 65535;
          if (int'(phase_duty[p]) != want) begin
            $error("phase %0d: duty %0d, model %0d (trim %0d)", p, phase_duty[p], want,
                   model_trim[p]);
            errors++;
          end
          trims_checked++;
        end
      end
      if (run && dut.avg_valid_clean && active[dut.avg_phase]) begin
        int p;
        p = int'(dut.avg_phase);
        model_trim_next[p] = model_trim_update(p, int'(dut.avg_fresh));
        model_trim_wait[p] = TrimLatency;
        model_avg[p] = int'(dut.avg_fresh);
        model_have[p] = 1;
      end
    end
  end

  // GATE-OFF CHECK
  // A phase that stops switching outside a run-low or fast add must be near
  // zero. A phase without valid samples can only leave on the handover timeout,
  // so its current is recorded instead.
  int gate_offs = 0;
  real blind_gate_off = 0.0;
  logic run_last = 1'b0;
  phase_mask_t active_last = '0;
  real worst_gate_off = 0.0;
  always @(posedge clk) begin
    run_last <= run;
    active_last <= active;
    if (rst_n && run && run_last) begin
      for (int p = 0; p < NumPhases; p++) begin
        if (active_last[p] && !active[p]) begin
          real residual;
          residual = current[p] < 0 ? -current[p] : current[p];
          gate_offs++;
          if (blind[p]) begin
            blind_gate_off = current[p];
            continue;
          end
          if (residual > worst_gate_off) worst_gate_off = residual;
          if (residual > real'(cfg.handover_zero) + 8.0) begin
            $error("phase %0d gated off at %0.1f current LSB", p, current[p]);
            errors++;
          end
        end
      end
    end
  end

  // HANDOVER LENGTH
  // Counted wraps are those with no event open, the gate-off wrap included.
  int handover_start = 0;
  int handover_longest = 0;
  int handovers = 0;
  int handover_wraps = 0;
  int handover_counted[$];
  always @(posedge clk) begin
    if (dut.leaving != '0 && handover_start == 0) handover_start <= clocks;
    if (dut.leaving != '0 && wrap && !event_open) handover_wraps <= handover_wraps + 1;
    if (dut.leaving == '0 && handover_start != 0) begin
      handover_start <= 0;
      handovers++;
      handover_counted.push_back(handover_wraps);
      handover_wraps <= 0;
      if (clocks - handover_start > handover_longest) handover_longest = clocks - handover_start;
    end
  end

  // HELPERS
  task automatic wait_cycles(int n);
    repeat (n * Period) @(posedge clk);
  endtask

  task automatic do_commit();
    @(negedge clk);
    commit = 1'b1;
    @(negedge clk);
    commit = 1'b0;
  endtask

  task automatic check(bit ok, string what);
    if (!ok) begin
      $error("%s", what);
      errors++;
    end
  endtask

  function automatic real imbalance();
    real mean;
    real worst;
    int  n;
    mean = 0.0;
    n = 0;
    for (int p = 0; p < NumPhases; p++) begin
      if (active[p]) begin
        mean += current[p];
        n++;
      end
    end
    mean /= n;
    worst = 0.0;
    for (int p = 0; p < NumPhases; p++) begin
      if (active[p] && current[p] - mean > worst) worst = current[p] - mean;
      if (active[p] && mean - current[p] > worst) worst = mean - current[p];
    end
    return worst;
  endfunction

  function automatic bit balanced(real tolerance);
    return imbalance() <= tolerance;
  endfunction

  function automatic phase_mask_t mask_of(int base, int count);
    phase_mask_t m;
    m = '0;
    for (int j = 0; j < count; j++) m[(base+j)%NumPhases] = 1'b1;
    return m;
  endfunction

  // TESTS
  task automatic test_reset_run();
    check(active == '1 && n_active == 8 && n_slots == 8, "reset set is not phases 0..7");
    cfg_core.phases = 4'd5;
    do_commit();
    repeat (4) @(negedge clk);
    check(active == mask_of(0, 5) && n_slots == 5, "run-low set does not follow the commit");
    for (int p = 0; p < 5; p++) check(slot[p] == phase_idx_t'(p), "slot not canonical");
    run = 1'b1;
    for (int p = 0; p < NumPhases; p++) offset[p] = (p % 2) ? 40.0 : -40.0;
    load = 500.0;
    trim_check_on = 1'b1;
    wait_cycles(200);
    check(dut.u_balance.trim != '0, "no trim after 200 cycles of imbalance");
    run = 1'b0;
    repeat (4) @(negedge clk);
    check(dut.u_balance.trim == '0, "trims not cleared with run low");
    for (int p = 0; p < NumPhases; p++) check(phase_duty[p] == duty, "run-low duty differs");
  endtask

  task automatic test_balance();
    real worst;
    cfg_core.phases = 4'd4;
    do_commit();
    offset[0] = 60.0;
    offset[1] = -40.0;
    offset[2] = 20.0;
    offset[3] = -40.0;
    load = 400.0;
    trim_check_on = 1'b1;
    repeat (2) @(negedge clk);
    run = 1'b1;
    wait_cycles(3);
    $display("imbalance %0.2f LSB after 3 cycles", imbalance());
    check(!balanced(20.0), "model starts balanced, test is void");
    wait_cycles(40);
    check(balanced(8.0), "currents not within 8 LSB after 43 cycles");
    worst = 0.0;
    repeat (600) begin
      wait_cycles(1);
      if (imbalance() > worst) worst = imbalance();
    end
    $display("worst imbalance %0.2f LSB over 600 cycles", worst);
    check(worst < 3.0, $sformatf("imbalance reached %0.2f LSB after settling", worst));
    check(trims_checked > 1000, $sformatf("only %0d trims checked", trims_checked));
  endtask

  // Each active phase's deviation is N times its mean less the sum of the
  // means. The balance trims are held at zero so the phases stand still, and
  // the sample noise and the ripple's rounding leave 2 LSB a phase.
  task automatic check_deviations(string when);
    int total;
    real expected;
    real sum;
    sum = 0.0;
    total = 0;
    for (int p = 0; p < NumPhases; p++) if (active[p]) sum += current[p];
    for (int p = 0; p < NumPhases; p++) begin
      if (!active[p]) begin
        check(deviation[p] == '0, $sformatf("%s: idle phase %0d deviation %0d", when, p,
                                            deviation[p]));
        continue;
      end
      expected = n_active * current[p] - sum;
      total += int'(deviation[p]);
      check(deviation[p] > expected - 4.0 * n_active && deviation[p] < expected + 4.0 * n_active,
            $sformatf("%s: phase %0d deviation %0d, model %0.1f", when, p, deviation[p], expected));
    end
    check(total == 0, $sformatf("%s: deviations sum to %0d", when, total));
  endtask

  task automatic test_deviation();
    isum_val_t [NumPhases-1:0] frozen;
    cfg_core.phases = 4'd4;
    cfg.bal_trim_max = '0;
    do_commit();
    offset[0] = 60.0;
    offset[1] = -40.0;
    offset[2] = 20.0;
    offset[3] = -40.0;
    load = 400.0;
    repeat (2) @(negedge clk);
    check(deviation == '0, "deviations before run");
    run = 1'b1;
    wait_cycles(6);
    @(negedge clk);
    $display("deviations %0d %0d %0d %0d", deviation[0], deviation[1], deviation[2],
             deviation[3]);
    check(deviation[0] > 200 && deviation[1] < -120, "deviations do not show the offsets");
    check_deviations("after 6 cycles");

    // frozen through an event and kept until whole windows follow it
    @(negedge clk);
    event_open = 1'b1;
    frozen = deviation;
    for (int c = 0; c < 3 * Period; c++) begin
      @(negedge clk);
      check(deviation == frozen, "deviations move in an event");
    end
    current[0] = current[0] - 100.0;
    current[2] = current[2] + 100.0;
    event_open = 1'b0;
    @(negedge clk);
    check(deviation == frozen, "deviations move at the close");
    wait_cycles(4);
    @(negedge clk);
    check(deviation != frozen, "deviations never taken again after the event");
    check_deviations("after the event");
    wait_cycles(10);
    @(negedge clk);
    check_deviations("10 cycles later");

    // cleared by run low
    run = 1'b0;
    repeat (4) @(negedge clk);
    check(deviation == '0, "deviations kept with run low");
  endtask

  task automatic test_rotate();
    int rotations;
    phase_mask_t prev;
    cfg_core.phases = 4'd3;
    cfg.rotate_cycles = 16'd40;
    cfg.handover_cycles = 8'd16;
    do_commit();
    load = 300.0;
    run = 1'b1;
    rotations = 0;
    repeat (2) @(negedge clk);
    prev = active;
    repeat (700 * Period) begin
      @(negedge clk);
      if (active != prev && $countones(active) == 3) begin
        check(active == {prev[NumPhases-2:0], prev[NumPhases-1]},
              "rotation did not advance by one");
        rotations++;
        prev = active;
        $display("rotation %0d done at cycle %0d", rotations, clocks / Period);
      end
    end
    check(rotations >= 4, $sformatf("only %0d rotations in 700 cycles", rotations));
  endtask

  task automatic test_shed_add();
    cfg_core.mode = ModeLinearShed;
    cfg_core.phases = 4'd6;
    cfg_core.phases_min = 4'd2;
    cfg.shed_dwell = 12'd16;
    cfg.handover_cycles = 8'd8;
    do_commit();
    load = 150.0;
    run  = 1'b1;
    wait_cycles(900);
    check(n_active == 2 && active == mask_of(0, 2), $sformatf("shed stopped at %0d", n_active));
    load = 1200.0;
    wait_cycles(150);
    check(n_active == 6, $sformatf("add stopped at %0d", n_active));
    load = 100.0;
    wait_cycles(900);
    check(n_active == 2, $sformatf("second shed stopped at %0d", n_active));
    @(negedge clk);
    oc = 8'b0000_0010;
    @(negedge clk);
    oc = '0;
    check(n_active == 6 && active == mask_of(0, 6), "OC did not add every enabled phase");
  endtask

  task automatic test_commit_hold();
    cfg_core.phases = 4'd8;
    do_commit();
    load = 1600.0;
    run  = 1'b1;
    wait_cycles(100);
    event_open = 1'b1;
    cfg_core.phases = 4'd6;
    do_commit();
    wait_cycles(20);
    check(n_active == 8 && dut.leaving == '0, "count changed while an event was open");
    event_open = 1'b0;
    wait_cycles(2);
    check(dut.leaving == 8'h80, "handover of phase 7 did not start after the event");
    wait_cycles(900);
    check(active == mask_of(0, 6) && n_slots == 6, "commit to 6 phases did not finish");
    cfg_core.phases = 4'd8;
    do_commit();
    repeat (3) @(negedge clk);
    check(active == '1 && n_slots == 8, "raising commit not applied at once");
  endtask

  // Rotations at four phases with an event opened during each drain and
  // closed at a different point of the period each time. The window must not
  // change while the event is open, and the leaving phase must drop out 3
  // clocks ahead of the first wrap after the close, or ahead of the next one
  // when the close falls within 4 clocks of that wrap.
  task automatic test_rotate_hold();
    localparam int Trials = 24;
    localparam int Lead = 3;
    localparam int LeadWindow = 5;  // a close this many clocks ahead of a wrap still drops there
    localparam int CloseAhead[12] = '{1, 2, 3, 4, 5, 6, 7, 9, 40, 100, 160, Period};
    phase_mask_t held;
    phase_mask_t leaving;
    int opened;
    int closed_at;
    int close_to_wrap;
    int wraps_before_drop;
    int drops_checked;
    cfg_core.phases = 4'd4;
    cfg.rotate_cycles = 16'd8;
    cfg.handover_cycles = 8'd16;
    do_commit();
    load = 300.0;
    run = 1'b1;
    drops_checked = 0;
    for (int trial = 0; trial < Trials; trial++) begin
      @(negedge clk);
      while (!dut.u_set.drain_q) @(negedge clk);
      repeat ((trial * 3) % 13) @(negedge clk);
      check(dut.u_set.drain_q, $sformatf("trial %0d: drain over before the event", trial));

      // event, with the window checked from its second clock on
      event_open = 1'b1;
      @(negedge clk);
      held    = active;
      leaving = dut.leaving;
      opened  = 1;
      while (opened < (1 + trial % 3) * Period || Period - master != CloseAhead[trial%12]) begin
        @(negedge clk);
        opened++;
        check(active == held, $sformatf("trial %0d: window 0x%02h became 0x%02h in event clock %0d",
                                        trial, held, active, opened));
      end

      // close, then the drop
      event_open = 1'b0;
      closed_at = clocks;
      close_to_wrap = Period - master;
      wraps_before_drop = 0;
      while ($countones(active) != 4) begin
        @(negedge clk);
        if (wrap) wraps_before_drop++;
      end
      check(active == (held & ~leaving) && $countones(held) == 5, $sformatf(
            "trial %0d: rotation ended with 0x%02h from 0x%02h, leaving 0x%02h", trial, active,
            held, leaving));
      check(master == Period - Lead, $sformatf("trial %0d: drop %0d clocks ahead of the wrap", trial,
                                               Period - master));
      check(wraps_before_drop == (close_to_wrap >= LeadWindow ? 0 : 1),
            $sformatf("trial %0d: close %0d clocks ahead of a wrap, drop after %0d more wraps",
                      trial, close_to_wrap, wraps_before_drop));
      drops_checked++;
      $display("trial %0d: event of %0d clocks, close %0d clocks ahead of a wrap, drop %0d later",
               trial, opened, close_to_wrap, clocks - closed_at);
    end
    check(drops_checked == Trials, "not every trial ended in a drop");
  endtask

  // A commit from 8 to 6 phases at about 19 A each, with a ripple of plus or
  // minus 40 LSB and the dead-time step in the current model. Both leaving
  // phases must cross the step and end in the zero band, not on the timeout.
  task automatic test_handover_dead();
    localparam int Limit = 32 + 40;  // ramp plus settling, in counted wraps
    cfg_core.phases = 4'd8;
    do_commit();
    ripple_scale = 4;
    dead_time = 1'b1;
    load = 1600.0;
    run = 1'b1;
    wait_cycles(100);
    cfg_core.phases = 4'd6;
    do_commit();
    wait_cycles(2 * Limit + 20);
    check(active == mask_of(0, 6) && n_slots == 6, "commit to 6 phases did not finish");
    check(handover_counted.size() == 2, $sformatf(
          "%0d handovers, expected 2", handover_counted.size()));
    foreach (handover_counted[i]) begin
      $display("handover %0d: %0d counted wraps", i, handover_counted[i]);
      check(handover_counted[i] <= Limit, $sformatf(
            "handover %0d took %0d wraps, limit %0d", i, handover_counted[i], Limit));
    end
    check(gate_offs == 2, $sformatf("%0d gate-offs, expected 2", gate_offs));
  endtask

  // Phase 7 has no valid sample once its handover starts, so no average can
  // end it. It must be gated off on the timeout, with an event in between that
  // holds the count.
  task automatic test_handover_timeout();
    localparam int Ramp = 32;
    localparam int Overrun = 128;
    localparam int EventCycles = 20;
    cfg_core.phases = 4'd8;
    do_commit();
    load = 1600.0;
    run  = 1'b1;
    wait_cycles(100);
    cfg_core.phases = 4'd7;
    do_commit();
    wait (dut.leaving != '0);
    blind = 8'h80;
    wait_cycles(60);
    event_open = 1'b1;
    wait_cycles(EventCycles);
    event_open = 1'b0;
    wait_cycles(Ramp + Overrun - 60 + 10);
    check(active == mask_of(0, 7), "phase 7 still active after the timeout");
    check(handover_counted.size() == 1, "no handover ended");
    if (handover_counted.size() == 1) begin
      $display("timeout after %0d counted wraps, phase 7 gated off at %0.1f current LSB",
               handover_counted[0], blind_gate_off);
      check(handover_counted[0] == Ramp + Overrun + 1, $sformatf(
            "timeout after %0d counted wraps, expected %0d", handover_counted[0], Ramp + Overrun + 1
            ));
    end
    blind = '0;
  endtask

  // MAIN
  string test_name;
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "pm_balance";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg_core = '{mode: ModeLinear, phases: 4'd8, phases_min: 4'd1};
    cfg = '{
        rotate_cycles: 16'd0,
        bal_shift: 4'd6,
        bal_trim_max: 11'h200,
        add_thresh: 15'd213,
        shed_thresh: 15'd85,
        add_dwell: 12'd4,
        shed_dwell: 12'd64,
        handover_cycles: 8'd32,
        handover_zero: 8'd16
    };
    commit = 1'b0;
    run = 1'b0;
    duty = 16'd5461;
    duty_update = 1'b0;
    oc = '0;
    event_open = 1'b0;
    last_active = '0;
    last_n_slots = '0;
    for (int p = 0; p < NumPhases; p++) last_slot[p] = '0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    case (test_name)
      "pm_reset_run": test_reset_run();
      "pm_balance":   test_balance();
      "pm_rotate":    test_rotate();
      "pm_rotate_hold": test_rotate_hold();
      "pm_shed_add":  test_shed_add();
      "pm_commit_hold": test_commit_hold();
      "pm_handover_dead": test_handover_dead();
      "pm_handover_timeout": test_handover_timeout();
      "pm_deviation": test_deviation();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    check(averages_checked > 50, $sformatf("only %0d cycle averages checked", averages_checked));
    $display("averages checked %0d, trims checked %0d, gate-offs %0d, worst residual %0.1f LSB",
             averages_checked, trims_checked, gate_offs, worst_gate_off);
    $display("%0d handovers, longest %0d cycles", handovers, handover_longest / Period);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
