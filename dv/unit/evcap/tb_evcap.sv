// Unit testbench of the event log and the capture buffer against a C model.
module tb_evcap;
  import ag_pkg::*;

  localparam int unsigned WatchdogClocks = 3_000_000;
  localparam int unsigned AlignDepth = 3;  // detector beat behind the sense beat
  localparam int unsigned NumEvents = 44;
  localparam int unsigned NumCaptures = 14;

  import "DPI-C" function int elog_reset();
  import "DPI-C" function int elog_clock(input longint cycle, input int beat, input int ok,
                                         input int dev, input longint strobe, input int trip,
                                         input int event_open, input int band);
  import "DPI-C" function int elog_record(input longint cycle, input int dir, input int fallback,
                                          input int di, input int t_on, input int t_off,
                                          input int t_hold, input int takeover,
                                          input longint trip_strobe);
  import "DPI-C" function int elog_finish();
  import "DPI-C" function int elog_field(input longint latch_cycle, input int age,
                                         input int field);
  import "DPI-C" function int elog_status(input longint cycle, input int field);
  import "DPI-C" function int ecap_arm(input longint cycle, input int pre, input int post);
  import "DPI-C" function int ecap_clock(input longint cycle, input int beat, input longint entry,
                                         input int trigger);
  import "DPI-C" function int ecap_result(input int field);
  import "DPI-C" function longint ecap_entry(input int index);

  typedef enum int {
    FValid,
    FSeq,
    FDir,
    FFallback,
    FPeak,
    FDi,
    FTOn,
    FTOff,
    FTHold,
    FSettle,
    FTakeover,
    FTripTs
  } field_e;

  typedef enum int {
    CDoneCycle,
    CCount,
    CStart,
    CTriggered,
    CArmed
  } cap_field_e;

  // DUT SIGNALS
  logic                          clk;
  logic                          rst_n;
  cfg_cap_t                      cfg;
  dev_t                          band;
  vsample_t                      vout;
  isum_t                         isum;
  vcode_t                        vref;
  duty_t                         duty;
  gate_t       [  NumPhases-1:0] gate;
  logic                          event_open;
  logic                          override_busy;
  logic                          kill;
  logic                          trip;
  logic                          fault_new;
  evt_rec_t                      evt;
  logic                          latch;
  logic        [    LogIdxW-1:0] age;
  evt_entry_t                    entry;
  log_status_t                   log_status;
  logic                          logged;
  logic                          arm;
  logic                          sw_trigger;
  cap_status_t                   cap_status;
  logic                          cap_done;
  logic                          rd_req;
  logic        [   CapAddrW-1:0] rd_addr;
  logic                          rd_valid;
  logic        [   CapWidth-1:0] rd_data;

  ag_evcap u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .settle_band_i   (band),
      .vout_i          (vout),
      .isum_i          (isum),
      .vref_i          (vref),
      .duty_i          (duty),
      .gate_i          (gate),
      .event_open_i    (event_open),
      .override_busy_i (override_busy),
      .kill_i          (kill),
      .trip_i          (trip),
      .fault_new_i     (fault_new),
      .evt_i           (evt),
      .log_latch_i     (latch),
      .log_age_i       (age),
      .log_entry_o     (entry),
      .log_status_o    (log_status),
      .evt_logged_o    (logged),
      .cap_arm_i       (arm),
      .cap_sw_trigger_i(sw_trigger),
      .cap_status_o    (cap_status),
      .cap_done_o      (cap_done),
      .cap_rd_req_i    (rd_req),
      .cap_rd_addr_i   (rd_addr),
      .cap_rd_valid_o  (rd_valid),
      .cap_rd_data_o   (rd_data)
  );

  // CLOCK, WATCHDOG AND CHECKS
  longint      cycle;
  string       test_name;
  int unsigned seed;
  int unsigned errors;

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogClocks) $fatal(1, "watchdog: %s still running", test_name);
  end

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      if (errors < 20) $error("%s at clock %0d: %s", test_name, cycle, what);
    end
  endtask

  int unsigned rng;

  function automatic int unsigned rand32();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  function automatic int unsigned below(int unsigned limit);
    return rand32() % limit;
  endfunction

  // Inputs change a quarter period after the falling edge, and the checks of
  // a clock run after that, so combinational outputs show this clock's inputs.
  task automatic next_clock();
    @(negedge clk);
    #0.4;
  endtask

  task automatic idle_inputs();
    vout          = '0;
    isum          = '0;
    trip          = 1'b0;
    fault_new     = 1'b0;
    evt           = '0;
    latch         = 1'b0;
    arm           = 1'b0;
    sw_trigger    = 1'b0;
    rd_req        = 1'b0;
    gate          = '0;
    override_busy = 1'b0;
    kill          = 1'b0;
  endtask

  // VOLTAGE BEATS
  int        beat_wait;
  vsample_t  history         [AlignDepth];  // beats of the last clocks, newest first
  vcode_t    vref_history    [AlignDepth];
  longint    strobe_history  [AlignDepth];
  int        swing;

  task automatic drive_beat(input bit force_ok);
    vout = '0;
    if (beat_wait > 0) begin
      beat_wait--;
    end else begin
      beat_wait = 7 + below(5);
      vout.beat = 1'b1;
      vout.ok   = force_ok || (below(10) != 0);
      vout.why  = vout.ok ? 4'b0000 : 4'(1 << below(4));
      vout.code = vcode_t'(int'(vref) + int'(below(2 * swing + 1)) - swing);
      vout.ts   = ts_t'(cycle);
    end
  endtask

  // Alignment of the model's samples with the detector's beat, from the spec
  function automatic void shift_history();
    for (int i = AlignDepth - 1; i > 0; i--) begin
      history[i]        = history[i-1];
      vref_history[i]   = vref_history[i-1];
      strobe_history[i] = strobe_history[i-1];
    end
    history[0]        = vout;
    vref_history[0]   = vref;
    strobe_history[0] = cycle;
  endfunction

  // EVENT LOG TEST
  longint      snapshot_cycle;
  int          snapshot_age;
  int          logged_expected;
  logic        open_next;  // event_open from the next clock on
  int          long_settles;

  task automatic check_entry(input longint at_cycle, input int at_age, input string what);
    check(entry.valid === 1'(elog_field(at_cycle, at_age, FValid)), {what, ": VALID"});
    check(entry.seq === SeqNumW'(elog_field(at_cycle, at_age, FSeq)), {what, ": SEQ"});
    check(entry.dir_up === 1'(elog_field(at_cycle, at_age, FDir)), {what, ": DIR"});
    check(entry.fallback === fallback_e'(elog_field(at_cycle, at_age, FFallback)),
          {what, ": FALLBACK"});
    check(entry.dv_peak === dev_t'(elog_field(at_cycle, at_age, FPeak)),
          $sformatf("%s: PEAK %0d, expected %0d", what, entry.dv_peak,
                    elog_field(at_cycle, at_age, FPeak)));
    check(entry.di_est === isum_val_t'(elog_field(at_cycle, at_age, FDi)), {what, ": DI"});
    check(entry.t_on === tick_t'(elog_field(at_cycle, at_age, FTOn)), {what, ": T_ON"});
    check(entry.t_off === tick_t'(elog_field(at_cycle, at_age, FTOff)), {what, ": T_OFF"});
    check(entry.t_hold === tick_t'(elog_field(at_cycle, at_age, FTHold)), {what, ": T_HOLD"});
    check(entry.settle === SettleW'(elog_field(at_cycle, at_age, FSettle)),
          $sformatf("%s: SETTLE %0d, expected %0d", what, entry.settle,
                    elog_field(at_cycle, at_age, FSettle)));
    check(entry.takeover === 16'(elog_field(at_cycle, at_age, FTakeover)), {what, ": TAKEOVER"});
    check(entry.trip_ts === ts_t'(elog_field(at_cycle, at_age, FTripTs)), {what, ": TRIP_TS"});
  endtask

  // One clock of the log test: drive, check, then tell the model
  task automatic log_clock(input bit do_trip, input bit do_record, input evt_rec_t record,
                           input longint trip_strobe, input bit do_latch, input int latch_age);
    vsample_t aligned;
    vcode_t   aligned_vref;
    next_clock();
    idle_inputs();
    drive_beat(1'b0);
    event_open   = open_next;
    aligned      = history[AlignDepth-1];
    aligned_vref = vref_history[AlignDepth-1];
    trip         = do_trip;
    if (do_record) evt = record;
    latch = do_latch;
    if (do_latch) age = LogIdxW'(latch_age);
    #0.4;

    // registered outputs of the last edge, and the snapshot view of this clock
    check(logged === 1'(logged_expected == cycle), "evt_logged_o");
    check(log_status.total === SeqNumW'(elog_status(cycle, 0)), "EVT_COUNT.TOTAL");
    check(log_status.lost === 16'(elog_status(cycle, 1)), "EVT_COUNT.LOST");
    check(log_status.held === 5'(elog_status(cycle, 2)), "held entries");
    if (do_latch) begin
      snapshot_cycle = cycle;
      snapshot_age   = latch_age;
      check_entry(cycle, latch_age, $sformatf("entry of age %0d in its latch clock", latch_age));
    end else if (snapshot_cycle >= 0) begin
      check_entry(snapshot_cycle, snapshot_age, "held snapshot");
    end

    void'(elog_clock(cycle, int'(aligned.beat), int'(aligned.ok),
                     int'(aligned.code) - int'(aligned_vref), strobe_history[AlignDepth-1],
                     int'(do_trip), int'(event_open), int'(band)));
    if (do_record) begin
      void'(elog_record(cycle, int'(record.dir_up), int'(record.fallback), int'(record.di_est),
                        int'(record.t_on), int'(record.t_off), int'(record.t_hold),
                        int'(record.takeover), trip_strobe));
      logged_expected = cycle + 1;
    end
    void'(elog_finish());
    shift_history();
  endtask

  function automatic evt_rec_t random_record(input longint trip_strobe);
    evt_rec_t record;
    record             = evt_rec_t'($bits(evt_rec_t)'({rand32(), rand32(), rand32(), rand32()}));
    record.valid       = 1'b1;
    record.fallback    = fallback_e'(below(9));
    record.trip_ts     = ts_t'(trip_strobe);
    return record;
  endfunction

  // Runs clocks with no trip or record, latching now and then
  task automatic log_quiet(input int clocks);
    for (int i = 0; i < clocks; i++) begin
      log_clock(1'b0, 1'b0, '0, 0, below(20) == 0, below(16));
    end
  endtask

  task automatic test_log();
    longint   trip_strobe;
    int       beats;
    int       latch_at;
    evt_rec_t record;
    bit       accepted;
    for (int n = 0; n < NumEvents; n++) begin
      band  = dev_t'(below(4) == 0 ? 0 : 10 + below(30));
      swing = 5;
      log_quiet(20 + below(60));

      // the trip comes with the aligned beat of a valid sample, and the first
      // sample of its pair came one or two beats earlier
      do log_clock(1'b0, 1'b0, '0, 0, 1'b0, 0);
      while (!(history[AlignDepth-1].beat && history[AlignDepth-1].ok));
      trip_strobe = strobe_history[AlignDepth-1] - 8 - below(12);
      accepted    = (below(6) != 0);
      swing       = 40 + below(200);
      log_clock(1'b1, 1'b0, '0, 0, 1'b0, 0);
      if (!accepted) begin
        // a trip that opens no event, followed by a later one that does
        log_quiet(30 + below(100));
        do log_clock(1'b0, 1'b0, '0, 0, 1'b0, 0);
        while (!(history[AlignDepth-1].beat && history[AlignDepth-1].ok));
        trip_strobe = strobe_history[AlignDepth-1] - 8 - below(12);
        log_clock(1'b1, 1'b0, '0, 0, 1'b0, 0);
      end
      open_next = 1'b1;

      // the event, long ones past the 16-bit timestamp range
      beats = (n % 11 == 5) ? 8500 + below(400) : 5 + below(200);
      for (int b = 0; b < beats * 10; b++) begin
        if (b == beats * 8) swing = 3;
        // a trip while the event is open is ignored
        log_clock(below(500) == 0 && history[AlignDepth-1].beat, 1'b0, '0, 0, below(30) == 0,
                  below(16));
      end
      record = random_record(trip_strobe);
      log_clock(1'b0, 1'b1, record, trip_strobe, 1'b0, 0);
      if (elog_field(cycle + 2, 0, FSettle) > 65535) long_settles++;

      // latch in the write clock now and then, which must see the old log
      latch_at = below(3);
      for (int i = 0; i < 3; i++) begin
        open_next = (i == 0);
        log_clock(1'b0, 1'b0, '0, 0, i == latch_at, below(3));
      end
      if (n % 8 == 7) begin
        for (int a = 0; a < 16; a++) begin
          log_clock(1'b0, 1'b0, '0, 0, 1'b1, a);
          log_quiet(1);
        end
      end
    end
    log_quiet(40);
    $display("%0d events logged, %0d lost, %0d settling times past 65535 clocks, %0d clocks",
             elog_status(cycle, 0), elog_status(cycle, 1), long_settles, cycle);
    check(elog_status(cycle, 1) > 0, "no entry was lost, so the wrap was not tried");
    check(long_settles > 0, "no settling time beyond the timestamp range");
  endtask

  // CAPTURE TEST
  function automatic logic [CapWidth-1:0] pack_entry();
    logic [CapWidth-1:0] word;
    word        = '0;
    word[11:0]  = vout.code;
    word[12]    = vout.ok;
    word[27:13] = isum.amps;
    word[28]    = isum.beat && isum.ok;
    for (int k = 0; k < NumPhases; k++) word[29+k] = gate[k].high;
    word[37]    = event_open;
    word[38]    = override_busy;
    word[39]    = kill;
    word[47:40] = duty[15:8];
    word[63:48] = vout.ts;
    return word;
  endfunction

  task automatic cap_clock(input bit do_arm, input bit beat_now = 1'b0);
    logic selected;
    longint done_cycle;
    next_clock();
    idle_inputs();
    if (beat_now) beat_wait = 0;
    drive_beat(1'b0);
    isum.beat = vout.beat;
    isum.ok = (below(4) != 0);
    isum.amps = isum_val_t'(rand32());
    isum.ts = vout.ts;
    gate = ($bits(gate))'(rand32());
    duty = duty_t'(rand32());
    event_open = 1'(rand32());
    override_busy = 1'(rand32());
    kill = 1'(rand32());
    trip = history[AlignDepth-1].beat && (below(20) == 0) && history[AlignDepth-1].ok;
    fault_new = (below(150) == 0);
    sw_trigger = (below(150) == 0);
    arm = do_arm;
    #0.4;

    done_cycle = longint'(ecap_result(CDoneCycle));
    check(cap_done === 1'(done_cycle == cycle), "cap_done_o");
    check(cap_status.done === 1'(done_cycle >= 0 && cycle > done_cycle), "CAP_STATUS.DONE");
    check(cap_status.armed === 1'(ecap_result(CArmed) != 0 && !(done_cycle >= 0
                                                                && cycle > done_cycle)),
          "CAP_STATUS.ARMED");
    check(cap_status.triggered === 1'(ecap_result(CTriggered)), "CAP_STATUS.TRIGGERED");
    check(cap_status.count === CapCountW'(ecap_result(CCount)),
          $sformatf("CAP_STATUS.COUNT %0d, expected %0d", cap_status.count, ecap_result(CCount)));
    check(cap_status.start === CapAddrW'(ecap_result(CStart)), "CAP_STATUS.START");

    case (cfg.trigger)
      TrigTransient: selected = trip;
      TrigFault:     selected = fault_new;
      default:       selected = sw_trigger;
    endcase
    if (do_arm) void'(ecap_arm(cycle, int'(cfg.pre), int'(cfg.post)));
    void'(ecap_clock(cycle, int'(vout.beat), longint'(pack_entry()), int'(selected)));
    shift_history();
  endtask

  function automatic logic [CapCountW-1:0] random_count();
    case (below(8))
      0: return '0;
      1: return 11'd1;
      2: return 11'd1024;
      3: return 11'd2047;
      4: return 11'(below(8));
      default: return 11'(below(1100));
    endcase
  endfunction

  int entries_read;
  int captures_triggered;

  task automatic read_back();
    int count = ecap_result(CCount);
    int start = ecap_result(CStart);
    entries_read += count;
    captures_triggered += ecap_result(CTriggered);
    for (int i = 0; i <= count; i++) begin
      next_clock();
      idle_inputs();
      if (i < count) begin
        rd_req  = 1'b1;
        rd_addr = CapAddrW'(start + i);
      end
      #0.4;
      if (i > 0) begin
        check(rd_valid === 1'b1, "cap_rd_valid_o after a read");
        check(rd_data === CapWidth'(ecap_entry(i - 1)),
              $sformatf("entry %0d of %0d: %016h, expected %016h", i - 1, count, rd_data,
                        ecap_entry(i - 1)));
      end
      shift_history();
    end
  endtask

  task automatic test_capture();
    int clocks;
    for (int n = 0; n < NumCaptures; n++) begin
      cfg.trigger = cap_trigger_e'(below(4));
      cfg.pre     = random_count();
      cfg.post    = random_count();
      swing       = 100;
      cap_clock(1'b1);

      // a restart now and then, before the capture ends, with a beat in its
      // arm clock that must not be recorded
      if (below(3) == 0) begin
        clocks = below(3000);
        for (int i = 0; i < clocks; i++) cap_clock(1'b0);
        cap_clock(1'b1, 1'b1);
      end
      clocks = 0;
      while (!(ecap_result(CDoneCycle) >= 0 && cycle > ecap_result(CDoneCycle) + 2)) begin
        cap_clock(1'b0);
        clocks++;
        if (clocks > 40_000) begin
          check(1'b0, "capture never completed");
          break;
        end
      end
      // beats after the end are not recorded
      for (int i = 0; i < 40; i++) cap_clock(1'b0);
      read_back();
    end
    $display("%0d captures, %0d entries read back", captures_triggered, entries_read);
    check(entries_read > NumCaptures * 100, "too few entries read back");
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "evcap_log";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng = 32'h2545_F491 ^ (seed * 32'h9E37_79B9);
    if (rng == 0) rng = 1;
    errors = 0;
    cycle = 0;
    entries_read = 0;
    captures_triggered = 0;
    snapshot_cycle = -1;
    logged_expected = -1;
    beat_wait = 3;
    swing = 5;
    for (int i = 0; i < AlignDepth; i++) begin
      history[i] = '0;
      vref_history[i] = '0;
      strobe_history[i] = 0;
    end
    idle_inputs();
    cfg = '0;
    band = dev_t'(20);
    vref = 12'd2000;
    duty = '0;
    event_open = 1'b0;
    open_next = 1'b0;
    long_settles = 0;
    age = '0;
    rd_addr = '0;
    void'(elog_reset());
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    case (test_name)
      "evcap_log":     test_log();
      "evcap_capture": test_capture();
      default:         $fatal(1, "unknown test %s", test_name);
    endcase

    if (errors != 0) $fatal(1, "%s: %0d checks failed", test_name, errors);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
