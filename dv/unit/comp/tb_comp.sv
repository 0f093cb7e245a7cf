// Compensator testbench, checked update by update against the C reference.
`timescale 1ns / 1ps

module tb_comp;
  import ag_pkg::*;

  // REFERENCE MODEL
  import "DPI-C" function void comp_ref_reset();
  import "DPI-C" function void comp_ref_set_coef(
    input int bank,
    input int index,
    input int value
  );
  import "DPI-C" function int comp_ref_clock(
    input int beat,
    input int ok,
    input int code,
    input int vref,
    input int run,
    input int freeze,
    input int preset,
    input int preset_duty,
    input int rate,
    input int bank,
    input int duty_min,
    input int duty_max,
    input int step
  );
  import "DPI-C" function int comp_ref_pop(
    output int duty,
    output int sat,
    output int bank
  );
  import "DPI-C" function void comp_ref_cancel();
  import "DPI-C" function int comp_ref_pending();
  import "DPI-C" function int comp_ref_limited();
  import "DPI-C" function int comp_ref_held();

  // TIMING
  localparam time ClockPeriod = 3.0ns;
  localparam int StrobePeriod = 8;
  localparam int StartLatency = 1;  // last beat to first MAC step
  localparam int MacSteps = 7;
  localparam int UpdateLatency = 13;  // last beat to update_o
  localparam int WatchdogCycles = 400_000;

  // DUT
  logic        clk;
  logic        rst_n;
  cfg_comp_t   cfg;
  coef_banks_t coef;
  logic        run;
  vsample_t    vout;
  vcode_t      vref;
  logic        freeze;
  logic        preset;
  duty_t       preset_duty;
  duty_t       duty;
  logic        update;
  logic        bank;
  logic        sat;

  ag_comp u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .coef_i       (coef),
      .run_i        (run),
      .vout_i       (vout),
      .vref_i       (vref),
      .freeze_i     (freeze),
      .preset_i     (preset),
      .preset_duty_i(preset_duty),
      .duty_o       (duty),
      .update_o     (update),
      .bank_o       (bank),
      .sat_o        (sat)
  );

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  // KNOBS
  string test_name;
  int    seed;
  int    cycles;
  int    suspect_pct;
  int    noise;
  int    step_pct;
  int    rate_fixed;
  int    rate_change_pct;
  int    preset_pct;
  int    freeze_pct;
  int    runoff_pct;
  int    swap_pct;
  int    rewrite_bank;
  int    wild_coef;
  int    wild_limits;
  int    min_updates;
  int    pair_pct;  // outlier pairs started per 1,000 strobes
  int    step_limits[$];  // COMP_STEP.STEP in turn, one share of the run each
  int    reset_bank;  // bank 0 holds the coefficients of the default plant
  int    scripted;  // constant errors from the segment list instead of noise

  task automatic set_knobs();
    cycles          = 120_000;
    suspect_pct     = 5;
    noise           = 6;
    step_pct        = 0;
    rate_fixed      = 2;
    rate_change_pct = 0;
    preset_pct      = 0;
    freeze_pct      = 0;
    runoff_pct      = 0;
    swap_pct        = 0;
    rewrite_bank    = 0;
    wild_coef       = 0;
    wild_limits     = 0;
    min_updates     = 500;
    pair_pct        = 0;
    step_limits     = '{0};
    reset_bank      = 0;
    scripted        = 0;
    case (test_name)
      "comp_linear": begin
      end
      "comp_rates": begin
        rate_fixed      = -1;
        rate_change_pct = 2;
        cycles          = 160_000;
      end
      "comp_suspect": begin
        suspect_pct = 40;
        rate_fixed  = -1;
        min_updates = 150;
      end
      "comp_sat": begin
        wild_coef   = 1;
        wild_limits = 1;
        swap_pct    = 1;
        step_pct    = 5;
        rate_fixed  = -1;
        min_updates = 200;
      end
      "comp_preset": begin
        preset_pct  = 1;
        freeze_pct  = 1;
        runoff_pct  = 1;
        step_pct    = 2;
        rate_fixed  = -1;
        min_updates = 100;
      end
      "comp_bank": begin
        swap_pct     = 2;
        rewrite_bank = 1;
        step_pct     = 2;
        rate_fixed   = -1;
        min_updates  = 200;
      end
      "comp_r1": begin
        rate_fixed  = 0;
        suspect_pct = 0;
        step_pct    = 2;
        min_updates = 3000;
      end
      "comp_step": begin
        rate_fixed  = 0;
        step_pct    = 3;
        pair_pct    = 20;
        step_limits = '{32, 8};
        cycles      = 160_000;
        min_updates = 15_000;
      end
      "comp_reset_flags": begin
        cycles      = 4000;
        swap_pct    = 2;
        min_updates = 20;
      end
      "comp_windup": begin
        reset_bank  = 1;
        scripted    = 1;
        suspect_pct = 0;
        noise       = 0;
        min_updates = 740;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
  endtask

  // STIMULUS HELPERS
  function automatic int pick(int lo, int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic logic chance(int pct);
    return ($urandom_range(999) < pct * 10);
  endfunction

  task automatic write_coef(int which, int index, int value);
    coef[which][index] = coef_t'(value);
    comp_ref_set_coef(which, index, value);
  endtask

  // A stable 3p3z with a leaky integrator, so that zero-mean noise keeps the
  // output inside the limits for most updates.
  real dc_gain[2];

  localparam int ResetBank[NumCoef] = '{7082, -6838, -7080, 6840, -1573652, 355906, 169170};

  task automatic load_bank(int which);
    real gain, z1, z2, p0, p1, p2;
    real b[4];
    real a[4];
    if (reset_bank && which == 0) begin
      for (int i = 0; i < NumCoef; i++) write_coef(which, i, ResetBank[i]);
      dc_gain[which] = 1.0;
      return;
    end
    if (wild_coef && which == 1) begin
      for (int i = 0; i < NumCoef; i++) begin
        write_coef(which, i, int'($urandom()) >>> 8);
      end
      dc_gain[which] = 1.0;
      return;
    end
    gain = real'(pick(2000, 20000));
    z1   = 0.9 + 0.09 * real'(pick(0, 100)) / 100.0;
    z2   = 0.9 + 0.09 * real'(pick(0, 100)) / 100.0;
    p0   = 0.98 + 0.019 * real'(pick(0, 100)) / 100.0;
    p1   = 0.3 + 0.4 * real'(pick(0, 100)) / 100.0;
    p2   = -0.3 + 0.6 * real'(pick(0, 100)) / 100.0;
    b[0] = gain;
    b[1] = gain * (1.0 - z1 - z2);
    b[2] = gain * (z1 * z2 - z1 - z2);
    b[3] = gain * z1 * z2;
    a[1] = -(p0 + p1 + p2);
    a[2] = p0 * p1 + p0 * p2 + p1 * p2;
    a[3] = -p0 * p1 * p2;
    for (int i = 0; i < 4; i++) write_coef(which, i, int'(b[i]));
    for (int i = 1; i < 4; i++) write_coef(which, 3 + i, int'(a[i] * real'(1 << 20)));
    dc_gain[which] = (b[0] + b[1] + b[2] + b[3]) / (1.0 + a[1] + a[2] + a[3]);
  endtask

  task automatic new_limits();
    if (wild_limits && chance(20)) begin
      cfg.duty_min = duty_t'($urandom());
      cfg.duty_max = duty_t'($urandom());
    end else begin
      cfg.duty_min = duty_t'(pick(0, 16'h2000));
      cfg.duty_max = duty_t'(pick(16'h4000, 16'hFFFF));
    end
  endtask

  // Outlier pairs of a size drawn on a log scale from 3 LSB to near full
  // scale, either sign, on two valid samples in a row.
  function automatic int outlier_code();
    if (pair_left > 0) begin
      pair_left--;
      return pair_offset;
    end
    if (pair_pct == 0 || $urandom_range(999) >= pair_pct) return 0;
    pair_offset = int'($exp($ln(3.0) + $ln(3000.0 / 3.0) * real'($urandom_range(1000)) / 1000.0));
    if ($urandom_range(1)) pair_offset = -pair_offset;
    pair_left = 1;
    pairs++;
    return pair_offset;
  endfunction

  // SCRIPTED ERRORS
  // Each segment moves the error in even steps from its first to its last
  // value over a number of updates, optionally after a preset. The final
  // check compares the last duty of the segment with the preset duty, so that
  // a pulse that clamps leaves the integrator no further along than the pulse
  // itself took it.
  localparam int ScriptMin = 'h0400;
  localparam int ScriptMax = 'hF000;
  localparam int ScriptPreset = 'h1800;
  localparam int ScriptDrift = 16;  // floors of the history over a segment

  typedef struct {
    bit preset;
    int error;
    int error_to;
    int updates;
    int final_cmp;  // -1 ends at or below the preset, +1 at or above, 0 free
  } segment_t;

  segment_t script[] = '{
      '{1, 0, 0, 20, 0},
      '{0, 0, -300, 30, 0},
      '{0, -300, 0, 30, 0},
      '{0, 0, 0, 300, -1},
      '{1, 0, 0, 20, 0},
      '{0, 0, 300, 30, 0},
      '{0, 300, 0, 30, 0},
      '{0, 0, 0, 300, 1}
  };
  int segment;  // of the next update to close
  int segment_updates;
  int segment_queue[$];
  int segment_seen[];
  int script_checked;
  logic script_waiting;

  // DUT update of a segment
  function automatic void script_check(int index, int now_duty);
    segment_t seg;
    logic last_in_segment;
    seg = script[index];
    segment_seen[index]++;
    last_in_segment = (segment_seen[index] == seg.updates);
    if (last_in_segment && seg.final_cmp < 0 && now_duty > ScriptPreset + ScriptDrift)
      fail($sformatf("segment %0d: duty settles at %h above the preset %h", index, now_duty,
                     ScriptPreset));
    if (last_in_segment && seg.final_cmp > 0 && now_duty < ScriptPreset - ScriptDrift)
      fail($sformatf("segment %0d: duty settles at %h below the preset %h", index, now_duty,
                     ScriptPreset));
    script_checked++;
  endfunction

  // CHECKING
  int cycle;
  int updates;
  int sat_seen;
  int presets;
  int freezes;
  int swaps;
  logic timing_known;
  int sched_cycle[$];
  int start_cycle[$];
  int prev_start;
  int exact_latency;

  int errors;

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  task automatic check_outputs();
    int exp_duty, exp_sat, exp_bank, beat_cycle, start;
    if (update !== 1'b1) begin
      return;
    end
    if (comp_ref_pop(exp_duty, exp_sat, exp_bank) == 0) begin
      fail($sformatf("update at cycle %0d with none expected", cycle));
      return;
    end
    beat_cycle = sched_cycle.pop_front();
    start = start_cycle.pop_front();
    if (duty !== duty_t'(exp_duty) || sat !== exp_sat[0] || bank !== exp_bank[0]) begin
      fail($sformatf(
           "update %0d at cycle %0d: duty %h sat %b bank %b, expected %h %0d %0d",
           updates,
           cycle,
           duty,
           sat,
           bank,
           exp_duty,
           exp_sat,
           exp_bank
           ));
    end
    if (cycle - beat_cycle < UpdateLatency) begin
      fail($sformatf("update at cycle %0d only %0d clocks after its beat", cycle, cycle - beat_cycle
           ));
    end
    if (start >= 0 && cycle != start + UpdateLatency - StartLatency) begin
      fail($sformatf(
           "update at cycle %0d, expected at %0d", cycle, start + UpdateLatency - StartLatency));
    end
    if (start >= 0) begin
      exact_latency++;
    end
    if (scripted) begin
      int index;
      index = segment_queue.pop_front();
      script_check(index, int'(duty));
    end
    updates++;
    sat_seen += int'(sat);
  endtask

  // MAIN
  int code_offset;
  int bias;
  int strobe_at;
  int freeze_left;
  int runoff_left;
  int pair_left;
  int pair_offset;
  int pairs;

  initial begin
    int do_preset, scheduled, slot_start, code;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "comp_linear";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    set_knobs();

    comp_ref_reset();
    rst_n         = 1'b0;
    run           = 1'b0;
    freeze        = 1'b0;
    preset        = 1'b0;
    preset_duty   = '0;
    vout          = '0;
    vref          = vcode_t'(2000);
    cfg           = '0;
    cfg.rate_log2 = 3'(rate_fixed < 0 ? pick(0, 4) : rate_fixed);
    new_limits();
    coef = '0;
    load_bank(0);
    load_bank(1);
    cycle        = 0;
    updates      = 0;
    timing_known = 1'b1;
    prev_start   = -1000;
    code_offset  = 0;
    strobe_at    = 3;
    freeze_left  = 0;
    runoff_left  = 0;
    pair_left    = 0;
    pairs        = 0;
    cfg.err_step = 8'(step_limits[0]);
    segment = 0;
    segment_updates = 0;
    segment_seen = new[script.size()];
    script_checked = 0;
    script_waiting = 1'b1;
    if (scripted) begin
      cfg.duty_min = duty_t'(ScriptMin);
      cfg.duty_max = duty_t'(ScriptMax);
    end

    // Error that holds the output near 30% duty
    bias         = -int'(0.3 * real'(1 << 22) / dc_gain[0]);

    repeat (3) @(negedge clk);

    // Bank flags take their reset values
    if (test_name == "comp_reset_flags" &&
        (u_dut.run_bank_q !== 1'b0 || u_dut.clamp_bank_q !== 1'b0)) begin
      fail($sformatf("bank flags in reset: run %b, clamp %b", u_dut.run_bank_q, u_dut.clamp_bank_q
           ));
    end

    rst_n = 1'b1;
    @(negedge clk);
    run = 1'b1;

    while (cycle < cycles) begin
      @(negedge clk);
      cycle++;
      check_outputs();

      // After a freeze the start times are known again once the backlog is gone
      if (!freeze && comp_ref_pending() == 0) timing_known = 1'b1;

      // Defaults for this clock
      vout.beat = 1'b0;
      preset    = 1'b0;

      // Reference and settings
      if (step_limits.size() > 1 && cycle % (cycles / step_limits.size()) == 0 && cycle < cycles)
        cfg.err_step = 8'(step_limits[cycle / (cycles / step_limits.size())]);
      if (rate_change_pct > 0 && chance(rate_change_pct)) cfg.rate_log2 = 3'(pick(0, 7));
      if (!scripted && chance(1) && chance(10)) new_limits();
      if (swap_pct > 0 && chance(swap_pct)) begin
        cfg.bank = ~cfg.bank;
        swaps++;
      end
      if (rewrite_bank && comp_ref_pending() == 0 && chance(5)) begin
        load_bank(cfg.bank ? 0 : 1);
      end

      // Sample stream
      if (cycle == strobe_at && scripted) begin
        if (!script_waiting && segment < script.size()) begin
          vout.beat = 1'b1;
          vout.ok   = 1'b1;
          vout.why  = '0;
          vout.ts   = ts_t'(cycle);
          vout.code = vcode_t'(int'(vref) - script[segment].error -
                               (script[segment].error_to - script[segment].error) *
                               segment_updates / script[segment].updates);
        end
        strobe_at = (cycle / StrobePeriod + 1) * StrobePeriod + pick(0, 2);
      end else if (cycle == strobe_at) begin
        if (chance(1)) vref = vcode_t'(pick(400, 3600));
        vout.beat = 1'b1;
        vout.ok   = !chance(suspect_pct);
        vout.why  = vout.ok ? '0 : suspect_t'(pick(1, 15));
        vout.ts   = ts_t'(cycle);
        if (step_pct > 0 && chance(step_pct)) code_offset = pick(-600, 600);
        else if (chance(10)) code_offset = code_offset / 2;
        code = int'(vref) - code_offset - bias + pick(-noise, noise);
        if (pair_pct > 0) begin
          code += outlier_code();
          code = code < 0 ? 0 : (code > 4095 ? 4095 : code);
        end
        vout.code = vcode_t'(code);
        if (!vout.ok && chance(50)) vout.code = vcode_t'($urandom());
        // Verdicts land 0..2 clocks after the next strobe
        strobe_at = (cycle / StrobePeriod + 1) * StrobePeriod + pick(0, 2);
      end

      // Modes
      if (freeze_left > 0) begin
        freeze_left--;
        freeze = (freeze_left > 0);
      end else if (freeze_pct > 0 && chance(freeze_pct) && chance(20)) begin
        freeze_left = pick(1, 120);
        freeze = 1'b1;
        freezes++;
      end
      if (runoff_left > 0) begin
        runoff_left--;
        run = (runoff_left == 0);
      end else if (runoff_pct > 0 && chance(runoff_pct) && chance(20)) begin
        runoff_left = pick(1, 60);
        run = 1'b0;
      end
      do_preset = (preset_pct > 0 && chance(preset_pct) && chance(20)) ||
          (freeze && freeze_left == 1 && chance(50));
      if (scripted && script_waiting && comp_ref_pending() == 0 && segment < script.size()) begin
        preset = 1'b1;
        preset_duty = duty_t'(ScriptPreset);
        presets++;
        script_waiting = 1'b0;
      end else if (do_preset) begin
        preset = 1'b1;
        preset_duty = duty_t'(pick(0, 16'hC000));
        presets++;
        comp_ref_cancel();
        sched_cycle.delete();
        start_cycle.delete();
        prev_start = -1000;
      end
      if (freeze) begin
        timing_known = 1'b0;
        foreach (start_cycle[i]) start_cycle[i] = -1;
      end

      // Reference model sees exactly what the DUT samples at the next edge
      scheduled = comp_ref_clock(
          int'(vout.beat),
          int'(vout.ok),
          int'(vout.code),
          int'(vref),
          int'(run),
          int'(freeze),
          int'(preset),
          int'(preset_duty),
          int'(cfg.rate_log2),
          int'(cfg.bank),
          int'(cfg.duty_min),
          int'(cfg.duty_max),
          int'(cfg.err_step)
      );
      if (scheduled != 0 && scripted) begin
        segment_queue.push_back(segment);
        if (++segment_updates == script[segment].updates) begin
          segment++;
          segment_updates = 0;
          script_waiting = (segment < script.size()) && script[segment].preset;
        end
      end
      if (scheduled != 0) begin
        sched_cycle.push_back(cycle);
        // The MAC starts after the beat, once the previous update has
        // issued its seven steps. A freeze nearby makes the start unknown.
        slot_start = cycle + StartLatency;
        if (prev_start + MacSteps > slot_start) slot_start = prev_start + MacSteps;
        if (timing_known) start_cycle.push_back(slot_start);
        else start_cycle.push_back(-1);
        prev_start = slot_start;
      end
    end

    // Drain
    repeat (60) begin
      @(negedge clk);
      cycle++;
      check_outputs();
      freeze    = 1'b0;
      run       = 1'b0;
      preset    = 1'b0;
      vout.beat = 1'b0;
      void'(comp_ref_clock(
          0,
          0,
          0,
          int'(vref),
          0,
          0,
          0,
          0,
          int'(cfg.rate_log2),
          int'(cfg.bank),
          int'(cfg.duty_min),
          int'(cfg.duty_max),
          int'(cfg.err_step)
      ));
    end
    if (comp_ref_pending() != 0) fail($sformatf("%0d updates never came", comp_ref_pending()));
    if (updates < min_updates) fail($sformatf("only %0d updates checked", updates));
    if (exact_latency < updates / 2)
      fail($sformatf("latency checked on %0d updates", exact_latency));
    if (test_name == "comp_sat" && sat_seen == 0) fail("no saturated update");
    if (test_name == "comp_preset" && (presets == 0 || freezes == 0)) fail("no preset or freeze");
    if (test_name == "comp_bank" && swaps == 0) fail("no bank swap");
    if ((test_name == "comp_sat" || scripted) && comp_ref_held() == 0)
      fail("no update kept the integrator step out of the history");
    if (scripted && (segment != script.size() || script_checked != updates))
      fail($sformatf("script ended in segment %0d with %0d of %0d updates checked", segment,
                     script_checked, updates));
    if (test_name == "comp_step" && (pairs < 50 || comp_ref_limited() < 100))
      fail($sformatf("only %0d outlier pairs and %0d limited samples", pairs, comp_ref_limited()));
    $display("updates %0d, saturated %0d, presets %0d, freezes %0d, swaps %0d", updates, sat_seen,
             presets, freezes, swaps);
    $display("error step limits %p, %0d outlier pairs, %0d samples limited", step_limits, pairs,
             comp_ref_limited());
    $display("%0d updates kept the integrator step out of the history", comp_ref_held());
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS %s", test_name);
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog at cycle %0d", cycle);
  end

endmodule
