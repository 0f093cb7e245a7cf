`timescale 1ns / 1ps

module tb_top;
  import ag_pkg::*;

  localparam realtime ClockHalf = 1.5ns;
  localparam int ClockPs = 3000;
  localparam longint WatchdogDefault = 2_000_000;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #(ClockHalf) clk = ~clk;

  // DUT PORTS
  logic                  apb_psel;
  logic                  apb_penable;
  logic                  apb_pwrite;
  logic [ApbAddrW-1:0]   apb_paddr;
  logic [ApbDataW-1:0]   apb_pwdata;
  logic [3:0]            apb_pstrb;
  logic [2:0]            apb_pprot;
  logic [ApbDataW-1:0]   apb_prdata;
  logic                  apb_pready;
  logic                  apb_pslverr;
  vcode_t                vout_code;
  logic                  vout_stb;
  icode_t [NumPhases-1:0] iph_code;
  phase_mask_t           iph_stb;
  vincode_t              vin_code;
  logic                  vin_stb;
  phase_mask_t           pwmh;
  phase_mask_t           pwml;
  phase_mask_t           drv_fault;
  logic                  irq;

  ag_top u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .apb_psel_i   (apb_psel),
    .apb_penable_i(apb_penable),
    .apb_pwrite_i (apb_pwrite),
    .apb_paddr_i  (apb_paddr),
    .apb_pwdata_i (apb_pwdata),
    .apb_pstrb_i  (apb_pstrb),
    .apb_pprot_i  (apb_pprot),
    .apb_prdata_o (apb_prdata),
    .apb_pready_o (apb_pready),
    .apb_pslverr_o(apb_pslverr),
    .vout_code_i  (vout_code),
    .vout_stb_i   (vout_stb),
    .iph_code_i   (iph_code),
    .iph_stb_i    (iph_stb),
    .vin_code_i   (vin_code),
    .vin_stb_i    (vin_stb),
    .pwmh_o       (pwmh),
    .pwml_o       (pwml),
    .drv_fault_i  (drv_fault),
    .irq_o        (irq)
  );

  `include "tb_rig.svh"
  `include "ag_apb.svh"

  // POWER STAGE AND CONVERTERS
  // The rig runs at the falling edge: it sees the gates of the tick that is
  // ending and drives the strobes that the block takes at the next rising edge.
  bit          bench_pwm_on;  // the stage follows the bench's own gates
  phase_mask_t bench_pwmh;
  phase_mask_t bench_pwml;
  phase_mask_t stage_high;
  phase_mask_t stage_low;

  // The stage ignores the block's gates until the first reset, because they
  // start in any state and the driver model would latch an overlap fault.
  bit stage_armed = 1'b0;

  always @(negedge rst_n) stage_armed <= 1'b1;

  assign stage_high = bench_pwm_on ? bench_pwmh : (stage_armed ? pwmh : '0);
  assign stage_low  = bench_pwm_on ? bench_pwml : (stage_armed ? pwml : '0);

  initial begin
    vout_code = '0;
    vout_stb = 1'b0;
    iph_code = '0;
    iph_stb = '0;
    vin_code = '0;
    vin_stb = 1'b0;
    drv_fault = '0;
    bench_pwm_on = 1'b0;
  end

  // KILL BOUNDS
  // A test arms the watch with the clock that holds the trigger and the class's
  // bound. From that clock on the gates of cycle n are checked here, at the
  // falling edge of the rig's clock n.
  bit     kill_armed = 1'b0;
  longint kill_clock0;
  longint kill_deadline;
  string  kill_cause;
  int     kill_late = 0;
  longint kill_seen_off = -1;

  // RIG CLOCK
  always @(negedge clk) begin
    int vout_strobe;
    int vout_value;
    int iph_strobe;
    int iph_value[8];
    int vin_strobe;
    int vin_value;
    int fault;

    if (kill_armed && rst_n === 1'b1) begin
      if ((pwmh | pwml) === '0 && kill_seen_off < 0) kill_seen_off = tb_clock();
      if (tb_clock() >= kill_deadline && (pwmh | pwml) !== '0) begin
        kill_late++;
        if (kill_late <= 4)
          $error("%s: gates 0x%02h/0x%02h still on %0d clocks past the bound", kill_cause, pwmh,
                 pwml, tb_clock() - kill_deadline);
      end
    end

    tb_rig_clock(int'(stage_high), int'(stage_low), vout_strobe, vout_value, iph_strobe,
                 iph_value, vin_strobe, vin_value, fault);
    vout_stb <= vout_strobe[0];
    vout_code <= vout_value[VCodeW-1:0];
    iph_stb <= iph_strobe[NumPhases-1:0];
    for (int k = 0; k < NumPhases; k++) iph_code[k] <= iph_value[k][ICodeW-1:0];
    vin_stb <= vin_strobe[0];
    vin_code <= vin_value[VinCodeW-1:0];
    drv_fault <= fault[NumPhases-1:0];
  end

  // Every input of the block is known once reset has been released.
  always @(posedge clk) begin
    if (rst_n === 1'b1 &&
        $isunknown({vout_code, vout_stb, iph_code, iph_stb, vin_code, vin_stb, drv_fault,
                    apb_psel, apb_penable}))
      $error("unknown value driven into the block");
  end

  // GATE CHECKS
  tb_shadow_t gate_limits;
  int pin_overlaps;
  int pin_dead;
  int pin_min_on;
  int pin_min_off;
  int pin_reset;
  int pin_unknown;

  function automatic int tb_looser(input int committed, input int written);
    return (commit_pending && written < committed) ? written : committed;
  endfunction

  always_comb begin
    gate_limits = shadow_committed;
    gate_limits.dead_hl = tb_looser(shadow_committed.dead_hl, shadow_written.dead_hl);
    gate_limits.dead_lh = tb_looser(shadow_committed.dead_lh, shadow_written.dead_lh);
    gate_limits.min_on = tb_looser(shadow_committed.min_on, shadow_written.min_on);
    gate_limits.min_off = tb_looser(shadow_committed.min_off, shadow_written.min_off);
  end

  ag_pin_checker #(
    .Name("pins")
  ) u_pin_check (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .pwmh_i    (pwmh),
    .pwml_i    (pwml),
    .dead_hl_i (DeadW'(gate_limits.dead_hl)),
    .dead_lh_i (DeadW'(gate_limits.dead_lh)),
    .min_on_i  (MinTimeW'(gate_limits.min_on)),
    .min_off_i (MinTimeW'(gate_limits.min_off)),
    .quiet_i   (1'b0),
    .overlaps_o(pin_overlaps),
    .dead_o    (pin_dead),
    .min_on_o  (pin_min_on),
    .min_off_o (pin_min_off),
    .reset_o   (pin_reset),
    .unknown_o (pin_unknown)
  );

  // The bench's own gates have a checker with fixed limits, for the self-test.
  logic bench_check_rst_n;
  int   bench_overlaps;
  int   bench_dead_errors;
  int   bench_min_on;
  int   bench_min_off;
  int   bench_reset_errors;
  int   bench_unknown;

  initial bench_check_rst_n = 1'b1;

  ag_pin_checker #(
    .Name("bench gates")
  ) u_bench_check (
    .clk_i     (clk),
    .rst_ni    (bench_check_rst_n),
    .pwmh_i    (bench_pwmh),
    .pwml_i    (bench_pwml),
    .dead_hl_i (DeadW'(4)),
    .dead_lh_i (DeadW'(4)),
    .min_on_i  (MinTimeW'(10)),
    .min_off_i (MinTimeW'(10)),
    .quiet_i   (1'b1),
    .overlaps_o(bench_overlaps),
    .dead_o    (bench_dead_errors),
    .min_on_o  (bench_min_on),
    .min_off_o (bench_min_off),
    .reset_o   (bench_reset_errors),
    .unknown_o (bench_unknown)
  );

  function automatic int tb_pin_violations();
    return pin_overlaps + pin_dead + pin_min_on + pin_min_off + pin_reset + pin_unknown + kill_late;
  endfunction

  // TEST SUPPORT
  string  test_name;
  bit     test_go = 1'b0;
  bit     test_matched = 1'b0;
  bit     test_done = 1'b0;
  string  coef_file;
  real    vadc_noise;
  real    iadc_noise;
  int     test_seed;
  int     test_errors;
  longint watchdog_limit;

  // A failed check is printed and counted, and the test goes on so that every
  // figure is still measured. The verdict at the end raises the error.
  function automatic void tb_fail(input string text);
    test_errors++;
    $display("%s: check failed at %0.3f us: %s", test_name, $realtime / 1000.0, text);
  endfunction

  function automatic void tb_check(input bit ok, input string text);
    if (!ok) tb_fail(text);
  endfunction

  function automatic void tb_watchdog(input longint clocks);
    watchdog_limit = tb_clock() + clocks;
  endfunction

  function automatic real tb_us();
    return $realtime / 1000.0;
  endfunction

  task automatic tb_wait_clocks(input longint clocks);
    repeat (clocks) @(posedge clk);
  endtask

  task automatic tb_wait_us(input real us);
    repeat ($rtoi(us * 1000.0 * 1000.0 / ClockPs)) @(posedge clk);
  endtask

  // Reset is asserted at a random point inside the clock period and released
  // away from the rising edge.
  task automatic tb_reset(input int clocks);
    #($urandom_range(2800, 100) * 1ps);
    rst_n = 1'b0;
    reset_count++;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    tb_shadow_reset();
    repeat (clocks) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  `include "tb_env.svh"

  // TESTS
  `include "tests/env_selftest.svh"
  `include "tests/reset_traffic.svh"
  `include "tests/regs_smoke.svh"
  `include "tests/cold_start.svh"
  `include "tests/prebias_start.svh"
  `include "tests/steady_state.svh"
  `include "tests/load_step_linear.svh"
  `include "tests/vref_ramp.svh"
  `include "tests/current_balance.svh"
  `include "tests/driver_fault_kill.svh"
  `include "tests/model_lib.svh"
  `include "tests/model_selftest.svh"
  `include "tests/commit_rules.svh"
  `include "tests/bank_swap.svh"
  `include "tests/faults.svh"
  `include "tests/reset_alone.svh"
  `include "tests/cover_config.svh"
  `include "tests/cover_converters.svh"
  `include "tests/random_traffic.svh"
  `include "tests/outlier_cases.svh"
  `include "tests/comp_freq_drive.svh"
  `include "tests/ramp_steps.svh"
  `include "tests/pin_watch.svh"
  `include "tests/shed_cases.svh"
  `include "tests/handover_cases.svh"
  `include "tests/sensor_loop.svh"
  `include "tests/kill_bounds.svh"
  `include "tests/corner_steps.svh"
  `include "tests/reset_load.svh"
  `include "tests/false_trigger.svh"
  `include "tests/tdet_cases.svh"
  `include "tests/tob_lib.svh"
  `include "tests/tob_sequence.svh"
  `include "tests/tob_targets.svh"
  `include "tests/tob_handback.svh"
  `include "tests/tob_fallback.svh"
  `include "tests/tob_corners.svh"
  `include "tests/tob_modes.svh"
  `include "tests/tob_smoke.svh"
  `include "tests/gls_tob.svh"
  `include "tests/evcap_log.svh"
  `include "tests/evcap_capture.svh"
  `include "tests/pest_adapt.svh"
  `include "tests/tob_suspect.svh"
  `include "tests/tob_cover.svh"
  `include "tests/cover2_transient.svh"
  `include "tests/cover2_sense.svh"
  `include "tests/cover2_config.svh"
  `include "tests/false_trip_cases.svh"
  `include "tests/tob_landing.svh"
  `include "tests/tob_window_bound.svh"
  `include "tests/tob_reference.svh"
  `include "ag_window_check.svh"
  `include "tests/comp_saturation.svh"
  `include "tests/tob_reference_moves.svh"
  `include "tests/false_trip_removal_step.svh"
  `include "tests/dead_time_balance.svh"
  `include "tests/evcap_arm_read.svh"
  `include "tests/rotation_in_event.svh"
  `include "tests/tdet_window_commit.svh"
  `include "tests/tob_restarts.svh"
  `include "tests/tob_fast_ramp_steps.svh"
  `include "tests/false_trip_opposite.svh"
  `include "tests/tob_land_cap_tries.svh"
  `include "tests/false_trip_opposite_latency.svh"
  `include "tests/false_trip_pairs.svh"
  `include "tests/tob_window_spread.svh"

  // Every test runs in its own process, started when its name is selected.
  // One process per test keeps each generated function small in Verilator.
  `define TB_TEST(name, call) \
    initial begin \
      wait (test_go); \
      if (test_name == name) begin \
        test_matched = 1'b1; \
        call; \
        test_done = 1'b1; \
      end \
    end

  `TB_TEST("env_selftest", test_env_selftest())
  `TB_TEST("reset_traffic", test_reset_traffic())
  `TB_TEST("regs_smoke", test_regs_smoke())
  `TB_TEST("cold_start", test_cold_start())
  `TB_TEST("prebias_start", test_prebias_start())
  `TB_TEST("steady_default", test_steady(tb_op(8, 1000, 12000, 1000, 0.4)))
  `TB_TEST("steady_1ph_1v0", test_steady(tb_op(1, 1000, 12000, 1000, 0.4)))
  `TB_TEST("steady_4ph_2mhz_0v5", test_steady(tb_op(4, 2000, 5000, 500, 0.4)))
  `TB_TEST("steady_8ph_500k_1v5", test_steady(tb_op(8, 500, 12000, 1500, 0.4)))
  `TB_TEST("steady_8ph_5v_1v5", test_steady(tb_op(8, 1000, 5000, 1500, 0.4)))
  `TB_TEST("steady_1ph_500k_5v_0v5", test_steady(tb_op(1, 500, 5000, 500, 0.4)))
  `TB_TEST("steady_1ph_500k_5v_1v0", test_steady(tb_op(1, 500, 5000, 1000, 0.4)))
  `TB_TEST("steady_1ph_500k_5v_1v5", test_steady(tb_op(1, 500, 5000, 1500, 0.4)))
  `TB_TEST("steady_1ph_500k_1v0", test_steady(tb_op(1, 500, 12000, 1000, 0.4)))
  `TB_TEST("steady_1ph_500k_1v5", test_steady(tb_op(1, 500, 12000, 1500, 0.4)))
  `TB_TEST("steady_1ph_5v_1v0", test_steady(tb_op(1, 1000, 5000, 1000, 0.4)))
  `TB_TEST("steady_1ph_5v_1v5", test_steady(tb_op(1, 1000, 5000, 1500, 0.4)))
  `TB_TEST("steady_4ph_500k_5v_1v0", test_steady(tb_op(4, 500, 5000, 1000, 0.4)))
  `TB_TEST("steady_4ph_500k_5v_1v5", test_steady(tb_op(4, 500, 5000, 1500, 0.4)))
  `TB_TEST("steady_8ph_500k_5v_1v0", test_steady(tb_op(8, 500, 5000, 1000, 0.4)))
  `TB_TEST("load_step_linear", test_load_step_linear())
  `TB_TEST("vref_ramp", test_vref_ramp())
  `TB_TEST("current_balance", test_current_balance())
  `TB_TEST("driver_fault_kill", test_driver_fault_kill())
  `TB_TEST("model_selftest", test_model_selftest())
  `TB_TEST("commit_disabled", test_commit_disabled())
  `TB_TEST("commit_enabled", test_commit_enabled())
  `TB_TEST("mode_bump", test_mode_bump())
  `TB_TEST("bank_swap", test_bank_swap())
  `TB_TEST("fault_oc", test_fault_oc())
  `TB_TEST("fault_ov", test_fault_ov())
  `TB_TEST("fault_uv", test_fault_uv())
  `TB_TEST("fault_sensor", test_fault_sensor())
  `TB_TEST("fault_driver", test_fault_driver())
  `TB_TEST("hiccup_retry", test_hiccup_retry())
  `TB_TEST("latch_clear", test_latch_clear())
  `TB_TEST("short_soft_start", test_short_soft_start())
  `TB_TEST("reset_alone", test_reset_alone())
  `TB_TEST("cover_commit", test_cover_commit())
  `TB_TEST("cover_converters", test_cover_converters())
  `TB_TEST("random_traffic", test_random_traffic())
  `TB_TEST("oc_outliers", test_oc_outliers())
  `TB_TEST("isum_single_reject", test_isum_single_reject())
  `TB_TEST("comp_freq_drive", test_comp_freq_drive())
  `TB_TEST("ramp_steps", test_ramp_steps())
  `TB_TEST("shed_step_100", test_shed_step(100.0))
  `TB_TEST("shed_step_150", test_shed_step(150.0))
  `TB_TEST("shed_ramp", test_shed_ramp())
  `TB_TEST("rotate_load", test_rotate_load())
  `TB_TEST("rotate_500k", test_rotate_500k())
  `TB_TEST("rotate_500k_1ph", test_rotate_slow(1, 1500))
  `TB_TEST("rotate_500k_4ph_1v0", test_rotate_slow(4, 1000))
  `TB_TEST("commit_shed_load", test_commit_shed_load())
  `TB_TEST("sensor_noise_loop", test_sensor_noise_loop())
  `TB_TEST("sensor_stuck_kill", test_sensor_stuck_kill())
  `TB_TEST("sensor_missing_kill", test_sensor_missing_kill())
  `TB_TEST("sensor_sat_stuck", test_sensor_sat_stuck())
  `TB_TEST("kill_bound_oc", test_kill_bound_oc())
  `TB_TEST("kill_bound_ov", test_kill_bound_ov())
  `TB_TEST("kill_bound_uv", test_kill_bound_uv())
  `TB_TEST("step_in_ramp", test_step_in_ramp())
  `TB_TEST("step_low_vin", test_step_low_vin())
  `TB_TEST("reset_under_load", test_reset_under_load())
  `TB_TEST("tdet_linear", test_tdet_linear())
  `TB_TEST("tdet_shed", test_tdet_shed())
  `TB_TEST("tdet_tob_plaus_far", test_tdet_tob_plaus(5000.0))
  `TB_TEST("tdet_tob_plaus_true", test_tdet_tob_plaus(1000.0))
  `TB_TEST("false_trig_short", test_false_triggers(TOB, 125_000))
  `TB_TEST("false_trig_tob_1", test_false_triggers(TOB, 500_000, 1'b0))
  `TB_TEST("false_trig_tob_2", test_false_triggers(TOB, 500_000, 1'b0))
  `TB_TEST("false_trig_tob_3", test_false_triggers(TOB, 500_000, 1'b0))
  `TB_TEST("false_trig_tob_4", test_false_triggers(TOB, 500_000, 1'b0))
  `TB_TEST("false_trig_tob_5", test_false_triggers(TOB, 500_000, 1'b0))
  `TB_TEST("false_trig_tob_6", test_false_triggers(TOB, 500_000, 1'b0))
  `TB_TEST("false_trig_linear_1", test_false_triggers(LINEAR, 500_000, 1'b0))
  `TB_TEST("false_trig_linear_2", test_false_triggers(LINEAR, 500_000, 1'b0))
  `TB_TEST("false_trig_req_short", test_false_triggers(TOB, 125_000, 1'b1, 0.0))
  `TB_TEST("false_trig_req_tob_1", test_false_triggers(TOB, 500_000, 1'b0, 0.0))
  `TB_TEST("false_trig_req_tob_2", test_false_triggers(TOB, 500_000, 1'b0, 0.0))
  `TB_TEST("false_trig_req_tob_3", test_false_triggers(TOB, 500_000, 1'b0, 0.0))
  `TB_TEST("false_trig_req_tob_4", test_false_triggers(TOB, 500_000, 1'b0, 0.0))
  `TB_TEST("false_trig_req_tob_5", test_false_triggers(TOB, 500_000, 1'b0, 0.0))
  `TB_TEST("false_trig_req_tob_6", test_false_triggers(TOB, 500_000, 1'b0, 0.0))
  `TB_TEST("false_trig_req_linear_1", test_false_triggers(LINEAR, 500_000, 1'b0, 0.0))
  `TB_TEST("false_trig_req_linear_2", test_false_triggers(LINEAR, 500_000, 1'b0, 0.0))
  `TB_TEST("tob_sequence", test_tob_sequence())
  `TB_TEST("tob_latency", test_tob_latency())
  `TB_TEST("tob_perf_0", test_tob_perf(0))
  `TB_TEST("tob_perf_1", test_tob_perf(1))
  `TB_TEST("tob_perf_2", test_tob_perf(2))
  `TB_TEST("tob_perf_3", test_tob_perf(3))
  `TB_TEST("tob_perf_4", test_tob_perf(4))
  `TB_TEST("tob_perf_5", test_tob_perf(5))
  `TB_TEST("tob_perf_6", test_tob_perf(6))
  `TB_TEST("tob_perf_7", test_tob_perf(7))
  `TB_TEST("tob_perf2_0", test_tob_perf(0, "tob_perf2"))
  `TB_TEST("tob_perf2_1", test_tob_perf(1, "tob_perf2"))
  `TB_TEST("tob_perf2_2", test_tob_perf(2, "tob_perf2"))
  `TB_TEST("tob_perf2_3", test_tob_perf(3, "tob_perf2"))
  `TB_TEST("tob_perf2_4", test_tob_perf(4, "tob_perf2"))
  `TB_TEST("tob_perf2_5", test_tob_perf(5, "tob_perf2"))
  `TB_TEST("tob_perf2_6", test_tob_perf(6, "tob_perf2"))
  `TB_TEST("tob_perf2_7", test_tob_perf(7, "tob_perf2"))
  `TB_TEST("outlier_pair_linear", test_outlier_pair(LINEAR, "outlier_pair_linear"))
  `TB_TEST("outlier_pair_tob", test_outlier_pair(TOB, "outlier_pair_tob"))
  `TB_TEST("false_trip_10a", test_false_trip(FtValleyLowAmps, "false_trip_10a"))
  `TB_TEST("false_trip_50a", test_false_trip(FtValleyHighAmps, "false_trip_50a"))
  `TB_TEST("false_trip_real_steps", test_false_trip_real_steps())
  `TB_TEST("false_trip_then_step", test_false_trip_then_step())
  `TB_TEST("false_trip_takeover_latency", test_false_trip_takeover_latency())
  `TB_TEST("tob_soft_start_5000", test_tob_start_lag(5000))
  `TB_TEST("tob_soft_start_30000", test_tob_start_lag(30000))
  `TB_TEST("tob_ramp_lag_quiet", test_tob_ramp_lag_quiet())
  `TB_TEST("first_step_up_10a", test_first_step(10.0, 90.0, "first_step_up_10a"))
  `TB_TEST("first_step_up_50a", test_first_step(50.0, 130.0, "first_step_up_50a"))
  `TB_TEST("first_step_down_10a", test_first_step(90.0, 10.0, "first_step_down_10a"))
  `TB_TEST("first_step_down_50a", test_first_step(130.0, 50.0, "first_step_down_50a"))
  `TB_TEST("tob_dr01_release_1v0", test_tob_dr01_release_1v0())
  `TB_TEST("tob_dr01_release_0v5", test_tob_dr01_release_0v5())
  `TB_TEST("tob_dr01_step_5v", test_tob_dr01_step_5v())
  `TB_TEST("tob_dr02_cut", test_tob_dr02_cut())
  `TB_TEST("tob_handback_1ph", test_tob_handback(1, 0.0, 1.0))
  `TB_TEST("tob_handback_8ph", test_tob_handback(8, 0.2, 0.8))
  `TB_TEST("tob_limited_12v_1v5", test_tob_limited_12v_1v5())
  `TB_TEST("tob_observer", test_tob_observer())
  `TB_TEST("tob_fb_volt_invalid", test_tob_fb_volt_invalid())
  `TB_TEST("tob_fb_sum_invalid", test_tob_fb_sum_invalid())
  `TB_TEST("tob_fb_headroom", test_tob_fb_headroom())
  `TB_TEST("tob_fb_plausibility", test_tob_fb_plausibility())
  `TB_TEST("tob_fb_oc_cut", test_tob_fb_oc_cut())
  `TB_TEST("tob_fb_protection", test_tob_fb_protection())
  `TB_TEST("tob_fb_not_settled", test_tob_fb_not_settled())
  `TB_TEST("tob_fb_false_trip", test_tob_fb_false_trip())
  `TB_TEST("tob_step_in_ramp", test_tob_step_in_ramp())
  `TB_TEST("tob_release_5v", test_tob_release_5v())
  `TB_TEST("tob_second_step", test_tob_second_step())
  `TB_TEST("tob_rotate_detect", test_tob_rotate_detect())
  `TB_TEST("tob_commit_in_event", test_tob_commit_in_event())
  `TB_TEST("tob_sat_stuck_event", test_tob_sat_stuck_event())
  `TB_TEST("tob_mode_pairs", test_tob_mode_pairs())
  `TB_TEST("tob_smoke", test_tob_smoke())
  `TB_TEST("gls_tob_step", test_gls_tob_step())
  `TB_TEST("evcap_log_wrap", test_evcap_log_wrap())
  `TB_TEST("evcap_log_latch", test_evcap_log_latch())
  `TB_TEST("evcap_cap_limits", test_evcap_cap_limits())
  `TB_TEST("evcap_cap_access", test_evcap_cap_access())
  `TB_TEST("evcap_cap_transient", test_evcap_cap_transient())
  `TB_TEST("evcap_cap_reset", test_evcap_cap_reset())
  `TB_TEST("pest_converge_hi_lo", test_pest_converge_hi_lo())
  `TB_TEST("pest_converge_lo_hi", test_pest_converge_lo_hi())
  `TB_TEST("pest_bounds", test_pest_bounds())
  `TB_TEST("pest_ignored", test_pest_ignored())
  `TB_TEST("pest_reload", test_pest_reload())
  `TB_TEST("pest_reset_race", test_pest_reset_race())
  `TB_TEST("tob_suspect_outlier", test_tob_suspect_volt(TsuOutlier))
  `TB_TEST("tob_suspect_missing", test_tob_suspect_volt(TsuMissing))
  `TB_TEST("tob_suspect_sum", test_tob_suspect_sum())
  `TB_TEST("tob_suspect_close", test_tob_suspect_close())
  `TB_TEST("tob_suspect_second", test_tob_suspect_second())
  `TB_TEST("tob_suspect_kill", test_tob_suspect_kill())
  `TB_TEST("tob_cover_steps", test_tob_cover_steps())
  `TB_TEST("cover2_radicand", test_cover2_radicand())
  `TB_TEST("cover2_plausibility", test_cover2_plausibility())
  `TB_TEST("cover2_event_abort", test_cover2_event_abort())
  `TB_TEST("cover2_tob_random", test_cover2_tob_random())
  `TB_TEST("cover2_second_settle", test_cover2_second_settle())
  `TB_TEST("cover2_late_kill", test_cover2_late_kill())
  `TB_TEST("cover2_vin_missing", test_cover2_vin_missing())
  `TB_TEST("cover2_current_stuck", test_cover2_current_stuck())
  `TB_TEST("cover2_timing_commit", test_cover2_timing_commit())
  `TB_TEST("cover2_mintime_commit", test_cover2_mintime_commit())
  `TB_TEST("cover2_handover_timeout", test_cover2_handover_timeout())
  `TB_TEST("cover2_shed_zero", test_cover2_shed_zero())
  `TB_TEST("cover2_reset_bus", test_cover2_reset_bus())

  // Placed last, because each process takes its seed in declaration order and
  // an earlier place would move the random draws of every test after it.
  `TB_TEST("tdet_tob_plaus_far_up", test_tdet_tob_plaus(5000.0, TdetTobStep, 1'b1))
  `TB_TEST("tdet_tob_plaus_twice", test_tdet_tob_plaus(2000.0, 80.0, 1'b1, 1'b1))
  `TB_TEST("tob_dr02_hold_cut", test_tob_dr02_hold_cut())
  `TB_TEST("tob_land_cap_half", test_tob_land_cap_half())
  `TB_TEST("tob_land_return_pair", test_tob_land_return_pair())
  `TB_TEST("tob_removal_oc_cut", test_tob_removal_oc_cut())
  `TB_TEST("tob_window_one_phase", test_tob_window_one_phase())
  `TB_TEST("tob_window_one_phase_peak", test_tob_window_one_phase_peak())
  `TB_TEST("tob_hold_drift_ramp", test_tob_hold_drift_ramp())
  `TB_TEST("tob_hold_drift_release", test_tob_hold_drift_release())
  `TB_TEST("tob_window_provisional", test_tob_window_provisional())
  `TB_TEST("tob_provisional_order", test_tob_provisional_order())
  `TB_TEST("linear_clamp_release_110a", test_linear_clamp_release(110.0, "linear_clamp_release_110a"))
  `TB_TEST("linear_clamp_release_90a", test_linear_clamp_release(90.0, "linear_clamp_release_90a"))
  `TB_TEST("linear_reference_jump", test_linear_reference_jump())
  `TB_TEST("tob_soft_start_quiet", test_tob_quiet_starts())
  `TB_TEST("tob_fast_ramp_quiet", test_tob_quiet_ramps())
  `TB_TEST("false_trip_step_in_removal", test_false_trip_step_in_removal())
  `TB_TEST("dead_time_balance_wide", test_dead_time_balance(dt_wide_dead(), "dead_time_balance_wide"))
  `TB_TEST("dead_time_balance_low_vout", test_dead_time_balance(dt_low_vout(), "dead_time_balance_low_vout"))
  `TB_TEST("evcap_cap_arm_read", test_evcap_cap_arm_read())
  `TB_TEST("rotation_in_event", test_rotation_in_event())
  `TB_TEST("tdet_window_commit", test_tdet_window_commit())
  `TB_TEST("tob_land_cap_zero", test_tob_land_cap_zero())
  `TB_TEST("tob_prebias_start", test_tob_prebias_start())
  `TB_TEST("tob_restart_hiccup", test_tob_restart_hiccup())
  `TB_TEST("tob_restart_enable", test_tob_restart_enable())
  `TB_TEST("tob_step_40a_fast_ramp", test_tob_step_40a_fast_ramp())
  `TB_TEST("false_trip_opposite_step", test_false_trip_opposite_step())
  `TB_TEST("tob_land_cap_tries", test_tob_land_cap_tries())
  `TB_TEST("false_trip_opposite_latency", test_false_trip_opposite_latency())
  `TB_TEST("false_trip_pairs", test_false_trip_pairs())
  `TB_TEST("tob_hold_window_release", test_tob_hold_window_release())
  `TB_TEST("tob_hold_window_ramp", test_tob_hold_window_ramp())
  `TB_TEST("tob_window_spread", test_tob_window_spread())

  // DISPATCH
  // Reset falls shortly after time 0, so that the block sees an edge from its
  // random start state and the reset check has one to watch.
  initial begin
    rst_n = 1'b1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
    test_errors = 0;
    watchdog_limit = WatchdogDefault;
    tb_shadow_reset();

    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "no +TEST=<name> given");
    if (!$value$plusargs("SEED=%d", test_seed)) test_seed = 1;
    void'($urandom(test_seed));
    tb_rig_init(test_seed);
    if ($value$plusargs("COEF_FILE=%s", coef_file)) tb_coef_file(coef_file);
    if ($value$plusargs("VADC_NOISE=%f", vadc_noise)) tb_vadc_config(vadc_noise, 0.0, 0, 0.0, 0.0);
    if ($value$plusargs("IADC_NOISE=%f", iadc_noise))
      for (int k = 0; k < NumPhases; k++) tb_iadc_noise(k, iadc_noise);
    $display("test %s seed %0d", test_name, test_seed);

    #0.5ns;
    rst_n = 1'b0;
    bench_check_rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    bench_check_rst_n = 1'b1;
    repeat (4) @(posedge clk);

    test_go = 1'b1;
    @(posedge clk);
    if (!test_matched) $fatal(1, "unknown test '%s'", test_name);
    wait (test_done);
    win_check_log();
    win_summary();

    repeat (16) @(posedge clk);
    $display("%s: %0d clocks, %0d APB transfers, %0d PSLVERR, %0d gate rule violations", test_name,
             tb_clock(), apb_transfers, apb_slverrs, tb_pin_violations());
    if (tb_pin_violations() != 0) tb_fail("gate rules violated");
    if (test_errors == 0) $display("PASS %s", test_name);
    else $error("%s failed with %0d errors", test_name, test_errors);
    $finish;
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (tb_clock() > watchdog_limit) $fatal(1, "watchdog: %s still running after %0d clocks",
                                            test_name, tb_clock());
  end

endmodule
