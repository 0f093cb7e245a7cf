// Random runs of the event sequencer, the event log and the capture engine with the formal property files bound in.
module tb_transient_props;
  import ag_pkg::*;
  import ag_regs_pkg::*;

  localparam int unsigned RunCycles = 100_000;
  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned BeatSpacing = 8;
  localparam int unsigned StrobeAge = 20;  // clocks from a strobe to its detector beat

  // CLOCK AND WATCHDOG
  logic  clk;
  logic  rst_n;
  int    cycle = 0;
  string test_name;
  int    seed;

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: %s did not finish", test_name);
  end

  // HELPERS
  function automatic bit chance(input int unsigned per_thousand);
    return ($urandom % 1000) < per_thousand;
  endfunction

  function automatic int unsigned pick(input int unsigned low, input int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  task automatic pulse_reset();
    #1.0 rst_n = 1'b0;
    repeat (pick(1, 3)) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // TRANSIENT PATH
  logic                     shadow_write;
  shadow_idx_e              shadow_index;
  reg_word_t                shadow_wdata;
  logic                     commit_req;
  logic                     enable;
  logic                     wrap;
  logic                     run;
  logic                     kill;
  phase_mask_t              oc_cut;
  tdet_t                    tdet;
  vcode_t                   vref;
  vinsample_t               vin;
  ts_t                      now;
  duty_t                    duty;
  logic         [DeadW-1:0] dead_lh;
  plant_terms_t             terms;
  cbs_sol_t                 sol;
  period_t                  period;
  cbs_req_t                 req;
  logic                     event_open;
  evt_rec_t                 evt;

  ag_transient_formal u_transient (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .shadow_write_i(shadow_write),
      .shadow_index_i(shadow_index),
      .shadow_wdata_i(shadow_wdata),
      .shadow_wmask_i('1),
      .commit_req_i  (commit_req),
      .enable_i      (enable),
      .wrap_i        (wrap),
      .run_i         (run),
      .kill_i        (kill),
      .oc_cut_i      (oc_cut),
      .tdet_i        (tdet),
      .vref_i        (vref),
      .vin_i         (vin),
      .n_active_i    (phase_cnt_t'(NumPhases)),
      .now_i         (now),
      .duty_i        (duty),
      .dead_lh_i     (dead_lh),
      .terms_i       (terms),
      .sol_i         (sol),
      .period_i      (period),
      .req_o         (req),
      .event_open_o  (event_open),
      .evt_o         (evt)
  );

  // Solver stand-in with the solver's fixed latency, so every result meets
  // the sequencer's own checks on its takeover.
  cbs_req_t [CbsLatency-1:0] solve_pipe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solve_pipe_q <= '0;
    end else begin
      solve_pipe_q <= {solve_pipe_q[CbsLatency-2:0], req};
    end
  end

  always_comb begin
    sol = '0;
    sol.valid = solve_pipe_q[CbsLatency-1].valid;
    sol.takeover = solve_pipe_q[CbsLatency-1].takeover;
    sol.high_first = solve_pipe_q[CbsLatency-1].ts[0];
    sol.t_on = tick_t'(solve_pipe_q[CbsLatency-1].isum[7:0]);
    sol.t_off = tick_t'(solve_pipe_q[CbsLatency-1].code[8:0]);
    sol.t_hold       = solve_pipe_q[CbsLatency-1].ts[1] ? tick_t'(solve_pipe_q[CbsLatency-1].i_load[9:0]) : '0;
    sol.hold_duty = duty_t'(16'h3000);
    sol.radicand_neg = solve_pipe_q[CbsLatency-1].ts[5:2] == 4'hF;
    sol.cut = solve_pipe_q[CbsLatency-1].ts[6:2] == 5'h1E;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= '0;
    end else begin
      now <= now + 1'b1;
    end
  end

  // One step of a new configuration per clock: mode, timeout, settle rule,
  // headroom, then the commit request.
  task automatic config_step(input int unsigned step);
    shadow_write = 1'b0;
    commit_req   = 1'b0;
    case (step)
      5: begin
        shadow_write = 1'b1;
        shadow_index = ShMode;
        shadow_wdata =
            reg_word_t'(chance(900) ? (chance(500) ? ModeTob : ModeTobAdaptive) : pick(0, 3));
      end
      4: begin
        shadow_write = 1'b1;
        shadow_index = ShCbsTimeout;
        shadow_wdata = reg_word_t'(chance(100) ? pick(0, 3) : pick(8, 200));
      end
      3: begin
        shadow_write = 1'b1;
        shadow_index = ShCbsSettle;
        shadow_wdata = reg_word_t'({8'd0, 8'(pick(1, 12)), 4'd0, 12'(pick(0, 60))});
      end
      2: begin
        shadow_write = 1'b1;
        shadow_index = ShCbsHeadroom;
        shadow_wdata = reg_word_t'(chance(100) ? 16'hFFFF : 16'd0);
      end
      1: commit_req = 1'b1;
      default: begin
      end
    endcase
  endtask

  task automatic transient_idle();
    shadow_write = 1'b0;
    shadow_index = ShMode;
    shadow_wdata = '0;
    commit_req = 1'b0;
    enable = 1'b0;
    wrap = 1'b0;
    run = 1'b0;
    kill = 1'b0;
    oc_cut = '0;
    tdet = '0;
    vref = vcode_t'(2000);
    vin = '0;
    duty = duty_t'(16'h1800);
    dead_lh = '0;
    terms = '0;
    period = period_t'(333);
  endtask

  task automatic run_transient();
    int unsigned wrap_count = 0;
    int unsigned kill_left = 0;
    int unsigned events_seen = 0;
    int unsigned false_ends = 0;
    int unsigned config_left = 0;
    logic open_before = 1'b0;
    logic trip_before = 1'b0;

    for (int step = 5; step >= 0; step--) begin
      @(negedge clk);
      config_step(step);
    end
    enable = 1'b1;
    run = 1'b1;
    terms = plant_terms_t'({
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    });

    repeat (RunCycles) begin
      @(negedge clk);
      wrap_count++;
      wrap = wrap_count >= 333;
      if (wrap) wrap_count = 0;
      if (chance(1)) enable = !enable || chance(700);
      if (chance(2)) run = (!run || chance(800)) && enable;
      if (!enable) run = 1'b0;

      if (kill_left == 0 && chance(1)) kill_left = pick(1, 20);
      kill = kill_left != 0;
      if (kill_left != 0) kill_left--;
      oc_cut  = chance(2) ? phase_mask_t'(1 << pick(0, NumPhases - 1)) : '0;
      dead_lh = (DeadW)'(pick(0, 8));
      if (chance(5)) duty = duty_t'($urandom);

      vin = '0;
      if (cycle % BeatSpacing == 2) begin
        vin.beat = 1'b1;
        vin.ok   = chance(980);
        vin.code = vincode_t'($urandom);
        vin.ts   = now - ts_t'(StrobeAge);
      end

      tdet = '0;
      if (cycle % BeatSpacing == 0) begin
        tdet.beat      = 1'b1;
        tdet.ok        = chance(950);
        tdet.ts        = now - ts_t'(StrobeAge);
        tdet.code      = vcode_t'(pick(1900, 2100));
        tdet.dev       = dev_t'(pick(0, 120)) - dev_t'(60);
        tdet.win_ok    = chance(960);
        tdet.isum      = isum_val_t'(pick(0, 2000));
        tdet.isum_ok   = chance(960);
        tdet.i_load    = isum_val_t'(pick(0, 2000));
        tdet.i_base    = isum_val_t'(pick(0, 1000));
        tdet.di_cur    = isum_val_t'(pick(0, 800));
        tdet.dir_up    = chance(500);
        tdet.trip_ts   = tdet.ts - ts_t'(BeatSpacing);
        tdet.di_cap    = isum_val_t'(pick(0, 800));
        tdet.di_second = isum_val_t'(pick(0, 800));
        if (tdet.ok) begin
          tdet.trip        = chance(40);
          tdet.chk         = chance(60);
          tdet.plaus_fault = tdet.chk && chance(150);
          tdet.second      = chance(8);
          // mostly on the first valid beat after a trip, as the detector gives
          // it, and never with a trip or a chk
          tdet.false_trip  = !tdet.trip && !tdet.chk && (trip_before ? chance(400) : chance(4));
          trip_before      = tdet.trip;
        end
      end

      if (config_left == 0 && chance(2)) config_left = 5;
      config_step(config_left);
      if (config_left != 0) config_left--;
      if (chance(1)) pulse_reset();

      if (event_open && !open_before) events_seen++;
      if (evt.valid && evt.fallback == FallbackFalseTrip) false_ends++;
      open_before = event_open;
    end
    $display("%s: %0d events opened, %0d closed on a false trip", test_name, events_seen,
             false_ends);
    if (events_seen < 50) $error("%s: only %0d events in the run", test_name, events_seen);
    if (false_ends == 0) $error("%s: no event closed on a false trip", test_name);
  endtask

  // EVENT LOG
  vsample_t                  log_vout;
  logic                      log_open;
  logic                      log_trip;
  evt_rec_t                  log_evt;
  logic                      log_latch;
  logic        [LogIdxW-1:0] log_age;
  evt_entry_t                log_entry;
  log_status_t               log_status;
  logic                      log_logged;

  ag_evcap_log u_log (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .settle_band_i(dev_t'(20)),
      .vout_i       (log_vout),
      .vref_i       (vcode_t'(2000)),
      .event_open_i (log_open),
      .trip_i       (log_trip),
      .evt_i        (log_evt),
      .latch_i      (log_latch),
      .age_i        (log_age),
      .entry_o      (log_entry),
      .status_o     (log_status),
      .logged_o     (log_logged)
  );

  task automatic log_idle();
    log_vout  = '0;
    log_open  = 1'b0;
    log_trip  = 1'b0;
    log_evt   = '0;
    log_latch = 1'b0;
    log_age   = '0;
  endtask

  // Events open in the clock after a trip at the log's aligned beat, which the
  // detector only trips on a valid sample, and write their record in their
  // last open clock, as the sequencer does.
  task automatic run_log();
    int unsigned open_left = 0;
    int unsigned records = 0;
    int unsigned quiet = 0;
    logic opening = 1'b0;
    logic closing = 1'b0;
    logic beat_ok = 1'b0;

    repeat (RunCycles) begin
      @(negedge clk);
      log_vout = '0;
      if (cycle % BeatSpacing == 0) begin
        log_vout.beat = 1'b1;
        log_vout.ok   = chance(950);
        log_vout.code = vcode_t'(pick(1900, 2100));
        log_vout.ts   = ts_t'(cycle);
        beat_ok       = log_vout.ok;
      end

      log_trip = 1'b0;
      log_evt  = '0;
      if (opening) begin
        log_open = 1'b1;
        opening  = 1'b0;
      end else if (closing) begin
        log_open = 1'b0;
        closing  = 1'b0;
      end
      if (log_open) begin
        if (open_left == 1) begin
          log_evt          = evt_rec_t'({$urandom, $urandom, $urandom, $urandom});
          log_evt.valid    = 1'b1;
          log_evt.fallback = fallback_e'(pick(0, 3));
          closing          = 1'b1;
          records++;
        end
        open_left--;
      end else if (!opening && quiet == 0 && cycle % BeatSpacing == 3 && beat_ok && chance(300)) begin
        log_trip  = 1'b1;
        opening   = 1'b1;
        open_left = pick(1, 80);
      end

      log_latch = chance(30);
      log_age   = LogIdxW'($urandom);

      // A reset is taken between events, and the next trip waits for the
      // aligned samples to refill.
      if (quiet != 0) quiet--;
      if (!log_open && !opening && chance(1)) begin
        pulse_reset();
        quiet = 2 * BeatSpacing;
      end
    end
    $display("%s: %0d records, %0d logged since the last reset, %0d lost", test_name, records,
             log_status.total, log_status.lost);
    if (records < 100) $error("%s: only %0d records in the run", test_name, records);
  endtask

  // CAPTURE
  logic                       psel;
  logic                       penable;
  logic                       pwrite;
  reg_addr_t                  paddr;
  reg_word_t                  prdata;
  logic                       pready;
  logic                       pslverr;
  logic        [CapAddrW-1:0] cap_rd_addr;
  cfg_cap_t                   cap_cfg;
  vsample_t                   cap_vout;
  isum_t                      cap_isum;
  logic                       cap_trip;
  logic                       cap_fault;
  logic                       cap_arm;
  logic                       cap_trigger;
  cap_status_t                cap_status;
  logic                       cap_done;
  int unsigned                reads_refused;
  int unsigned                reads_done;

  ag_capture_formal u_capture (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       ('0),
      .pstrb_i        ('1),
      .pprot_i        ('0),
      .rdata_i        ('0),
      .addr_err_i     (1'b0),
      .lock_select_i  ('0),
      .bank_in_use_i  ('0),
      .cap_rd_addr_i  (cap_rd_addr),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .cfg_i          (cap_cfg),
      .vout_i         (cap_vout),
      .isum_i         (cap_isum),
      .duty_i         (duty_t'(16'h2000)),
      .gate_i         ('0),
      .event_open_i   (1'b0),
      .override_busy_i(1'b0),
      .kill_i         (1'b0),
      .trip_i         (cap_trip),
      .fault_new_i    (cap_fault),
      .arm_i          (cap_arm),
      .sw_trigger_i   (cap_trigger),
      .status_o       (cap_status),
      .done_o         (cap_done)
  );

  task automatic capture_idle();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    cap_rd_addr = '0;
    cap_cfg = '{trigger: TrigTransient, pre: CapCountW'(8), post: CapCountW'(8)};
    cap_vout = '0;
    cap_isum = '0;
    cap_trip = 1'b0;
    cap_fault = 1'b0;
    cap_arm = 1'b0;
    cap_trigger = 1'b0;
    reads_refused = 0;
    reads_done = 0;
  endtask

  // One APB read of CAP_DATA_LO or another register, with its wait states
  task automatic apb_read();
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = chance(800) ? OffsetCapDataLo : OffsetCapStatus;
    @(negedge clk);
    penable = 1'b1;
    #0.1;
    while (!pready) begin
      @(negedge clk);
      #0.1;
    end
    if (paddr == OffsetCapDataLo) begin
      if (pslverr) reads_refused++;
      else reads_done++;
    end
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic run_capture();
    bit stimulus_done = 1'b0;

    fork
      begin
        repeat (RunCycles) begin
          @(negedge clk);
          cap_vout = '0;
          cap_isum = '0;
          if (cycle % BeatSpacing == 0) begin
            cap_vout.beat = 1'b1;
            cap_vout.ok   = chance(950);
            cap_vout.code = vcode_t'($urandom);
            cap_vout.ts   = ts_t'(cycle);
            cap_isum.beat = 1'b1;
            cap_isum.ok   = 1'b1;
            cap_isum.amps = isum_val_t'($urandom);
          end
          cap_arm     = chance(3);
          cap_trigger = chance(5);
          cap_trip    = chance(5);
          cap_fault   = chance(5);
          cap_rd_addr = CapAddrW'($urandom);
          if (cap_arm) begin
            cap_cfg.trigger = cap_trigger_e'(pick(0, 2));
            cap_cfg.pre     = CapCountW'(chance(50) ? pick(0, 1100) : pick(0, 30));
            cap_cfg.post    = CapCountW'(chance(50) ? pick(0, 1100) : pick(0, 30));
          end
        end
        stimulus_done = 1'b1;
      end
      begin
        while (!stimulus_done) begin
          repeat (pick(0, 6)) @(negedge clk);
          apb_read();
        end
      end
    join
    $display("%s: %0d capture reads done, %0d refused while a capture ran", test_name, reads_done,
             reads_refused);
    if (reads_done < 100 || reads_refused < 100) begin
      $error("%s: too few reads of either kind", test_name);
    end
  endtask

  // DIRECTED EVENTS
  // The default plant's slope terms: m1 / m2 is 11 on eight phases.
  task automatic seq_setup();
    reg_word_t words[4] = '{reg_word_t'(ModeTob), reg_word_t'(200),
                            reg_word_t'({8'd0, 8'd4, 4'd0, 12'd60}), reg_word_t'(0)};
    shadow_idx_e where[4] = '{ShMode, ShCbsTimeout, ShCbsSettle, ShCbsHeadroom};
    foreach (words[i]) begin
      @(negedge clk);
      shadow_write = 1'b1;
      shadow_index = where[i];
      shadow_wdata = words[i];
    end
    @(negedge clk);
    shadow_write = 1'b0;
    commit_req   = 1'b1;
    @(negedge clk);
    commit_req = 1'b0;
    wrap = 1'b1;
    @(negedge clk);
    wrap = 1'b0;
    enable = 1'b1;
    run = 1'b1;
    terms = '0;
    terms.valid = 1'b1;
    terms.slope_up = slope_t'(12047);
    terms.slope_down = slope_t'(1095);
    terms.inv_m1 = InvMW'(44564);
    terms.inv_m2 = InvMW'(490860);
    // 12 V in, for the headroom
    repeat (4) begin
      @(negedge clk);
      vin = '0;
      vin.beat = 1'b1;
      vin.ok = 1'b1;
      vin.code = vincode_t'(3000);
      @(negedge clk);
      vin.beat = 1'b0;
    end
    repeat (16) @(negedge clk);
  endtask

  // One detector beat, then the clocks up to the next one
  task automatic seq_beat(input int code, input int isum, input int i_load, input bit trip,
                          input bit dir_up, input int ts_low);
    @(negedge clk);
    tdet = '0;
    tdet.beat = 1'b1;
    tdet.ok = 1'b1;
    tdet.code = vcode_t'(code);
    tdet.ts = ts_t'((int'(now) & ~3) | ts_low);
    tdet.win_ok = 1'b1;
    tdet.isum = isum_val_t'(isum);
    tdet.isum_ok = 1'b1;
    tdet.i_load = isum_val_t'(i_load);
    tdet.trip = trip;
    tdet.dir_up = dir_up;
    tdet.trip_ts = tdet.ts - ts_t'(8);
    tdet.i_base = isum_val_t'(1000);
    tdet.di_cur = isum_val_t'(dir_up ? 100 : -100);
    @(negedge clk);
    tdet = '0;
    repeat (BeatSpacing - 2) @(negedge clk);
  endtask

  // A step-up trip whose first result comes low first: the low side must take
  // off the provisional's current before its own interval.
  task automatic run_order_change();
    int unsigned loaded_off;
    int unsigned result_off;
    bit seen;
    seq_setup();
    seen = 1'b0;
    fork
      begin
        // the stand-in gives low first for an even ts, t_off from the code
        seq_beat(1556, 1050, 1000, 1'b1, 1'b1, 0);
        repeat (40) seq_beat(1556, 1050, 1000, 1'b0, 1'b0, 1);
      end
      begin
        do @(negedge clk);
        while (!(u_transient.u_seq.u_fsm.load_result && u_transient.u_seq.u_fsm.provisional_q));
        seen = 1'b1;
        result_off = int'(sol.t_off);
        loaded_off = int'(u_transient.u_seq.u_fsm.override_d.t_off);
      end
    join_any
    disable fork;
    if (!seen) begin
      $error("%s: no first result was loaded", test_name);
    end else begin
      $display("%s: low-first result t_off %0d, loaded t_off %0d", test_name, result_off,
               loaded_off);
      if (loaded_off <= result_off + 100)
        $error("%s: the loaded low side (%0d) does not take off the provisional's current",
               test_name, loaded_off);
    end
  endtask

  // An OC cut during a step up's override, with beats during the removal that
  // put the summed current further from the load than the count at the cut.
  task automatic run_removal_beats();
    int unsigned reloads;
    bit removing;
    seq_setup();
    reloads = 0;
    removing = 1'b0;
    fork
      begin
        // high first with a t_on of 255 from the stand-in
        seq_beat(1556, 1279, 1000, 1'b1, 1'b1, 1);
        repeat (8) seq_beat(1556, 1279, 1000, 1'b0, 1'b0, 1);
        @(negedge clk);
        oc_cut = phase_mask_t'(1);
        @(negedge clk);
        oc_cut = '0;
        repeat (40) seq_beat(1556, 1700, 1000, 1'b0, 1'b0, 1);
      end
      begin
        forever begin
          @(negedge clk);
          if (u_transient.u_seq.u_fsm.state_q == EvtRemove && u_transient.u_seq.u_fsm.wait_q == '0
              && u_transient.u_seq.u_fsm.override_d.load && removing)
            reloads++;
          if (u_transient.u_seq.u_fsm.state_q == EvtRemove) removing = 1'b1;
        end
      end
    join_any
    disable fork;
    $display("%s: removal loaded again %0d times from the beats during it", test_name, reloads);
    if (!removing) $error("%s: the OC cut started no removal", test_name);
    else if (reloads == 0) $error("%s: the beats during the removal never corrected it", test_name);
  endtask

  // A false trip, with beats strobed StrobeAge clocks ahead of their beat and
  // an observed load 50 LSB above the load before the event. The removal must
  // keep running past the beats strobed before it began, and its reference
  // must stay at the load before the event.
  task automatic aged_beat(input bit trip, input bit false_trip);
    @(negedge clk);
    tdet = '0;
    tdet.beat = 1'b1;
    tdet.ok = 1'b1;
    tdet.code = vcode_t'(1556);
    tdet.ts = now - ts_t'(StrobeAge);
    tdet.win_ok = 1'b1;
    tdet.isum = isum_val_t'(1000);
    tdet.isum_ok = 1'b1;
    tdet.i_load = isum_val_t'(1050);
    tdet.trip = trip;
    tdet.false_trip = false_trip;
    tdet.dir_up = 1'b1;
    tdet.trip_ts = tdet.ts;
    tdet.i_base = isum_val_t'(1000);
    tdet.di_cur = isum_val_t'(100);
    @(negedge clk);
    tdet = '0;
    repeat (BeatSpacing - 2) @(negedge clk);
  endtask

  task automatic run_false_trip_removal();
    int unsigned removal_off;
    int unsigned fallback;
    int ref_seen;
    bit closed;
    seq_setup();
    closed = 1'b0;
    ref_seen = 1000;
    fork
      begin
        repeat (10) aged_beat(1'b0, 1'b0);
        aged_beat(1'b1, 1'b0);
        aged_beat(1'b0, 1'b1);
        repeat (20) aged_beat(1'b0, 1'b0);
      end
      begin
        forever begin
          @(negedge clk);
          if (u_transient.u_seq.ref_hold && int'(u_transient.u_seq.excess_ref) != 1000)
            ref_seen = int'(u_transient.u_seq.excess_ref);
          if (evt.valid) begin
            closed = 1'b1;
            removal_off = int'(evt.t_off);
            fallback = int'(evt.fallback);
            break;
          end
        end
      end
    join
    if (!closed) begin
      $error("%s: the false trip's event did not close", test_name);
    end else begin
      $display("%s: removal ran %0d low-side clocks, reference %0d", test_name, removal_off,
               ref_seen);
      if (fallback != int'(FallbackFalseTrip))
        $error("%s: the event closed with fallback %0d", test_name, fallback);
      if (removal_off < StrobeAge)
        $error("%s: a beat strobed before the removal ended it after %0d clocks", test_name,
               removal_off);
      if (ref_seen != 1000)
        $error("%s: the removal's reference moved to %0d after a false trip", test_name,
               ref_seen);
    end
  endtask

  // A false trip of either direction, then a trip of the other direction while
  // its event still removes what the provisional added. The trip must take the
  // event over in its own clock, with its own provisional a clock later and a
  // takeover counted from that provisional, as from idle. The release's slope
  // terms mirror the default plant's, so that its removal runs as long.
  task automatic dir_beat(input bit trip, input bit false_trip, input bit dir_up, input int isum);
    @(negedge clk);
    tdet = '0;
    tdet.beat = 1'b1;
    tdet.ok = 1'b1;
    tdet.code = vcode_t'(1556);
    tdet.ts = now - ts_t'(StrobeAge);
    tdet.win_ok = 1'b1;
    tdet.isum = isum_val_t'(isum);
    tdet.isum_ok = 1'b1;
    tdet.i_load = isum_val_t'(1000);
    tdet.trip = trip;
    tdet.false_trip = false_trip;
    tdet.dir_up = dir_up;
    tdet.trip_ts = tdet.ts - ts_t'(BeatSpacing);
    tdet.i_base = isum_val_t'(1000);
    tdet.di_cur = isum_val_t'(dir_up ? 100 : -100);
    @(negedge clk);
    tdet = '0;
    repeat (BeatSpacing - 2) @(negedge clk);
  endtask

  task automatic run_false_trip_opposite();
    int unsigned failures = 0;
    seq_setup();
    for (int false_up = 1; false_up >= 0; false_up--) begin
      if (!false_up) begin
        terms.slope_up = slope_t'(1095);
        terms.slope_down = slope_t'(12047);
        terms.inv_m1 = InvMW'(490860);
        terms.inv_m2 = InvMW'(44564);
      end
      for (int gap = 1; gap <= 4; gap++) begin
        int isum;
        bit open_at_trip;
        bit took_over;
        bit provisional;
        int false_records;
        int own_takeover;
        int expect_takeover;
        bit own_seen;
        isum = false_up ? 1060 : 940;
        open_at_trip = 1'b0;
        took_over = 1'b0;
        provisional = 1'b0;
        false_records = 0;
        own_seen = 1'b0;
        own_takeover = -1;
        expect_takeover = -1;
        while (event_open) dir_beat(1'b0, 1'b0, false_up[0], 1000);
        repeat (4) dir_beat(1'b0, 1'b0, false_up[0], 1000);
        fork
          begin
            dir_beat(1'b1, 1'b0, false_up[0], 1000);
            dir_beat(1'b0, 1'b1, false_up[0], isum);
            repeat (gap - 1) dir_beat(1'b0, 1'b0, false_up[0], isum);
            dir_beat(1'b1, 1'b0, !false_up[0], isum);
            repeat (40) dir_beat(1'b0, 1'b0, !false_up[0], 1000);
          end
          begin
            // judged in the middle of each clock, after the bench's inputs
            forever begin
              @(negedge clk);
              #0.5;
              if (evt.valid && evt.fallback == FallbackFalseTrip) false_records++;
              if (evt.valid && evt.fallback != FallbackFalseTrip && evt.dir_up != false_up[0]
                  && !own_seen) begin
                own_seen = 1'b1;
                own_takeover = int'(evt.takeover);
              end
              if (tdet.beat && tdet.trip && tdet.dir_up != false_up[0]) begin
                open_at_trip = event_open;
                took_over = evt.valid && evt.fallback == FallbackFalseTrip;
                expect_takeover = int'(ts_t'(now + ts_t'(3) - tdet.trip_ts));
                @(negedge clk);
                #0.5;
                provisional = u_transient.override_cmd.load &&
                    u_transient.override_cmd.high_first == !false_up[0] &&
                    u_transient.u_seq.u_fsm.dir_up_q == !false_up[0];
              end
            end
          end
        join_any
        disable fork;
        while (event_open) @(negedge clk);
        $display("%s: false trip %s, trip %0d beats after it: open %b, taken over %b, provisional %b, %0d FalseTrip records, takeover %0d (from idle %0d)",
                 test_name, false_up ? "up" : "down", gap, open_at_trip, took_over, provisional,
                 false_records, own_takeover, expect_takeover);
        if (!open_at_trip) begin
          $error("%s: the false trip's event closed before the trip %0d beats after it",
                 test_name, gap);
          failures++;
        end else if (!took_over || !provisional || false_records != 1 || !own_seen
                     || own_takeover != expect_takeover) begin
          $error("%s: a trip against a false trip %s %0d beats after it did not take its event over as from idle",
                 test_name, false_up ? "up" : "down", gap);
          failures++;
        end
      end
    end
    if (failures != 0) $error("%s: %0d of 8 cases failed", test_name, failures);
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "props_transient";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));

    transient_idle();
    log_idle();
    capture_idle();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    case (test_name)
      "props_transient": run_transient();
      "props_evcap_log": run_log();
      "props_capture":   run_capture();
      "props_order_change": run_order_change();
      "props_removal_beats": run_removal_beats();
      "props_false_trip_removal": run_false_trip_removal();
      "props_false_trip_opposite": run_false_trip_opposite();
      default:           $fatal(1, "unknown test %s", test_name);
    endcase

    // inputs of the last clock would otherwise stay applied
    @(negedge clk);
    transient_idle();
    log_idle();
    capture_idle();
    repeat (4) @(negedge clk);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule

// PROPERTY BINDINGS
bind ag_transient_formal ag_transient_props u_props (
    .*,
    .mode       (cfg_core.mode),
    .seq_state  (u_seq.u_fsm.state_q),
    .seq_elapsed(u_seq.u_fsm.elapsed_q),
    .seq_false  (u_seq.false_seen_q),
    .seq_dir_up (u_seq.u_fsm.dir_up_q),
    .hold_len   (u_override.hold_len_q),
    .last_len   (u_override.last_len_q)
);

bind ag_evcap_log ag_evcap_log_props u_props (
    .*,
    .entries(entries_q),
    .wr_ptr (wr_ptr_q)
);

bind ag_capture_formal ag_capture_props u_props (
    .*,
    .ram_req  (u_cap.ram_req),
    .ram_write(u_cap.write_q),
    .ram_addr (u_cap.ram_addr),
    .armed    (u_cap.armed_q),
    .done     (u_cap.done_q)
);
