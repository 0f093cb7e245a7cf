// Unit testbench of the parameter estimator on events from a C stage model.
module tb_pest;
  import ag_pkg::*;

  import "DPI-C" function void pr_plant(
    input real l_nh,
    input real c_uf,
    input real esr_uohm,
    input real vin_mv,
    input real vout_mv,
    input int  phases
  );
  import "DPI-C" function void pr_state(input real i_amps);
  import "DPI-C" function void pr_load(input real amps);
  import "DPI-C" function void pr_tick(input int side);
  import "DPI-C" function int pr_isum_lsb();
  import "DPI-C" function int pr_vout_code();
  import "DPI-C" function int pr_load_lsb();
  import "DPI-C" function real pr_isum_amps();
  import "DPI-C" function real pr_load_amps();
  import "DPI-C" function int pr_slope(
    input real l_nh,
    input real volts
  );
  import "DPI-C" function int pr_inv_vin(input real vin_mv);
  import "DPI-C" function int pr_esr_gain(input real esr_uohm);

  // SETTINGS
  localparam int WatchdogClocks = 2_000_000;
  localparam int SampleClocks = 8;
  localparam int BeatLatency = 13;  // strobe to detector beat, as in the top level
  localparam int Phases = 8;
  localparam real VinMv = 12000.0;
  localparam real VoutMv = 1000.0;
  localparam real EsrUohm = 300.0;
  localparam real BaseAmps = 40.0;
  localparam real StepAmps = 100.0;
  localparam int TripDelay = 20;  // load step to the event opening
  localparam int TakeoverDelay = 44;  // load step to the first override clock
  localparam int SideMax = 3000;
  localparam int SettleBeats = 40;
  localparam int UpdateClocks = 120;
  localparam int UpdateLatency = 64;  // the update's steps and two 24-bit divisions
  localparam real LTolerance = 0.015;  // relative, against the stage model
  localparam real CTolerance = 0.04;

  typedef enum int {
    SideHeld = 0,
    SideHigh = 1,
    SideLow  = 2
  } side_e;

  typedef struct {
    bit        up;
    int        first_len;     // 0 runs the first side until the current crosses the load
    bit        hold_first;
    fallback_e fallback;
    bit        second;
    bit        interrupted;
    bit        reset_inside;  // PEST_CTRL.RESET while the event is open
  } event_t;

  // DUT SIGNALS
  logic            clk;
  logic            rst_n;
  cfg_pest_t       cfg;
  cfg_plant_t      cfg_plant;
  mode_e           mode;
  logic            commit;
  logic            reset;
  tdet_t           tdet;
  plant_terms_t    terms;
  phase_cnt_t      n_active;
  logic            event_open;
  override_state_t override_state;
  evt_rec_t        evt;
  plant_eff_t      eff;
  pest_status_t    status;

  ag_pest u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .cfg_plant_i     (cfg_plant),
      .mode_i          (mode),
      .commit_i        (commit),
      .reset_i         (reset),
      .tdet_i          (tdet),
      .terms_i         (terms),
      .n_active_i      (n_active),
      .event_open_i    (event_open),
      .override_state_i(override_state),
      .evt_i           (evt),
      .eff_o           (eff),
      .status_o        (status)
  );

  // CLOCK AND TIMESTAMP
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  initial begin
    #(WatchdogClocks * 3.0);
    $fatal(1, "watchdog");
  end

  // STAGE AND SAMPLES
  // The stage follows the override one clock late, as the gate guards do.
  // Each strobe's sample leaves as a detector beat BeatLatency clocks later.
  side_e  side_now;
  side_e  side_pins;
  bit     stage_run;
  bit     ok_pattern[$];  // voltage verdicts to apply, one per strobe
  tdet_t  beat_queue[$];
  longint beat_due  [$];

  always @(posedge clk) begin
    tdet <= '0;
    if (rst_n && stage_run) begin
      pr_tick(int'(side_pins));
      side_pins <= side_now;
      if (cycle % SampleClocks == 0) begin
        tdet_t sample;
        sample = '0;
        sample.beat = 1'b1;
        sample.ok = ok_pattern.size() == 0 ? 1'b1 : ok_pattern.pop_front();
        sample.code = vcode_t'(pr_vout_code());
        sample.ts = ts_t'(cycle);
        sample.dev = dev_t'(int'(VoutMv * 2.0) - pr_vout_code());
        sample.isum = isum_val_t'(pr_isum_lsb());
        sample.isum_ok = 1'b1;
        sample.i_load = sample.ok ? isum_val_t'(pr_load_lsb()) : '0;
        beat_queue.push_back(sample);
        beat_due.push_back(cycle + BeatLatency);
      end
      if (beat_due.size() != 0 && beat_due[0] == cycle) begin
        tdet <= beat_queue.pop_front();
        void'(beat_due.pop_front());
      end
    end
  end

  // UPDATE LATENCY
  // Clocks from the edge that takes the record to the edge after which the
  // new values show.
  plant_eff_t eff_last;
  logic       open_last;
  longint     close_edge;
  longint     change_edge;

  always @(posedge clk) begin
    if (evt.valid) close_edge <= cycle;
    if (rst_n && !event_open && !open_last && eff != eff_last) change_edge <= cycle;
  end

  // SUSPECT BEATS
  int suspect_beats;

  always @(posedge clk) begin
    if (!rst_n) suspect_beats <= 0;
    else if (tdet.beat && !tdet.ok) suspect_beats <= suspect_beats + 1;
  end

  // CHECKS
  int    errors;
  string test_name;

  function automatic void check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      if (errors < 20) $error("%s at clock %0d: %s", test_name, cycle, what);
    end
  endfunction

  function automatic real l_nh();
    return real'(eff.l_nh) / 16.0;
  endfunction

  function automatic real c_uf();
    return real'(eff.c_uf) / 16.0;
  endfunction

  // PLANT TERMS
  // The fields the estimator reads, in closed form from the value in use.
  always @(posedge clk) begin
    terms.valid      <= 1'b1;
    terms.slope_up   <= slope_t'(pr_slope(l_nh(), (VinMv - VoutMv) / 1000.0));
    terms.slope_down <= slope_t'(pr_slope(l_nh(), VoutMv / 1000.0));
    terms.inv_vin    <= (InvVinW)'(pr_inv_vin(VinMv));
    terms.esr_gain   <= EsrGainW'(pr_esr_gain(EsrUohm));
  end

  // SEQUENCES
  task automatic clocks(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic set_override(input side_e side, input bit hold);
    override_state.busy <= side != SideHeld || hold;
    override_state.high <= side == SideHigh;
    override_state.hold <= hold;
    override_state.release_edge <= 1'b0;
    side_now <= side;
  endtask

  task automatic start_stage(input real l_true, input real c_true);
    pr_plant(l_true, c_true, EsrUohm, VinMv, VoutMv, Phases);
    pr_state(BaseAmps);
    side_now  = SideHeld;
    side_pins = SideHeld;
    stage_run = 1'b1;
    clocks(64);
  endtask

  // One event: a load step, the event, an override of a first side and the
  // opposite side until the current crosses the load, the settle beats and
  // the record at the close.
  task automatic run_event(input event_t e);
    real    target;
    longint opened;
    int     count;
    pr_state(e.up ? BaseAmps : BaseAmps + StepAmps);
    clocks(2 * SampleClocks);
    pr_load(e.up ? BaseAmps + StepAmps : BaseAmps);
    clocks(TripDelay);
    event_open <= 1'b1;
    clocks(TakeoverDelay - TripDelay);

    if (e.hold_first) begin
      set_override(SideHeld, 1'b1);
      clocks(40);
    end
    set_override(e.up ? SideHigh : SideLow, 1'b0);
    count = 0;
    if (e.first_len != 0) begin
      clocks(e.first_len);
    end else begin
      // first side until the current has passed the load by half the step
      target = e.up ? pr_load_amps() + StepAmps / 2.0 : pr_load_amps() - StepAmps / 2.0;
      while ((e.up ? pr_isum_amps() < target : pr_isum_amps() > target) && count < SideMax) begin
        clocks(1);
        count++;
      end
    end
    set_override(e.up ? SideLow : SideHigh, 1'b0);
    count = 0;
    while ((e.up ? pr_isum_amps() > pr_load_amps() : pr_isum_amps() < pr_load_amps()) &&
           count < SideMax) begin
      clocks(1);
      count++;
    end
    set_override(SideHeld, 1'b0);
    if (e.reset_inside) begin
      reset <= 1'b1;
      clocks(1);
      reset <= 1'b0;
    end
    clocks(SettleBeats * SampleClocks);

    evt.valid       <= 1'b1;
    evt.dir_up      <= e.up;
    evt.fallback    <= e.fallback;
    evt.second      <= e.second;
    evt.interrupted <= e.interrupted;
    clocks(1);
    evt.valid  <= 1'b0;
    event_open <= 1'b0;
    clocks(UpdateClocks);
  endtask

  function automatic event_t clean(input bit up);
    event_t e;
    e.up = up;
    e.first_len = 0;
    e.hold_first = 1'b0;
    e.fallback = FallbackNone;
    e.second = 1'b0;
    e.interrupted = 1'b0;
    e.reset_inside = 1'b0;
    return e;
  endfunction

  task automatic configure(input int shift, input int l_min, input int l_max, input int c_min,
                           input int c_max);
    cfg.gain_shift <= 4'(shift);
    cfg.l_min_nh   <= 16'(l_min);
    cfg.l_max_nh   <= 16'(l_max);
    cfg.c_min_uf   <= 16'(c_min);
    cfg.c_max_uf   <= 16'(c_max);
    clocks(1);
  endtask

  task automatic reset_dut();
    stage_run = 1'b0;
    rst_n              <= 1'b0;
    mode               <= ModeTobAdaptive;
    commit             <= 1'b0;
    reset              <= 1'b0;
    event_open         <= 1'b0;
    evt                <= '0;
    n_active           <= phase_cnt_t'(Phases);
    cfg_plant.l_nh     <= 16'd120;
    cfg_plant.c_uf     <= 16'd1000;
    cfg_plant.esr_uohm <= 16'(int'(EsrUohm));
    cfg_plant.vin_mv   <= 16'(int'(VinMv));
    set_override(SideHeld, 1'b0);
    configure(0, 60, 240, 500, 2000);
    clocks(4);
    rst_n <= 1'b1;
    clocks(4);
  endtask

  task automatic expect_eff(input real l_expect, input real c_expect, input real l_tol,
                            input real c_tol, input string what);
    $display("%s: L %0.2f nH (expected %0.2f), C %0.2f uF (expected %0.2f), used %0d, ignored %0d",
             what, l_nh(), l_expect, c_uf(), c_expect, status.used, status.ignored);
    check(l_nh() >= l_expect * (1.0 - l_tol) && l_nh() <= l_expect * (1.0 + l_tol), $sformatf(
          "%s: L %0.2f, expected %0.2f", what, l_nh(), l_expect));
    check(c_uf() >= c_expect * (1.0 - c_tol) && c_uf() <= c_expect * (1.0 + c_tol), $sformatf(
          "%s: C %0.2f, expected %0.2f", what, c_uf(), c_expect));
  endtask

  task automatic expect_counts(input int used, input int ignored, input string what);
    check(status.used == 16'(used) && status.ignored == 16'(ignored), $sformatf(
          "%s: used %0d ignored %0d, expected %0d and %0d",
          what,
          status.used,
          status.ignored,
          used,
          ignored
          ));
  endtask

  // TESTS
  // An undamped update lands on the stage's L and C, steps up and down.
  task automatic test_clean();
    start_stage(150.0, 1300.0);
    run_event(clean(1'b1));
    expect_eff(150.0, 1300.0, LTolerance, CTolerance, "step up, L and C above");
    $display("update latency %0d clocks", change_edge - close_edge);
    check(change_edge - close_edge == UpdateLatency, $sformatf(
          "new values %0d clocks after the close, expected %0d",
          change_edge - close_edge,
          UpdateLatency
          ));
    expect_counts(1, 0, "step up");
    run_event(clean(1'b0));
    expect_eff(150.0, 1300.0, LTolerance, CTolerance, "release");
    expect_counts(2, 0, "release");
    reset <= 1'b1;
    clocks(1);
    reset <= 1'b0;
    clocks(1);
    start_stage(95.0, 780.0);
    run_event(clean(1'b0));
    expect_eff(95.0, 780.0, LTolerance, CTolerance, "release, L and C below");
    run_event(clean(1'b1));
    expect_eff(95.0, 780.0, LTolerance, CTolerance, "step up, L and C below");
  endtask

  // The shift moves the value by a quarter of the error.
  task automatic test_gain();
    real l_start;
    real c_start;
    configure(2, 60, 240, 500, 2000);
    start_stage(160.0, 1400.0);
    l_start = l_nh();
    c_start = c_uf();
    run_event(clean(1'b1));
    expect_eff(l_start + (160.0 - l_start) / 4.0, c_start + (1400.0 - c_start) / 4.0, 0.01, 0.02,
               "one damped update");
    for (int k = 0; k < 15; k++) run_event(clean(k % 2 == 1));
    expect_eff(160.0, 1400.0, 0.02, 0.05, "sixteen damped updates");
  endtask

  // Every ignore reason leaves the values and counts the event.
  task automatic test_ignored();
    event_t e;
    start_stage(150.0, 1300.0);
    e = clean(1'b1);
    e.fallback = FallbackSaturated;
    run_event(e);
    e = clean(1'b1);
    e.second = 1'b1;
    run_event(e);
    e = clean(1'b0);
    e.interrupted = 1'b1;
    run_event(e);
    e = clean(1'b1);
    e.first_len = 7;
    run_event(e);
    e = clean(1'b1);
    e.hold_first = 1'b1;
    run_event(e);
    e = clean(1'b1);
    e.first_len = 36;  // no ramp sample after the lead-in
    run_event(e);
    expect_eff(120.0, 1000.0, 0.0, 0.0, "ignored events");
    expect_counts(0, 6, "ignored events");
    mode <= ModeTob;
    clocks(1);
    run_event(clean(1'b0));
    expect_eff(120.0, 1000.0, 0.0, 0.0, "event in TOB");
    expect_counts(0, 6, "event in TOB");
  endtask

  // A stage far outside the bounds ends exactly on them.
  task automatic test_bounds();
    configure(0, 100, 130, 900, 1100);
    start_stage(220.0, 1900.0);
    run_event(clean(1'b1));
    expect_eff(130.0, 1100.0, 0.0, 0.0, "above the bounds");
    start_stage(70.0, 600.0);
    run_event(clean(1'b0));
    expect_eff(100.0, 900.0, 0.0, 0.0, "below the bounds");
  endtask

  // Reset, a commit that changes the plant and a reset inside an event.
  task automatic test_reload();
    event_t e;
    start_stage(150.0, 1300.0);
    run_event(clean(1'b1));
    check(l_nh() > 140.0, "no update before the reload checks");
    reset <= 1'b1;
    clocks(1);
    reset <= 1'b0;
    clocks(1);
    expect_eff(120.0, 1000.0, 0.0, 0.0, "PEST_CTRL.RESET");

    run_event(clean(1'b0));
    commit <= 1'b1;
    clocks(1);
    commit <= 1'b0;
    clocks(1);
    check(l_nh() > 140.0, "a commit without a plant change reloaded");
    cfg_plant.l_nh <= 16'd110;
    commit <= 1'b1;
    clocks(1);
    commit <= 1'b0;
    clocks(1);
    expect_eff(110.0, 1000.0, 0.0, 0.0, "commit of a new PLANT_L");

    mode <= ModeTob;
    clocks(1);
    cfg_plant.c_uf <= 16'd900;
    clocks(1);
    expect_eff(110.0, 900.0, 0.0, 0.0, "committed values in TOB");
    mode <= ModeTobAdaptive;
    clocks(1);

    e = clean(1'b1);
    e.reset_inside = 1'b1;
    run_event(e);
    expect_eff(110.0, 900.0, 0.0, 0.0, "reset inside an event");
    expect_counts(2, 1, "reset inside an event");
  endtask

  // Suspect voltage samples keep the ramp and the charge.
  task automatic test_suspect();
    start_stage(150.0, 1300.0);
    for (int k = 0; k < 40; k++) ok_pattern.push_back(k % 3 != 1);
    run_event(clean(1'b1));
    expect_eff(150.0, 1300.0, LTolerance, 2.0 * CTolerance, "suspect voltage samples");
    check(suspect_beats >= 10, $sformatf("only %0d suspect beats", suspect_beats));
  endtask

  // FROZEN OUTPUT

  always @(posedge clk) begin
    if (rst_n && event_open && open_last) begin
      check(eff == eff_last, "effective values changed inside an event");
    end
    eff_last  <= eff;
    open_last <= event_open;
  end

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "pest_unit_clean";
    errors = 0;
    reset_dut();
    case (test_name)
      "pest_unit_clean":   test_clean();
      "pest_unit_gain":    test_gain();
      "pest_unit_ignored": test_ignored();
      "pest_unit_bounds":  test_bounds();
      "pest_unit_reload":  test_reload();
      "pest_unit_suspect": test_suspect();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
