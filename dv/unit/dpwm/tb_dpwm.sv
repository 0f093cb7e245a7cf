// Unit testbench of the DPWM and its gate guards.

module tb_dpwm;
  import ag_pkg::*;

  localparam int MaxErrors = 10;
  localparam int PinSettle = 1;  // inputs change this long after the clock edge, ns

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  int   cycle = 0;
  int   watchdog_limit;

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      $fatal(1, "watchdog: test ran past %0d cycles", watchdog_limit);
    end
  end

  // STIMULUS
  cfg_dpwm_t                   cfg;
  logic                        run;
  phase_mask_t                 active;
  phase_idx_t  [NumPhases-1:0] slot;
  phase_cnt_t                  n_slots;
  duty_t       [NumPhases-1:0] duty;
  override_t                   override_cmd;
  logic                        kill;
  phase_mask_t                 oc_cut;
  logic                        low_disable;
  ival_t       [NumPhases-1:0] iph_avg;
  isample_t    [NumPhases-1:0] iph;
  ts_t                         now;  // sense time base, one count a clock

  assign now = ts_t'(cycle);
  isum_t                       isum;
  duty_t                       duty_ff;
  slope_t                      slope_up;
  slope_t                      slope_down;

  // DEVICE UNDER TEST
  phase_mask_t                 dut_pwmh;
  phase_mask_t                 dut_pwml;
  gate_t       [NumPhases-1:0] dut_gate;
  logic                        dut_wrap;
  phase_mask_t                 dut_cstart;
  phase_mask_t                 dut_blank;
  logic                        dut_switching;
  logic                        dut_busy;
  override_state_t             dut_state;

  ag_dpwm u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .run_i          (run),
      .active_i       (active),
      .slot_i         (slot),
      .n_slots_i      (n_slots),
      .duty_i         (duty),
      .override_i     (override_cmd),
      .kill_i         (kill),
      .oc_cut_i       (oc_cut),
      .low_disable_i  (low_disable),
      .iph_avg_i      (iph_avg),
      .iph_i          (iph),
      .now_i          (now),
      .isum_i         (isum),
      .duty_ff_i      (duty_ff),
      .slope_up_i     (slope_up),
      .slope_down_i   (slope_down),
      .vout_i         ('0),
      .vref_i         ('0),
      .inv_vin_i      ('0),
      .pwmh_o         (dut_pwmh),
      .pwml_o         (dut_pwml),
      .gate_o         (dut_gate),
      .wrap_o         (dut_wrap),
      .cstart_o       (dut_cstart),
      .blank_o        (dut_blank),
      .switching_o    (dut_switching),
      .override_busy_o(dut_busy),
      .override_state_o(dut_state)
  );

  // REFERENCE MODEL
  phase_mask_t model_pwmh;
  phase_mask_t model_pwml;
  logic        model_wrap;
  phase_mask_t model_cstart;
  phase_mask_t model_blank;
  logic        model_switching;
  logic        model_busy;
  override_state_t model_state;
  int          model_master;
  int          model_period;

  tb_dpwm_model u_model (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .run_i          (run),
      .active_i       (active),
      .slot_i         (slot),
      .n_slots_i      (n_slots),
      .duty_i         (duty),
      .override_i     (override_cmd),
      .kill_i         (kill),
      .oc_cut_i       (oc_cut),
      .low_disable_i  (low_disable),
      .iph_avg_i      (iph_avg),
      .iph_i          (iph),
      .now_i          (now),
      .duty_ff_i      (duty_ff),
      .slope_up_i     (slope_up),
      .slope_down_i   (slope_down),
      .pwmh_o         (model_pwmh),
      .pwml_o         (model_pwml),
      .wrap_o         (model_wrap),
      .cstart_o       (model_cstart),
      .blank_o        (model_blank),
      .switching_o    (model_switching),
      .override_busy_o(model_busy),
      .override_state_o(model_state),
      .master_o       (model_master),
      .period_o       (model_period)
  );

  // STANDALONE GUARD FOR REQUEST FUZZING
  logic  [   DeadW-1:0] fuzz_dead_hl;
  logic  [   DeadW-1:0] fuzz_dead_lh;
  logic  [MinTimeW-1:0] fuzz_min_on;
  logic  [MinTimeW-1:0] fuzz_min_off;
  gate_t                fuzz_request;
  logic                 fuzz_kill;
  logic                 fuzz_cut;
  logic                 fuzz_low_disable;
  gate_t                fuzz_dut_gate;
  logic                 fuzz_dut_blank;
  gate_t                fuzz_model_gate;
  logic                 fuzz_model_blank;

  ag_gate_guard u_fuzz_guard (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .dead_hl_i    (fuzz_dead_hl),
      .dead_lh_i    (fuzz_dead_lh),
      .min_on_i     (fuzz_min_on),
      .min_off_i    (fuzz_min_off),
      .request_i    (fuzz_request),
      .kill_i       (fuzz_kill),
      .oc_cut_i     (fuzz_cut),
      .low_disable_i(fuzz_low_disable),
      .gate_o       (fuzz_dut_gate),
      .blank_o      (fuzz_dut_blank)
  );

  tb_guard_model u_fuzz_model (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .dead_hl_i    (fuzz_dead_hl),
      .dead_lh_i    (fuzz_dead_lh),
      .min_on_i     (fuzz_min_on),
      .min_off_i    (fuzz_min_off),
      .request_i    (fuzz_request),
      .kill_i       (fuzz_kill),
      .oc_cut_i     (fuzz_cut),
      .low_disable_i(fuzz_low_disable),
      .gate_o       (fuzz_model_gate),
      .blank_o      (fuzz_model_blank)
  );

  // ERRORS
  int errors;

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors >= MaxErrors) begin
      $fatal(1, "too many errors");
    end
  endfunction

  // RANDOM NUMBERS
  // A private xorshift keeps the draws the same in every simulator.
  int unsigned rng_state;

  function automatic int unsigned random_word();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'(random_word() % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return random_range(0, 99) < percent;
  endfunction

  // SCOREBOARD
  bit compare_en;

  always @(negedge clk) begin
    if (compare_en) begin
      if (dut_pwmh !== model_pwmh) fail($sformatf("pwmh %b, model %b", dut_pwmh, model_pwmh));
      if (dut_pwml !== model_pwml) fail($sformatf("pwml %b, model %b", dut_pwml, model_pwml));
      if (dut_wrap !== model_wrap) fail($sformatf("wrap %b, model %b", dut_wrap, model_wrap));
      if (dut_cstart !== model_cstart)
        fail($sformatf("cstart %b, model %b", dut_cstart, model_cstart));
      if (dut_blank !== model_blank) fail($sformatf("blank %b, model %b", dut_blank, model_blank));
      if (dut_switching !== model_switching) fail("switching differs from the model");
      if (dut_busy !== model_busy)
        fail($sformatf("override busy %b, model %b", dut_busy, model_busy));
      if (dut_state !== model_state)
        fail($sformatf("override state %p, model %p", dut_state, model_state));
      for (int p = 0; p < NumPhases; p++) begin
        if (dut_gate[p].high !== dut_pwmh[p] || dut_gate[p].low !== dut_pwml[p]) begin
          fail($sformatf("gate_o of phase %0d differs from the pins", p));
        end
      end
    end
    if (fuzz_dut_gate !== fuzz_model_gate || fuzz_dut_blank !== fuzz_model_blank) begin
      fail($sformatf(
           "fuzz guard %b blank %b, model %b blank %b",
           fuzz_dut_gate,
           fuzz_dut_blank,
           fuzz_model_gate,
           fuzz_model_blank
           ));
    end
  end

  // PIN INVARIANTS
  // Whole cycles before this one, counted from the pins only.
  int        high_on_run        [NumPhases];
  int        high_off_run       [NumPhases];
  int        low_off_run        [NumPhases];
  int        kill_run;
  int        cut_run            [NumPhases];
  cfg_dpwm_t cfg_before;
  logic      low_disable_before;
  logic      kill_before;

  function automatic int at_least_one(int value);
    return (value < 1) ? 1 : value;
  endfunction

  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_run = 0;
      for (int p = 0; p < NumPhases; p++) begin
        high_on_run[p]  = 0;
        high_off_run[p] = 0;
        low_off_run[p]  = 0;
        cut_run[p]      = 0;
      end
    end else begin
      for (int p = 0; p < NumPhases; p++) begin
        bit high_rose;
        bit high_fell;
        bit low_rose;
        high_rose = dut_pwmh[p] && high_on_run[p] == 0;
        high_fell = !dut_pwmh[p] && high_on_run[p] != 0;
        low_rose  = dut_pwml[p] && low_off_run[p] != 0;
        if (dut_pwmh[p] && dut_pwml[p]) fail($sformatf("phase %0d both gates on", p));
        if (high_rose && low_off_run[p] < at_least_one(int'(cfg_before.dead_lh))) begin
          fail($sformatf(
               "phase %0d high rose %0d after low, dead %0d", p, low_off_run[p], cfg_before.dead_lh
               ));
        end
        if (high_rose && high_off_run[p] < at_least_one(int'(cfg_before.min_off))) begin
          fail($sformatf(
               "phase %0d high off for %0d, min off %0d", p, high_off_run[p], cfg_before.min_off));
        end
        if (low_rose && high_off_run[p] < at_least_one(int'(cfg_before.dead_hl))) begin
          fail($sformatf(
               "phase %0d low rose %0d after high, dead %0d", p, high_off_run[p], cfg_before.dead_hl
               ));
        end
        if (high_fell && high_on_run[p] < at_least_one(int'(cfg_before.min_on))) begin
          fail($sformatf(
               "phase %0d high on for %0d, min on %0d", p, high_on_run[p], cfg_before.min_on));
        end
        if (kill_run >= 1 && dut_pwml[p]) fail($sformatf("phase %0d low on under kill", p));
        if (kill_run >= at_least_one(int'(cfg_before.min_on)) && dut_pwmh[p]) begin
          fail($sformatf("phase %0d high on %0d cycles into a kill", p, kill_run));
        end
        if (cut_run[p] >= at_least_one(int'(cfg_before.min_on)) && dut_pwmh[p]) begin
          fail($sformatf("phase %0d high on %0d cycles into a cut", p, cut_run[p]));
        end
        if (high_rose && (kill_before || cut_run[p] != 0)) begin
          fail($sformatf("phase %0d high rose against a kill or cut", p));
        end
        if (low_disable_before && dut_pwml[p])
          fail($sformatf("phase %0d low on under low disable", p));
        if (dut_blank[p] !== (dut_pwmh[p] && high_on_run[p] + 1 < int'(cfg.min_on))) begin
          fail($sformatf("phase %0d blank %b with high on for %0d", p, dut_blank[p], high_on_run[p]
               ));
        end

        high_on_run[p]  = dut_pwmh[p] ? high_on_run[p] + 1 : 0;
        high_off_run[p] = dut_pwmh[p] ? 0 : high_off_run[p] + 1;
        low_off_run[p]  = dut_pwml[p] ? 0 : low_off_run[p] + 1;
        cut_run[p]      = oc_cut[p] ? cut_run[p] + 1 : 0;
      end
      kill_run = kill ? kill_run + 1 : 0;
    end
    cfg_before         = cfg;
    low_disable_before = low_disable;
    kill_before        = kill;
  end

  // PIN LOG
  int          wrap_log     [        $];
  int          cstart_log   [NumPhases] [$];
  int          high_rise_log[NumPhases] [$];
  int          high_fall_log[NumPhases] [$];
  int          low_rise_log [NumPhases] [$];
  int          low_fall_log [NumPhases] [$];
  phase_mask_t pwmh_before;
  phase_mask_t pwml_before;
  int          last_cstart  [NumPhases];

  always @(negedge clk) begin
    if (rst_n) begin
      if (dut_wrap) wrap_log.push_back(cycle);
      for (int p = 0; p < NumPhases; p++) begin
        if (dut_cstart[p]) begin
          cstart_log[p].push_back(cycle);
          last_cstart[p] = cycle;
        end
        if (dut_pwmh[p] && !pwmh_before[p]) high_rise_log[p].push_back(cycle);
        if (!dut_pwmh[p] && pwmh_before[p]) high_fall_log[p].push_back(cycle);
        if (dut_pwml[p] && !pwml_before[p]) low_rise_log[p].push_back(cycle);
        if (!dut_pwml[p] && pwml_before[p]) low_fall_log[p].push_back(cycle);
      end
    end
    pwmh_before = dut_pwmh;
    pwml_before = dut_pwml;
  end

  task automatic clear_logs();
    wrap_log.delete();
    for (int p = 0; p < NumPhases; p++) begin
      cstart_log[p].delete();
      high_rise_log[p].delete();
      high_fall_log[p].delete();
      low_rise_log[p].delete();
      low_fall_log[p].delete();
    end
  endtask

  // SEQUENCING HELPERS
  task automatic step(int cycles = 1);
    repeat (cycles) begin
      @(posedge clk);
      #(PinSettle);
    end
  endtask

  task automatic wait_wraps(int count);
    repeat (count) begin
      do step(); while (!dut_wrap);
    end
  endtask

  // gives up after two of the longest periods, as a commit can shorten the period
  task automatic wait_master(int position);
    int waited;
    waited = 0;
    do begin
      step();
      waited++;
    end while (model_master != position && waited < 2 * 667);
  endtask

  task automatic wait_cstart(int phase);
    do step(); while (!dut_cstart[phase]);
  endtask

  task automatic wait_idle();
    while (dut_busy) step();
  endtask

  function automatic int clamp_period(int value);
    if (value < 167) return 167;
    if (value > 667) return 667;
    return value;
  endfunction

  function automatic int expected_offset(int phase_slot, int period, int slots);
    if (slots == 0) slots = 1;
    if (slots > NumPhases) slots = NumPhases;
    if (phase_slot >= slots) phase_slot = 0;
    return phase_slot * period / slots;
  endfunction

  // integer on-time without dither
  function automatic int plain_ticks(int phase_duty, int period);
    return (phase_duty * period / 4096) / 16;
  endfunction

  task automatic set_defaults();
    cfg.period    = period_t'(333);
    cfg.dead_hl   = 4;
    cfg.dead_lh   = 4;
    cfg.min_on    = 10;
    cfg.min_off   = 10;
    cfg.dither_en = 1'b1;
    // Phase currents well above the ripple, so no edge is compensated unless
    // a test asks for it.
    cfg.dt_comp_en = 1'b1;
    duty_ff        = duty_t'(16'h1555);
    slope_up       = slope_t'(18'h0_2EEF);
    slope_down     = slope_t'(18'h0_0445);
    for (int p = 0; p < NumPhases; p++) iph_avg[p] = ival_t'(200);
    run           = 1'b1;
    active        = '1;
    n_slots       = phase_cnt_t'(NumPhases);
    for (int p = 0; p < NumPhases; p++) begin
      slot[p] = phase_idx_t'(p);
      duty[p] = duty_t'(16'h4000);
    end
    override_cmd     = '0;
    kill             = 1'b0;
    oc_cut           = '0;
    low_disable      = 1'b0;
    fuzz_dead_hl     = '0;
    fuzz_dead_lh     = '0;
    fuzz_min_on      = '0;
    fuzz_min_off     = '0;
    fuzz_request     = '0;
    fuzz_kill        = 1'b0;
    fuzz_cut         = 1'b0;
    fuzz_low_disable = 1'b0;
  endtask

  task automatic reset_block();
    rst_n = 1'b0;
    step(3);
    rst_n = 1'b1;
    step();
  endtask

  task automatic pulse_load(bit high_first, int t_on, int t_hold, int t_off, int hold_duty);
    override_cmd.load       = 1'b1;
    override_cmd.high_first = high_first;
    override_cmd.t_on       = tick_t'(t_on);
    override_cmd.t_hold     = tick_t'(t_hold);
    override_cmd.t_off      = tick_t'(t_off);
    override_cmd.hold_duty  = duty_t'(hold_duty);
    step();
    override_cmd = '0;
  endtask

  // TESTS
  `include "tb_dpwm_tests.svh"

  // MAIN
  string test_name;
  int    seed;

  initial begin
    rst_n          = 1'b0;
    errors         = 0;
    isum           = '0;
    iph            = '0;
    compare_en     = 1'b0;
    track_en       = 1'b0;
    kill_left      = 0;
    cut_left       = '{default: 0};
    watchdog_limit = 400000;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "dpwm_random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng_state = 32'h9e3779b9 ^ (seed * 32'h85ebca6b);
    if (rng_state == 0) rng_state = 1;

    set_defaults();
    #(PinSettle);
    reset_block();
    compare_en = 1'b1;

    case (test_name)
      "dpwm_period":     test_period();
      "dpwm_dither":     test_dither();
      "dpwm_dither_restart": test_dither_restart();
      "dpwm_dead":       test_dead();
      "dpwm_dead_comp":  test_dead_comp();
      "dpwm_dead_comp_sample": test_dead_comp_sample();
      "dpwm_random":     test_random();
      "dpwm_guard_fuzz": test_guard_fuzz();
      "dpwm_override":   test_override();
      "dpwm_kill":       test_kill();
      "dpwm_reset":      test_reset();
      "dpwm_commit":     test_commit();
      "dpwm_late_add":   test_late_add();
      "dpwm_join":       test_join();
      "dpwm_hold_dither": test_hold_dither();
      default:           $fatal(1, "unknown test %s", test_name);
    endcase

    step(4);
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
