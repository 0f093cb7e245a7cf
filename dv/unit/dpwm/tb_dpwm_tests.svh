// Tests of tb_dpwm, included inside the module.

  // PERIODS AND SLOT SPACING
  task automatic test_period();
    int requests[$];
    int count;

    requests = '{167, 168, 169, 200, 250, 251, 333, 334, 400, 499, 500, 555, 600, 665, 666, 667,
                 100, 1000};
    repeat (6) requests.push_back(random_range(167, 667));
    count = requests.size();
    cfg.dither_en = 1'b0;

    for (int i = 0; i < count + NumPhases; i++) begin
      int requested;
      int slots;
      int rotation;
      int period;
      int dead;
      int window_end;

      requested = (i < count) ? requests[i] : 333;
      slots     = (i < count) ? 1 + i % NumPhases : i - count + 1;
      rotation  = random_range(0, NumPhases - 1);
      period    = clamp_period(requested);
      dead      = at_least_one(int'(cfg.dead_lh));

      cfg.period = period_t'(requested);
      n_slots    = phase_cnt_t'(slots);
      for (int p = 0; p < NumPhases; p++) begin
        slot[p]   = phase_idx_t'((p + rotation) % NumPhases);
        active[p] = ((p + rotation) % NumPhases) < slots;
        duty[p]   = duty_t'(random_range('h1800, 'hA000));
      end
      // the first cycle in force follows a transitional one
      wait_wraps(3);
      clear_logs();
      step(3 * period + 2);
      window_end = cycle;

      if (wrap_log.size() < 3) fail("fewer than three wraps in three periods");
      for (int w = 1; w < wrap_log.size(); w++) begin
        if (wrap_log[w] - wrap_log[w-1] != period) begin
          fail($sformatf("period %0d: wraps %0d apart", period, wrap_log[w] - wrap_log[w-1]));
        end
      end

      for (int p = 0; p < NumPhases; p++) begin
        int offset;
        int ticks;
        offset = expected_offset(int'(slot[p]), period, slots);
        ticks  = plain_ticks(int'(duty[p]), period);
        for (int w = 0; w + 1 < wrap_log.size(); w++) begin
          int found;
          found = 0;
          for (int j = 0; j < cstart_log[p].size(); j++) begin
            if (cstart_log[p][j] >= wrap_log[w] && cstart_log[p][j] < wrap_log[w+1]) begin
              found++;
              if (cstart_log[p][j] != wrap_log[w] + offset) begin
                fail($sformatf("period %0d slots %0d phase %0d: start %0d after wrap, expected %0d",
                               period, slots, p, cstart_log[p][j] - wrap_log[w], offset));
              end
            end
          end
          if (found != int'(active[p])) begin
            fail($sformatf("phase %0d: %0d carrier starts in one cycle", p, found));
          end
        end

        for (int j = 0; j < cstart_log[p].size(); j++) begin
          int start;
          bit rise_seen;
          bit fall_seen;
          start = cstart_log[p][j];
          if (!active[p] || start + ticks + 1 >= window_end) continue;
          rise_seen = 0;
          fall_seen = 0;
          for (int k = 0; k < high_rise_log[p].size(); k++) rise_seen |= high_rise_log[p][k] == start + 1 + dead;
          for (int k = 0; k < high_fall_log[p].size(); k++) fall_seen |= high_fall_log[p][k] == start + ticks + 1;
          if (!rise_seen || !fall_seen) begin
            fail($sformatf("period %0d phase %0d: pulse of %0d ticks not at start %0d", period, p,
                           ticks, start));
          end
        end

        if (!active[p] && (high_rise_log[p].size() != 0 || low_rise_log[p].size() != 0)) begin
          fail($sformatf("inactive phase %0d switched", p));
        end
      end
    end
  endtask

  // DITHER
  // Summed width of the first whole high-side pulses of a phase
  function automatic int sum_of_pulses(int phase, int pulses);
    int total;
    int taken;
    int rise_index;
    total = 0;
    taken = 0;
    rise_index = 0;
    while (taken < pulses && rise_index < high_rise_log[phase].size()) begin
      int rise;
      int fall;
      rise = high_rise_log[phase][rise_index];
      fall = -1;
      for (int k = 0; k < high_fall_log[phase].size(); k++) begin
        if (fall < 0 && high_fall_log[phase][k] > rise) fall = high_fall_log[phase][k];
      end
      if (fall < 0) break;
      total += fall - rise;
      taken++;
      rise_index++;
    end
    if (taken < pulses) fail($sformatf("phase %0d: only %0d whole pulses", phase, taken));
    return total;
  endfunction

  task automatic test_dither();
    int period;
    int dead;
    int on_time [NumPhases];

    period      = random_range(200, 667);
    cfg.period  = period_t'(period);
    cfg.min_on  = 5;
    dead        = at_least_one(int'(cfg.dead_lh));

    for (int pass = 0; pass < 3; pass++) begin
      cfg.dither_en = pass != 2;
      for (int p = 0; p < NumPhases; p++) begin
        int wanted;
        int value;
        wanted = (pass == 1) ? p + NumPhases : p;
        value  = random_range('h3000, 'h6000);
        while (((value * period / 4096) % 16) != wanted) value++;
        duty[p]    = duty_t'(value);
        on_time[p] = value * period / 4096;
      end
      wait_wraps(2);
      step(period);
      clear_logs();
      step(18 * period);

      for (int p = 0; p < NumPhases; p++) begin
        int    total;
        int    expected;
        real   mean;
        real   exact;
        total = sum_of_pulses(p, 16) + 16 * dead;
        if (cfg.dither_en) begin
          expected = on_time[p];
        end else begin
          expected = 16 * (on_time[p] / 16);
        end
        if (total != expected) begin
          fail($sformatf("phase %0d dither %0d: 16 pulses sum to %0d ticks, expected %0d", p,
                         cfg.dither_en, total, expected));
        end
        mean  = real'(total) / 16.0;
        exact = real'(duty[p]) * real'(period) / 65536.0;
        if (cfg.dither_en && (mean > exact || exact - mean >= 1.0 / 16.0)) begin
          fail($sformatf("phase %0d: mean on-time %f against %f", p, mean, exact));
        end
      end
    end
  endtask

  // HOLD DITHER
  // A hold of many cycles keeps the dithered mean of the modulator at its
  // duty, so 16 hold pulses sum to the on-time with its fraction.
  task automatic test_hold_dither();
    int period;
    int dead;
    int hold_time;
    int value;

    period     = random_range(167, 400);
    cfg.period = period_t'(period);
    cfg.min_on = 5;
    dead       = at_least_one(int'(cfg.dead_lh));
    for (int p = 0; p < NumPhases; p++) duty[p] = duty_t'(random_range('h3000, 'h6000));

    for (int pass = 0; pass < 3; pass++) begin
      cfg.dither_en = pass != 2;
      value = random_range('h3000, 'h6000);
      while (((value * period / 4096) % 16) != (pass == 1 ? 15 : 8)) value++;
      hold_time = value * period / 4096;
      wait_wraps(2);
      pulse_load(1'b1, 0, 20 * period, 0, value);
      step(period);
      clear_logs();
      step(18 * period);
      if (!dut_busy) fail("hold ended early");

      for (int p = 0; p < NumPhases; p++) begin
        int total;
        int expected;
        total    = sum_of_pulses(p, 16) + 16 * dead;
        expected = cfg.dither_en ? hold_time : 16 * (hold_time / 16);
        if (total != expected) begin
          fail($sformatf("phase %0d dither %0d: 16 hold pulses sum to %0d ticks, expected %0d", p,
                         cfg.dither_en, total, expected));
        end
      end
      wait_idle();
    end
  endtask

  // DITHER AFTER A RESTART
  // Runs of uneven length leave the accumulators at different values when run
  // falls. Every restart must then dither from zero, as after reset. The first
  // pulse of a restart follows no low side, so its width is left out.
  task automatic test_dither_restart();
    int period;
    int dead;
    int whole[NumPhases];
    int fraction[NumPhases];

    period      = random_range(200, 667);
    cfg.period  = period_t'(period);
    cfg.min_on  = 5;
    dead        = at_least_one(int'(cfg.dead_lh));
    for (int p = 0; p < NumPhases; p++) begin
      int value;
      value = random_range('h3000, 'h6000);
      while (((value * period / 4096) % 16) != 2 * p + 1) value++;
      duty[p]     = duty_t'(value);
      whole[p]    = (value * period / 4096) / 16;
      fraction[p] = 2 * p + 1;
    end
    wait_wraps(2);

    for (int restart = 0; restart < 3; restart++) begin
      step(random_range(3, 11) * period + random_range(0, period - 1));
      run = 1'b0;
      step(random_range(1, 3) * period + random_range(0, period - 1));
      clear_logs();
      run = 1'b1;
      step(18 * period);

      for (int p = 0; p < NumPhases; p++) begin
        int accumulator;
        int summed;
        accumulator = fraction[p];
        summed = sum_of_pulses(p, 1);
        for (int k = 2; k <= 16; k++) begin
          int width;
          int expected;
          width = sum_of_pulses(p, k) - summed;
          summed += width;
          accumulator += fraction[p];
          expected = whole[p] + accumulator / 16;
          accumulator %= 16;
          if (width + dead != expected) begin
            fail($sformatf("restart %0d phase %0d pulse %0d: %0d ticks, %0d from a zero accumulator",
                           restart, p, k, width + dead, expected));
          end
        end
      end
    end
  endtask

  // DEAD TIMES
  task automatic test_dead();
    int pairs[$];

    pairs = '{0, 0, 1, 1, 2, 5, 5, 2, 4, 4, 8, 13, 13, 8, 21, 34, 34, 21, 63, 63, 63, 0, 0, 63};
    repeat (4) begin
      pairs.push_back(random_range(0, 63));
      pairs.push_back(random_range(0, 63));
    end
    for (int p = 0; p < NumPhases; p++) duty[p] = duty_t'(random_range('h6000, 'h9000));

    for (int i = 0; i + 1 < pairs.size(); i += 2) begin
      int high_to_low;
      int low_to_high;
      cfg.dead_hl = DeadW'(pairs[i]);
      cfg.dead_lh = DeadW'(pairs[i+1]);
      high_to_low = at_least_one(pairs[i]);
      low_to_high = at_least_one(pairs[i+1]);
      step(333);
      clear_logs();
      step(2 * 333 + 10);

      for (int p = 0; p < NumPhases; p++) begin
        int edges;
        edges = 0;
        for (int j = 0; j < high_fall_log[p].size(); j++) begin
          int fall;
          int rise;
          fall = high_fall_log[p][j];
          rise = -1;
          for (int k = 0; k < low_rise_log[p].size(); k++) begin
            if (rise < 0 && low_rise_log[p][k] > fall) rise = low_rise_log[p][k];
          end
          if (rise < 0) continue;
          edges++;
          if (rise - fall != high_to_low) begin
            fail($sformatf("phase %0d: high to low gap %0d, dead time %0d", p, rise - fall,
                           pairs[i]));
          end
        end
        for (int j = 0; j < low_fall_log[p].size(); j++) begin
          int fall;
          int rise;
          fall = low_fall_log[p][j];
          rise = -1;
          for (int k = 0; k < high_rise_log[p].size(); k++) begin
            if (rise < 0 && high_rise_log[p][k] > fall) rise = high_rise_log[p][k];
          end
          if (rise < 0) continue;
          edges++;
          if (rise - fall != low_to_high) begin
            fail($sformatf("phase %0d: low to high gap %0d, dead time %0d", p, rise - fall,
                           pairs[i+1]));
          end
        end
        if (edges < 2) fail($sformatf("phase %0d: no edges measured", p));
      end
    end
  endtask

  // DEAD-TIME COMPENSATION AGAINST THE PHASE CURRENT
  // Every phase carries the same current, stepped one LSB at a time through the
  // valley's and then the peak's zero. The compensation is read from the width
  // of each high-side pulse and held against the ticks in which a current
  // rising at the up slope stays below zero.
  function automatic int ideal_edge(real below_zero, real up_slope, int dead);
    int ticks;
    if (below_zero <= 0.0) return 0;
    ticks = int'($floor(below_zero / up_slope + 0.5));
    return ticks > at_least_one(dead) ? at_least_one(dead) : ticks;
  endfunction

  task automatic comp_sweep(int up_code, int dead_hl, int dead_lh);
    int  full_ticks;
    int  half;
    int  previous[NumPhases];
    real up_slope;

    cfg.dead_hl = DeadW'(dead_hl);
    cfg.dead_lh = DeadW'(dead_lh);
    slope_up    = slope_t'(up_code);
    up_slope    = real'(up_code) / 4096.0;
    full_ticks  = plain_ticks('h4000, 333);
    half        = int'(slope_down) * (333 - int'(duty_ff) * 333 / 65536) / 8192;
    for (int p = 0; p < NumPhases; p++) previous[p] = -1;

    for (int amps = half + 4; amps >= -half - int'(up_slope * dead_hl) - 8; amps--) begin
      for (int p = 0; p < NumPhases; p++) iph_avg[p] = ival_t'(amps);
      step(333 + 10);
      clear_logs();
      step(2 * 333 + 10);

      for (int p = 0; p < NumPhases; p++) begin
        int expected;
        int seen;
        int width;
        expected = ideal_edge(real'(half - amps), up_slope, dead_lh)
                 + ideal_edge(real'(-half - amps), up_slope, dead_hl);
        seen = -1;
        for (int j = 0; j < high_rise_log[p].size(); j++) begin
          for (int k = 0; k < high_fall_log[p].size(); k++) begin
            if (seen < 0 && high_fall_log[p][k] > high_rise_log[p][j]) begin
              width = high_fall_log[p][k] - high_rise_log[p][j];
              seen  = full_ticks - at_least_one(dead_lh) - width;
            end
          end
        end
        if (seen < 0) begin
          fail($sformatf("phase %0d at %0d LSB: no pulse measured", p, amps));
          continue;
        end
        if (seen > expected + 1 || seen < expected - 1) begin
          fail($sformatf("phase %0d at %0d LSB: %0d ticks compensated, %0d expected", p, amps,
                         seen, expected));
        end
        if (previous[p] >= 0 && seen - previous[p] > int'($ceil(1.0 / up_slope)) + 1) begin
          fail($sformatf("phase %0d at %0d LSB: compensation steps from %0d to %0d ticks", p,
                         amps, previous[p], seen));
        end
        previous[p] = seen;
      end
    end
  endtask

  // A compensated pulse against the minimum on-time. Pulses are counted and
  // measured over eight periods of phase 0.
  task automatic comp_skip(int on_ticks, int amps, int expect_pulses, int expect_width,
                           int other_width = -1);
    int widths[$];
    for (int p = 0; p < NumPhases; p++) begin
      duty[p]    = duty_t'((on_ticks * 65536 + 65535) / 333);
      iph_avg[p] = ival_t'(amps);
    end
    step(3 * 333);
    clear_logs();
    step(8 * 333);
    for (int j = 0; j < high_rise_log[0].size(); j++) begin
      for (int k = 0; k < high_fall_log[0].size(); k++) begin
        if (high_fall_log[0][k] > high_rise_log[0][j]) begin
          widths.push_back(high_fall_log[0][k] - high_rise_log[0][j]);
          break;
        end
      end
    end
    if (widths.size() < expect_pulses - 1 || widths.size() > expect_pulses + 1) begin
      fail($sformatf("on-time %0d at %0d LSB: %0d pulses in 8 periods, %0d expected", on_ticks,
                     amps, widths.size(), expect_pulses));
    end
    foreach (widths[j]) begin
      if (widths[j] != expect_width && widths[j] != other_width) begin
        fail($sformatf("on-time %0d at %0d LSB: pulse of %0d ticks, %0d expected", on_ticks, amps,
                       widths[j], expect_width));
      end
    end
  endtask

  task automatic test_dead_comp();
    watchdog_limit = 900000;
    cfg.dither_en = 1'b0;
    for (int p = 0; p < NumPhases; p++) duty[p] = duty_t'('h4000);
    comp_sweep('h2EEF, 8, 12);
    comp_sweep('h0A00, 4, 4);
    comp_sweep('h2EEF, 0, 0);

    // Both edges fully compensated: 8 ticks. The guard's shortest pulse is
    // min_on from a rise dead_lh into the cycle, an on-time of 34. A short
    // on-time is carried whole and compensated once, in the pulse that starts.
    // An on-time of 34 is started at 34 instead of 26 and owes the 8 ticks, so
    // the next start skips and the one after it takes 60 less 8.
    cfg.dead_hl = 4;
    cfg.dead_lh = 4;
    cfg.min_on  = 30;
    comp_skip(34, -100, 5, 30, 48);
    comp_skip(20, -100, 4, 30);
    comp_skip(20, 200, 4, 40 - 4);
    comp_skip(24, -100, 4, 48 - 8 - 4);
  endtask

  // COMPENSATION FROM AN ADVANCED SAMPLE
  // In a hold each phase gets one sample a period, strobed 60 or 200 ticks
  // before its carrier start and seen 12 clocks later, while the cycle average
  // holds the same value, as the phase manager gives it during an override.
  // The compensation read from each hold pulse must follow the valley that the
  // sample reaches along the down slope, not the sample taken as the mean.
  localparam int SampleLatency = 12;

  task automatic test_dead_comp_sample();
    int  period;
    int  hold_ticks;
    int  half;
    int  ages   [NumPhases];
    int  below  [NumPhases];
    int  amps   [NumPhases];
    int  carrier[NumPhases];
    int  pending[NumPhases];
    ts_t strobe [NumPhases];
    real up_slope;
    real down_slope;

    period        = 333;
    hold_ticks    = 40;
    cfg.period    = period_t'(period);
    cfg.dither_en = 1'b0;
    cfg.dead_hl   = 6;
    cfg.dead_lh   = 6;
    cfg.min_on    = 5;
    cfg.min_off   = 5;
    up_slope      = real'(slope_up) / 4096.0;
    down_slope    = real'(slope_down) / 4096.0;
    half          = int'(slope_down) * (period - int'(duty_ff) * period / 65536) / 8192;
    below         = '{18, 9, 4, -2, 15, 7, 2, -5};
    for (int p = 0; p < NumPhases; p++) begin
      ages[p]    = p < NumPhases / 2 ? 60 : 200;
      amps[p]    = int'($floor(down_slope * real'(ages[p]) + 0.5)) - below[p];
      carrier[p] = -1;
      pending[p] = 0;
      iph_avg[p] = ival_t'(200);
    end
    wait_wraps(2);

    pulse_load(1'b0, 0, 14 * period, 240, (hold_ticks * 16 * 4096 + period - 1) / period);
    for (int cycle_in = 0; dut_busy; cycle_in++) begin
      for (int p = 0; p < NumPhases; p++) begin
        carrier[p] = dut_cstart[p] ? 0 : (carrier[p] < 0 ? -1 : carrier[p] + 1);
        iph[p] = '0;
        if (pending[p] > 0) begin
          pending[p]--;
          if (pending[p] == 0) begin
            iph[p].beat = 1'b1;
            iph[p].ok   = 1'b1;
            iph[p].amps = ival_t'(amps[p]);
            iph[p].ts   = strobe[p];
            iph_avg[p]  = ival_t'(amps[p]);
          end
        end
        if (carrier[p] == period - ages[p]) begin
          strobe[p]  = now;
          pending[p] = SampleLatency;
        end
      end
      if (cycle_in == 240 + 2 * period) clear_logs();
      step();
    end
    iph = '0;

    for (int p = 0; p < NumPhases; p++) begin
      int  seen;
      int  expected;
      int  pulses;
      real valley_below;
      valley_below = down_slope * real'(ages[p]) - real'(amps[p]);
      expected = ideal_edge(valley_below, up_slope, int'(cfg.dead_lh))
               + ideal_edge(valley_below - 2.0 * real'(half), up_slope, int'(cfg.dead_hl));
      pulses = 0;
      for (int j = 0; j < high_rise_log[p].size(); j++) begin
        for (int k = 0; k < high_fall_log[p].size(); k++) begin
          if (high_fall_log[p][k] > high_rise_log[p][j]) begin
            seen = hold_ticks - at_least_one(int'(cfg.dead_lh))
                 - (high_fall_log[p][k] - high_rise_log[p][j]);
            pulses++;
            if (seen > expected + 1 || seen < expected - 1) begin
              fail($sformatf("phase %0d, sample %0d LSB %0d ticks before its edge: %0d ticks compensated, %0d expected",
                             p, amps[p], ages[p], seen, expected));
            end
            break;
          end
        end
      end
      if (pulses < 8) fail($sformatf("phase %0d: %0d hold pulses measured", p, pulses));
    end
    for (int p = 0; p < NumPhases; p++) iph_avg[p] = ival_t'(200);
    wait_idle();
  endtask

  // RANDOM AND CORRUPTED INPUTS
  int kill_left;
  int cut_left [NumPhases];

  task automatic random_inputs(int percent_scale);
    if (chance(2)) duty[random_range(0, NumPhases - 1)] = duty_t'(chance(10) ? (chance(50) ? 0 : 'hFFFF)
                                                                    : random_range(0, 'hFFFF));
    if (random_range(0, 999) < 5) active = phase_mask_t'(random_range(0, 255));
    if (random_range(0, 999) < 3) run = chance(85);
    if (random_range(0, 999) < 4) low_disable = chance(30);

    if (kill_left > 0) begin
      kill_left--;
      kill = kill_left != 0;
    end else if (random_range(0, 999) < 3 * percent_scale) begin
      kill_left = random_range(1, 80);
      kill = 1'b1;
    end

    for (int p = 0; p < NumPhases; p++) begin
      if (cut_left[p] > 0) begin
        cut_left[p]--;
        oc_cut[p] = cut_left[p] != 0;
      end else if (random_range(0, 999) < 2 * percent_scale) begin
        cut_left[p] = random_range(1, 200);
        oc_cut[p] = 1'b1;
      end
    end

    override_cmd = '0;
    if (random_range(0, 999) < 5) begin
      override_cmd.load       = 1'b1;
      override_cmd.high_first = chance(50);
      override_cmd.t_on       = tick_t'(chance(10) ? random_range(0, 2000) : random_range(0, 300));
      override_cmd.t_hold     = tick_t'(chance(50) ? 0 : random_range(0, 400));
      override_cmd.t_off      = tick_t'(chance(10) ? random_range(0, 2000) : random_range(0, 300));
      override_cmd.hold_duty  = duty_t'(random_range(0, 'hFFFF));
    end
    if (random_range(0, 999) < 2) override_cmd.abort = 1'b1;

    if (random_range(0, 9999) < 10) begin
      cfg.dead_hl   = DeadW'(random_range(0, 63));
      cfg.dead_lh   = DeadW'(random_range(0, 63));
      cfg.min_on    = MinTimeW'(chance(10) ? random_range(0, 255) : random_range(0, 60));
      cfg.min_off   = MinTimeW'(chance(10) ? random_range(0, 255) : random_range(0, 60));
      cfg.dither_en = chance(70);
    end
    if (random_range(0, 9999) < 10) begin
      cfg.period = period_t'(chance(20) ? random_range(0, 1023) : random_range(167, 667));
      n_slots    = phase_cnt_t'(chance(20) ? random_range(0, 15) : random_range(1, 8));
      for (int p = 0; p < NumPhases; p++) slot[p] = phase_idx_t'(random_range(0, 7));
    end

    // phase currents on both sides of the ripple, for the dead-time compensation
    if (random_range(0, 999) < 5) iph_avg[random_range(0, NumPhases - 1)] = ival_t'(random_range(-150, 150));
    for (int p = 0; p < NumPhases; p++) begin
      iph[p] = '0;
      if (chance(10)) begin
        iph[p].beat = 1'b1;
        iph[p].ok   = !chance(10);
        iph[p].amps = ival_t'(random_range(-150, 150));
        iph[p].ts   = now - ts_t'(chance(5) ? random_range(0, 65535) : random_range(0, 40));
      end
    end
    if (random_range(0, 9999) < 10) begin
      cfg.dt_comp_en = chance(80);
      duty_ff        = duty_t'(random_range(0, 'hFFFF));
      slope_up       = slope_t'(chance(10) ? random_range(0, 'h3FFFF) : random_range(0, 'h8000));
      slope_down     = slope_t'(chance(10) ? random_range(0, 'h3FFFF) : random_range(0, 'h1000));
    end
  endtask

  task automatic test_random();
    watchdog_limit = 200000;
    kill_left = 0;
    for (int p = 0; p < NumPhases; p++) cut_left[p] = 0;
    for (int i = 0; i < 120000; i++) begin
      random_inputs(1);
      step();
    end
  endtask

  // GUARD UNDER CORRUPTED REQUESTS
  function automatic gate_t random_request();
    logic [1:0] bits;
    bits = 2'(random_range(0, 3));
    return gate_t'(bits);
  endfunction

  task automatic test_guard_fuzz();
    int burst;
    watchdog_limit = 200000;
    burst = 0;
    for (int i = 0; i < 100000; i++) begin
      if (burst == 0) begin
        burst = random_range(1, 40);
        fuzz_request = random_request();
      end
      burst--;
      if (chance(2)) fuzz_request = random_request();
      if (chance(3)) fuzz_kill = !fuzz_kill && chance(30);
      if (chance(3)) fuzz_cut = !fuzz_cut && chance(40);
      if (chance(2)) fuzz_low_disable = !fuzz_low_disable && chance(40);
      if (random_range(0, 999) < 5) begin
        fuzz_dead_hl = DeadW'(chance(20) ? random_range(0, 63) : random_range(0, 8));
        fuzz_dead_lh = DeadW'(chance(20) ? random_range(0, 63) : random_range(0, 8));
        fuzz_min_on  = MinTimeW'(chance(10) ? random_range(0, 255) : random_range(0, 20));
        fuzz_min_off = MinTimeW'(chance(10) ? random_range(0, 255) : random_range(0, 20));
      end
      if (random_range(0, 999) < 1) begin
        rst_n = 1'b0;
        step();
        rst_n = 1'b1;
      end
      step();
    end
  endtask

  // OVERRIDE AT EVERY CARRIER POSITION
  task automatic check_return(int first_idle, int previous_idle, phase_mask_t low_on_before,
                              int skip_below);
    int expect_rise [NumPhases];
    bit expect_none [NumPhases];
    int next_start [NumPhases];
    int dead;

    dead = at_least_one(int'(cfg.dead_lh));
    for (int p = 0; p < NumPhases; p++) begin
      int since_start;
      int ticks;
      int rest;
      expect_rise[p] = -1;
      expect_none[p] = 0;
      next_start[p]  = -1;
      // a pulse disarmed by the previous return is still disarmed
      if (dut_cstart[p] || last_cstart[p] <= previous_idle) continue;
      since_start = first_idle - last_cstart[p];
      ticks = plain_ticks(int'(duty[p]), int'(cfg.period));
      // a short on-time may have been skipped, carried or stretched
      if (ticks < skip_below + dead + dead + at_least_one(int'(cfg.dead_hl))) continue;
      rest = ticks - since_start;
      if (rest < int'(cfg.min_on)) begin
        expect_none[p] = 1;
      end else if (low_on_before[p] && rest > dead && high_off_run[p] >= int'(cfg.min_off)) begin
        expect_rise[p] = first_idle + 1 + dead;
      end
    end

    step(int'(cfg.period) + 2);
    for (int p = 0; p < NumPhases; p++) begin
      for (int j = 0; j < cstart_log[p].size(); j++) begin
        if (next_start[p] < 0 && cstart_log[p][j] > first_idle) next_start[p] = cstart_log[p][j];
      end
      for (int j = 0; j < high_rise_log[p].size(); j++) begin
        int rise;
        rise = high_rise_log[p][j];
        if (rise <= first_idle || rise > next_start[p]) continue;
        if (expect_none[p]) begin
          fail($sformatf("phase %0d rose at %0d after the override with a short rest", p, rise));
        end
        if (expect_rise[p] >= 0 && rise != expect_rise[p]) begin
          fail($sformatf("phase %0d rose at %0d after the override, expected %0d", p, rise,
                         expect_rise[p]));
        end
        expect_rise[p] = -1;
      end
      if (expect_rise[p] >= 0) begin
        fail($sformatf("phase %0d did not resume its pulse after the override", p));
      end
    end
  endtask

  task automatic test_override();
    int period;
    int first_idle;
    int previous_idle;
    int min_on_before;
    period = 167;
    cfg.period    = period_t'(period);
    cfg.dither_en = 1'b0;
    cfg.min_off   = 3;
    for (int p = 0; p < NumPhases; p++) duty[p] = duty_t'(random_range('h2000, 'hD000));
    wait_wraps(2);
    first_idle = cycle;
    min_on_before = int'(cfg.min_on);

    for (int position = 0; position < period; position++) begin
      bit high_first;
      int t_on;
      int t_hold;
      int t_off;
      int total;
      int mode;
      int busy_cycles;
      phase_mask_t low_on;

      cfg.min_on = MinTimeW'(random_range(0, 30));
      high_first = (position % 2) != 0;
      t_on       = random_range(0, 80);
      t_hold     = chance(50) ? random_range(1, 200) : 0;
      t_off      = random_range(0, 80);
      total      = t_on + t_hold + t_off;
      mode       = random_range(0, 9);
      clear_logs();
      wait_master(position);
      pulse_load(high_first, t_on, t_hold, t_off, random_range(0, 'hFFFF));

      if (mode == 0 && total > 1) begin
        step(random_range(0, total - 2));
        override_cmd.abort = 1'b1;
        step();
        override_cmd = '0;
        if (dut_busy) fail("override still busy after an abort");
      end else if (mode == 1 && total > 1) begin
        step(random_range(0, total - 2));
        pulse_load(!high_first, random_range(0, 60), 0, random_range(0, 60), 0);
      end else begin
        busy_cycles = 0;
        while (dut_busy) begin
          busy_cycles++;
          step();
        end
        if (busy_cycles != total) begin
          fail($sformatf("override of %0d ticks kept busy for %0d", total, busy_cycles));
        end
      end

      wait_idle();
      previous_idle = first_idle;
      first_idle = cycle;
      low_on = dut_pwml;
      check_return(first_idle, previous_idle, low_on,
                   int'(cfg.min_on) > min_on_before ? int'(cfg.min_on) : min_on_before);
      min_on_before = int'(cfg.min_on);
      step(random_range(0, period));
    end
  endtask

  // KILL AT EVERY POINT OF A PULSE
  task automatic test_kill();
    int period;
    int longest;
    period = 167;
    cfg.period = period_t'(period);
    for (int p = 0; p < NumPhases; p++) duty[p] = duty_t'(random_range('h2000, 'h9000));
    duty[0] = duty_t'(16'h9000);
    longest = plain_ticks('h9000, period) + 1;
    wait_wraps(2);

    for (int point = 0; point < longest + 45; point++) begin
      int length;
      int kill_start;
      int min_on;
      int on_count [NumPhases];
      phase_mask_t high_at_start;
      phase_mask_t low_at_start;

      min_on = random_range(0, 40);
      cfg.min_on = MinTimeW'(min_on);
      length = random_range(1, 2 * min_on + 2);
      wait_cstart(0);
      step(point);

      kill = 1'b1;
      kill_start = cycle;
      high_at_start = dut_pwmh;
      low_at_start = dut_pwml;
      // the pin monitor has counted the cycles up to the one before
      for (int p = 0; p < NumPhases; p++) on_count[p] = dut_pwmh[p] ? high_on_run[p] + 1 : 0;
      clear_logs();
      step(length);
      kill = 1'b0;
      step(3);

      for (int p = 0; p < NumPhases; p++) begin
        int due;
        for (int j = 0; j < high_rise_log[p].size(); j++) begin
          if (high_rise_log[p][j] > kill_start && high_rise_log[p][j] <= kill_start + length) begin
            fail($sformatf("phase %0d rose in a kill", p));
          end
        end
        for (int j = 0; j < low_rise_log[p].size(); j++) begin
          if (low_rise_log[p][j] > kill_start && low_rise_log[p][j] <= kill_start + length) begin
            fail($sformatf("phase %0d low rose in a kill", p));
          end
        end
        if (low_at_start[p] && (low_fall_log[p].size() == 0 || low_fall_log[p][0] != kill_start + 1)) begin
          fail($sformatf("phase %0d low side not off in the cycle after the kill", p));
        end
        due = kill_start + 1 + ((min_on > on_count[p]) ? min_on - on_count[p] : 0);
        if (high_at_start[p] && due <= kill_start + length) begin
          if (high_fall_log[p].size() == 0 || high_fall_log[p][0] != due) begin
            fail($sformatf("phase %0d high side on %0d ticks: fall not at %0d", p, on_count[p],
                           due - kill_start));
          end
        end
      end
      step(random_range(0, period));
    end
  endtask

  // RESET BETWEEN CLOCK EDGES
  task automatic test_reset();
    for (int i = 0; i < 40; i++) begin
      for (int j = random_range(50, 600); j > 0; j--) begin
        random_inputs(0);
        step();
      end
      override_cmd = '0;
      override_cmd.abort = 1'b1;
      kill = 1'b0;
      oc_cut = '0;
      run = 1'b1;
      active = '1;
      low_disable = 1'b0;
      duty[0] = duty_t'('h4000);
      step();
      override_cmd = '0;
      for (int j = 0; j < 1500 && dut_pwmh == '0; j++) step();
      if (dut_pwmh == '0) fail("no high side on before the reset");

      repeat (random_range(1, 19)) #0.1;
      rst_n = 1'b0;
      #0.05;
      if (dut_pwmh !== '0 || dut_pwml !== '0) fail("gates not off at once on reset");
      if (dut_busy !== 1'b0) fail("override busy through reset");
      repeat (random_range(2, 120)) #0.1;
      if (dut_pwmh !== '0 || dut_pwml !== '0) fail("gates on during reset");
      @(posedge clk);
      #(PinSettle);
      rst_n = 1'b1;
      kill_left = 0;
      for (int p = 0; p < NumPhases; p++) cut_left[p] = 0;
    end
  endtask

  // COMMITS AT ANY POINT OF THE MASTER CYCLE
  bit          track_en;
  int          track_period;
  int          track_position;
  int          track_captured;
  int          track_offset [NumPhases];
  int          track_expected [NumPhases];
  int          track_wraps;

  always @(negedge clk) begin
    if (track_en && rst_n) begin
      if (dut_wrap) begin
        if (track_position + 1 != track_period) begin
          fail($sformatf("master cycle of %0d, period in force %0d", track_position + 1,
                         track_period));
        end
        track_period = track_captured;
        track_position = 0;
        track_wraps++;
        for (int p = 0; p < NumPhases; p++) track_expected[p] = cycle + track_offset[p];
      end else begin
        track_position++;
      end
      if (track_position == track_period - 4) begin
        int slots;
        track_captured = clamp_period(int'(cfg.period));
        slots = int'(n_slots);
        for (int p = 0; p < NumPhases; p++) begin
          track_offset[p] = expected_offset(int'(slot[p]), track_captured, slots);
        end
      end
      for (int p = 0; p < NumPhases; p++) begin
        if (dut_cstart[p] && cycle != track_expected[p]) begin
          fail($sformatf("phase %0d carrier start %0d cycles after the wrap, expected %0d", p,
                         cycle - track_expected[p] + track_offset[p], track_offset[p]));
        end
      end
    end
  end

  task automatic test_commit();
    cfg.period = period_t'(333);
    wait_wraps(3);
    // tracking starts in a wrap cycle, with everything in force
    track_period   = 333;
    track_captured = 333;
    track_position = 332;
    track_wraps    = 0;
    for (int p = 0; p < NumPhases; p++) begin
      track_offset[p] = expected_offset(int'(slot[p]), 333, int'(n_slots));
    end
    track_en = 1'b1;

    for (int i = 0; i < 60; i++) begin
      int position;
      position = chance(60) ? model_period - random_range(1, 6) : random_range(0, model_period - 1);
      wait_master(position);
      repeat (chance(50) ? 2 : 1) begin
        cfg.period = period_t'(chance(15) ? random_range(0, 1023) : random_range(167, 667));
        n_slots = phase_cnt_t'(chance(15) ? random_range(0, 15) : random_range(1, 8));
        for (int p = 0; p < NumPhases; p++) begin
          slot[p] = phase_idx_t'(random_range(0, 7));
          duty[p] = duty_t'(random_range(0, 'hFFFF));
        end
        active = phase_mask_t'(random_range(0, 255));
        step(random_range(1, 3));
      end
      step(random_range(50, 900));
    end
    if (track_wraps < 40) fail($sformatf("only %0d wraps tracked", track_wraps));
    track_en = 1'b0;
  endtask

  // PHASES ADDED LATE IN A CYCLE
  // Phases 4 to 7 join with their new slots after the capture, as a fast add
  // does. They wait for the capture that holds their slots, and the phases
  // already running keep the old spacing until then.
  task automatic test_late_add();
    localparam int Period = 333;
    int positions[2] = '{Period - 3, Period - 1};

    foreach (positions[i]) begin
      cfg.period = period_t'(Period);
      n_slots    = phase_cnt_t'(4);
      for (int p = 0; p < NumPhases; p++) begin
        active[p] = p < 4;
        slot[p]   = phase_idx_t'(p < 4 ? p : 0);
      end
      wait_wraps(3);
      wait_master(positions[i]);

      active  = '1;
      n_slots = phase_cnt_t'(NumPhases);
      for (int p = 0; p < NumPhases; p++) slot[p] = phase_idx_t'(p);
      clear_logs();
      wait_wraps(3);
      step();
      if (wrap_log.size() != 3) fail($sformatf("%0d wraps logged", wrap_log.size()));

      for (int p = 0; p < NumPhases; p++) begin
        for (int w = 0; w < 2; w++) begin
          int expected;
          int found;
          int rises;
          expected = (p < 4) ? expected_offset(p, Period, (w == 0) ? 4 : NumPhases) :
                               ((w == 0) ? -1 : expected_offset(p, Period, NumPhases));
          found = 0;
          rises = 0;
          foreach (cstart_log[p][j]) begin
            if (cstart_log[p][j] >= wrap_log[w] && cstart_log[p][j] < wrap_log[w+1]) begin
              found++;
              if (cstart_log[p][j] - wrap_log[w] != expected) begin
                fail($sformatf("added at %0d: phase %0d starts %0d after wrap %0d, expected %0d",
                               positions[i], p, cstart_log[p][j] - wrap_log[w], w, expected));
              end
            end
          end
          foreach (high_rise_log[p][j]) begin
            if (high_rise_log[p][j] >= wrap_log[w] && high_rise_log[p][j] < wrap_log[w+1]) begin
              rises++;
            end
          end
          if (found != int'(expected >= 0)) begin
            fail($sformatf("added at %0d: phase %0d has %0d carrier starts after wrap %0d",
                           positions[i], p, found, w));
          end
          if (expected < 0 && rises != 0) begin
            fail($sformatf("added at %0d: phase %0d switched before its slot was in force",
                           positions[i], p));
          end
        end
      end
    end
  endtask

  // FIRST START OF A JOINING PHASE
  // Phases are enabled at random points of the master cycle in three ways: run_i
  // rising with every phase active, phases 4 to 7 added with new slots, and
  // phase 4 added in the slot of phase 0 as in a rotation. Each joining phase
  // keeps both gates off until its first carrier start and then gives a whole
  // pulse, as its gates have been off for longer than any dead or minimum time.
  task automatic test_join();
    localparam int Period = 333;
    localparam int Cases = 36;
    int dead_hl;

    cfg.period    = period_t'(Period);
    cfg.dither_en = 1'b0;
    dead_hl       = at_least_one(int'(cfg.dead_hl));
    for (int p = 0; p < NumPhases; p++) duty[p] = duty_t'(random_range('h1800, 'h6000));

    for (int i = 0; i < Cases; i++) begin
      int          way;
      int          position;
      int          joined;
      phase_mask_t joining;

      // settled state before the join
      way = i % 3;
      n_slots = phase_cnt_t'(way == 0 ? NumPhases : 4);
      for (int p = 0; p < NumPhases; p++) begin
        active[p] = way == 0 || p < 4;
        slot[p]   = phase_idx_t'(way == 0 ? p : p % 4);
      end
      run = way != 0;
      wait_wraps(3);

      position = chance(30) ? Period - random_range(1, 6) : random_range(0, Period - 1);
      wait_master(position);
      joined = cycle;
      clear_logs();
      case (way)
        0: begin
          run = 1'b1;
          joining = '1;
        end
        1: begin
          active  = '1;
          n_slots = phase_cnt_t'(NumPhases);
          for (int p = 0; p < NumPhases; p++) slot[p] = phase_idx_t'(p);
          joining = 8'hF0;
        end
        default: begin
          active[4] = 1'b1;
          slot[4]   = phase_idx_t'(0);
          joining   = 8'h10;
        end
      endcase
      step(3 * Period);

      for (int p = 0; p < NumPhases; p++) begin
        int start;
        int ticks;
        if (!joining[p]) continue;
        start = -1;
        foreach (cstart_log[p][j]) if (start < 0) start = cstart_log[p][j];
        ticks = plain_ticks(int'(duty[p]), Period);
        if (start < 0) begin
          fail($sformatf("way %0d at %0d: phase %0d has no carrier start", way, position, p));
          continue;
        end
        if (start - joined > 2 * Period) begin
          fail($sformatf("way %0d at %0d: phase %0d starts %0d cycles after it joined", way,
                         position, p, start - joined));
        end
        if (low_rise_log[p].size() == 0 || low_rise_log[p][0] <= start) begin
          fail($sformatf("way %0d at %0d: phase %0d low side on before its carrier start", way,
                         position, p));
        end
        if (high_rise_log[p].size() == 0 || high_rise_log[p][0] != start + 1) begin
          fail($sformatf("way %0d at %0d: phase %0d first high side not at its carrier start",
                         way, position, p));
        end else if (high_fall_log[p].size() == 0 || high_fall_log[p][0] != start + ticks + 1) begin
          fail($sformatf("way %0d at %0d: phase %0d first pulse not %0d ticks", way, position, p,
                         ticks));
        end else if (low_rise_log[p][0] != start + ticks + 1 + dead_hl) begin
          fail($sformatf("way %0d at %0d: phase %0d low side not %0d after the first pulse", way,
                         position, p, dead_hl));
        end
      end
    end
  endtask
