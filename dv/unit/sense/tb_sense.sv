// Unit testbench of the sense front end, checked clock by clock against the C model.
module tb_sense;
  import ag_pkg::*;

  // REFERENCE MODEL
  import "DPI-C" function void sm_init();
  import "DPI-C" function void sm_config_chan(
    input int c,
    input int lo,
    input int hi,
    input int stuck,
    input int timeout,
    input int k,
    input int floor_v,
    input int tol,
    input int persist
  );
  import "DPI-C" function void sm_config_misc(
    input int oc,
    input int age
  );
  import "DPI-C" function void sm_phase_in(
    input int p,
    input int stb,
    input int code,
    input int gate_high,
    input int carry
  );
  import "DPI-C" function void sm_cycle(
    input int cycle,
    input int rst_n,
    input int vout_stb,
    input int vout_code,
    input int vin_stb,
    input int vin_code,
    input int switching,
    input int slope_up,
    input int slope_down
  );
  import "DPI-C" function void sm_expect_chan(
    input  int cycle,
    input  int c,
    output int beat,
    output int ok,
    output int why,
    output int code,
    output int ts
  );
  import "DPI-C" function void sm_expect_misc(
    input  int cycle,
    output int over,
    output int fault,
    output int now,
    output int isum_beat,
    output int isum_ok,
    output int isum_amps,
    output int isum_ts
  );

  localparam int NumChans = 10;
  localparam int VoutIdx = 8;
  localparam int VinIdx = 9;
  localparam int ResetCycles = 5;
  localparam int WarmCycles = 200;  // every phase has a valid sample by then
  localparam int MaxReports = 10;
  localparam int WatchdogCycles = 200000;
  localparam int TruthLen = 1024;
  localparam int WhyRange = 1;
  localparam int WhyStuck = 2;
  localparam int WhyMissing = 4;
  localparam int WhyOutlier = 8;
  localparam int IdleEnd = 3000;  // idle phases of sense_idle rejoin the sum here
  localparam int SaturatedSwitchFrom = 4000;
  localparam real ClockPeriod = 3.0;

  // DUT
  logic                          clk;
  logic                          rst_n;
  cfg_sense_t                    cfg;
  icode_t                        oc_limit;
  vcode_t                        vout_code;
  logic                          vout_stb;
  icode_t        [NumPhases-1:0] iph_code;
  phase_mask_t                   iph_stb;
  vincode_t                      vin_code;
  logic                          vin_stb;
  logic                          switching;
  phase_mask_t                   carry;
  gate_t         [NumPhases-1:0] gate;
  plant_terms_t                  terms;
  ts_t                           now;
  vsample_t                      vout;
  vinsample_t                    vin;
  isample_t      [NumPhases-1:0] iph;
  isum_t                         isum;
  phase_mask_t                   over;
  sensor_fault_t                 sensor_fault;

  ag_sense_fe u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .oc_limit_i    (oc_limit),
      .vout_code_i   (vout_code),
      .vout_stb_i    (vout_stb),
      .iph_code_i    (iph_code),
      .iph_stb_i     (iph_stb),
      .vin_code_i    (vin_code),
      .vin_stb_i     (vin_stb),
      .switching_i   (switching),
      .carry_i       (carry),
      .gate_i        (gate),
      .terms_i       (terms),
      .now_o         (now),
      .vout_o        (vout),
      .vin_o         (vin),
      .iph_o         (iph),
      .isum_o        (isum),
      .over_o        (over),
      .sensor_fault_o(sensor_fault)
  );

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = !clk;
  end

  initial begin
    #(ClockPeriod * WatchdogCycles);
    $fatal(1, "watchdog: test did not finish");
  end

  // RANDOM NUMBERS
  // A private generator keeps the stimulus identical in every simulator.
  int unsigned rng_state;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int rand_range(int lo, int hi);
    return lo + int'(rand32() % $unsigned(hi - lo + 1));
  endfunction

  function automatic real gauss();
    real u1, u2;
    u1 = (real'(rand32()) + 1.0) / 4294967296.0;
    u2 = real'(rand32()) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  // TEST SETTINGS
  string test_name;
  int seed;
  int run_cycles;
  int period[NumChans];
  int jitter[NumChans];
  longint next_strobe[NumChans];
  real level[NumChans];
  real sigma;
  int outlier_every;  // one outlier per this many samples, 0 off
  bit outlier_pairs;
  int hold_code[NumChans];  // -1 free
  int quiet_from[NumChans];  // strobes stopped from this cycle ...
  int quiet_to[NumChans];  // ... up to this one
  int reset_from;
  int reset_to;
  bit clip_zero;
  int step_every;
  bit check_align;
  real slope_error;  // true slopes over the programmed ones
  int wander;  // random walk step limit per sample, 0 off
  int ramp_period;
  int ramp_high;
  bit ramp_interleave;
  int slope_up_q;
  int slope_down_q;
  int cycle_now;

  // STIMULUS STATE
  int top_code[NumChans];
  int since_outlier[NumChans];
  int pair_second[NumChans];  // pending second outlier offset, 0 none
  real true_amps[NumPhases];
  real truth[TruthLen];
  int gate_hist[TruthLen];
  int expect_outlier[NumChans][int];

  // RESULT COUNTS
  int errors;
  int strobes[NumChans];
  int beats[NumChans];
  int suspects[NumChans];
  int why_count[NumChans][4];
  int over_count[NumPhases];
  int fault_rises[NumChans];
  int fault_falls[NumChans];
  int fault_first[NumChans];  // cycle of the first rise, -1 none
  int intent_errors;
  int align_checked;
  int align_worst;
  real align_abs_sum;
  real raw_abs_sum;
  int isum_beats;
  int isum_ok_beats;
  int fault_last;

  function automatic void report(string msg);
    errors++;
    if (errors <= MaxReports) begin
      $error("%s", msg);
    end
  endfunction

  function automatic void intent(string msg);
    intent_errors++;
    if (intent_errors <= MaxReports) begin
      $error("intent: %s", msg);
    end
  endfunction

  // SETUP
  function automatic void defaults();
    cfg = '0;
    cfg.v_lo = 12'd0;
    cfg.v_hi = 12'd4000;
    cfg.i_lo = 10'd1;
    cfg.i_hi = 10'd1022;
    cfg.vin_lo = 12'd250;
    cfg.vin_hi = 12'd4000;
    cfg.stuck_v = 16'd2048;
    cfg.stuck_i = 16'd2048;
    cfg.stuck_vin = 16'd0;
    cfg.timeout_v = 8'd24;
    cfg.timeout_i = 8'd32;
    cfg.timeout_vin = 10'd512;
    cfg.hampel_k_v = 8'd48;
    cfg.hampel_floor_v = 8'd4;
    cfg.hampel_tol_v = 8'd8;
    cfg.hampel_k_i = 8'd48;
    cfg.hampel_floor_i = 8'd4;
    cfg.hampel_tol_i = 8'd16;
    cfg.hampel_k_vin = 8'd48;
    cfg.hampel_floor_vin = 8'd4;
    cfg.hampel_tol_vin = 8'd8;
    cfg.persist_v = 8'd16;
    cfg.persist_i = 8'd16;
    cfg.persist_vin = 8'd16;
    cfg.isum_age = 8'd24;
    oc_limit = 10'd907;

    run_cycles = 20000;
    sigma = 2.0;
    outlier_every = 0;
    outlier_pairs = 1'b0;
    reset_from = -1;
    reset_to = -1;
    clip_zero = 1'b0;
    step_every = 0;
    check_align = 1'b0;
    slope_error = 1.0;
    wander = 0;
    // default plant at 1 MHz: 28 clocks high at 0.275 A a clock, 308 low
    ramp_period = 336;
    ramp_high = 28;
    ramp_interleave = 1'b1;
    slope_up_q = 12012;
    slope_down_q = 1092;
    for (int c = 0; c < NumChans; c++) begin
      period[c] = 8;
      jitter[c] = 0;
      next_strobe[c] = ResetCycles + rand_range(0, 7);
      hold_code[c] = -1;
      quiet_from[c] = -1;
      quiet_to[c] = -1;
      since_outlier[c] = 0;  // no outlier while the window fills
      pair_second[c] = 0;
    end
    for (int p = 0; p < NumPhases; p++) begin
      true_amps[p] = 0.0;
      level[p] = 427.0 + 60.0 + 10.0 * p;
      top_code[p] = int'(ICodeTop);
    end
    level[VoutIdx] = 2000.0;
    level[VinIdx] = 3000.0;
    period[VinIdx] = 64;
    next_strobe[VinIdx] = ResetCycles + rand_range(0, 63);
    top_code[VoutIdx] = (1 << VCodeW) - 1;
    top_code[VinIdx] = (1 << VinCodeW) - 1;
  endfunction

  function automatic void setup_test();
    case (test_name)
      "sense_noise": begin
        run_cycles = 24000;
      end
      "sense_outliers": begin
        run_cycles = 40000;
        outlier_every = 1000;
      end
      "sense_pairs": begin
        run_cycles = 40000;
        outlier_every = 1000;
        outlier_pairs = 1'b1;
      end
      "sense_stuck": begin
        run_cycles = 6000;
        sigma = 1.0;
        cfg.stuck_v = 16'd20;
        cfg.stuck_i = 16'd20;
        cfg.stuck_vin = 16'd10;
        hold_code[VoutIdx] = 1990;
        hold_code[2] = 600;
        hold_code[VinIdx] = 3010;
        period[VinIdx] = 16;
      end
      "sense_missing": begin
        run_cycles = 8000;
        cfg.persist_v = 8'd3;
        cfg.persist_i = 8'd4;
        cfg.persist_vin = 8'd3;
        quiet_from[VoutIdx] = 1000;
        quiet_to[VoutIdx] = 1200;
        quiet_from[3] = 2000;
        quiet_to[3] = 2300;
        quiet_from[5] = 2100;
        quiet_to[5] = 2117;
        quiet_from[VinIdx] = 3000;
        quiet_to[VinIdx] = 5000;
      end
      "sense_saturated": begin
        run_cycles = 8000;
        cfg.i_lo = 10'd0;
        cfg.i_hi = 10'd1023;
        level[0] = 1030.0;
        level[1] = -10.0;
        level[2] = 700.0;
        level[3] = 950.0;
        level[4] = 890.0;
        level[5] = 700.0;
        outlier_every = 50;
        // flat currents, so that only the end codes and the OC limit matter
        slope_up_q = 0;
        slope_down_q = 0;
      end
      "sense_wander": begin
        run_cycles = 24000;
        sigma = 0.0;
        wander = 12;
        outlier_every = 100;
      end
      "sense_allten": begin
        run_cycles = 16000;
        outlier_every = 200;
        period[VinIdx] = 8;
        for (int c = 0; c < NumChans; c++) begin
          next_strobe[c] = ResetCycles + 3;
        end
      end
      "sense_unaligned": begin
        run_cycles = 16000;
        outlier_every = 300;
        // steeper fall, so that a shed phase taken as falling shows
        ramp_high = 66;
        slope_down_q = 2949;
        for (int p = 0; p < NumPhases; p++) begin
          jitter[p] = 4;
        end
      end
      "sense_cold": begin
        run_cycles = 6000;
        sigma = 0.0;
        level[VoutIdx] = 0.0;
        level[VinIdx] = 3000.0;
        for (int p = 0; p < NumPhases; p++) begin
          level[p] = 427.0;
        end
      end
      "sense_cold_noise": begin
        run_cycles = 6000;
        clip_zero = 1'b1;
        level[VoutIdx] = 0.0;
      end
      "sense_step": begin
        run_cycles = 24000;
        sigma = 1.0;
        step_every = 400;
      end
      "sense_align": begin
        run_cycles = 16000;
        sigma = 0.0;
        check_align = 1'b1;
        ramp_interleave = 1'b0;
        ramp_period = 200;
        ramp_high = 40;
        slope_up_q = 11796;
        slope_down_q = 2949;  // 40 clocks up at 11796 balance 160 down at 2949
        for (int p = 0; p < NumPhases; p++) begin
          level[p]  = 427.0 + 40.0 + 12.0 * p;
          jitter[p] = 3;
        end
      end
      "sense_ripple": begin
        run_cycles = 24000;
        sigma = 0.0;
        check_align = 1'b1;
        for (int p = 0; p < NumPhases; p++) begin
          level[p]  = 427.0 + 120.0;
          jitter[p] = 3;
        end
      end
      "sense_ripple_slope": begin
        // inductors 20% below the programmed value
        run_cycles  = 24000;
        slope_error = 1.25;
        for (int p = 0; p < NumPhases; p++) begin
          level[p]  = 427.0 + 120.0;
          jitter[p] = 3;
        end
      end
      "sense_idle": begin
        // phases 5 to 7 out of the sum at zero current (end code, flat code,
        // no strobes), phase 4 carried but flat
        run_cycles = 6000;
        cfg.stuck_i = 16'd20;
        cfg.persist_i = 8'd8;
        hold_code[4] = int'(IZeroCode);
        hold_code[5] = 0;
        hold_code[6] = int'(IZeroCode);
        quiet_from[7] = 500;
        quiet_to[7] = IdleEnd;
      end
      "sense_reset": begin
        run_cycles = 6000;
        outlier_every = 300;
        reset_from = 2000;
        reset_to = 2040;
      end
      default: begin
        $fatal(1, "unknown test %s", test_name);
      end
    endcase
  endfunction

  function automatic void configure_model();
    sm_init();
    for (int p = 0; p < NumPhases; p++) begin
      sm_config_chan(p, cfg.i_lo, cfg.i_hi, cfg.stuck_i, cfg.timeout_i, cfg.hampel_k_i,
                     cfg.hampel_floor_i, cfg.hampel_tol_i, cfg.persist_i);
    end
    sm_config_chan(VoutIdx, cfg.v_lo, cfg.v_hi, cfg.stuck_v, cfg.timeout_v, cfg.hampel_k_v,
                   cfg.hampel_floor_v, cfg.hampel_tol_v, cfg.persist_v);
    sm_config_chan(VinIdx, cfg.vin_lo, cfg.vin_hi, cfg.stuck_vin, cfg.timeout_vin, cfg.hampel_k_vin,
                   cfg.hampel_floor_vin, cfg.hampel_tol_vin, cfg.persist_vin);
    sm_config_misc(oc_limit, cfg.isum_age);
  endfunction

  // GATE PATTERN
  // The eight phases interleave, except in the alignment test, which ramps
  // phases 0-3 and 4-7 up in turn.
  function automatic bit gate_high_at(int p, int cycle);
    int shift;
    shift = ramp_interleave ? p * ramp_period / NumPhases : (p < 4 ? 0 : ramp_period / 2);
    return (cycle + shift) % ramp_period < ramp_high;
  endfunction

  // PHASES IN THE SUM
  // The unaligned test sheds phases 3 and 7 for a while, gated off.
  function automatic phase_mask_t carry_at(int cycle);
    if (test_name == "sense_unaligned" && cycle >= 4000 && cycle < 9000) begin
      return 8'b0111_0111;
    end
    if (test_name == "sense_idle" && cycle < IdleEnd) begin
      return 8'b0001_1111;
    end
    return '1;
  endfunction

  // SAMPLE CODES
  function automatic int clamp_code(int c, int code);
    if (code < 0) return 0;
    if (code > top_code[c]) return top_code[c];
    return code;
  endfunction

  function automatic int next_code(int c, int stamp);
    real value;
    int  code;
    int  offset;

    if (wander != 0) begin
      level[c] += rand_range(-wander, wander);
      if (level[c] < 300.0) level[c] = 300.0;
      if (level[c] > 900.0 && c < NumPhases) level[c] = 900.0;
    end

    value = level[c];
    if (c < NumPhases) begin
      value += true_amps[c];
    end
    value += sigma * gauss();
    if (clip_zero && value < 0.0) begin
      value = 0.0;
    end
    code = clamp_code(c, int'(value));

    // outliers, kept apart so that two never confirm each other by chance
    since_outlier[c]++;
    offset = 0;
    if (pair_second[c] != 0) begin
      offset = pair_second[c];
      pair_second[c] = 0;
    end else if (outlier_every != 0 && since_outlier[c] > 10 && rand_range(
            1, outlier_every
        ) == 1) begin
      offset = rand_range(30, 120) * (rand_range(0, 1) == 1 ? 1 : -1);
      since_outlier[c] = 0;
      if (outlier_pairs) begin
        // second of the pair on the other side, or beyond the first one's reach
        pair_second[c] = (rand_range(0, 1) == 1) ? -offset : 2 * offset + (offset > 0 ? 40 : -40);
      end
    end
    if (offset != 0) begin
      int shifted;
      shifted = clamp_code(c, code + offset);
      if (shifted != code && (shifted - code > 20 || code - shifted > 20)) begin
        expect_outlier[c][stamp] = 1;
        code = shifted;
      end
    end
    return code;
  endfunction

  // SWITCHING
  // The stuck test holds codes with switching low first, then high, and the
  // saturated test starts switching half way.
  function automatic bit switching_window();
    if (test_name == "sense_stuck") begin
      return cycle_now >= 1500 && cycle_now < 4500;
    end
    if (test_name == "sense_saturated") begin
      return cycle_now >= SaturatedSwitchFrom;
    end
    return test_name != "sense_cold" && test_name != "sense_cold_noise";
  endfunction

  function automatic bit hold_active(int c);
    if (test_name == "sense_stuck") begin
      return cycle_now >= 500 && cycle_now < 4000;
    end
    if (test_name == "sense_idle") begin
      return c == 4 || cycle_now < IdleEnd;
    end
    return 1'b1;
  endfunction

  // DRIVE ONE CLOCK
  int stb_now [NumChans];
  int code_now[NumChans];

  task automatic drive_inputs(int cycle);
    int stamp;
    stamp = int'(now);
    cycle_now = cycle;
    rst_n = !(cycle < ResetCycles || (cycle >= reset_from && cycle < reset_to));
    switching = switching_window();

    // phase 5 of the saturated test steps up to the rail and back
    if (test_name == "sense_saturated" && cycle % 200 == 0) begin
      level[5] = (cycle % 400 == 0) ? 1022.0 : 700.0;
    end

    // level steps
    if (step_every != 0 && cycle % step_every == step_every / 2) begin
      int sign;
      sign = rand_range(0, 1) == 1 ? 1 : -1;
      level[VoutIdx] = 2000.0 + sign * rand_range(40, 100);
      for (int p = 0; p < NumPhases; p++) begin
        level[p] = 427.0 + 150.0 + sign * rand_range(40, 100);
      end
    end

    for (int c = 0; c < NumChans; c++) begin
      bit quiet;
      quiet = cycle >= quiet_from[c] && cycle < quiet_to[c];
      stb_now[c] = 0;
      if (!quiet && cycle >= next_strobe[c]) begin
        stb_now[c] = 1;
        next_strobe[c] = cycle + period[c] + (jitter[c] != 0 ? rand_range(0, jitter[c]) : 0);
        if (hold_code[c] >= 0 && hold_active(c)) begin
          code_now[c] = hold_code[c];
        end else begin
          code_now[c] = next_code(c, stamp);
        end
        if (rst_n) begin
          strobes[c]++;
        end
      end
    end

    carry = carry_at(cycle);
    for (int p = 0; p < NumPhases; p++) begin
      iph_stb[p]   = stb_now[p][0];
      iph_code[p]  = icode_t'(code_now[p]);
      gate[p].high = carry[p] && gate_high_at(p, cycle);
      gate[p].low  = !gate[p].high;
    end
    vout_stb         = stb_now[VoutIdx][0];
    vout_code        = vcode_t'(code_now[VoutIdx]);
    vin_stb          = stb_now[VinIdx][0];
    vin_code         = vincode_t'(code_now[VinIdx]);
    terms.slope_up   = slope_t'(slope_up_q);
    terms.slope_down = slope_t'(slope_down_q);

    // true phase currents follow the gates while switching
    begin
      real sum;
      int  gates;
      sum   = 0.0;
      gates = 0;
      for (int p = 0; p < NumPhases; p++) begin
        sum += level[p] - real'(IZeroCode) + true_amps[p];
        gates |= int'(gate[p].high) << p;
      end
      truth[stamp%TruthLen] = sum;
      gate_hist[stamp%TruthLen] = gates;
      for (int p = 0; p < NumPhases; p++) begin
        if (!switching || !carry[p]) begin
          continue;
        end else if (gate[p].high) begin
          true_amps[p] += slope_error * real'(slope_up_q) / 4096.0;
        end else begin
          true_amps[p] -= slope_error * real'(slope_down_q) / 4096.0;
        end
      end
    end

    for (int p = 0; p < NumPhases; p++) begin
      sm_phase_in(p, stb_now[p], code_now[p], int'(gate[p].high), int'(carry[p]));
    end
    sm_cycle(cycle, int'(rst_n), stb_now[VoutIdx], code_now[VoutIdx], stb_now[VinIdx],
             code_now[VinIdx], int'(switching), slope_up_q, slope_down_q);
  endtask

  // COMPARE ONE CLOCK
  function automatic void dut_beat(int c, output int beat, output int ok, output int why,
                                   output int code, output int ts);
    if (c < NumPhases) begin
      beat = int'(iph[c].beat);
      ok   = int'(iph[c].ok);
      why  = int'(iph[c].why);
      code = int'(iph[c].amps);
      ts   = int'(iph[c].ts);
    end else if (c == VoutIdx) begin
      beat = int'(vout.beat);
      ok   = int'(vout.ok);
      why  = int'(vout.why);
      code = int'(vout.code);
      ts   = int'(vout.ts);
    end else begin
      beat = int'(vin.beat);
      ok   = int'(vin.ok);
      why  = int'(vin.why);
      code = int'(vin.code);
      ts   = int'(vin.ts);
    end
  endfunction

  function automatic int fault_mask();
    return int'(sensor_fault.iph) | (int'(sensor_fault.vout) << VoutIdx) |
           (int'(sensor_fault.vin) << VinIdx);
  endfunction

  function automatic void check_cycle(int cycle);
    int e_beat, e_ok, e_why, e_code, e_ts;
    int d_beat, d_ok, d_why, d_code, d_ts;
    int e_over, e_fault, e_now, e_ibeat, e_iok, e_iamps, e_its;
    int mask;

    for (int c = 0; c < NumChans; c++) begin
      sm_expect_chan(cycle, c, e_beat, e_ok, e_why, e_code, e_ts);
      dut_beat(c, d_beat, d_ok, d_why, d_code, d_ts);
      if (d_beat != e_beat) begin
        report($sformatf(
               "cycle %0d chan %0d beat %0d, model %0d (model ts %0d why %0h)",
               cycle,
               c,
               d_beat,
               e_beat,
               e_ts,
               e_why
               ));
      end else if (e_beat != 0 && (d_ok != e_ok || d_why != e_why || d_code != e_code ||
                                   d_ts != e_ts)) begin
        report($sformatf(
               "cycle %0d chan %0d ok/why/code/ts %0d/%0h/%0d/%0d, model %0d/%0h/%0d/%0d",
               cycle,
               c,
               d_ok,
               d_why,
               d_code,
               d_ts,
               e_ok,
               e_why,
               e_code,
               e_ts
               ));
      end
      if (d_beat != 0) begin
        check_intent(c, d_ok, d_why, d_ts);
      end
    end

    sm_expect_misc(cycle, e_over, e_fault, e_now, e_ibeat, e_iok, e_iamps, e_its);
    if (int'(over) != e_over) begin
      report($sformatf("cycle %0d over %02h, model %02h", cycle, over, e_over));
    end
    mask = fault_mask();
    if (mask != e_fault) begin
      report($sformatf("cycle %0d sensor fault %03h, model %03h", cycle, mask, e_fault));
    end
    if (int'(now) != e_now) begin
      report($sformatf("cycle %0d now %0d, model %0d", cycle, now, e_now));
    end
    if (int'(isum.beat) != e_ibeat) begin
      report($sformatf("cycle %0d isum beat %0d, model %0d", cycle, isum.beat, e_ibeat));
    end else if (e_ibeat != 0) begin
      if (int'(isum.ok) != e_iok || int'(isum.ts) != e_its ||
          (e_iok != 0 && int'(isum.amps) != e_iamps)) begin
        report($sformatf(
               "cycle %0d isum ok/amps/ts %0d/%0d/%0d, model %0d/%0d/%0d",
               cycle,
               isum.ok,
               isum.amps,
               isum.ts,
               e_iok,
               e_iamps,
               e_its
               ));
      end
      if (cycle >= WarmCycles) begin
        isum_beats++;
        isum_ok_beats += int'(isum.ok);
      end
      if (isum.ok) begin
        check_alignment(cycle);
      end
    end

    for (int p = 0; p < NumPhases; p++) begin
      over_count[p] += int'(over[p]);
    end
    for (int c = 0; c < NumChans; c++) begin
      if (mask[c] && !fault_last[c]) begin
        if (fault_rises[c] == 0) fault_first[c] = cycle;
        fault_rises[c]++;
      end
      if (!mask[c] && fault_last[c]) fault_falls[c]++;
    end
    fault_last = mask;
  endfunction

  // TEST INTENT
  function automatic void check_intent(int c, int ok, int why, int ts);
    bit injected;
    beats[c]++;
    if (!ok) suspects[c]++;
    for (int b = 0; b < 4; b++) begin
      why_count[c][b] += (why >> b) & 1;
    end
    injected = expect_outlier[c].exists(ts);
    if (injected) begin
      expect_outlier[c].delete(ts);
    end
    if (outlier_every != 0 && test_name != "sense_saturated" && test_name != "sense_reset" &&
        test_name != "sense_wander") begin
      if (injected && (why & WhyOutlier) == 0) begin
        intent($sformatf("chan %0d ts %0d injected outlier passed", c, ts));
      end
      if (!injected && !ok) begin
        intent($sformatf("chan %0d ts %0d clean sample suspect, why %0h", c, ts, why));
      end
    end
  endfunction

  function automatic void check_alignment(int cycle);
    int  stamp;
    bit  steady;
    real error;
    if (!check_align) return;
    stamp  = int'(isum.ts);
    // gates unchanged from the oldest phase sample to the clock the sum sampled them
    steady = 1'b1;
    for (int t = stamp - 24; t <= int'(now) - 5; t++) begin
      if (gate_hist[(t+TruthLen)%TruthLen] != gate_hist[stamp%TruthLen]) steady = 1'b0;
    end
    if (!steady) return;
    error = real'(isum.amps) - truth[stamp%TruthLen];
    align_checked++;
    align_abs_sum += (error < 0.0) ? -error : error;
    if (error > 8.0 || error < -8.0) begin
      intent($sformatf(
             "cycle %0d aligned sum %0d, true %0.2f", cycle, isum.amps, truth[stamp%TruthLen]));
    end
  endfunction

  // FINAL CHECKS
  function automatic void final_checks();
    for (int c = 0; c < NumChans; c++) begin
      if (beats[c] < strobes[c] - 2 && test_name != "sense_reset") begin
        intent($sformatf("chan %0d took %0d strobes but issued %0d beats", c, strobes[c], beats[c]
               ));
      end
      if (strobes[c] == 0) begin
        intent($sformatf("chan %0d never strobed", c));
      end
    end

    case (test_name)
      "sense_noise", "sense_cold", "sense_cold_noise", "sense_step": begin
        for (int c = 0; c < NumChans; c++) begin
          if (suspects[c] != 0)
            intent($sformatf("chan %0d has %0d suspect samples", c, suspects[c]));
          if (fault_rises[c] != 0) intent($sformatf("chan %0d raised a sensor fault", c));
        end
        if (isum_ok_beats != isum_beats) intent("summed current not always valid");
      end
      "sense_outliers", "sense_pairs", "sense_unaligned", "sense_allten": begin
        int flagged;
        flagged = 0;
        for (int c = 0; c < NumChans; c++) begin
          flagged += why_count[c][3];
        end
        if (flagged < (test_name == "sense_pairs" ? 40 : 20)) begin
          intent($sformatf("only %0d outliers flagged", flagged));
        end
      end
      "sense_wander": begin
        int flagged, total, suspect;
        flagged = 0;
        total   = 0;
        suspect = 0;
        for (int c = 0; c < NumChans; c++) begin
          flagged += why_count[c][3];
          total += beats[c];
          suspect += suspects[c];
        end
        if (flagged < 50 || suspect * 4 > total) begin
          intent($sformatf("%0d outliers and %0d suspect in %0d samples", flagged, suspect, total));
        end
      end
      "sense_stuck": begin
        if (why_count[VoutIdx][1] == 0 || why_count[2][1] == 0 || why_count[VinIdx][1] == 0) begin
          intent("held channels were not flagged stuck");
        end
        for (int c = 0; c < NumChans; c++) begin
          bit held;
          held = c == VoutIdx || c == VinIdx || c == 2;
          if (!held && why_count[c][1] != 0) intent($sformatf("chan %0d flagged stuck", c));
          if (held && (fault_rises[c] != 1 || fault_falls[c] != 1)) begin
            intent($sformatf(
                   "chan %0d fault rose %0d and fell %0d times", c, fault_rises[c], fault_falls[c]
                   ));
          end
        end
      end
      "sense_missing": begin
        if (why_count[VoutIdx][2] != 1 || why_count[3][2] != 1 || why_count[VinIdx][2] != 1 ||
            why_count[5][2] != 0) begin
          intent("missing verdicts not where the gaps are");
        end
        if (fault_rises[VoutIdx] != 1 || fault_rises[3] != 1 || fault_rises[VinIdx] != 1 ||
            fault_rises[5] != 0) begin
          intent("sensor faults not where the gaps are");
        end
      end
      "sense_saturated": begin
        if (over_count[0] < 100 || over_count[3] < 100) intent("no overcurrent on held phases");
        if (over_count[1] != 0 || over_count[2] != 0 || over_count[4] != 0) begin
          intent("overcurrent from single samples");
        end
        if (why_count[0][0] < 100 || why_count[1][0] < 100) intent("end codes not out of range");
        if (fault_rises[0] != 1 || fault_rises[1] != 1) intent("end codes raised no fault");
        if (fault_first[0] < SaturatedSwitchFrom || fault_first[1] < SaturatedSwitchFrom) begin
          intent("end codes counted before the phases switched");
        end
      end
      "sense_idle": begin
        for (int p = 5; p < NumPhases; p++) begin
          if (fault_rises[p] != 0) begin
            intent($sformatf("idle phase %0d raised a sensor fault at cycle %0d", p, fault_first[p]
                   ));
          end
        end
        if (why_count[5][0] == 0 || why_count[7][2] == 0) begin
          intent("idle samples not flagged out of range or missing");
        end
        if (why_count[6][1] != 0) intent("idle phase 6 flagged stuck");
        if (why_count[4][1] == 0 || fault_rises[4] != 1) intent("carried flat phase 4 not stuck");
      end
      "sense_ripple", "sense_ripple_slope": begin
        int total, suspect;
        total   = 0;
        suspect = 0;
        for (int p = 0; p < NumPhases; p++) begin
          total += beats[p];
          suspect += suspects[p];
        end
        $display("ripple: %0d of %0d phase samples suspect, sum valid in %0d of %0d beats",
                 suspect, total, isum_ok_beats, isum_beats);
        if (suspect != 0 || isum_ok_beats != isum_beats) intent("ripple flagged as outliers");
      end
      "sense_align": begin
        if (align_checked < 200) intent($sformatf("only %0d aligned sums checked", align_checked));
        if (isum_ok_beats != isum_beats) intent("summed current not always valid");
        for (int c = 0; c < NumChans; c++) begin
          $display("chan %0d: %0d beats, %0d suspect, why %0d/%0d/%0d/%0d", c, beats[c],
                   suspects[c], why_count[c][0], why_count[c][1], why_count[c][2], why_count[c][3]);
        end
        $display("align: %0d sums checked, mean error %0.3f LSB", align_checked,
                 align_abs_sum / (align_checked > 0 ? align_checked : 1));
      end
      default: ;
    endcase
  endfunction

  // MAIN
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "sense_noise";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng_state = $unsigned(seed) * 32'd2654435761 + 32'd1;
    if (rng_state == 0) rng_state = 1;

    errors = 0;
    intent_errors = 0;
    fault_last = 0;
    for (int c = 0; c < NumChans; c++) begin
      fault_first[c] = -1;
    end
    rst_n = 1'b0;
    terms = '0;
    carry = '0;
    gate = '0;
    iph_stb = '0;
    iph_code = '0;
    vout_stb = 1'b0;
    vout_code = '0;
    vin_stb = 1'b0;
    vin_code = '0;
    switching = 1'b0;

    defaults();
    setup_test();
    configure_model();

    for (int cycle = 0; cycle < run_cycles; cycle++) begin
      @(negedge clk);
      check_cycle(cycle);
      drive_inputs(cycle);
    end

    final_checks();
    if (errors != 0 || intent_errors != 0) begin
      $fatal(1, "%s: %0d model mismatches, %0d intent failures", test_name, errors, intent_errors);
    end
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
