// Unit testbench of the reference sequencer.
module tb_seq;
  import ag_pkg::*;

  localparam int unsigned WatchdogClocks = 400_000;
  localparam int unsigned SamplePeriod = 8;
  localparam longint unsigned InvVin12V = (64'd1 << 32) / 64'd12000;
  localparam int unsigned FracShift = 24;

  // DUT SIGNALS
  logic                clk;
  logic                rst_n;
  cfg_seq_t            cfg;
  logic                enable;
  logic                kill;
  logic                restart;
  logic         [10:0] target_mv;
  logic         [15:0] slew;
  logic                go;
  vsample_t            vout;
  plant_terms_t        terms;
  logic                event_open;
  vcode_t              vref;
  vref_fine_t          vref_fine;
  logic                run;
  logic                pgood;
  logic                ss_active;
  logic                ramp_busy;
  logic                ramp_done;
  logic                low_disable;
  logic                preset;
  duty_t               preset_duty;

  ag_ref_seq u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .enable_i     (enable),
      .kill_i       (kill),
      .restart_i    (restart),
      .target_mv_i  (target_mv),
      .slew_i       (slew),
      .go_i         (go),
      .vout_i       (vout),
      .terms_i      (terms),
      .event_open_i (event_open),
      .vref_o       (vref),
      .vref_fine_o  (vref_fine),
      .run_o        (run),
      .pgood_o      (pgood),
      .ss_active_o  (ss_active),
      .ramp_busy_o  (ramp_busy),
      .ramp_done_o  (ramp_done),
      .low_disable_o(low_disable),
      .preset_o     (preset),
      .preset_duty_o(preset_duty)
  );

  // CLOCK AND WATCHDOG
  int unsigned now;
  string       test_name;
  int unsigned seed;
  int unsigned errors;

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  // ADC MODEL
  logic        adc_on;
  int unsigned adc_level;
  int unsigned adc_noise;  // peak, codes
  int unsigned adc_suspect_every;  // 0 none
  logic        adc_follow;  // the output follows the reference
  int unsigned adc_phase;
  int unsigned adc_count;
  int unsigned valid_count;  // valid beats since the last clear
  longint      valid_sum;
  int unsigned last_valid_clock;

  // HELPERS
  // Inputs change 1 ns after an edge and belong to clock now; outputs read there
  // are the result of the edge that opened clock now.
  task automatic step(int unsigned n = 1);
    repeat (n) begin
      @(posedge clk);
      #1;
      now++;
      if (now > WatchdogClocks) $fatal(1, "watchdog: %s did not finish", test_name);
      go        = 1'b0;
      restart   = 1'b0;
      vout.beat = 1'b0;
      if (adc_on) begin
        adc_phase++;
        if (adc_phase == SamplePeriod) begin
          int noise;
          adc_phase = 0;
          adc_count++;
          noise = (adc_noise == 0) ? 0 : $urandom_range(2 * adc_noise) - int'(adc_noise);
          vout.beat = 1'b1;
          if (adc_suspect_every != 0 && adc_count % adc_suspect_every == 0) begin
            vout.ok   = 1'b0;
            vout.code = 12'd4000;
          end else begin
            vout.ok   = 1'b1;
            vout.code = vcode_t'(int'(adc_follow ? vref : adc_level) + noise);
            valid_count++;
            valid_sum += vout.code;
            if (valid_count == 16) last_valid_clock = now;
          end
        end
      end
    end
  endtask

  task automatic check(logic cond, string what);
    if (!cond) begin
      errors++;
      $error("%s: %s (clock %0d)", test_name, what, now);
    end
  endtask

  task automatic defaults();
    cfg.ss_slew       = 16'd65535;
    enable            = 1'b0;
    kill              = 1'b0;
    restart           = 1'b0;
    target_mv         = 11'd1000;
    slew              = 16'd1000;
    go                = 1'b0;
    vout              = '0;
    terms             = '0;
    terms.valid       = 1'b1;
    terms.inv_vin     = InvVin12V[InvVinW-1:0];
    event_open        = 1'b0;
    adc_on            = 1'b1;
    adc_level         = 0;
    adc_noise         = 0;
    adc_suspect_every = 0;
    adc_follow        = 1'b0;
    adc_phase         = 0;
    adc_count         = 0;
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    step(3);
    rst_n = 1'b1;
    step(2);
  endtask

  function automatic longint unsigned increment(int unsigned slew_uv_per_us);
    return (longint'(slew_uv_per_us) * 25770) >> 8;
  endfunction

  // Steps needed from one fine code to another at a given increment
  function automatic longint unsigned ramp_steps(longint unsigned from_fine,
                                                 longint unsigned to_fine, longint unsigned inc);
    longint unsigned distance;
    if (inc == 0) return 1;
    distance = (to_fine > from_fine) ? to_fine - from_fine : from_fine - to_fine;
    if (distance == 0) return 1;
    return (distance + inc - 1) / inc;
  endfunction

  // Starts the sequence and checks the launch. Returns the launch clock.
  task automatic soft_start_launch(output int unsigned launch_clock, output int unsigned v_pre,
                                   input logic by_restart = 1'b0);
    longint unsigned expected_duty;
    valid_count = 0;
    valid_sum   = 0;
    if (by_restart) restart = 1'b1;
    else enable = 1'b1;
    step();
    check(ss_active && !run && !pgood, "soft start not entered");
    while (!run) begin
      check(!preset, "preset before run");
      step();
    end
    launch_clock = now;
    check(now == last_valid_clock + 3, $sformatf(
          "launch at %0d, 16th valid beat at %0d", now, last_valid_clock));
    v_pre = int'(valid_sum / 16);
    expected_duty = (longint'(v_pre) * InvVin12V) >> 17;
    if (expected_duty > 65535) expected_duty = 65535;
    check(preset, "no preset with run");
    check(preset_duty == duty_t'(expected_duty), $sformatf(
          "preset duty %0d, expected %0d", preset_duty, expected_duty));
    check(vref == vcode_t'(v_pre) && vref_fine[FracShift-1:0] == '0, "vref not at v_pre");
    check(low_disable, "low sides enabled at launch");
  endtask

  // Follows a ramp clock by clock against the arithmetic of the specification. The low-side
  // point is checked when low_point is not negative, and event_open is raised for pause_len
  // clocks from clock pause_at of the ramp.
  task automatic follow_ramp(input longint unsigned from_fine, input longint unsigned to_fine,
                             input longint unsigned inc, input int low_point,
                             input logic in_soft_start, input int unsigned pause_at,
                             input int unsigned pause_len, output int unsigned steps_taken);
    longint unsigned model;
    logic            up;
    logic            paused;
    int unsigned     clocks;
    int unsigned     low_point_clock;
    model = from_fine;
    up = to_fine > from_fine;
    steps_taken = 0;
    clocks = 0;
    low_point_clock = 0;
    while (model != to_fine) begin
      if (low_point >= 0) begin
        if (low_point_clock == 0 && (model >> FracShift) >= longint'(low_point))
          low_point_clock = now;
        if (low_point_clock == 0 || now == low_point_clock)
          check(low_disable, "low sides enabled before the pre-bias point");
        else check(!low_disable, "low sides still disabled past the pre-bias point");
      end
      event_open = (pause_len != 0) && (clocks >= pause_at) && (clocks < pause_at + pause_len);
      paused = event_open;
      step();
      clocks++;
      if (!paused) begin
        steps_taken++;
        if (inc == 0) model = to_fine;
        else if (up) model = (model + inc >= to_fine) ? to_fine : model + inc;
        else model = (model <= to_fine + inc) ? to_fine : model - inc;
      end
      check(vref_fine == vref_fine_t'(model), $sformatf("vref_fine %0h, model %0h", vref_fine, model
            ));
      if (model != to_fine) begin
        check(in_soft_start ? (ss_active && !pgood) : (ramp_busy && pgood), "ramp flags");
        check(!ramp_done, "ramp_done early");
      end
    end
    event_open = 1'b0;
  endtask

  // Waits for power good once the reference stands at the target. It must come
  // within two averages of 16 valid beats, and no ramp_done may pulse meanwhile.
  task automatic await_pgood();
    int unsigned limit;
    limit = now + 2 * 16 * SamplePeriod + 8;
    while (!pgood && now < limit) begin
      check(ss_active && !ramp_done, "settle flags");
      step();
    end
    check(pgood && !ss_active && run, "no power good with the output at the target");
  endtask

  // TESTS
  task automatic test_cold();
    int unsigned launch_clock, v_pre, steps;
    longint unsigned inc;
    adc_level = 0;
    target_mv = 11'd1000;
    step(5);
    soft_start_launch(launch_clock, v_pre);
    check(v_pre == 0 && preset_duty == '0, "cold start preset");
    inc = increment(cfg.ss_slew);
    follow_ramp(0, longint'(2000) << FracShift, inc, 20, 1'b1, 0, 0, steps);
    check(steps == ramp_steps(0, longint'(2000) << FracShift, inc), "soft start length");
    check(!pgood && ss_active && !low_disable && run, "end of the reference ramp");

    // Power good waits for the output average within 2000 / 32 + 8 = 70 codes.
    // The levels only rise, so no average of 16 beats falls inside early.
    step(100 * SamplePeriod);
    check(!pgood, "power good with the output at zero");
    adc_level = 2000 - 71;
    step(100 * SamplePeriod);
    check(!pgood, "power good with the output one code below the window");
    adc_level = 2000 - 70;
    await_pgood();
    check(pgood && !ss_active && !low_disable && run, "end of soft start");
    check(!ramp_done, "soft start end pulses ramp_done");
    step(20);
    check(vref == 12'd2000 && pgood, "holds at target");
  endtask

  task automatic test_prebias();
    int unsigned launch_clock, v_pre, steps;
    longint unsigned inc;
    adc_level = 1200;
    adc_noise = 3;
    adc_suspect_every = 5;
    cfg.ss_slew = 16'd50000;
    step(3);
    soft_start_launch(launch_clock, v_pre);
    check(v_pre >= 1197 && v_pre <= 1203, "pre-bias average");
    inc = increment(cfg.ss_slew);
    follow_ramp(longint'(v_pre) << FracShift, longint'(2000) << FracShift, inc, v_pre + 20, 1'b1, 0,
                0, steps);
    adc_follow = 1'b1;
    await_pgood();
    check(pgood && !low_disable, "pgood after pre-bias start");
    adc_follow = 1'b0;

    // Pre-bias above the target ramps down with the low sides off to the end
    enable = 1'b0;
    step();
    check(!run && !pgood && vref == '0 && vref_fine == '0, "disable");
    adc_level = 2300;
    adc_noise = 0;
    step(40);
    soft_start_launch(launch_clock, v_pre);
    check(v_pre == 2300, "high pre-bias");
    while (vref_fine != vref_fine_t'(longint'(2000) << FracShift)) begin
      check(low_disable, "low sides enabled while ramping down from pre-bias");
      check(vref <= 2300, "reference above pre-bias");
      step();
    end
    check(!low_disable, "low sides still disabled at the target");

    // Upper edge of the window, approached from above
    step(100 * SamplePeriod);
    check(!pgood, "power good with the output at the pre-bias");
    adc_level = 2000 + 71;
    step(100 * SamplePeriod);
    check(!pgood, "power good with the output one code above the window");
    adc_level = 2000 + 70;
    await_pgood();
    check(!low_disable && vref == 12'd2000, "end of downward soft start");
  endtask

  task automatic test_ramp();
    int unsigned launch_clock, v_pre, steps, go_clock;
    longint unsigned inc, from_fine;
    adc_level = 2000;
    target_mv = 11'd1000;
    step(3);
    soft_start_launch(launch_clock, v_pre);
    while (!pgood) step();

    // Upward ramp at a programmed slew
    target_mv = 11'd1100;
    slew      = 16'd30000;
    go        = 1'b1;
    go_clock  = now;
    from_fine = vref_fine;
    step();
    check(ramp_busy && vref_fine == from_fine, "ramp start");
    inc = increment(slew);
    follow_ramp(from_fine, longint'(2200) << FracShift, inc, -1, 1'b0, 0, 0, steps);
    check(ramp_done && !ramp_busy, "ramp_done with the target");
    check(now == go_clock + ramp_steps(from_fine, longint'(2200) << FracShift, inc) + 1,
          "ramp length");
    step();
    check(!ramp_done, "ramp_done is a pulse");

    // Downward ramp with a 100-clock event in its middle
    target_mv = 11'd900;
    slew      = 16'd65535;
    go        = 1'b1;
    go_clock  = now;
    step();
    inc = increment(slew);
    follow_ramp(longint'(2200) << FracShift, longint'(1800) << FracShift, inc, -1, 1'b0, 200, 100,
                steps);
    check(ramp_done, "ramp_done after pause");
    check(now == go_clock + ramp_steps(longint'(2200) << FracShift, longint'(1800) << FracShift, inc
          ) + 1 + 100, "paused ramp length");

    // A go mid-ramp retargets from where the reference stands
    target_mv = 11'd1000;
    slew      = 16'd20000;
    go        = 1'b1;
    step(300);
    check(ramp_busy, "ramp busy");
    target_mv = 11'd950;
    slew      = 16'd40000;
    go        = 1'b1;
    from_fine = vref_fine;
    step();
    check(vref_fine == from_fine, "reference moved in the go clock");
    follow_ramp(from_fine, longint'(1900) << FracShift, increment(slew), -1, 1'b0, 0, 0, steps);
    check(ramp_done, "retargeted ramp done");

    // Zero distance and zero slew
    go = 1'b1;
    go_clock = now;
    step(2);
    check(ramp_done && now == go_clock + 2, "zero-distance ramp");
    target_mv = 11'd1200;
    slew = 16'd0;
    go = 1'b1;
    step(2);
    check(ramp_done && vref == 12'd2400, "zero slew steps at once");
  endtask

  task automatic test_soft_retarget();
    int unsigned launch_clock, v_pre, steps;
    longint unsigned from_fine;
    adc_level   = 500;
    target_mv   = 11'd1000;
    cfg.ss_slew = 16'd40000;
    step(3);
    soft_start_launch(launch_clock, v_pre);
    step(500);
    target_mv = 11'd600;
    go = 1'b1;
    from_fine = vref_fine;
    step();
    check(vref_fine == from_fine, "soft start moved in the go clock");
    follow_ramp(from_fine, longint'(1200) << FracShift, increment(cfg.ss_slew), -1, 1'b1, 100, 50,
                steps);
    check(!pgood, "power good before the output reached the new target");
    adc_follow = 1'b1;
    await_pgood();
    check(pgood && !ramp_done, "soft start retargeted");
  endtask

  task automatic test_kill();
    int unsigned launch_clock, v_pre;
    vcode_t held;
    adc_level = 800;
    step(3);
    soft_start_launch(launch_clock, v_pre);
    adc_follow = 1'b1;
    while (!pgood) step();

    // Kill stops the converter and holds the reference
    kill = 1'b1;
    held = vref;
    step();
    check(!run && !pgood && !ramp_busy && low_disable && !ss_active, "kill");
    step(50);
    check(vref == held && !run, "held under kill");

    // Restart redoes the soft start from a new pre-bias
    kill = 1'b0;
    adc_level = 600;
    adc_follow = 1'b0;
    step(5);
    check(!run, "ran without restart");
    soft_start_launch(launch_clock, v_pre, 1'b1);
    check(v_pre == 600, "pre-bias after restart");
    adc_follow = 1'b1;
    while (!pgood) step();

    // Kill in the middle of a soft start, then enable rising under kill
    enable = 1'b0;
    adc_follow = 1'b0;
    step();
    check(vref == '0 && !run, "disable");
    enable = 1'b1;
    kill   = 1'b1;
    step(300);
    check(!run && !ss_active, "started under kill");
    kill = 1'b0;
    step(300);
    check(!run && !ss_active, "started without restart");
    soft_start_launch(launch_clock, v_pre, 1'b1);
    step(10);
    kill = 1'b1;
    step();
    check(!run && !ss_active && low_disable, "kill in soft start");
    kill   = 1'b0;

    // Enable toggle restarts
    enable = 1'b0;
    adc_follow = 1'b0;
    step(3);
    soft_start_launch(launch_clock, v_pre);
    adc_follow = 1'b1;
    while (!pgood) step();

    // Samples wait for terms
    enable = 1'b0;
    terms.valid = 1'b0;
    step(3);
    enable = 1'b1;
    step(16 * SamplePeriod + 40);
    check(!run && ss_active, "launched without terms");
    terms.valid = 1'b1;
    step(2);
    check(run && preset, "launch two clocks after terms");
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "seq_cold";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    now    = 0;
    errors = 0;
    defaults();
    reset_dut();

    case (test_name)
      "seq_cold":     test_cold();
      "seq_prebias":  test_prebias();
      "seq_ramp":     test_ramp();
      "seq_retarget": test_soft_retarget();
      "seq_kill":     test_kill();
      default:        $fatal(1, "unknown test %s", test_name);
    endcase

    step(4);
    if (errors != 0) $fatal(1, "%s: %0d errors", test_name, errors);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
