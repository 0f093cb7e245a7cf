// Charge-balance solver testbench against the double-precision model.
`timescale 1ns / 1ps

module tb_cbs;
  import ag_pkg::*;

  import "DPI-C" function void cbs_ref_seed(input int seed);
  import "DPI-C" function void cbs_ref_pick_config(
    input  int kind,
    output int l_nh,
    output int c_uf,
    output int esr_uohm,
    output int vin_code,
    output int vref,
    output int phases,
    output int i_max,
    output int i_min,
    output int t_on_max,
    output int t_off_max,
    output int t_hold_max,
    output int min_on,
    output int headroom_mv
  );
  import "DPI-C" function void cbs_ref_config(
    input int l_nh,
    input int c_uf,
    input int esr_uohm,
    input int vin_code,
    input int vref,
    input int phases,
    input int i_max,
    input int i_min,
    input int t_on_max,
    input int t_off_max,
    input int t_hold_max,
    input int min_on,
    input int headroom_mv
  );
  import "DPI-C" function void cbs_ref_pick_state(
    input  int kind,
    output int seg,
    output int tau,
    output int code,
    output int isum,
    output int i_load,
    output int second_half
  );
  import "DPI-C" function int cbs_ref_check(
    input int seg,
    input int tau,
    input int code,
    input int isum,
    input int i_load,
    input int second_half,
    input int high_first,
    input int limited,
    input int cut,
    input int radicand_neg,
    input int headroom_low,
    input int t_on,
    input int t_hold,
    input int t_off,
    input int hold_duty
  );
  import "DPI-C" function void cbs_ref_pick_carriers(
    output int period,
    output int mask,
    output int position0,
    output int position1,
    output int position2,
    output int position3,
    output int position4,
    output int position5,
    output int position6,
    output int position7
  );
  import "DPI-C" function void cbs_ref_carriers(
    input int period,
    input int mask,
    input int position0,
    input int position1,
    input int position2,
    input int position3,
    input int position4,
    input int position5,
    input int position6,
    input int position7,
    input int takeover_ahead,
    input int origin_ahead,
    input int dead_lh
  );
  import "DPI-C" function void cbs_ref_deviations(
    input int deviation0,
    input int deviation1,
    input int deviation2,
    input int deviation3,
    input int deviation4,
    input int deviation5,
    input int deviation6,
    input int deviation7
  );
  import "DPI-C" function int cbs_ref_count(input int which);
  import "DPI-C" function int cbs_ref_summary();

  // SETTINGS
  localparam time ClockPeriod = 3.0ns;
  localparam int RefreshClocks = 700;  // a full refresh of the plant terms
  localparam int TakeoverLead = CbsLatency + OverrideLead;

  // state kinds of the reference
  localparam int KindRandom = 0;
  localparam int KindLimited = 1;
  localparam int KindSaturate = 2;
  localparam int KindSecondHalf = 3;
  localparam int KindProjection = 4;
  localparam int KindFewPhases = 5;
  localparam int KindUnevenTwo = 6;
  localparam int KindUnevenThree = 7;
  localparam int KindOnePhase = 8;

  // counters of the reference
  localparam int CountChecked = 0;
  localparam int CountHighFirst = 1;
  localparam int CountLowFirst = 2;
  localparam int CountLimited = 3;
  localparam int CountCut = 4;
  localparam int CountHoldCut = 5;
  localparam int CountRoundedZero = 6;
  localparam int CountRoundedMin = 7;
  localparam int CountHeadroom = 9;
  localparam int CountRuleLimited = 17;
  localparam int CountProjected = 19;
  localparam int CountRelease = 20;
  localparam int CountCutOn = 21;
  localparam int CountRuleHighFirst = 24;
  localparam int CountSegFree = 26;
  localparam int CountCarriers = 30;

  logic                        clk;
  logic                        rst_n;
  cfg_plant_t                  cfg_plant;
  plant_eff_t                  eff;
  vinsample_t                  vin;
  vcode_t                      vref;
  phase_cnt_t                  phases;
  plant_terms_t                terms;
  cfg_cbs_t                    cfg;
  logic         [MinTimeW-1:0] min_on;
  vincode_t                    vin_code;
  cbs_req_t                    req;
  cbs_sol_t                    sol;
  cbs_sol_t                    early;
  ts_t                         now;
  phase_mask_t                 cstart;
  phase_mask_t                 active;
  period_t                     period;
  logic         [   DeadW-1:0] dead_lh;
  isum_val_t    [NumPhases-1:0] deviation;
  bit                          spread;  // the phases' means lie apart

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  ag_plant_terms u_terms (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .cfg_plant_i(cfg_plant),
      .eff_i      (eff),
      .vin_i      (vin),
      .vref_i     (vref),
      .n_active_i (phases),
      .terms_o    (terms)
  );

  ag_cbs_solver u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .cfg_i     (cfg),
      .min_on_i  (min_on),
      .terms_i   (terms),
      .vin_code_i(vin_code),
      .req_i     (req),
      .now_i     (now),
      .cstart_i  (cstart),
      .active_i  (active),
      .period_i  (period),
      .dead_lh_i (dead_lh),
      .deviation_i(deviation),
      .early_o   (early),
      .sol_o     (sol)
  );

  // BOOKKEEPING
  typedef struct {
    longint   due;
    cbs_req_t req;
    int       period;
    int       mask;
    int       dead_lh;
    int       position[NumPhases];
  } pending_t;

  pending_t pending        [$];
  cbs_sol_t earlies        [$];
  longint   cycle;
  int       errors;
  int       requests;
  int       results;
  int       latency_errors;

  localparam int MaxReports = 40;

  function automatic void fail(string msg);
    errors++;
    if (errors <= MaxReports) $display("Error: %s", msg);
    else if (errors == MaxReports + 1) $display("further errors are counted only");
  endfunction

  // EARLY RESULT CHECK
  // A limited solution's early result already ends its first interval at the
  // window, as the full result does, and holds there. In the second half the
  // minimum on-time rule can move a low-first result's first interval. A
  // level raised to one current LSB lengthens the full result's first ramp
  // only.
  function automatic void check_early(cbs_sol_t first_look, logic second_half);
    tick_t early_ramp;
    tick_t full_ramp;
    if (sol.radicand_neg) return;
    early_ramp = sol.high_first ? first_look.t_on : first_look.t_off;
    full_ramp  = sol.high_first ? sol.t_on : sol.t_off;
    if (first_look.limited !== sol.limited) begin
      fail($sformatf("cycle %0d: early limited %b, result %b", cycle, first_look.limited,
                     sol.limited));
    end else if (sol.limited && first_look.high_first == sol.high_first && !second_half) begin
      if (full_ramp < early_ramp) begin
        fail($sformatf("cycle %0d: early first ramp %0d, result %0d", cycle,
                       sol.high_first ? first_look.t_on : first_look.t_off,
                       sol.high_first ? sol.t_on : sol.t_off));
      end
      if (first_look.t_hold == '0) fail($sformatf("cycle %0d: limited early result without a hold",
                                                  cycle));
    end
  endfunction

  // RESULT CHECK
  // Every result is judged at the falling edge, where the registers are settled.
  task automatic check_result();
    pending_t expected;
    cbs_sol_t first_look;
    int verdict;
    if (early.valid === 1'b1) earlies.push_back(early);
    if (sol.valid === 1'b1) begin
      if (earlies.size() == 0) begin
        fail($sformatf("cycle %0d: a result without an early result", cycle));
      end else begin
        first_look = earlies.pop_front();
        if (pending.size() != 0) check_early(first_look, pending[0].req.second_half);
      end
    end
    if (sol.valid !== 1'b1) begin
      if (sol.valid !== 1'b0) fail($sformatf("cycle %0d: sol_o.valid is %b", cycle, sol.valid));
      if (pending.size() != 0 && pending[0].due < cycle) begin
        fail($sformatf("request due at cycle %0d got no result", pending[0].due));
        latency_errors++;
        void'(pending.pop_front());
      end
      return;
    end
    results++;
    if (pending.size() == 0) begin
      fail($sformatf("cycle %0d: a result without a request", cycle));
      return;
    end
    expected = pending.pop_front();
    if (expected.due != cycle) begin
      latency_errors++;
      fail($sformatf("result at cycle %0d for a request due at %0d", cycle, expected.due));
    end
    if (sol.takeover != expected.req.takeover) begin
      fail($sformatf("takeover %0d, request had %0d", sol.takeover, expected.req.takeover));
    end
    cbs_ref_carriers(expected.period, expected.mask, expected.position[0], expected.position[1],
                     expected.position[2], expected.position[3], expected.position[4],
                     expected.position[5], expected.position[6], expected.position[7],
                     TakeoverLead, TakeoverLead - int'(TsW'(expected.req.takeover -
                                                           expected.req.origin)),
                     expected.dead_lh);
    verdict = cbs_ref_check(
        int'(expected.req.seg),
        int'(TsW'(expected.req.takeover - expected.req.ts)),
        int'(expected.req.code),
        int'(expected.req.isum),
        int'(expected.req.i_load),
        int'(expected.req.second_half),
        int'(sol.high_first),
        int'(sol.limited),
        int'(sol.cut),
        int'(sol.radicand_neg),
        int'(sol.headroom_low),
        int'(sol.t_on),
        int'(sol.t_hold),
        int'(sol.t_off),
        int'(sol.hold_duty)
    );
    if (verdict != 0) fail($sformatf("result at cycle %0d differs from the model", cycle));
  endtask

  // CARRIERS
  // Each phase counts the clocks since its last carrier start, and a stopped
  // phase never starts one, so its count stays past the period.
  localparam int Stopped = 1 << 20;

  int since[NumPhases];

  task automatic advance_carriers();
    cstart = '0;
    for (int k = 0; k < NumPhases; k++) begin
      if (since[k] >= Stopped) continue;
      since[k]++;
      if (since[k] >= int'(period)) begin
        since[k] = 0;
        cstart[k] = 1'b1;
      end
    end
  endtask

  // One clock: check the result, then let the caller drive the next request.
  task automatic step();
    @(negedge clk);
    cycle++;
    now = now + 1'b1;
    advance_carriers();
    if (rst_n) check_result();
    req = '0;
  endtask

  // CONFIGURATION
  int c_l_nh, c_c_uf, c_esr_uohm, c_vin_code, c_vref, c_phases;
  int c_i_max, c_i_min, c_t_on_max, c_t_off_max, c_t_hold_max, c_min_on, c_headroom;

  task automatic drain();
    while (pending.size() != 0) step();
    repeat (2) step();
  endtask

  task automatic apply_config(int kind);
    drain();
    cbs_ref_pick_config(kind, c_l_nh, c_c_uf, c_esr_uohm, c_vin_code, c_vref, c_phases, c_i_max,
                        c_i_min, c_t_on_max, c_t_off_max, c_t_hold_max, c_min_on, c_headroom);
    cfg_plant.l_nh     = 16'(c_l_nh);
    cfg_plant.c_uf     = 16'(c_c_uf);
    cfg_plant.esr_uohm = 16'(c_esr_uohm);
    cfg_plant.vin_mv   = 16'(c_vin_code * VinMvPerLsb);
    eff.l_nh           = eff_t'(c_l_nh << EffFracW);
    eff.c_uf           = eff_t'(c_c_uf << EffFracW);
    vref               = vcode_t'(c_vref);
    phases             = phase_cnt_t'(c_phases);
    vin_code           = vincode_t'(c_vin_code);
    cfg                = '0;
    cfg.i_max          = ival_t'(c_i_max);
    cfg.i_min          = ival_t'(c_i_min);
    cfg.t_on_max       = tick_t'(c_t_on_max);
    cfg.t_off_max      = tick_t'(c_t_off_max);
    cfg.t_hold_max     = tick_t'(c_t_hold_max);
    cfg.headroom_mv    = 16'(c_headroom);
    cfg.settle_band    = dev_t'(20);
    cfg.settle_count   = 8'd32;
    cfg.settle_timeout = 16'd8192;
    min_on             = MinTimeW'(c_min_on);
    cbs_ref_config(c_l_nh, c_c_uf, c_esr_uohm, c_vin_code, c_vref, c_phases, c_i_max, c_i_min,
                   c_t_on_max, c_t_off_max, c_t_hold_max, c_min_on, c_headroom);
    pick_carriers();

    // one valid input-voltage beat, then a full refresh
    step();
    vin.beat = 1'b1;
    vin.ok   = 1'b1;
    vin.code = vincode_t'(c_vin_code);
    vin.ts   = now;
    step();
    vin.beat = 1'b0;
    repeat (RefreshClocks) step();
    if (terms.valid !== 1'b1) fail("plant terms not valid after a refresh");
    check_terms();
  endtask

  // The new terms are named here, because a wrong one shows up only as a
  // spread of solver errors otherwise.
  int term_notes;

  function automatic void note_term(string name, real seen, real expected);
    real gap;
    gap = seen - expected;
    if (gap < 0) gap = -gap;
    if (gap > 0.005 * expected && term_notes < 5) begin
      term_notes++;
      $display("note: plant term %s is %g, the plant gives %g", name, seen, expected);
    end
  endfunction

  function automatic void check_terms();
    real c_lsb, esr_lsb;
    c_lsb   = real'(c_c_uf) * 1.0e-6 * 0.5e-3 / (0.09375 * 3.0e-9);
    esr_lsb = real'(c_esr_uohm) * 1.0e-6 * 0.09375 / 0.5e-3;
    note_term("c_gain", real'(terms.c_gain) / 2.0 ** CGainFracW, c_lsb);
    note_term("inv_c", real'(terms.inv_c) / 2.0 ** InvCFracW, 1.0 / c_lsb);
    note_term("esr_gain", real'(terms.esr_gain) / 2.0 ** EsrGainFracW, esr_lsb);
    note_term("inv_tau", real'(terms.inv_tau) / 2.0 ** InvTauFracW, 1.0 / (esr_lsb * c_lsb));
  endfunction

  // A tenth of the configurations leave the active mask empty, as with the
  // inputs unconnected. The others start every phase at a drawn position and
  // stop a few. Every running phase starts a carrier within the refresh, so
  // the solver knows its position before the first request.
  task automatic pick_carriers();
    int period_pick, mask, positions[NumPhases];
    cbs_ref_pick_carriers(period_pick, mask, positions[0], positions[1], positions[2],
                          positions[3], positions[4], positions[5], positions[6], positions[7]);
    period = period_t'(period_pick);
    active = phase_mask_t'(mask);
    dead_lh = DeadW'($urandom_range(12));
    for (int k = 0; k < NumPhases; k++) begin
      since[k] = positions[k] >= period_pick ? Stopped : positions[k];
      if ($urandom_range(9) == 0) since[k] = Stopped;
    end
    if ($urandom_range(9) == 0) active = '0;
    pick_deviations();
  endtask

  // Each active phase's mean is drawn within 7.5 A of the others, and the
  // solver takes N times it less the sum, as the phase manager gives it.
  task automatic pick_deviations();
    int mean[NumPhases], total, count;
    total = 0;
    count = 0;
    for (int k = 0; k < NumPhases; k++) begin
      mean[k] = (spread && active[k]) ? $urandom_range(80) - 40 : 0;
      total += mean[k];
      count += int'(active[k]);
    end
    for (int k = 0; k < NumPhases; k++) begin
      deviation[k] = active[k] ? isum_val_t'(count * mean[k] - total) : '0;
    end
    cbs_ref_deviations(int'(deviation[0]), int'(deviation[1]), int'(deviation[2]),
                       int'(deviation[3]), int'(deviation[4]), int'(deviation[5]),
                       int'(deviation[6]), int'(deviation[7]));
  endtask

  // REQUESTS
  task automatic send(int kind);
    int seg, tau, code, isum, i_load, second_half;
    pending_t entry;
    cbs_ref_pick_state(kind, seg, tau, code, isum, i_load, second_half);
    req.valid       = 1'b1;
    req.second_half = second_half[0];
    req.seg         = cbs_seg_e'(seg);
    req.takeover    = now + ts_t'(TakeoverLead);
    req.origin      = req.takeover - ts_t'($urandom_range(1) ? 0 : $urandom_range(300, 1));
    req.ts          = req.takeover - ts_t'(tau);
    req.code        = vcode_t'(code);
    req.vref        = vref;
    req.isum        = isum_val_t'(isum);
    req.i_load      = isum_val_t'(i_load);
    req.n_active    = phases;
    entry.due       = cycle + longint'(CbsLatency);
    entry.req       = req;
    entry.period    = int'(period);
    entry.mask      = int'(active);
    entry.dead_lh   = int'(dead_lh);
    for (int k = 0; k < NumPhases; k++) entry.position[k] = since[k];
    pending.push_back(entry);
    requests++;
  endtask

  // Requests in every clock, with an idle clock now and then.
  task automatic burst(int kind, int count, int idle_percent);
    for (int n = 0; n < count; n++) begin
      step();
      if ($urandom_range(99) < idle_percent) continue;
      send(kind);
    end
  endtask

  task automatic run_configs(int kind, int configs, int per_config);
    for (int k = 0; k < configs; k++) begin
      apply_config(kind);
      burst(kind, per_config, 5);
    end
    drain();
  endtask

  // REFRESH
  // A Vin beat one LSB off refreshes the plant terms, and the solver's own
  // terms follow that refresh 14 clocks later. Limited requests in the 12
  // clocks after the refresh are solved with the set from before it, so the
  // model keeps the old Vin for them, and their phases must still take part
  // in the window.
  localparam int RefreshGap = 12;

  task automatic refresh_requests(int configs, int per_config);
    for (int k = 0; k < configs; k++) begin
      apply_config(KindLimited);
      for (int n = 0; n < per_config; n++) begin
        plant_terms_t old_terms;
        int waited;
        int new_code;
        new_code = c_vin_code + ((n % 2 == 0) ? 1 : -1);
        old_terms = terms;
        step();
        vin.beat = 1'b1;
        vin.ok   = 1'b1;
        vin.code = vincode_t'(new_code);
        vin.ts   = now;
        step();
        vin.beat = 1'b0;
        waited = 0;
        while (terms.inv_m1 == old_terms.inv_m1 && terms.inv_m2 == old_terms.inv_m2 &&
               waited < RefreshClocks) begin
          step();
          waited++;
        end
        if (waited >= RefreshClocks) fail("no refresh of the plant terms after a Vin change");
        burst(KindLimited, RefreshGap, 0);
        drain();
        c_vin_code = new_code;
        cfg_plant.vin_mv = 16'(c_vin_code * VinMvPerLsb);
        vin_code = vincode_t'(c_vin_code);
        cbs_ref_config(c_l_nh, c_c_uf, c_esr_uohm, c_vin_code, c_vref, c_phases, c_i_max, c_i_min,
                       c_t_on_max, c_t_off_max, c_t_hold_max, c_min_on, c_headroom);
      end
    end
  endtask

  // RESET
  task automatic reset(int clocks);
    rst_n = 1'b0;
    pending.delete();
    earlies.delete();
    repeat (clocks) begin
      step();
      if (sol.valid !== 1'b0) fail("sol_o.valid not low in reset");
    end
    rst_n = 1'b1;
  endtask

  // A reset with requests in flight drops them, and nothing comes out after it.
  task automatic throughput();
    for (int k = 0; k < 6; k++) begin
      apply_config(KindRandom);
      for (int n = 0; n < 600; n++) begin
        step();
        // bursts of back-to-back requests, then gaps of 1 to 30 clocks
        if ((n / 37) % 3 == 2 && (n % 37) < $urandom_range(30, 1)) continue;
        send(KindRandom);
      end
    end
    for (int n = 0; n < 10; n++) begin
      step();
      send(KindRandom);
    end
    reset(4);
    repeat (CbsLatency + 10) step();
    apply_config(KindRandom);
    burst(KindRandom, 400, 0);
    drain();
  endtask

  // MAIN
  string test_name;
  int    seed;
  int    minimum;

  function automatic void need(string what, int count, int at_least);
    if (count < at_least) fail($sformatf("only %0d %s, need %0d", count, what, at_least));
  endfunction

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "cbs_solve_random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    cbs_ref_seed(seed);

    cycle     = 0;
    now       = ts_t'($urandom());
    cstart    = '0;
    active    = '0;
    period    = '0;
    dead_lh   = '0;
    deviation = '0;
    spread    = test_name == "cbs_solve_spread";
    foreach (since[k]) since[k] = Stopped;
    errors    = 0;
    requests  = 0;
    results   = 0;
    cfg_plant = '0;
    eff       = '0;
    vin       = '0;
    vref      = '0;
    phases    = '0;
    cfg       = '0;
    min_on    = '0;
    vin_code  = '0;
    req       = '0;
    rst_n     = 1'b0;
    repeat (2) step();
    reset(5);

    case (test_name)
      "cbs_solve_random": begin
        run_configs(KindRandom, 100, 230);
        minimum = 20_000;
      end
      "cbs_solve_limited": begin
        run_configs(KindLimited, 30, 200);
        minimum = 5_000;
        need("limited results", cbs_ref_count(CountLimited), 1_000);
        need("loads outside the window", cbs_ref_count(CountHoldCut), 20);
        need("rounded limited results", cbs_ref_count(CountRuleLimited), 50);
        need("rounded results with the load outside the window", cbs_ref_count(CountRuleLimited - 1),
             5);
      end
      "cbs_solve_spread": begin
        run_configs(KindLimited, 30, 200);
        minimum = 5_000;
        need("limited results", cbs_ref_count(CountLimited), 1_000);
      end
      "cbs_solve_few_phases": begin
        run_configs(KindFewPhases, 30, 200);
        minimum = 5_000;
        need("limited results", cbs_ref_count(CountLimited), 1_000);
      end
      "cbs_solve_uneven_two": begin
        run_configs(KindUnevenTwo, 30, 200);
        minimum = 5_000;
        need("limited results", cbs_ref_count(CountLimited), 1_000);
        need("projections over a free interval", cbs_ref_count(CountSegFree), 1_000);
        need("projections over a hold", cbs_ref_count(CountSegFree + 3), 1_000);
      end
      "cbs_solve_uneven_three": begin
        run_configs(KindUnevenThree, 30, 200);
        minimum = 5_000;
        need("limited results", cbs_ref_count(CountLimited), 1_000);
        need("projections over a free interval", cbs_ref_count(CountSegFree), 1_000);
        need("projections over a hold", cbs_ref_count(CountSegFree + 3), 1_000);
      end
      "cbs_solve_one_phase": begin
        run_configs(KindOnePhase, 30, 200);
        minimum = 5_000;
        need("limited results", cbs_ref_count(CountLimited), 1_000);
        need("projections over a free interval", cbs_ref_count(CountSegFree), 1_000);
        need("projections over a hold", cbs_ref_count(CountSegFree + 3), 1_000);
      end
      "cbs_solve_saturate": begin
        run_configs(KindSaturate, 30, 200);
        minimum = 5_000;
        need("cut results", cbs_ref_count(CountCut), 1_000);
        need("cut t_on", cbs_ref_count(CountCutOn), 200);
        need("cut t_hold", cbs_ref_count(CountCutOn + 1), 200);
        need("cut t_off", cbs_ref_count(CountCutOn + 2), 200);
      end
      "cbs_solve_second_half": begin
        run_configs(KindSecondHalf, 30, 200);
        minimum = 5_000;
        need("t_on dropped to zero", cbs_ref_count(CountRoundedZero), 200);
        need("t_on raised to the minimum", cbs_ref_count(CountRoundedMin), 200);
        need("rounded high-side-first results", cbs_ref_count(CountRuleHighFirst), 200);
        need("rounded low-side-first results", cbs_ref_count(CountRuleHighFirst + 1), 200);
      end
      "cbs_solve_projection": begin
        run_configs(KindProjection, 30, 200);
        minimum = 5_000;
        need("projected requests", cbs_ref_count(CountProjected), 2_000);
        need("projections over a free interval", cbs_ref_count(CountSegFree), 1_000);
        need("projections over a high-side interval", cbs_ref_count(CountSegFree + 1), 1_000);
        need("projections over a low-side interval", cbs_ref_count(CountSegFree + 2), 1_000);
        need("projections over a hold", cbs_ref_count(CountSegFree + 3), 1_000);
      end
      "cbs_solve_refresh": begin
        refresh_requests(30, 16);
        minimum = 3_000;
        need("limited results", cbs_ref_count(CountLimited), 1_000);
      end
      "cbs_solve_throughput": begin
        throughput();
        minimum = 3_000;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    need("high-side-first results", cbs_ref_count(CountHighFirst), minimum / 10);
    need("low-side-first results", cbs_ref_count(CountLowFirst), minimum / 10);
    need("releases", cbs_ref_count(CountRelease), minimum / 10);
    need("checked results", cbs_ref_count(CountChecked), minimum);
    need("results with carriers", cbs_ref_count(CountCarriers), minimum / 2);
    if (test_name == "cbs_solve_random")
      need("headroom-low configurations", cbs_ref_count(CountHeadroom), 100);
    if (cbs_ref_summary() != 0) fail("results differ from the model");
    $display("%0d requests, %0d results, %0d latency or count errors", requests, results,
             latency_errors);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS %s", test_name);
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (2_000_000) @(posedge clk);
    $fatal(1, "watchdog");
  end

endmodule
