// Unit testbench of the transient detector behind the sense front end, checked beat by beat against the C model.
module tb_tdet;
  import ag_pkg::*;

  // RIG AND MODEL
  import "DPI-C" function void tr_init(input int seed);
  import "DPI-C" function void tr_plant(input real c_uf, input real esr_uohm, input real l_nh);
  import "DPI-C" function int tr_settle(input real load_a);
  import "DPI-C" function void tr_load(input real amps, input real edge_ns);
  import "DPI-C" function void tr_dither(input real amps);
  import "DPI-C" function void tr_clock(
    output int vout_stb,
    output int vout_code,
    output int iph_stb,
    output int iph_code[8],
    output int vin_stb,
    output int vin_code,
    output int gate_high,
    output int gate_low
  );
  import "DPI-C" function void tr_vadc(
    input real noise_lsb,
    input real outlier_rate,
    input int outlier_lsb,
    input real pair_fraction,
    input real missing_rate
  );
  import "DPI-C" function void tr_vadc_kick(input int lsb, input int samples);
  import "DPI-C" function void tr_vadc_stuck(input int samples);
  import "DPI-C" function void tr_vadc_drop(input int strobes);
  import "DPI-C" function void tr_iadc_drop(input int phase, input int strobes);
  import "DPI-C" function real tr_vout();
  import "DPI-C" function real tr_iload();
  import "DPI-C" function real tr_uniform();

  import "DPI-C" function int tm_selftest();
  import "DPI-C" function void tm_init();
  import "DPI-C" function void tm_config(
    input int th_high,
    input int th_low,
    input int slope_min,
    input int band,
    input int count,
    input int window,
    input int plaus_rel,
    input int plaus_abs,
    input int second_step,
    input int second_count
  );
  import "DPI-C" function void tm_fit_window(input int window);
  import "DPI-C" function void tm_plant(input real c_uf, input real esr_uohm);
  import "DPI-C" function void tm_terms(
    input longint inv_esr,
    input longint c_gain,
    input longint esr_gain,
    input longint inv_tau
  );
  import "DPI-C" function int tm_reset(input string field);
  import "DPI-C" function int tm_di_fit();
  import "DPI-C" function int tm_armed();
  import "DPI-C" function void tm_false_band(input int band);
  import "DPI-C" function int tm_false_trip();
  import "DPI-C" function int tm_dev_base();
  import "DPI-C" function void tm_beat(
    input int run,
    input int ok,
    input int code,
    input int ts,
    input int vref,
    input int isum,
    input int isum_ok,
    input int event_open,
    input int i_work,
    output int dev,
    output int slope,
    output int win_ok,
    output int i_load,
    output int trip,
    output int dir_up,
    output int trip_ts,
    output int i_base,
    output int di_cur,
    output int chk,
    output int di_cap,
    output int plaus_fault,
    output int plaus_margin,
    output int second_held,
    output int second,
    output int di_second,
    output real slope_exact
  );

  // The model follows the fixed-point rules of the detector on the plant terms
  // the detector's products see, so every field is compared exactly.
  localparam int TripBudget = 21;  // clocks from the strobe of the first sample of the pair
  localparam int TdetLatency = 3;
  int MaxReports = 20;  // +MAX_REPORTS=<n> prints more
  localparam int SamplePeriod = 8;
  localparam int WarmSamples = 48;
  localparam real ProgrammedL = 120.0;
  localparam real ProgrammedEsr = 300.0;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  longint cycle = 0;

  initial begin
    clk = 1'b0;
    forever #1.5 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  cfg_sense_t                    cfg_sense;
  cfg_plant_t                    cfg_plant;
  plant_eff_t                    eff;
  cfg_tdet_t                     cfg;
  vcode_t                        vout_code;
  logic                          vout_stb;
  icode_t        [NumPhases-1:0] iph_code;
  phase_mask_t                   iph_stb;
  vincode_t                      vin_code;
  logic                          vin_stb;
  gate_t         [NumPhases-1:0] gate;
  plant_terms_t                  terms;
  ts_t                           now;
  vsample_t                      vout;
  vinsample_t                    vin;
  isample_t      [NumPhases-1:0] iph;
  isum_t                         isum;
  phase_mask_t                   over;
  sensor_fault_t                 sensor_fault;
  vcode_t                        vref;
  logic                          run;
  logic                          event_open;
  isum_val_t                     i_work;
  tdet_t                         tdet;

  // The detector's input comes from the sense front end, or straight from the
  // bench in the direct cases.
  bit                            direct = 1'b0;
  vsample_t                      vout_direct;
  isum_t                         isum_direct;
  vsample_t                      vout_in;
  isum_t                         isum_in;

  assign vout_in = direct ? vout_direct : vout;
  assign isum_in = direct ? isum_direct : isum;

  ag_sense_fe u_sense (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg_sense),
      .oc_limit_i    (icode_t'(907)),
      .vout_code_i   (vout_code),
      .vout_stb_i    (vout_stb),
      .iph_code_i    (iph_code),
      .iph_stb_i     (iph_stb),
      .vin_code_i    (vin_code),
      .vin_stb_i     (vin_stb),
      .switching_i   (1'b1),
      .carry_i       ('1),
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

  ag_plant_terms u_terms (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .cfg_plant_i(cfg_plant),
      .eff_i      (eff),
      .vin_i      (vin),
      .vref_i     (vref),
      .n_active_i (phase_cnt_t'(NumPhases)),
      .terms_o    (terms)
  );

  ag_tdet u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cfg_i       (cfg),
      .run_i       (run),
      .vout_i      (vout_in),
      .isum_i      (isum_in),
      .vref_i      (vref),
      .terms_i     (terms),
      .event_open_i(event_open),
      .i_work_i    (i_work),
      .tdet_o      (tdet)
  );

  // RIG CLOCK
  // The rig runs at the falling edge and drives the converter ports for the
  // next rising edge, as the top-level bench does.
  always @(negedge clk) begin
    int v_stb, v_code, i_stb, vin_s, vin_c, g_high, g_low;
    int i_code[8];
    tr_clock(v_stb, v_code, i_stb, i_code, vin_s, vin_c, g_high, g_low);
    vout_stb <= v_stb[0];
    vout_code <= vcode_t'(v_code);
    iph_stb <= phase_mask_t'(i_stb);
    for (int k = 0; k < NumPhases; k++) begin
      iph_code[k] <= icode_t'(i_code[k]);
      gate[k].high <= g_high[k];
      gate[k].low <= g_low[k];
    end
    vin_stb <= vin_s[0];
    vin_code <= vincode_t'(vin_c);
  end

  // SETTINGS
  string test_name;
  int seed;
  real plant_c_uf;
  real programmed_c_uf;
  int errors = 0;
  int intent_errors = 0;

  // A mismatch is printed and counted, and the run goes on so that every figure
  // is still measured. The verdict at the end raises the error.
  int mismatch[string];

  function automatic void report(string msg, input string kind = "other");
    errors++;
    if (mismatch.exists(kind)) mismatch[kind]++;
    else mismatch[kind] = 1;
    if (errors <= MaxReports) $display("Error: %s", msg);
  endfunction

  function automatic void intent(string msg);
    intent_errors++;
    if (intent_errors <= MaxReports) $display("Error: intent: %s", msg);
  endfunction

  function automatic void sense_defaults();
    cfg_sense = '0;
    cfg_sense.v_lo = 12'd0;
    cfg_sense.v_hi = 12'd4000;
    cfg_sense.i_lo = 10'd1;
    cfg_sense.i_hi = 10'd1022;
    cfg_sense.vin_lo = 12'd250;
    cfg_sense.vin_hi = 12'd4000;
    cfg_sense.stuck_v = 16'd2048;
    cfg_sense.stuck_i = 16'd2048;
    cfg_sense.stuck_vin = 16'd0;
    cfg_sense.timeout_v = 8'd24;
    cfg_sense.timeout_i = 8'd32;
    cfg_sense.timeout_vin = 10'd512;
    cfg_sense.hampel_k_v = 8'd48;
    cfg_sense.hampel_floor_v = 8'd4;
    cfg_sense.hampel_tol_v = 8'd8;
    cfg_sense.hampel_k_i = 8'd48;
    cfg_sense.hampel_floor_i = 8'd4;
    cfg_sense.hampel_tol_i = 8'd16;
    cfg_sense.hampel_k_vin = 8'd48;
    cfg_sense.hampel_floor_vin = 8'd4;
    cfg_sense.hampel_tol_vin = 8'd8;
    cfg_sense.persist_v = 8'd16;
    cfg_sense.persist_i = 8'd16;
    cfg_sense.persist_vin = 8'd16;
    cfg_sense.isum_age = 8'd24;
  endfunction

  // TDET_* reset values, from the register header
  function automatic void tdet_defaults();
    cfg.th_high = dev_t'(tm_reset("TDET_THRESH.HIGH"));
    cfg.th_low = dev_t'(tm_reset("TDET_THRESH.LOW"));
    cfg.slope_min = vslope_t'(tm_reset("TDET_SLOPE.MIN"));
    cfg.release_band = dev_t'(tm_reset("TDET_RELEASE.BAND"));
    cfg.release_count = 8'(tm_reset("TDET_RELEASE.COUNT"));
    cfg.window = win_t'(tm_reset("TDET_RELEASE.WINDOW"));
    cfg.plaus_rel = 8'(tm_reset("TDET_PLAUS.REL"));
    cfg.plaus_abs = isum_val_t'(tm_reset("TDET_PLAUS.ABS"));
    cfg.second_step = isum_val_t'(tm_reset("TDET_SECOND.STEP"));
    cfg.second_count = 8'(tm_reset("TDET_SECOND.COUNT"));
    cfg.false_band = dev_t'(tm_reset("TDET_FALSE.BAND"));
  endfunction

  // INPUT BEATS
  typedef struct {
    longint       cycle;
    int           run;
    int           ok;
    int           code;
    int           ts;
    int           vref;
    int           isum;
    int           isum_ok;
    int           event_open;
    int           i_work;
    plant_terms_t terms;
    cfg_tdet_t    cfg;
    win_t         fit_window;
  } beat_in_t;

  beat_in_t inputs[$];

  // The detector registers the plant terms, and the fit its window size,
  // before their products use them. A beat therefore sees both as they stood
  // one clock before its own.
  plant_terms_t terms_held;
  win_t         fit_window_held;

  always @(posedge clk) begin
    terms_held <= terms;
    fit_window_held <= cfg.window;
  end

  // The slope window takes W with each valid sample and applies it from the
  // next one; before the first valid sample it follows the register. The
  // observer takes 1 / ESR in the same way.
  win_t               slope_window_held;
  bit                 slope_window_set = 1'b0;
  logic [InvEsrW-1:0] inv_esr_held = '0;

  // step bookkeeping
  int  last_di_second;
  bit  step_armed = 1'b0;
  bit  step_want_first = 1'b0;
  int  step_first_ts;
  bit  step_tripped;
  bit  step_dir_up;
  int  step_delay;
  int  step_pipe;
  bit  step_chk;
  bit  step_plaus;
  bit  step_second;
  int  step_di_cur;
  int  step_i_base;
  int  step_di_cap;
  bit  step_first_chk;  // the step's first chk, which the estimate table reports
  int  step_first_cap;
  int  step_di_fit;
  int  step_margin;
  bit  step_fault;

  // estimate errors against the plant's step, by size and direction
  localparam int SizeBins = 4;
  localparam real BinEdge[SizeBins] = '{0.0, 40.0, 80.0, 120.0};
  int  est_count[SizeBins][2];
  real est_cur_sum[SizeBins][2];
  real est_cur_worst[SizeBins][2];
  real est_cap_sum[SizeBins][2];
  real est_cap_worst[SizeBins][2];

  always @(posedge clk) begin
    if (rst_n) begin
      if (step_want_first && vout_stb) begin
        step_first_ts = int'(now);
        step_want_first = 1'b0;
      end
      if (vout_in.beat) begin
        beat_in_t b;
        b.cycle = cycle;
        b.run = run;
        b.ok = vout_in.ok;
        b.code = int'(vout_in.code);
        b.ts = int'(vout_in.ts);
        b.vref = int'(vref);
        b.isum = int'($signed(isum_in.amps));
        b.isum_ok = isum_in.ok;
        b.event_open = event_open;
        b.i_work = int'($signed(i_work));
        b.cfg = cfg;
        b.cfg.window = slope_window_held;
        b.terms = terms_held;
        b.terms.inv_esr = inv_esr_held;
        b.fit_window = fit_window_held;
        if (!isum_in.beat) report($sformatf("cycle %0d: voltage beat without a summed-current beat",
                                         cycle));
        inputs.push_back(b);
      end
      if (vout_in.beat && vout_in.ok) slope_window_set = 1'b1;
      if ((vout_in.beat && vout_in.ok) || !slope_window_set) slope_window_held <= cfg.window;
      if (vout_in.beat && vout_in.ok) inv_esr_held <= terms_held.inv_esr;
    end
  end

  // COMPARISON
  int beats_checked = 0;
  int valid_checked = 0;
  int trips = 0;
  int trips_up = 0;
  int chks = 0;
  int plaus_faults = 0;
  int last_chk_di_cap;
  bit last_chk_fault;
  int second_held = 0;
  int seconds = 0;
  int low_rule_trips = 0;
  int false_trips = 0;
  int worst_pipe = 0;
  int last_trip_dir;
  int last_trip_ts;

  // model outputs of one beat
  typedef struct {
    int  dev;
    int  slope;
    int  win_ok;
    int  i_load;
    int  trip;
    int  dir_up;
    int  trip_ts;
    int  i_base;
    int  di_cur;
    int  chk;
    int  di_cap;
    int  plaus_fault;
    int  plaus_margin;
    int  second_held;
    int  second;
    int  di_second;
    real slope_exact;
    int  false_trip;
  } expect_t;

  function automatic expect_t model_beat(input beat_in_t b);
    expect_t e;
    tm_config(b.cfg.th_high, b.cfg.th_low, b.cfg.slope_min, b.cfg.release_band,
              b.cfg.release_count, b.cfg.window, b.cfg.plaus_rel, b.cfg.plaus_abs,
              b.cfg.second_step, b.cfg.second_count);
    tm_fit_window(int'(b.fit_window));
    tm_false_band(int'(b.cfg.false_band));
    tm_terms(longint'(b.terms.inv_esr), longint'(b.terms.c_gain), longint'(b.terms.esr_gain),
             longint'(b.terms.inv_tau));
    tm_beat(b.run, b.ok, b.code, b.ts, b.vref, b.isum, b.isum_ok, b.event_open, b.i_work, e.dev,
            e.slope, e.win_ok, e.i_load, e.trip, e.dir_up, e.trip_ts, e.i_base, e.di_cur, e.chk,
            e.di_cap, e.plaus_fault, e.plaus_margin, e.second_held, e.second, e.di_second,
            e.slope_exact);
    e.false_trip = tm_false_trip();
    beats_checked++;
    if (e.false_trip) false_trips++;
    if (e.second_held) second_held++;
    return e;
  endfunction

  function automatic void expect_int(input string at, input string kind, input int seen,
                                     input int expected);
    if (seen != expected) report($sformatf("%s: %s %0d, expected %0d", at, kind, seen, expected),
                                 kind);
  endfunction

  // signed fields of the design's beat
  int d_dev, d_slope, d_isum, d_load, d_base, d_cur, d_cap, d_second;

  function automatic void check_beat(input beat_in_t b);
    expect_t e;
    string at;

    at = $sformatf("beat ts %0d (cycle %0d)", b.ts, cycle);
    d_dev = int'(tdet.dev);
    d_slope = int'(tdet.slope);
    d_isum = int'(tdet.isum);
    d_load = int'(tdet.i_load);
    d_base = int'(tdet.i_base);
    d_cur = int'(tdet.di_cur);
    d_cap = int'(tdet.di_cap);
    d_second = int'(tdet.di_second);
    e = model_beat(b);

    if (cycle - b.cycle != TdetLatency)
      report($sformatf("%s: output %0d clocks after the input beat", at, cycle - b.cycle), "latency");
    if (tdet.ok !== b.ok[0]) report($sformatf("%s: ok %b, input %0d", at, tdet.ok, b.ok), "ok");
    if (!b.ok) begin
      if (tdet.trip || tdet.chk || tdet.second || tdet.false_trip)
        report($sformatf("%s: pulse on a suspect beat (trip %b chk %b second %b false_trip %b)",
                         at, tdet.trip, tdet.chk, tdet.second, tdet.false_trip), "pulse");
      return;
    end
    valid_checked++;

    // pass-through, window and observer
    if (int'(tdet.code) != b.code || int'(tdet.ts) != b.ts)
      report($sformatf("%s: code/ts %0d/%0d, expected %0d/%0d", at, tdet.code, tdet.ts, b.code,
                       b.ts), "code");
    if (d_isum != b.isum || tdet.isum_ok != b.isum_ok[0])
      report($sformatf("%s: isum %0d ok %b, expected %0d ok %0d", at, d_isum, tdet.isum_ok,
                       b.isum, b.isum_ok), "isum");
    expect_int(at, "dev", d_dev, e.dev);
    expect_int(at, "win_ok", int'(tdet.win_ok), e.win_ok);
    if (d_slope != e.slope)
      report($sformatf("%s: slope %0d, expected %0d (%0.2f) of the window two valid samples back",
                       at, d_slope, e.slope, e.slope_exact), "slope");
    expect_int(at, "i_load", d_load, e.i_load);

    // trip and the values held from it
    if (tdet.trip != e.trip[0]) begin
      report($sformatf("%s: trip %b, expected %0d (dev %0d)", at, tdet.trip, e.trip, e.dev),
             "trip");
    end else if (e.trip) begin
      trips++;
      if (e.dir_up) trips_up++;
      if (e.dev < b.cfg.th_high && -e.dev < b.cfg.th_high) low_rule_trips++;
      trip_seen(b, e.dir_up, e.trip_ts, e.di_cur, e.i_base);
    end
    expect_int(at, "dir_up", int'(tdet.dir_up), e.dir_up);
    expect_int(at, "trip_ts", int'(tdet.trip_ts), e.trip_ts);
    expect_int(at, "i_base", d_base, e.i_base);
    expect_int(at, "di_cur", d_cur, e.di_cur);

    // false trip
    if (tdet.false_trip != e.false_trip[0])
      report($sformatf("%s: false_trip %b, expected %0d (dev %0d, dev_base %0d)", at,
                       tdet.false_trip, e.false_trip, e.dev, tm_dev_base()), "false_trip");
    if (e.false_trip) $display("  false trip at %s: dev %0d, dev_base %0d", at, e.dev, tm_dev_base());

    // capacitor estimate and plausibility
    if (tdet.chk != e.chk[0]) begin
      report($sformatf("%s: chk %b, expected %0d (model di_cap %0d)", at, tdet.chk, e.chk,
                       e.di_cap), "chk");
    end else if (e.chk) begin
      chks++;
      if (e.plaus_fault) plaus_faults++;
      last_chk_di_cap = d_cap;
      last_chk_fault  = tdet.plaus_fault;
      if (step_armed) begin
        step_chk = 1'b1;
        step_plaus |= e.plaus_fault[0];
        step_di_cap = d_cap;
        first_chk(d_cap, e.plaus_margin, e.plaus_fault[0]);
      end
      $display("  chk at %s: di_cap %0d (model %0d), di_fit %0d, di_cur %0d, margin %0d, plaus_fault %b",
               at, d_cap, e.di_cap, tm_di_fit(), e.di_cur, e.plaus_margin, tdet.plaus_fault);
    end
    expect_int(at, "di_cap", d_cap, e.chk ? e.di_cap : 0);
    expect_int(at, "plaus_fault", int'(tdet.plaus_fault), e.chk ? e.plaus_fault : 0);

    // second step
    if (tdet.second != e.second[0]) begin
      report($sformatf("%s: second %b, expected %0d", at, tdet.second, e.second), "second");
    end else if (e.second) begin
      seconds++;
      expect_int(at, "di_second", d_second, e.di_second);
      if (step_armed) step_second = 1'b1;
      $display("  second at ts %0d: di_second %0d (model %0d)", b.ts, d_second, e.di_second);
    end
  endfunction

  function automatic void first_chk(input int di_cap, input int margin, input bit fault);
    if (step_first_chk) return;
    step_first_chk = 1'b1;
    step_first_cap = di_cap;
    step_di_fit = tm_di_fit();
    step_margin = margin;
    step_fault = fault;
  endfunction

  function automatic void trip_seen(input beat_in_t b, input int dir_up, input int trip_ts,
                                    input int di_cur, input int i_base);
    int pipe;
    pipe = (int'(now) - trip_ts) & 16'hffff;
    if (pipe > worst_pipe && ((b.ts - trip_ts) & 16'hffff) == SamplePeriod) worst_pipe = pipe;
    if (((b.ts - trip_ts) & 16'hffff) == SamplePeriod && pipe > TripBudget)
      report($sformatf("trip beat %0d clocks after the strobe of the first sample, budget %0d",
                       pipe, TripBudget));
    last_trip_dir = dir_up;
    last_trip_ts = trip_ts;
    if (step_armed && !step_tripped) begin
      step_tripped = 1'b1;
      step_dir_up = dir_up[0];
      step_delay = (int'(now) - step_first_ts) & 16'hffff;
      step_pipe = pipe;
      step_di_cur = di_cur;
      step_i_base = i_base;
    end
  endfunction

  // +MODEL_ONLY runs the stimulus against the model alone, to check the cases'
  // own intent while the design is not there.
  bit model_only = 1'b0;
  bit trace = 1'b0;

  function automatic void model_alone(input beat_in_t b, output bit second_seen);
    expect_t e;
    e = model_beat(b);
    second_seen = e.second[0];
    if (e.second) last_di_second = e.di_second;
    if (trace)
      $display("  beat ts %0d ok %0d code %0d vref %0d isum %0d/%0d dev %0d slope %0d win %0d i_load %0d",
               b.ts, b.ok, b.code, b.vref, b.isum, b.isum_ok, e.dev, e.slope, e.win_ok, e.i_load);
    if (!b.ok) return;
    valid_checked++;
    if (e.trip) begin
      trips++;
      if (e.dir_up) trips_up++;
      if (e.dev < b.cfg.th_high && -e.dev < b.cfg.th_high) low_rule_trips++;
      trip_seen(b, e.dir_up, e.trip_ts, e.di_cur, e.i_base);
      $display("  model trip at ts %0d: dev %0d i_base %0d di_cur %0d", b.ts, e.dev, e.i_base,
               e.di_cur);
    end
    if (e.chk) begin
      chks++;
      if (e.plaus_fault) plaus_faults++;
      if (step_armed) begin
        step_chk = 1'b1;
        step_plaus |= e.plaus_fault[0];
        step_di_cap = e.di_cap;
        first_chk(e.di_cap, e.plaus_margin, e.plaus_fault[0]);
      end
      $display("  model chk at ts %0d: di_cap %0d di_cur %0d margin %0d", b.ts, e.di_cap,
               e.di_cur, e.plaus_margin);
    end
    if (e.second) begin
      seconds++;
      if (step_armed) step_second = 1'b1;
      $display("  model second at ts %0d: di_second %0d", b.ts, e.di_second);
    end
  endfunction

  // As the event sequencer does, a second step moves the working load current.

  always @(posedge clk) begin
    bit second_seen;
    second_seen = 1'b0;
    if (rst_n && model_only && inputs.size() > 0) model_alone(inputs.pop_front(), second_seen);
    if (rst_n && !model_only && tdet.beat) begin
      if (inputs.size() == 0) report($sformatf("cycle %0d: output beat with no input beat", cycle));
      else check_beat(inputs.pop_front());
      second_seen = tdet.second;
      last_di_second = d_second;
    end
    if (second_seen && event_open) i_work <= isum_val_t'(step_i_base + last_di_second);
  end

  // TERMS
  // The model takes C_eff and ESR from the programmed values; the terms the
  // detector sees must be those values to the last bit of their formats.
  bit terms_checked = 1'b0;

  task automatic check_terms();
    real c_gain, esr_gain;
    longint expect_c, expect_inv_c, expect_esr, expect_inv_tau;
    c_gain = programmed_c_uf * 1e-6 * 0.5e-3 / (0.09375 * 3e-9);
    esr_gain = ProgrammedEsr * 1e-6 * 0.09375 / 0.5e-3;
    expect_c = longint'(c_gain * 256.0 - 0.5);
    expect_inv_c = longint'(268435456.0 / c_gain - 0.5);
    expect_esr = longint'(esr_gain * 1048576.0 - 0.5);
    expect_inv_tau = longint'(268435456.0 / (c_gain * esr_gain) - 0.5);
    if (!terms.valid) begin
      report("plant terms not valid");
      return;
    end
    if (!near_term(terms.c_gain, expect_c) || !near_term(terms.inv_c, expect_inv_c) ||
        !near_term(terms.esr_gain, expect_esr) || !near_term(terms.inv_tau, expect_inv_tau))
      report($sformatf("terms c_gain %0d inv_c %0d esr_gain %0d inv_tau %0d, expected %0d %0d %0d %0d",
                       terms.c_gain, terms.inv_c, terms.esr_gain, terms.inv_tau, expect_c,
                       expect_inv_c, expect_esr, expect_inv_tau));
    terms_checked = 1'b1;
  endtask

  function automatic bit near_term(input longint value, input longint expected);
    return value >= expected - 1 && value <= expected + 1;
  endfunction

  // CASES
  // Stimulus changes fall 1 ns after a rising edge, away from the rig's
  // falling-edge call, so that every simulator orders them the same way.
  task automatic wait_samples(input int samples);
    repeat (samples * SamplePeriod) @(posedge clk);
    #1;
  endtask

  // Brings the stage to its steady state at the load, sets the reference to
  // the mean output, and lets the detector re-arm.
  task automatic settle(input real load_a);
    int code;
    code = tr_settle(load_a);
    vref = vcode_t'(code);
    wait_samples(WarmSamples);
  endtask

  task automatic step_begin();
    step_armed = 1'b1;
    step_want_first = 1'b1;
    step_tripped = 1'b0;
    step_chk = 1'b0;
    step_plaus = 1'b0;
    step_first_chk = 1'b0;
    step_second = 1'b0;
  endtask

  task automatic step_end(input string label, input real from_a, input real to_a,
                          input bit expect_trip);
    step_armed = 1'b0;
    if (step_tripped) begin
      $display("step %s %0.0f -> %0.0f A: trip %s after %0d clocks from the first sample after the step (%0d samples waited, trip beat %0d clocks after the pair's first strobe, budget %0d), di_cur %0.1f A",
               label, from_a, to_a, step_dir_up ? "up" : "down", step_delay,
               (step_delay - step_pipe) / SamplePeriod, step_pipe, TripBudget,
               step_di_cur * 0.09375);
      if (step_dir_up != (to_a > from_a)) intent($sformatf("step %s: trip in the wrong direction",
                                                           label));
      if (step_chk) estimate_errors(to_a - from_a);
    end else begin
      $display("step %s %0.0f -> %0.0f A: no trip", label, from_a, to_a);
      if (expect_trip) intent($sformatf("step %s %0.0f -> %0.0f A: no trip", label, from_a, to_a));
    end
  endtask

  function automatic void estimate_errors(input real step_a);
    int bin, dir;
    real cur_error, cap_error;
    bin = 0;
    for (int i = 0; i < SizeBins; i++) if ((step_a < 0.0 ? -step_a : step_a) >= BinEdge[i]) bin = i;
    dir = step_a > 0.0;
    cur_error = step_di_cur * 0.09375 - step_a;
    cap_error = step_di_cap * 0.09375 - step_a;
    est_count[bin][dir]++;
    est_cur_sum[bin][dir] += cur_error;
    est_cap_sum[bin][dir] += cap_error;
    if ((cur_error < 0.0 ? -cur_error : cur_error) > est_cur_worst[bin][dir])
      est_cur_worst[bin][dir] = cur_error < 0.0 ? -cur_error : cur_error;
    if ((cap_error < 0.0 ? -cap_error : cap_error) > est_cap_worst[bin][dir])
      est_cap_worst[bin][dir] = cap_error < 0.0 ? -cap_error : cap_error;
  endfunction

  function automatic void estimate_table();
    $display("estimate error against the plant's step, A (mean / worst magnitude):");
    $display("  %14s %5s %6s %16s %16s", "size", "dir", "steps", "di_cur", "di_cap");
    for (int bin = 0; bin < SizeBins; bin++) begin
      for (int dir = 1; dir >= 0; dir--) begin
        string size, cur, cap;
        if (est_count[bin][dir] == 0) continue;
        if (bin == SizeBins - 1) size = $sformatf("%0d A or more", int'(BinEdge[bin]));
        else size = $sformatf("%0d to %0d A", int'(BinEdge[bin]), int'(BinEdge[bin+1]));
        cur = $sformatf("%0.1f / %0.1f", est_cur_sum[bin][dir] / est_count[bin][dir],
                        est_cur_worst[bin][dir]);
        cap = $sformatf("%0.1f / %0.1f", est_cap_sum[bin][dir] / est_count[bin][dir],
                        est_cap_worst[bin][dir]);
        $display("  %14s %5s %6d %16s %16s", size, dir ? "up" : "down", est_count[bin][dir], cur,
                 cap);
      end
    end
  endfunction

  task automatic step_case(input string label, input real from_a, input real to_a,
                           input real edge_ns, input int observe, input bit expect_trip = 1'b1);
    settle(from_a);
    step_begin();
    tr_load(to_a, edge_ns);
    wait_samples(observe + $rtoi(edge_ns / 24.0));
    step_end(label, from_a, to_a, expect_trip);
  endtask

  task automatic set_window(input int w);
    cfg.window = win_t'(w);
  endtask

  // STEPS
  task automatic run_steps();
    real levels[12][2] = '{
        '{20.0, 200.0}, '{200.0, 20.0}, '{40.0, 200.0}, '{200.0, 40.0}, '{20.0, 40.0},
        '{40.0, 20.0}, '{100.0, 150.0}, '{150.0, 100.0}, '{180.0, 200.0}, '{200.0, 180.0},
        '{60.0, 120.0}, '{120.0, 60.0}};
    foreach (levels[i])
      step_case($sformatf("%0d", i), levels[i][0], levels[i][1], 30.0, 40);
  endtask

  task automatic run_ramps();
    step_case("ramp 1us", 40.0, 200.0, 1000.0, 40);
    step_case("ramp 4us", 200.0, 40.0, 4000.0, 40);
    step_case("ramp 10us", 60.0, 180.0, 10000.0, 40);
    step_case("ramp 20us", 180.0, 60.0, 20000.0, 40);
    step_case("ramp 2us small", 100.0, 120.0, 2000.0, 60);
  endtask

  task automatic run_windows();
    int windows[7] = '{4, 6, 8, 3, 0, 9, 15};
    foreach (windows[i]) begin
      set_window(windows[i]);
      step_case($sformatf("W=%0d small up", windows[i]), 100.0, 120.0, 30.0, 40);
      step_case($sformatf("W=%0d small down", windows[i]), 120.0, 100.0, 30.0, 40);
      step_case($sformatf("W=%0d large", windows[i]), 40.0, 160.0, 30.0, 40);
    end
  endtask

  // W written 30 to 110 clocks after a trip, while the capacitor fit runs,
  // lowered to or below the samples already taken or raised. Each fit keeps
  // the W of its trip and ends in a chk with an estimate near the step.
  task automatic run_window_change();
    localparam int Cases = 10;
    int from_w[Cases] = '{8, 8, 8, 8, 8, 8, 8, 8, 4, 5};
    int to_w[Cases] = '{4, 4, 4, 5, 5, 6, 6, 4, 8, 7};
    int after[Cases] = '{30, 75, 100, 50, 95, 70, 110, 90, 46, 69};
    for (int i = 0; i < Cases; i++) begin
      real from_a, to_a, error_a;
      int waited;
      string label;
      from_a = (i % 2 == 0) ? 30.0 : 80.0;
      to_a = (i % 2 == 0) ? 80.0 : 30.0;
      label = $sformatf("W %0d to %0d %0d clocks after the trip", from_w[i], to_w[i], after[i]);
      set_window(from_w[i]);
      settle(from_a);
      step_begin();
      tr_load(to_a, 30.0);
      waited = 0;
      while (!step_tripped && waited < 40 * SamplePeriod) begin
        @(posedge clk);
        waited++;
      end
      repeat (after[i]) @(posedge clk);
      #1;
      set_window(to_w[i]);
      wait_samples(2 * WinMax + 8);
      step_end(label, from_a, to_a, 1'b1);
      error_a = step_di_cap * 0.09375 - (to_a - from_a);
      if (!step_chk) intent($sformatf("%s: no chk", label));
      else if (error_a > 15.0 || error_a < -15.0)
        intent($sformatf("%s: di_cap %0.1f A for a %0.0f A step", label, step_di_cap * 0.09375,
                         to_a - from_a));
    end
    set_window(tm_reset("TDET_RELEASE.WINDOW"));
  endtask

  // Random settings, with steps around the thresholds
  task automatic run_thresholds();
    for (int i = 0; i < 24; i++) begin
      int high, low;
      real from_a, size_a;
      high = 12 + int'(tr_uniform() * 30.0);
      low = 4 + int'(tr_uniform() * (high - 4));
      cfg.th_high = dev_t'(high);
      cfg.th_low = dev_t'(low);
      cfg.slope_min = vslope_t'(32 + int'(tr_uniform() * 480.0));
      cfg.release_band = dev_t'(2 + int'(tr_uniform() * (low - 2)));
      cfg.release_count = 8'(1 + int'(tr_uniform() * 40.0));
      cfg.window = win_t'(4 + int'(tr_uniform() * 5.0));
      from_a = 40.0 + tr_uniform() * 100.0;
      size_a = 5.0 + tr_uniform() * 55.0;
      if (tr_uniform() < 0.5) size_a = -size_a;
      $display("settings %0d: HIGH %0d LOW %0d SLOPE %0d BAND %0d COUNT %0d W %0d", i, high, low,
               int'(cfg.slope_min), int'(cfg.release_band), int'(cfg.release_count),
               int'(cfg.window));
      step_case($sformatf("thresholds %0d", i), from_a, from_a + size_a, 30.0 + tr_uniform() * 3000.0,
                60, 1'b0);
      // a step back before the release count has run out
      step_begin();
      tr_load(from_a, 30.0);
      wait_samples(60);
      step_end($sformatf("thresholds %0d back", i), from_a + size_a, from_a, 1'b0);
    end
  endtask

  // Outliers, single and paired, with no step: no trip at all. Random outliers
  // are left to the false-trigger run, because two of them can fall back to
  // back and make a run of three.
  task automatic run_outliers();
    int trips_before;
    settle(100.0);
    trips_before = trips;
    for (int i = 0; i < 1500; i++) begin
      int size;
      size = 20 + int'(tr_uniform() * 180.0);
      tr_vadc_kick(tr_uniform() < 0.5 ? -size : size, 1 + (tr_uniform() < 0.5));
      wait_samples(10 + int'(tr_uniform() * 20.0));
    end
    wait_samples(40);
    $display("outliers: %0d trips with 1500 placed singles and pairs of 10 to 100 mV", trips - trips_before);
    if (trips != trips_before) intent("outliers tripped the detector");
  endtask

  // Stuck and missing strobes, a gap inside the window and an invalid sum
  task automatic run_stuck_missing();
    settle(100.0);
    tr_vadc_stuck(30);
    wait_samples(60);
    tr_vadc_drop(1);
    wait_samples(40);
    tr_vadc_drop(3);
    wait_samples(40);

    // a step behind a dropped strobe, and one behind a held code
    settle(60.0);
    step_begin();
    tr_load(160.0, 30.0);
    tr_vadc_drop(1);
    wait_samples(40);
    step_end("behind a missing strobe", 60.0, 160.0, 1'b1);

    settle(160.0);
    step_begin();
    tr_vadc_stuck(3);
    tr_load(60.0, 30.0);
    wait_samples(40);
    step_end("behind a held code", 160.0, 60.0, 1'b1);

    // a gap between the samples of the pair: one strobe out after the first
    settle(100.0);
    step_begin();
    tr_load(120.0, 30.0);
    wait_samples(1);
    tr_vadc_drop(1);
    wait_samples(40);
    step_end("gap after the first sample", 100.0, 120.0, 1'b1);

    // the summed current invalid around a step, which leaves samples out of the fit
    settle(80.0);
    step_begin();
    tr_load(180.0, 30.0);
    wait_samples(2);
    tr_iadc_drop(3, 3);
    wait_samples(40);
    step_end("sum invalid after the trip", 80.0, 180.0, 1'b1);

    settle(180.0);
    step_begin();
    tr_iadc_drop(5, 3);
    tr_load(80.0, 30.0);
    wait_samples(40);
    step_end("sum invalid at the trip", 180.0, 80.0, 1'b1);

    // strobes missing for longer than the fit may wait
    settle(60.0);
    step_begin();
    tr_load(200.0, 30.0);
    wait_samples(3);
    tr_vadc_drop(8);
    wait_samples(40);
    step_end("long gap after the trip", 60.0, 200.0, 1'b1);
  endtask

  // Outliers inside the window while a step arrives
  task automatic run_suspect();
    for (int i = 0; i < 12; i++) begin
      real from_a, to_a;
      from_a = 60.0 + 10.0 * (i % 4);
      to_a = (i % 2) ? from_a - 30.0 - 5.0 * i : from_a + 30.0 + 8.0 * i;
      settle(from_a);
      step_begin();
      wait_samples(i % 3);
      tr_vadc_kick((i % 2) ? -80 : 80, 1 + (i % 4 == 1));
      tr_load(to_a, 30.0);
      wait_samples(40);
      step_end($sformatf("suspect %0d", i), from_a, to_a, 1'b1);
    end
  endtask

  // The sequencer's working load current at the trip: the trip estimate less
  // the observer's overstatement of dt / (ESR C_eff) for 8 clocks, in Q0.8.
  function automatic int trip_work(input int base, input int di_cur);
    longint gain;
    gain = (8 * longint'(terms.inv_tau)) >>> 20;
    if (gain > 31) gain = 31;
    return base + int'(floor_div((256 - gain) * longint'(di_cur), 256));
  endfunction

  function automatic longint floor_div(input longint num, input longint den);
    longint quotient;
    quotient = num / den;
    if (num % den != 0 && ((num < 0) != (den < 0))) quotient--;
    return quotient;
  endfunction

  // Second step while the bench holds an event open
  task automatic run_second();
    real pairs[6][3] = '{
        '{40.0, 100.0, 180.0}, '{180.0, 120.0, 40.0}, '{60.0, 120.0, 60.0},
        '{50.0, 150.0, 200.0}, '{200.0, 100.0, 160.0}, '{80.0, 160.0, 120.0}};
    foreach (pairs[i]) begin
      settle(pairs[i][0]);
      step_begin();
      tr_load(pairs[i][1], 30.0);
      for (int k = 0; k < 100 * SamplePeriod && !step_tripped; k++) @(posedge clk);
      #1;
      event_open = 1'b1;
      i_work = isum_val_t'(trip_work(step_i_base, step_di_cur));
      wait_samples(24);
      tr_load(pairs[i][2], 30.0);
      wait_samples(40);
      event_open = 1'b0;
      step_end($sformatf("second %0d", i), pairs[i][0], pairs[i][1], 1'b1);
      if ((pairs[i][2] - pairs[i][1] > 35.0 || pairs[i][1] - pairs[i][2] > 35.0) && !step_second)
        intent($sformatf("second %0d: no second step for %0.0f -> %0.0f A", i, pairs[i][1],
                         pairs[i][2]));
    end
  endtask

  // Trips inside an open event and the holds of the second-step count
  int event_trips;
  int event_chks;
  int event_seconds;
  int event_samples;     // valid beats since the event opened
  int event_first_second;  // the valid beat of the first second
  int event_first_chk;  // and of the first chk

  always @(posedge clk) begin
    if (rst_n && !model_only && tdet.beat && tdet.ok && event_open) begin
      event_samples++;
      if (tdet.trip) event_trips++;
      if (tdet.chk && event_chks++ == 0) event_first_chk = event_samples;
      if (tdet.second && event_seconds++ == 0) event_first_second = event_samples;
    end
  end

  function automatic int max_count(input int count);
    return count < 1 ? 1 : count;
  endfunction

  task automatic wait_trip();
    for (int k = 0; k < 100 * SamplePeriod && !step_tripped; k++) @(posedge clk);
    #1;
  endtask

  task automatic open_event(input int work);
    event_open = 1'b1;
    i_work = isum_val_t'(work);
    event_trips = 0;
    event_chks = 0;
    event_seconds = 0;
    event_samples = 0;
    event_first_second = 0;
    event_first_chk = 0;
  endtask

  task automatic run_event_rules();
    // A release band that takes every sample re-arms at once, so the pair
    // after a trip trips again. Inside an event those trips start no fit.
    for (int open = 1; open >= 0; open--) begin
      cfg.release_count = 8'd0;
      cfg.release_band = dev_t'(8191);
      settle(60.0);
      step_begin();
      tr_load(140.0, 30.0);
      wait_trip();
      open_event(trip_work(step_i_base, step_di_cur));
      event_open = open;
      wait_samples(30);
      $display("retrip with the event %s: %0d trips and %0d chk in the event, chk %b",
               open ? "open" : "closed", event_trips, event_chks, step_chk);
      if (open && (event_trips < 2 || event_chks != 1))
        intent("trips inside the event: expected several trips and the first trip's chk");
      if (!open && step_chk) intent("a chk although every trip restarted the fit");
      event_open = 1'b0;
      step_end(open ? "retrip in an event" : "retrip outside an event", 60.0, 140.0, 1'b1);
      tdet_defaults();
    end

    // A working current far from the observer: the count is held from the
    // trip through the fit's second sample (the second valid sample after the
    // trip sample with valid sums), and runs from the next one.
    settle(60.0);
    step_begin();
    tr_load(140.0, 30.0);
    wait_trip();
    open_event(step_i_base);
    wait_samples(30);
    $display("working current at the old load: first second on valid sample %0d after the trip, %0d in all",
             event_first_second, event_seconds);
    if (event_seconds == 0 || event_first_second < 1 + max_count(int'(cfg.second_count)))
      intent("the count was not held through the fit's second sample, or no second step came");
    event_open = 1'b0;
    step_end("working current at the old load", 60.0, 140.0, 1'b1);

    // A second step placed across the fit, its end and the chk beat. On the
    // true stage each one is reported by second, or it spoils the fit and the
    // chk faults.
    for (int delay = 3; delay <= 14; delay++) begin
      settle(60.0);
      step_begin();
      tr_load(140.0, 30.0);
      wait_trip();
      open_event(trip_work(step_i_base, step_di_cur));
      wait_samples(delay);
      tr_load(60.0, 30.0);
      wait_samples(30);
      $display("second step %0d samples after the trip beat: chk %b, plaus_fault %b, %0d second",
               delay, step_chk, step_plaus, event_seconds);
      if (event_seconds == 0 && !step_plaus)
        intent($sformatf("second step %0d samples after the trip beat neither reported nor faulted",
                         delay));
      event_open = 1'b0;
      step_end($sformatf("second across the fit, %0d", delay), 60.0, 140.0, 1'b1);
    end

    // After a chk with plaus_fault no second step until a trip starts a fit.
    // At 200 uF di_fit is far from di_cur, which holds the count through chk.
    for (int pass = 0; pass < 3; pass++) begin
      real stage_c_uf;
      stage_c_uf = pass == 0 ? 5000.0 : (pass == 1 ? 200.0 : plant_c_uf);
      tr_plant(stage_c_uf, ProgrammedEsr, ProgrammedL);
      settle(60.0);
      step_begin();
      tr_load(140.0, 30.0);
      wait_trip();
      open_event(trip_work(step_i_base, step_di_cur));
      wait_samples(24);
      tr_load(60.0, 30.0);
      wait_samples(30);
      $display("plant %0.0f uF: chk %b, plaus_fault %b, %0d second", stage_c_uf, step_chk,
               step_plaus, event_seconds);
      if (pass < 2 && (!step_plaus || event_seconds != 0))
        intent($sformatf("the stage at %0.0f uF must reach a faulting chk and report no second step after it",
                         stage_c_uf));
      if (pass == 2 && (step_plaus || event_seconds == 0))
        intent("expected no plausibility fault and a second step after the next trip");
      event_open = 1'b0;
      step_end($sformatf("hold after a fault, pass %0d", pass), 60.0, 140.0, 1'b1);
    end
  endtask

  // Releases and steps up of 40% and more on a stage at half and at twice the
  // programmed C_eff, with the event open at the sequencer's working current.
  // The observer drifts from the trip's estimate over the fit, which must
  // reach its chk instead of ending on a second step.
  task automatic run_second_drift();
    real stages[2] = '{500.0, 2000.0};
    real levels[6][2] = '{
        '{160.0, 40.0}, '{200.0, 40.0}, '{200.0, 80.0}, '{40.0, 160.0}, '{40.0, 200.0},
        '{0.0, 120.0}};
    foreach (stages[p]) begin
      tr_plant(stages[p], ProgrammedEsr, ProgrammedL);
      for (int rep = 0; rep < 2; rep++) begin
        foreach (levels[i]) begin
          string label;
          label = $sformatf("drift %0.0f uF %0.0f -> %0.0f A, %0d", stages[p], levels[i][0],
                            levels[i][1], rep);
          settle(levels[i][0]);
          for (int waited = 0; waited < 400 && !tm_armed(); waited++) wait_samples(1);
          step_begin();
          tr_load(levels[i][1], 30.0);
          wait_trip();
          open_event(trip_work(step_i_base, step_di_cur));
          wait_samples(30);
          event_open = 1'b0;
          $display("%s: chk %b on valid beat %0d, plaus_fault %b, %0d second, the first on valid beat %0d",
                   label, step_chk, event_first_chk, step_plaus, event_seconds,
                   event_first_second);
          if (!step_chk || (event_seconds != 0 && event_first_second <= event_first_chk))
            intent($sformatf("%s: the observer's drift was taken for a second step before the chk",
                             label));
          step_end(label, levels[i][0], levels[i][1], 1'b1);
        end
      end
    end
    tr_plant(plant_c_uf, ProgrammedEsr, ProgrammedL);
  endtask

  // Plausibility: with the true capacitance the estimates agree on large steps
  task automatic run_plaus();
    real levels[6][2] = '{
        '{40.0, 200.0}, '{200.0, 40.0}, '{50.0, 170.0}, '{170.0, 50.0}, '{20.0, 160.0},
        '{160.0, 20.0}};
    bit far;
    far = plant_c_uf > 1.5 * programmed_c_uf || plant_c_uf < 0.67 * programmed_c_uf;
    foreach (levels[i]) begin
      step_case($sformatf("plaus %0d", i), levels[i][0], levels[i][1], 30.0, 40);
      if (!step_chk) intent($sformatf("plaus %0d: no chk", i));
      else if (step_plaus != far)
        intent($sformatf("plaus %0d: plaus_fault %b with the plant at %0.0f uF, %0.0f programmed",
                         i, step_plaus, plant_c_uf, programmed_c_uf));
    end
  endtask

  // ESTIMATES
  // Steps of 10% to 100% of the rated 200 A, centred on 100 A, both ways, on
  // the true stage and on stages that differ from the programmed one, among
  // them C_eff off by a factor of two, which the reset margins are set for.
  // Each step's first chk is reported against the stage's own step.
  localparam int EstPlants = 6;
  localparam int EstSizes = 10;
  localparam real RatedA = 200.0;

  typedef struct {
    string name;
    real   c_uf;
    real   esr_uohm;
  } est_plant_t;

  typedef struct {
    bit  tripped;
    bit  chk;
    real di_cur;
    real di_fit;
    real di_cap;
    int  margin;
    bit  fault;
  } est_row_t;

  est_row_t est_rows[EstPlants][EstSizes][2];

  task automatic run_estimates();
    est_plant_t plants[EstPlants] = '{
        '{"true", 1000.0, 300.0}, '{"ESR/3", 1000.0, 100.0}, '{"C/5", 200.0, 300.0},
        '{"C/2", 500.0, 300.0}, '{"C*2", 2000.0, 300.0}, '{"C*5", 5000.0, 300.0}};

    foreach (plants[p]) begin
      tr_plant(plants[p].c_uf, plants[p].esr_uohm, ProgrammedL);
      for (int size = 0; size < EstSizes; size++) begin
        for (int up = 1; up >= 0; up--) begin
          real step_a, low_a, from_a, to_a;
          int waited;
          step_a = RatedA * (size + 1) / EstSizes;
          low_a = (RatedA - step_a) / 2.0;
          from_a = up ? low_a : low_a + step_a;
          to_a = up ? low_a + step_a : low_a;
          settle(from_a);
          // On a stage far from the programmed one the release count can take
          // longer than the warm-up, so wait for the detector to re-arm.
          for (waited = 0; waited < 400 && !tm_armed(); waited++) wait_samples(1);
          if (!tm_armed())
            intent($sformatf("estimates %s %0d%% %s: detector not re-armed %0d samples after the settle",
                             plants[p].name, 10 * (size + 1), up ? "up" : "down", waited + WarmSamples));
          step_begin();
          tr_load(to_a, 30.0);
          wait_samples(41);
          step_end($sformatf("%s %0d%% %s", plants[p].name, 10 * (size + 1), up ? "up" : "down"),
                   from_a, to_a, 1'b0);
          est_record(plants[p].name, est_rows[p][size][up], size, up, to_a - from_a);
        end
      end
    end
    tr_plant(plant_c_uf, ProgrammedEsr, ProgrammedL);
    est_print(plants);
  endtask

  // The true stage must pass every step of 20% and more, and a wrong one must
  // fault on every step of 40% and more.
  task automatic est_record(input string plant, output est_row_t row, input int size, input bit up,
                            input real step_a);
    bit wrong;
    int percent;
    wrong = plant != "true";
    percent = 10 * (size + 1);
    row.tripped = step_tripped;
    row.chk = step_first_chk;
    row.di_cur = step_di_cur * 0.09375;
    row.di_fit = step_di_fit * 0.09375;
    row.di_cap = step_first_cap * 0.09375;
    row.margin = step_margin;
    row.fault = step_fault;
    if (step_tripped && step_first_chk)
      $display("estimate %5s %3d%% %4s step %7.1f A: di_cur %7.1f (%6.1f), di_fit %7.1f (%6.1f), di_cap %7.1f (%6.1f) A, margin %5d LSB, plaus_fault %b",
               plant, percent, up ? "up" : "down", step_a, row.di_cur, row.di_cur - step_a,
               row.di_fit, row.di_fit - step_a, row.di_cap, row.di_cap - step_a, row.margin,
               row.fault);
    else
      $display("estimate %5s %3d%% %4s step %7.1f A: %s", plant, percent, up ? "up" : "down",
               step_a, step_tripped ? "no chk" : "no trip");
    if (!wrong && percent >= 20) begin
      if (!step_tripped || !step_first_chk)
        intent($sformatf("estimates %s %0d%% %s: no chk to judge", plant, percent,
                         up ? "up" : "down"));
      else if (step_plaus)
        intent($sformatf("estimates %s %0d%% %s: plausibility fault on the true stage", plant,
                         percent, up ? "up" : "down"));
    end
    if (wrong && percent >= 40) begin
      if (!step_tripped || !step_first_chk)
        intent($sformatf("estimates %s %0d%% %s: no chk to judge", plant, percent,
                         up ? "up" : "down"));
      else if (!step_fault)
        intent($sformatf("estimates %s %0d%% %s: no plausibility fault (margin %0d LSB)", plant,
                         percent, up ? "up" : "down", step_margin));
    end
  endtask

  function automatic void est_print(input est_plant_t plants[EstPlants]);
    $display("estimate table, A, error against the stage's step in parentheses:");
    $display("  %5s %4s %4s %7s %16s %16s %16s %7s %5s", "plant", "size", "dir", "step",
             "di_cur", "di_fit", "di_cap", "margin", "fault");
    foreach (plants[p]) begin
      for (int size = 0; size < EstSizes; size++) begin
        for (int up = 1; up >= 0; up--) begin
          est_row_t row;
          real step_a;
          row = est_rows[p][size][up];
          step_a = (up ? 1.0 : -1.0) * RatedA * (size + 1) / EstSizes;
          if (!row.tripped || !row.chk) begin
            $display("  %5s %3d%% %4s %7.1f %s", plants[p].name, 10 * (size + 1),
                     up ? "up" : "down", step_a, row.tripped ? "no chk" : "no trip");
            continue;
          end
          $display("  %5s %3d%% %4s %7.1f %7.1f (%6.1f) %7.1f (%6.1f) %7.1f (%6.1f) %7d %5s",
                   plants[p].name, 10 * (size + 1), up ? "up" : "down", step_a, row.di_cur,
                   row.di_cur - step_a, row.di_fit, row.di_fit - step_a, row.di_cap,
                   row.di_cap - step_a, row.margin, row.fault ? "yes" : "no");
        end
      end
    end
  endfunction

  // DIRECT CASES
  // Beats written by the bench, 8 clocks apart, around the rules' limits: a
  // pair on the low threshold with its first deviation exactly at LOW, the
  // same at HIGH with a flat slope, a rise whose slope reaches MIN only on the
  // second sample, and the release seen in the closed loop (codes of a capture
  // of tdet_tob_plaus_true, seed 47).
  int direct_ts;  // strobe time of the latest direct beat

  task automatic direct_beat(input int code, input bit ok, input int amps);
    @(posedge clk);
    #1;
    vout_direct = '0;
    vout_direct.beat = 1'b1;
    vout_direct.ok = ok;
    vout_direct.why.outlier = !ok;
    vout_direct.code = vcode_t'(code);
    vout_direct.ts = now;
    direct_ts = int'(now);
    isum_direct.beat = 1'b1;
    isum_direct.ok = 1'b1;
    isum_direct.amps = isum_val_t'(amps);
    isum_direct.ts = now;
    @(posedge clk);
    #1;
    vout_direct.beat = 1'b0;
    isum_direct.beat = 1'b0;
    repeat (SamplePeriod - 2) @(posedge clk);
  endtask

  task automatic direct_run(input string label, input int codes[$], input bit oks[$]);
    int trips_before;
    trips_before = trips;
    for (int i = 0; i < 24; i++) direct_beat(2000 + (i % 3) - 1, 1'b1, 1050);
    foreach (codes[i]) direct_beat(codes[i], oks[i], 1050);
    for (int i = 0; i < 40; i++) direct_beat(2000 + (i % 3) - 1, 1'b1, 1050);
    $display("direct %s: %0d trips", label, trips - trips_before);
  endtask

  // Switch right after a beat of the sense front end, so that beats stay at
  // least 8 clocks apart across the switch, as the front end guarantees. The
  // direct beats stand at 2000 on a reference of 2000, which moves the code
  // from the rig's level in one sample while the reference moves too. The
  // output's course reads that as a step, so quiet beats let the detector
  // re-arm and stop following before the cases.
  task automatic direct_enter();
    vout_direct = '0;
    isum_direct = '0;
    @(posedge clk iff vout.beat);
    #1;
    direct = 1'b1;
    vref = vcode_t'(2000);
    repeat (6) @(posedge clk);
    for (int i = 0; i < 24; i++) direct_beat(2000 + (i % 3) - 1, 1'b1, 1050);
  endtask

  task automatic direct_leave();
    repeat (SamplePeriod) @(posedge clk);
    @(posedge clk iff vout.beat);
    #1;
    direct = 1'b0;
  endtask

  task automatic run_direct();
    int low, high;
    vref = vcode_t'(2000);
    direct_enter();
    low = int'(cfg.th_low);
    high = int'(cfg.th_high);
    direct_run("low tie", '{2000 + low, 2012 + low, 2020 + low}, '{1, 1, 1});
    direct_run("low tie down", '{2000 - low, 1988 - low, 1980 - low}, '{1, 1, 1});
    direct_run("high tie flat", '{2000 - high, 2000 - high, 2000 - high}, '{1, 1, 1});
    direct_run("low both at LOW", '{2000 + low, 2000 + low, 2002 + low, 2001 + low},
               '{1, 1, 1, 1});
    direct_run("slope late", '{2003, 2006, 2010, 2014, 2018}, '{1, 1, 1, 1, 1});
    direct_run("release capture", '{1997, 1998, 1998, 2010, 2016, 2024, 2038, 2044, 2052, 2048},
               '{1, 1, 1, 1, 1, 0, 1, 1, 1, 1});
    direct_leave();
  endtask

  // FALSE TRIPS
  // Equal pairs written straight into the detector, then real steps from the
  // rig whose next sample carries the converter's noise. The front end leaves
  // the second sample of a large pair suspect unless it is opened.
  function automatic int quiet_code(input int i);
    return 2000 + (i % 5) - 2;
  endfunction

  task automatic false_pair(input string label, input int size, input int after[$],
                            input bit after_ok[$], output int seen_trips, output int seen_false);
    int trips_before, false_before;
    trips_before = trips;
    false_before = false_trips;
    for (int i = 0; i < 24; i++) direct_beat(quiet_code(i), 1'b1, 1050);
    direct_beat(2000 - size, 1'b1, 1050);
    direct_beat(2000 - size, 1'b1, 1050);
    foreach (after[i]) direct_beat(after[i], after_ok[i], 1050);
    for (int i = 0; i < 40; i++) direct_beat(quiet_code(i + 3), 1'b1, 1050);
    seen_trips = trips - trips_before;
    seen_false = false_trips - false_before;
    $display("false-trip case %s: pair of %0d LSB, %0d trips, %0d false trips", label, size,
             seen_trips, seen_false);
  endtask

  task automatic run_false_trip();
    int sizes[6] = '{48, 56, 80, 120, 200, 400};
    int seen_trips, seen_false;
    real steps[6] = '{20.0, 30.0, 40.0, 60.0, 80.0, 120.0};

    vref = vcode_t'(2000);
    direct_enter();

    // equal outlier pairs both ways, the next sample back at the level with noise
    foreach (sizes[i]) begin
      for (int sign = 1; sign >= -1; sign -= 2) begin
        false_pair($sformatf("outlier pair %0d", sign * sizes[i]), sign * sizes[i],
                   '{quiet_code(i) + (sign > 0 ? 3 : -3)}, '{1'b1}, seen_trips, seen_false);
        if (seen_trips != 1 || seen_false != 1)
          intent($sformatf("pair of %0d LSB: %0d trips and %0d false trips, expected one of each",
                           sign * sizes[i], seen_trips, seen_false));
      end
    end

    // a suspect beat after the pair: no check, and the trip stands
    for (int sign = 1; sign >= -1; sign -= 2) begin
      false_pair($sformatf("suspect next %0d", sign * 80), sign * 80, '{2000, 2001}, '{1'b0, 1'b1},
                 seen_trips, seen_false);
      if (seen_trips != 1 || seen_false != 0)
        intent($sformatf("pair of %0d LSB with a suspect next beat: %0d trips, %0d false trips",
                         sign * 80, seen_trips, seen_false));
    end

    // a step whose pair begins one to four valid samples after the checked one
    for (int gap = 0; gap < 4; gap++) begin
      for (int sign = 1; sign >= -1; sign -= 2) begin
        int after[$];
        bit after_ok[$];
        after.push_back(quiet_code(gap) + 1);
        for (int k = 0; k < gap; k++) after.push_back(quiet_code(k));
        for (int k = 0; k < 12; k++) after.push_back(2000 - sign * (50 + 6 * k));
        foreach (after[k]) after_ok.push_back(1'b1);
        false_pair($sformatf("step %0d after", gap + 1), sign * 60, after, after_ok, seen_trips,
                   seen_false);
        if (seen_trips < 2 || seen_false != 1)
          intent($sformatf("step %0d samples after a false trip (%0d): %0d trips, %0d false trips",
                           gap + 1, sign, seen_trips, seen_false));
      end
    end

    direct_leave();

    // real steps of 10% of the rated current and more, both ways
    foreach (steps[i]) begin
      for (int up = 1; up >= 0; up--) begin
        real from_a, to_a;
        int false_before;
        from_a = up ? 60.0 : 60.0 + steps[i];
        to_a = up ? 60.0 + steps[i] : 60.0;
        false_before = false_trips;
        step_case($sformatf("real step %0.0f A", to_a - from_a), from_a, to_a, 30.0, 40);
        if (false_trips != false_before)
          intent($sformatf("real step %0.0f -> %0.0f A taken for a false trip", from_a, to_a));
      end
    end
  endtask

  // AGAINST A FALSE TRIP
  // An equal pair of 56 LSB ends as a false trip while the bench holds its
  // event open. Codes then move against the pair's direction, either with the
  // summed current following them across the ESR, as the false trip's own
  // provisional moves them, or with the summed current still, as a step of 40
  // A does. Only the step may trip inside the event, and its trip starts a fit
  // that ends in a chk, after the event's close on this bench.
  localparam int FtPair = 56;

  task automatic opposite_case(input int sign, input bit step, output int seen_trips,
                               output int seen_chks, output int seen_false);
    int false_before;
    int chks_before;
    int per_code;
    per_code = int'(longint'(terms.inv_esr) / 4096);
    false_before = false_trips;
    chks_before = chks;
    for (int i = 0; i < 24; i++) direct_beat(quiet_code(i), 1'b1, 1050);
    direct_beat(2000 - sign * FtPair, 1'b1, 1050);
    direct_beat(2000 - sign * FtPair, 1'b1, 1050);
    open_event(1050);
    direct_beat(quiet_code(1), 1'b1, 1050);
    if (step) i_work = isum_val_t'(1050 - sign * per_code * 24);
    for (int k = 0; k < 18; k++) begin
      int move;
      move = step ? 24 + (k < 6 ? k : 6) : 12 + 3 * (k < 4 ? k : 4);
      direct_beat(2000 + sign * move, 1'b1, step ? 1050 : 1050 + sign * per_code * move);
    end
    seen_trips = event_trips;
    seen_false = false_trips - false_before;
    event_open = 1'b0;
    for (int i = 0; i < 40; i++) direct_beat(quiet_code(i + 3), 1'b1, 1050);
    seen_chks = chks - chks_before;
    $display("against a false trip of %0d LSB, %s: %0d trips in the event, %0d chk, %0d false trips",
             -sign * FtPair, step ? "a step" : "the output's answer", seen_trips, seen_chks,
             seen_false);
  endtask

  task automatic run_false_trip_opposite();
    int seen_trips, seen_chks, seen_false;
    vref = vcode_t'(2000);
    direct_enter();
    for (int sign = 1; sign >= -1; sign -= 2) begin
      for (int step = 0; step <= 1; step++) begin
        opposite_case(sign, step[0], seen_trips, seen_chks, seen_false);
        if (seen_false != 1)
          intent($sformatf("pair of %0d LSB: %0d false trips", -sign * FtPair, seen_false));
        else if (!step && seen_trips != 0)
          intent($sformatf("the answer to a false trip of %0d LSB tripped %0d times",
                           -sign * FtPair, seen_trips));
        else if (step && (seen_trips == 0 || seen_chks == 0))
          intent($sformatf("a step against a false trip of %0d LSB: %0d trips, %0d chk",
                           -sign * FtPair, seen_trips, seen_chks));
      end
    end
    direct_leave();
  endtask

  // REFERENCE FOLLOWING
  // A reference ramp of 3 codes a sample, the largest slew, written straight
  // into the detector. The output stands until it lags by the given codes and
  // then moves with the reference. Where the ramp stops the output runs on at
  // the slew past the reference by the overshoot and comes back at one code a
  // sample. A jump of the code at a sample inside the ramp stands for a step.
  // Both go back to 2000 together at one code a sample before the next case.
  task automatic follow_ramp(input string label, input int lag, input int overshoot,
                             input int jump_at, input int jump, output int seen_trips,
                             input bit pair_only = 1'b0);
    int trips_before;
    int ref_code;
    int code;
    trips_before = trips;
    ref_code = 2000;
    vref = vcode_t'(ref_code);
    for (int i = 0; i < 24; i++) direct_beat(quiet_code(i), 1'b1, 1050);
    code = ref_code;
    for (int i = 0; i < 60; i++) begin
      ref_code += 3;
      vref = vcode_t'(ref_code);
      if (ref_code - code > lag) code += 3;
      direct_beat(code - (jump_at >= 0 && i >= jump_at && (!pair_only || i <= jump_at + 1) ?
                          jump : 0), 1'b1, 1050);
    end
    while (code < ref_code + overshoot) begin
      code += 3;
      direct_beat(code, 1'b1, 1050);
    end
    while (code > ref_code) begin
      code -= 1;
      direct_beat(code, 1'b1, 1050);
    end
    for (int i = 0; i < 40; i++) direct_beat(ref_code, 1'b1, 1050);
    while (ref_code > 2000) begin
      ref_code -= 1;
      vref = vcode_t'(ref_code);
      direct_beat(ref_code, 1'b1, 1050);
    end
    for (int i = 0; i < 40; i++) direct_beat(quiet_code(i), 1'b1, 1050);
    seen_trips = trips - trips_before;
    $display("follow %s: lag %0d, overshoot %0d, jump %0d: %0d trips", label, lag, overshoot,
             jump, seen_trips);
  endtask

  task automatic run_follow();
    int seen_trips;
    direct_enter();

    follow_ramp("lag past HIGH", int'(cfg.th_high) + 12, 0, -1, 0, seen_trips);
    if (seen_trips != 0) intent($sformatf("a ramp's lag tripped %0d times", seen_trips));
    follow_ramp("overshoot past LOW", int'(cfg.th_low) * 2, int'(cfg.th_low) + 6, -1, 0,
                seen_trips);
    if (seen_trips != 0) intent($sformatf("the overshoot at a ramp's end tripped %0d times",
                                          seen_trips));
    follow_ramp("step in the ramp", int'(cfg.th_high) + 12, 0, 40, int'(cfg.th_high) + 22,
                seen_trips);
    if (seen_trips != 1) intent($sformatf("a step inside a ramp tripped %0d times, expected once",
                                          seen_trips));

    direct_leave();
  endtask

  // FALSE TRIP IN A FAST RAMP
  // An equal outlier pair while the output stands and the lag grows at the
  // slew. Its checked sample lies 4.5 sample periods of that growth from the
  // pre-trip deviation, but on the output's course, so it is a false trip. A
  // jump of the code that stays is a step and trips once without one.
  task automatic run_false_trip_ramp();
    int sizes[3] = '{16, 24, 48};
    int seen_trips;
    int false_before;
    direct_enter();
    foreach (sizes[i]) begin
      for (int sign = 1; sign >= -1; sign -= 2) begin
        for (int at = 2; at <= 10; at += 4) begin
          false_before = false_trips;
          follow_ramp($sformatf("pair %0d at ramp sample %0d", sign * sizes[i], at),
                      int'(cfg.th_high) + 12, 0, at, sign * sizes[i], seen_trips, 1'b1);
          if (seen_trips != 1 || false_trips - false_before != 1)
            intent($sformatf("pair of %0d LSB at ramp sample %0d: %0d trips and %0d false trips, expected one of each",
                             sign * sizes[i], at, seen_trips, false_trips - false_before));
        end
      end
    end
    for (int sign = 1; sign >= -1; sign -= 2) begin
      false_before = false_trips;
      follow_ramp($sformatf("step %0d at ramp sample 6", sign * 24), int'(cfg.th_high) + 12, 0,
                  6, sign * 24, seen_trips);
      if (seen_trips != 1 || false_trips != false_before)
        intent($sformatf("step of %0d LSB in the ramp: %0d trips and %0d false trips, expected one trip",
                         sign * 24, seen_trips, false_trips - false_before));
    end
    direct_leave();
  endtask

  // STARTS AND RESTARTS
  // A start as the sequencer makes it: run low for more than the 16 samples of
  // the pre-bias mean, then run high with the reference at that mean, and a
  // soft start at 10 mV/us that the output follows four samples late. A stop
  // leaves its own reference behind (0 after a disable, the held reference
  // through a hiccup), so the samples before the start deviate from it by the
  // whole pre-bias. A 40 A step on the soft-start ramp must still trip, once,
  // on the pair of its first two samples.
  localparam real SoftSlewCodes = 0.48;  // 10 mV/us over one sample
  localparam real StepEsrCodes = 24.0;  // 40 A across 0.3 mOhm
  localparam real StepSlewCodes = 1.92;  // 40 A on 1000 uF over one sample
  localparam int StepSlewSamples = 8;  // until the loop has taken the new load
  localparam int StepHoldSamples = 12;  // and then takes the drop back at 2 codes a sample
  localparam int StartStepAt = 40;

  function automatic int noise(input int i);
    return (i % 5) - 2;
  endfunction

  // Codes of a 40 A step below the course the output would have had, from the
  // step's first sample on.
  function automatic real step_drop(input int since);
    real drop;
    if (since < 0) return 0.0;
    drop = StepEsrCodes + StepSlewCodes * real'(since < StepSlewSamples ? since : StepSlewSamples);
    if (since >= StepHoldSamples) drop -= 2.0 * real'(since - StepHoldSamples);
    return drop > 0.0 ? drop : 0.0;
  endfunction

  // The output runs at run_ref before the stop when run_ref is not negative,
  // moves to level over 16 samples of the stop and stays there.
  task automatic start_case(input string label, input int run_ref, input int stop_ref,
                            input int level, output bit ok);
    int trips_before;
    int from;
    int pre_sum;
    int pre;
    int step_ts;
    from = run_ref < 0 ? level : run_ref;
    trips_before = trips;

    run = 1'b0;
    vref = vcode_t'(stop_ref);
    for (int i = 0; i < 24; i++) direct_beat(from + noise(i), 1'b1, 1050);
    if (run_ref >= 0) begin
      run = 1'b1;
      vref = vcode_t'(run_ref);
      for (int i = 0; i < 24; i++) direct_beat(from + noise(i), 1'b1, 1050);
      run = 1'b0;
      vref = vcode_t'(stop_ref);
    end

    pre_sum = 0;
    for (int i = 0; i < 40; i++) begin
      int code;
      code = i < 16 ? from + (level - from) * i / 16 + noise(i) : level + noise(i);
      direct_beat(code, 1'b1, 1050);
      if (i >= 24) pre_sum += code;
    end
    pre = pre_sum / 16;

    run = 1'b1;
    step_ts = -1;
    for (int k = 0; k < 80; k++) begin
      real course;
      vref = vcode_t'(pre + $rtoi(SoftSlewCodes * real'(k)));
      course = real'(pre) + SoftSlewCodes * real'(k > 4 ? k - 4 : 0);
      direct_beat($rtoi(course - step_drop(k - StartStepAt) + 0.5) + noise(k), 1'b1, 1050);
      if (k == StartStepAt) step_ts = direct_ts;
    end
    run = 1'b0;

    ok = trips - trips_before == 1 && last_trip_dir == 1 && last_trip_ts == step_ts;
    $display("start %s: stop reference %0d, output at %0d, pre-bias mean %0d: %0d trips, last %s with the pair at ts %0d, step's first sample at ts %0d",
             label, stop_ref, level, pre, trips - trips_before, last_trip_dir ? "up" : "down",
             last_trip_ts, step_ts);
  endtask

  task automatic run_starts(input int run_ref, input int stop_ref, input int levels[$]);
    bit ok;
    direct_enter();
    foreach (levels[i]) begin
      start_case($sformatf("%0d", i), run_ref, stop_ref, levels[i], ok);
      if (!ok)
        intent($sformatf("start from %0d with the stop's reference at %0d: trips other than the step's one on its first pair",
                         levels[i], stop_ref));
    end
    run = 1'b1;
    direct_leave();
  endtask

  // STEPS ON A FAST RAMP
  // A ramp of the reference by 200 codes at 65.5 mV/us, which the output
  // follows 24 samples late, as the loop does at that slew, and ends 24
  // samples after it. A 40 A step up or down at a quarter, half and three
  // quarters of the ramp must trip on the pair of its first two samples: at a
  // quarter the output still stands, later it moves with the reference.
  localparam real FastSlewCodes = 3.1457;  // 65,535 uV/us over one sample
  localparam int FastRampCodes = 200;
  localparam int FastLagSamples = 24;

  function automatic int fast_ramp_at(input int k);
    real moved;
    moved = k > 0 ? FastSlewCodes * real'(k) : 0.0;
    return moved < real'(FastRampCodes) ? $rtoi(moved) : FastRampCodes;
  endfunction

  task automatic ramp_step(input int dir, input int at, input int sign, output bit ok);
    int trips_before;
    int start;
    int step_ts;
    start = dir > 0 ? 2000 : 2000 + FastRampCodes;
    trips_before = trips;
    vref = vcode_t'(start);
    for (int i = 0; i < 24; i++) direct_beat(start + noise(i), 1'b1, 1050);

    step_ts = -1;
    for (int k = 1; k <= 120; k++) begin
      real course;
      vref = vcode_t'(start + dir * fast_ramp_at(k));
      course = real'(start + dir * fast_ramp_at(k - FastLagSamples));
      direct_beat($rtoi(course - real'(sign) * step_drop(k - at) + 0.5) + noise(k), 1'b1, 1050);
      if (k == at) step_ts = direct_ts;
    end
    for (int i = 0; i < 24; i++) direct_beat(int'(vref) + noise(i), 1'b1, 1050);
    while (int'(vref) != start) begin
      vref = vcode_t'(int'(vref) - dir);
      direct_beat(int'(vref), 1'b1, 1050);
    end
    for (int i = 0; i < 24; i++) direct_beat(start + noise(i), 1'b1, 1050);

    ok = trips - trips_before == 1 && last_trip_dir == (sign > 0) && last_trip_ts == step_ts;
    $display("ramp %s, step %s at sample %0d of the ramp: %0d trips, last %s with the pair at ts %0d, step's first sample at ts %0d",
             dir > 0 ? "up" : "down", sign > 0 ? "up" : "down", at, trips - trips_before,
             last_trip_dir ? "up" : "down", last_trip_ts, step_ts);
  endtask

  task automatic run_ramp_steps(input int dir);
    int places[3] = '{16, 32, 48};
    bit ok;
    direct_enter();
    while (dir < 0 && int'(vref) < 2000 + FastRampCodes) begin
      vref = vcode_t'(int'(vref) + 1);
      direct_beat(int'(vref), 1'b1, 1050);
    end
    foreach (places[i]) begin
      for (int sign = 1; sign >= -1; sign -= 2) begin
        ramp_step(dir, places[i], sign, ok);
        if (!ok)
          intent($sformatf("40 A step %s at sample %0d of a ramp %s: not one trip on its first pair",
                           sign > 0 ? "up" : "down", places[i], dir > 0 ? "up" : "down"));
      end
    end
    direct_leave();
  endtask

  // RETURN INSIDE THE FIT
  // A code offset held for a number of samples on an unchanged sum, then back
  // at the level.
  task automatic run_return();
    int sizes[2] = '{60, 120};
    int held[2] = '{8, 12};

    vref = vcode_t'(2000);
    direct_enter();

    foreach (sizes[i]) begin
      foreach (held[j]) begin
        for (int sign = 1; sign >= -1; sign -= 2) begin
          int trips_before, false_before, chks_before;
          trips_before = trips;
          false_before = false_trips;
          chks_before = chks;
          for (int k = 0; k < 24; k++) direct_beat(quiet_code(k), 1'b1, 1050);
          for (int k = 0; k < held[j]; k++) direct_beat(2000 - sign * sizes[i], 1'b1, 1050);
          for (int k = 0; k < 40; k++) direct_beat(quiet_code(k + 3), 1'b1, 1050);
          $display("return case: offset %0d LSB for %0d samples, %0d trips, %0d false trips, %0d chks, last di_cap %0d, plaus_fault %b",
                   sign * sizes[i], held[j], trips - trips_before, false_trips - false_before,
                   chks - chks_before, last_chk_di_cap, last_chk_fault);
          if (trips - trips_before != 1 || false_trips != false_before || chks - chks_before != 1)
            intent($sformatf("offset %0d LSB for %0d samples: %0d trips, %0d false trips, %0d chks",
                             sign * sizes[i], held[j], trips - trips_before,
                             false_trips - false_before, chks - chks_before));
          else if (!last_chk_fault || last_chk_di_cap != 0)
            intent($sformatf("offset %0d LSB for %0d samples: chk with plaus_fault %b and di_cap %0d, expected a fault with zero",
                             sign * sizes[i], held[j], last_chk_fault, last_chk_di_cap));
        end
      end
    end

    direct_leave();
  endtask

  // EQUAL PAIR INSIDE THE FIT
  // A code offset held through the fit, with the code back at the level for
  // two samples of the fit. The pair's jump back is not a return, so a fit
  // that faults keeps its own di_cap.
  task automatic run_return_pair();
    int sizes[2] = '{60, 120};
    int slots[3] = '{3, 8, 13};

    vref = vcode_t'(2000);
    direct_enter();

    foreach (sizes[i]) begin
      foreach (slots[j]) begin
        for (int sign = 1; sign >= -1; sign -= 2) begin
          int trips_before, chks_before;
          trips_before = trips;
          chks_before = chks;
          for (int k = 0; k < 24; k++) direct_beat(quiet_code(k), 1'b1, 1050);
          // the trip pair and the trip's next sample come before the fit
          for (int k = 0; k < 48; k++) begin
            if (k == slots[j] + 2 || k == slots[j] + 3) direct_beat(quiet_code(k), 1'b1, 1050);
            else direct_beat(2000 - sign * sizes[i], 1'b1, 1050);
          end
          for (int k = 0; k < 40; k++) direct_beat(quiet_code(k + 3), 1'b1, 1050);
          $display("pair case: offset %0d LSB, pair at fit sample %0d, %0d trips, %0d chks, last di_cap %0d, plaus_fault %b",
                   sign * sizes[i], slots[j], trips - trips_before, chks - chks_before,
                   last_chk_di_cap, last_chk_fault);
          if (chks - chks_before < 1)
            intent($sformatf("offset %0d LSB, pair at fit sample %0d: no chk", sign * sizes[i],
                             slots[j]));
          else if (last_chk_fault && last_chk_di_cap == 0)
            intent($sformatf("offset %0d LSB, pair at fit sample %0d: the pair was read as a return (fault with di_cap 0)",
                             sign * sizes[i], slots[j]));
        end
      end
    end

    direct_leave();
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "tdet_steps";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("PLANT_C=%f", plant_c_uf)) plant_c_uf = 1000.0;
    programmed_c_uf = 1000.0;
    model_only = $test$plusargs("MODEL_ONLY");
    void'($value$plusargs("MAX_REPORTS=%d", MaxReports));
    trace = $test$plusargs("TRACE");
    if (test_name == "tdet_plaus_far") plant_c_uf = 3000.0;
    if (test_name == "tdet_plaus_small") plant_c_uf = 400.0;
    $display("test %s seed %0d, plant C %0.0f uF, programmed %0.0f uF", test_name, seed,
             plant_c_uf, programmed_c_uf);

    if (tm_selftest() != 0) report("the model fails its closed-form cases", "model");
    tr_init(seed);
    tr_plant(plant_c_uf, ProgrammedEsr, ProgrammedL);
    tm_init();
    tm_plant(programmed_c_uf, ProgrammedEsr);
    sense_defaults();
    tdet_defaults();
    cfg_plant.l_nh = 16'($rtoi(ProgrammedL));
    cfg_plant.c_uf = 16'($rtoi(programmed_c_uf));
    cfg_plant.esr_uohm = 16'($rtoi(ProgrammedEsr));
    cfg_plant.vin_mv = 16'd12000;
    eff.l_nh = eff_t'($rtoi(ProgrammedL) << EffFracW);
    eff.c_uf = eff_t'($rtoi(programmed_c_uf) << EffFracW);
    vref = vcode_t'(2000);
    run = 1'b1;
    event_open = 1'b0;
    i_work = '0;

    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    settle(100.0);
    wait_samples(200);
    check_terms();

    case (test_name)
      "tdet_steps": run_steps();
      "tdet_ramps": run_ramps();
      "tdet_windows": run_windows();
      "tdet_window_change": run_window_change();
      "tdet_thresholds": run_thresholds();
      "tdet_outliers": run_outliers();
      "tdet_stuck_missing": run_stuck_missing();
      "tdet_suspect": run_suspect();
      "tdet_second": run_second();
      "tdet_second_drift": run_second_drift();
      "tdet_direct": run_direct();
      "tdet_estimates": run_estimates();
      "tdet_event_rules": run_event_rules();
      "tdet_false_trip": run_false_trip();
      "tdet_false_trip_opposite": run_false_trip_opposite();
      "tdet_follow": run_follow();
      "tdet_false_trip_ramp": run_false_trip_ramp();
      "tdet_start_prebias": run_starts(-1, 0, '{880, 1000, 1200, 1500});
      "tdet_restart_hiccup": run_starts(2000, 2000, '{1900, 1700, 1500});
      "tdet_restart_enable": run_starts(2000, 0, '{1996, 1980});
      "tdet_ramp_step_up": run_ramp_steps(1);
      "tdet_ramp_step_down": run_ramp_steps(-1);
      "tdet_return": run_return();
      "tdet_return_pair": run_return_pair();
      "tdet_plaus", "tdet_plaus_far", "tdet_plaus_small": run_plaus();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    wait_samples(4);

    $display("%s: %0d beats compared (%0d valid), %0d trips (%0d up, %0d on the low threshold), %0d chk, %0d plaus_fault, %0d second, %0d false trips",
             test_name, beats_checked, valid_checked, trips, trips_up, low_rule_trips, chks,
             plaus_faults, seconds, false_trips);
    $display("  %0d counted samples kept out of the second-step count; worst trip beat %0d clocks after the pair's first strobe",
             second_held, worst_pipe);
    foreach (mismatch[kind]) $display("  mismatches in %s: %0d", kind, mismatch[kind]);
    estimate_table();
    if (beats_checked < 100) report("fewer than 100 beats compared");
    if (!terms_checked) report("terms not checked");
    if (errors == 0 && intent_errors == 0) $display("PASS %s", test_name);
    else $error("%s failed: %0d mismatches, %0d intent errors", test_name, errors, intent_errors);
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (3_000_000) @(posedge clk);
    $fatal(1, "watchdog: %s still running", test_name);
  end

endmodule
