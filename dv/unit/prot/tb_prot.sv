// Unit testbench of the protection supervisor.
module tb_prot;
  import ag_pkg::*;

  localparam int unsigned WatchdogClocks = 200_000;
  localparam int unsigned OverLatency = 2;  // front end, strobe to over pulse
  localparam int unsigned VoutSpacing = 8;  // voltage beats of the front end

  // DUT SIGNALS
  logic          clk;
  logic          rst_n;
  cfg_prot_t     cfg;
  logic          enable;
  logic          clear;
  vsample_t      vout;
  phase_mask_t   over;
  phase_mask_t   blank;
  sensor_fault_t sensor_fault;
  phase_mask_t   carry;
  phase_mask_t   drv_fault;
  logic          pgood;
  phase_mask_t   cstart;
  logic          kill;
  phase_mask_t   oc_cut;
  phase_mask_t   oc_event;
  logic          restart;
  fault_status_t status;
  logic          fault_new;

  ag_prot u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .enable_i      (enable),
      .clear_i       (clear),
      .vout_i        (vout),
      .over_i        (over),
      .blank_i       (blank),
      .sensor_fault_i(sensor_fault),
      .carry_i       (carry),
      .drv_fault_i   (drv_fault),
      .pgood_i       (pgood),
      .cstart_i      (cstart),
      .kill_o        (kill),
      .oc_cut_o      (oc_cut),
      .oc_event_o    (oc_event),
      .restart_o     (restart),
      .status_o      (status),
      .fault_new_o   (fault_new)
  );

  // CLOCK AND WATCHDOG
  int unsigned cycle;
  string       test_name;
  int unsigned seed;
  int unsigned errors;

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogClocks) $fatal(1, "watchdog: %s did not finish", test_name);
  end

  // HELPERS
  // Pulses last one clock: inputs change 1 ns after an edge, outputs are read there too.
  task automatic step(int unsigned n = 1);
    repeat (n) begin
      @(posedge clk);
      #1;
      over = '0;
      cstart = '0;
      clear = 1'b0;
      vout.beat = 1'b0;
    end
  endtask

  task automatic check(logic cond, string what);
    if (!cond) begin
      errors++;
      $error("%s: %s (cycle %0d)", test_name, what, cycle);
    end
  endtask

  task automatic defaults();
    cfg             = '0;
    cfg.oc_limit    = 10'd907;
    cfg.oc_escalate = 8'd8;
    cfg.ov_thresh   = 12'd2400;
    cfg.uv_thresh   = 12'd1600;
    cfg.latch       = '0;
    cfg.retries     = 4'd3;
    cfg.hiccup_time = 16'd1;
    enable          = 1'b0;
    clear           = 1'b0;
    vout            = '0;
    over            = '0;
    blank           = '0;
    sensor_fault    = '0;
    carry           = '1;
    drv_fault       = '0;
    pgood           = 1'b0;
    cstart          = '0;
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    step(3);
    rst_n = 1'b1;
    step(2);
  endtask

  task automatic send_vout(int unsigned code, logic ok = 1'b1);
    vout.beat = 1'b1;
    vout.ok   = ok;
    vout.code = vcode_t'(code);
  endtask

  // Two valid beats past a code, VoutSpacing clocks apart. The first alone
  // must not fault; outputs of the second are seen on return.
  task automatic send_pair(int unsigned code, bit quiet_first = 1'b1);
    send_vout(code);
    step();
    if (quiet_first) check(!kill && !fault_new, $sformatf("fault on a single sample at %0d", code));
    step(VoutSpacing - 1);
    send_vout(code);
    step();
  endtask

  // Over pulse in this clock, outputs seen after the next edge
  task automatic pulse_over(int unsigned phase);
    over[phase] = 1'b1;
    step();
  endtask

  task automatic start_cycle(int unsigned phase);
    cstart[phase] = 1'b1;
    step();
  endtask

  task automatic expect_clean();
    check(!kill, "kill without fault");
    check(status.sticky == '0, "sticky set without fault");
    check(!status.first_valid, "first fault set without fault");
  endtask

  // Waits for a restart pulse and returns the number of clocks kill was seen high
  task automatic measure_hiccup(output int unsigned kill_clocks);
    kill_clocks = 0;
    while (kill) begin
      kill_clocks++;
      check(!restart, "restart while killed");
      step();
    end
    check(restart, "no restart as kill falls");
  endtask

  // TESTS
  task automatic test_oc_cut();
    enable = 1'b1;
    step();

    // Outside blanking: a cut starts, event pulses once
    pulse_over(2);
    check(oc_cut == 8'b0000_0100, "cut on phase 2");
    check(oc_event == 8'b0000_0100, "event on phase 2");
    pulse_over(2);
    check(oc_cut[2], "cut held");
    check(oc_event == '0, "event only at the cut start");
    step(5);
    check(oc_cut[2], "cut held until cstart");

    // cstart ends the cut
    start_cycle(2);
    check(!oc_cut[2], "cut ended by cstart");

    // Pulses of samples strobed in blanking and of phases not carried are ignored
    blank[3] = 1'b1;
    step(OverLatency);
    pulse_over(3);
    check(oc_cut == '0, "blanked pulse cut");
    blank[3] = 1'b0;
    carry[4] = 1'b0;
    pulse_over(4);
    check(oc_cut == '0, "uncarried phase cut");
    carry[4] = 1'b1;

    // A pulse in the clock of cstart cuts the new cycle
    pulse_over(5);
    check(oc_cut[5] && oc_event[5], "cut phase 5");
    cstart[5] = 1'b1;
    over[5]   = 1'b1;
    step();
    check(oc_cut[5], "cut kept across cstart with a new pulse");
    check(oc_event[5], "new cycle's cut pulses its event");

    // Other phases are independent and OC escalation has not fired
    check(oc_cut == 8'b0010_0000, "only phase 5 cut");
    expect_clean();

    // Disable clears cuts
    enable = 1'b0;
    step();
    check(oc_cut == '0, "cut survives disable");
  endtask

  // Blanking counts in the strobe clock of the sample, OverLatency clocks
  // before its over pulse
  task automatic test_blank_strobe();
    enable = 1'b1;
    step();

    // Strobed in the last clock of blanking, over pulse after it
    blank[1] = 1'b1;
    step();
    blank[1] = 1'b0;
    step(OverLatency - 1);
    pulse_over(1);
    check(oc_cut == '0 && oc_event == '0, "sample strobed in blanking cut");

    // Strobed just before a new pulse blanks, over pulse inside blanking
    step();
    blank[1] = 1'b1;
    step(OverLatency - 1);
    pulse_over(1);
    check(oc_cut == 8'b0000_0010 && oc_event == 8'b0000_0010, "sample strobed before blanking");
    blank[1] = 1'b0;
    start_cycle(1);
    check(oc_cut == '0, "cut ended by cstart");
    expect_clean();
  endtask

  // A fault in the clock in which enable rises over a held latch joins the
  // latch and starts no hiccup
  task automatic test_relatch();
    cfg.latch[FaultSensor] = 1'b1;
    enable = 1'b1;
    step();
    sensor_fault.vout = 1'b1;
    step();
    sensor_fault.vout = 1'b0;
    check(kill && status.latched, "sensor fault did not latch");
    enable = 1'b0;
    step(2);
    check(!kill && status.latched, "disable drops kill and keeps the latch");
    enable = 1'b1;
    drv_fault = 8'b0000_0001;
    step();
    drv_fault = '0;
    check(kill && fault_new, "fault at re-enable");
    check(status.latched && !status.hiccup, "fault at re-enable hiccups beside the latch");
    check(status.retry_count == '0, "retry counted under the latch");
    check(status.sticky == 5'b11000, "sticky after re-enable");
    step(3000);
    check(kill && status.latched && !restart, "latch released without a clear");
    clear = 1'b1;
    step();
    check(!kill && restart && !status.latched, "clear does not release");
  endtask

  task automatic test_oc_escalate();
    int unsigned phase = 6;
    cfg.oc_escalate = 8'd3;
    cfg.latch[FaultOc] = 1'b1;
    enable = 1'b1;
    step();

    // Two cut cycles, one clean cycle: the run restarts
    for (int c = 0; c < 2; c++) begin
      start_cycle(phase);
      step(3);
      pulse_over(phase);
      step(3);
    end
    start_cycle(phase);
    step(10);
    expect_clean();

    // Three consecutive cut cycles: fault at the third cut start
    for (int c = 0; c < 3; c++) begin
      start_cycle(phase);
      step(4);
      if (c < 2) begin
        pulse_over(phase);
        check(!kill && !fault_new, "early escalation");
      end
    end
    over[phase] = 1'b1;
    step();
    check(kill, "no kill one clock after the escalating pulse");
    check(fault_new, "no fault_new");
    check(status.sticky == 5'b00001, "sticky OC only");
    check(status.first_valid && status.first_class == FaultOc, "first class OC");
    check(status.first_chan == 4'(phase), "first channel");
    check(status.oc_phases == 8'(1 << phase), "OC phase mask");
    check(status.latched && !status.hiccup, "OC latched");
    step();
    check(oc_cut == '0, "cut kept under kill");
    check(!fault_new, "fault_new longer than one clock");

    // Pulses under kill do nothing
    pulse_over(1);
    check(oc_cut == '0 && oc_event == '0, "cut under kill");

    // Clear releases the latch and restarts
    clear = 1'b1;
    step();
    check(!kill && restart, "clear does not restart");
    check(status.sticky == '0 && !status.first_valid && status.oc_phases == '0, "clear");
    step();
    check(!restart, "restart longer than one clock");
  endtask

  task automatic test_oc_zero_escalate();
    cfg.oc_escalate = 8'd0;
    enable = 1'b1;
    step();
    pulse_over(0);
    check(kill && fault_new, "escalate 0 does not fault on the first cut");
    check(status.hiccup, "hiccup expected");
  endtask

  task automatic test_hiccup();
    int unsigned kill_clocks;
    cfg.hiccup_time = 16'd2;
    cfg.retries = 4'd2;
    enable = 1'b1;
    step();

    // Three OV faults: two hiccups, then a latch
    // A beat inside the code between faults, because a valid beat that follows
    // one past the code is itself a pair.
    for (int f = 0; f < 3; f++) begin
      send_vout(2400);
      step(VoutSpacing);
      send_pair(2401);
      check(kill && fault_new, "OV did not kill");
      check(status.sticky[FaultOv], "OV sticky");
      check(status.first_class == FaultOv && status.first_chan == 4'(ChanVout), "first fault");
      if (f < 2) begin
        check(status.hiccup && !status.latched, "hiccup expected");
        check(status.retry_count == 4'(f + 1), "retry count");
        measure_hiccup(kill_clocks);
        check(kill_clocks == 2 * 1024, $sformatf("hiccup off time %0d clocks", kill_clocks));
        check(!status.hiccup, "hiccup flag after restart");
        step(20);
      end else begin
        check(status.latched && !status.hiccup, "third fault should latch");
        check(status.retry_count == 4'd2, "retry count at latch");
      end
    end
    step(3000);
    check(kill, "latch released by itself");

    // OV at the threshold is not a fault, suspect samples are ignored
    clear = 1'b1;
    step();
    check(restart && !kill, "clear restart");
    check(status.retry_count == '0, "retry count cleared");
    send_vout(2400);
    step();
    send_vout(4000, 1'b0);
    step(3);
    expect_clean();
  endtask

  task automatic test_good_run();
    int unsigned kill_clocks;
    cfg.hiccup_time = 16'd0;
    cfg.retries = 4'd1;
    enable = 1'b1;
    step();
    send_pair(3000);
    check(status.hiccup && status.retry_count == 4'd1, "first fault hiccups");
    measure_hiccup(kill_clocks);
    check(kill_clocks == 1, "zero hiccup time keeps kill one clock");

    // 65535 clocks of pgood are not enough, 65536 forgive the retry
    pgood = 1'b1;
    step(65535);
    check(status.retry_count == 4'd1, "retry forgiven early");
    step();
    check(status.retry_count == 4'd0, "retry not forgiven");
    send_vout(2000);
    step(VoutSpacing);
    send_pair(3000);
    check(status.hiccup && !status.latched, "fault after a good run should hiccup");
  endtask

  task automatic test_classes();
    int unsigned kill_clocks;
    cfg.hiccup_time = 16'd0;
    cfg.retries = 4'd15;
    enable = 1'b1;
    step();

    // UV only with pgood
    send_pair(100);
    step(2);
    expect_clean();
    pgood = 1'b1;
    send_pair(1600);
    step(2);
    expect_clean();
    send_pair(1599);
    check(kill && status.sticky == 5'b00100, "UV with pgood");
    check(status.first_class == FaultUv && status.first_chan == 4'(ChanVout), "UV first");
    pgood = 1'b0;
    measure_hiccup(kill_clocks);
    clear = 1'b1;
    step();

    // Sensor fault of an uncarried phase is ignored, a carried one faults
    carry = 8'b0000_1111;
    sensor_fault.iph = 8'b1001_0000;
    step(3);
    expect_clean();
    sensor_fault.iph = 8'b1001_1000;
    step();
    check(kill && status.sticky == 5'b01000, "sensor iph fault");
    check(status.first_class == FaultSensor && status.first_chan == 4'd3, "sensor first chan");
    sensor_fault = '0;
    carry = '1;
    measure_hiccup(kill_clocks);
    clear = 1'b1;
    step();

    // Vin sensor, latched by class
    cfg.latch[FaultSensor] = 1'b1;
    sensor_fault.vin = 1'b1;
    step();
    check(kill && status.latched, "vin sensor should latch");
    check(status.first_chan == 4'(ChanVin), "vin channel");

    // A driver fault under kill sets sticky and mask but is not new
    drv_fault = 8'b0100_0000;
    step();
    check(!fault_new, "fault under kill is new");
    check(status.sticky == 5'b11000, "driver sticky under kill");
    check(status.drv_phases == 8'b0100_0000, "driver mask");
    check(status.first_class == FaultSensor, "first fault overwritten");

    // Disable drops kill and keeps the latch, re-enable kills again
    enable = 1'b0;
    step();
    check(!kill && status.latched, "disable");
    drv_fault = '0;
    sensor_fault = '0;
    step(5);
    check(!kill && !fault_new, "fault while disabled");
    enable = 1'b1;
    step();
    check(kill && !fault_new, "latched kill not back after enable");

    // Clear releases, and a simultaneous fault is new and first
    clear = 1'b1;
    drv_fault = 8'b0000_0010;
    step();
    check(kill && fault_new, "fault in the clear clock");
    check(status.sticky == 5'b10000, "sticky after clear");
    check(status.first_class == FaultDriver && status.first_chan == 4'd1, "driver first");
    check(status.hiccup, "driver hiccups");
    drv_fault = '0;

    // Priority of first fault: OC over OV over sensor over driver
    measure_hiccup(kill_clocks);
    clear = 1'b1;
    step();
    cfg.oc_escalate = 8'd1;
    cfg.latch = '0;
    cfg.hiccup_time = 16'd1;
    send_vout(3000);
    step(VoutSpacing);
    check(!kill, "single OV sample faulted");
    send_vout(3000);
    over[7] = 1'b1;
    drv_fault = 8'b0000_0001;
    sensor_fault.vout = 1'b1;
    step();
    check(status.sticky == 5'b11011, "all classes sticky");
    check(status.first_class == FaultOc && status.first_chan == 4'd7, "OC first");
    drv_fault = '0;
    sensor_fault = '0;

    // A detection under kill after a clear is the first fault
    check(status.hiccup, "hiccup for the priority case");
    clear = 1'b1;
    step();
    check(kill && !status.first_valid, "clear in hiccup");
    sensor_fault.vin = 1'b1;
    step();
    check(!fault_new && status.first_valid && status.first_class == FaultSensor,
          "first under kill");
    check(status.first_chan == 4'(ChanVin), "first channel under kill");
    sensor_fault = '0;

    // Disable ends a hiccup without restart
    enable = 1'b0;
    step();
    check(!kill && !restart && !status.hiccup, "disable in hiccup");
  endtask

  // OV and UV on pairs of valid beats: a single sample, a suspect beat, a beat
  // inside the code and a clock with enable low each break the pair, and once
  // the output stays past the code every further valid beat is detected.
  task automatic test_ovuv_pairs();
    int unsigned kill_clocks;
    cfg.hiccup_time = 16'd0;
    cfg.retries = 4'd15;
    enable = 1'b1;
    pgood = 1'b1;
    step();

    // single outliers past either code
    send_vout(4095);
    step(VoutSpacing);
    send_vout(2000);
    step(VoutSpacing);
    send_vout(0);
    step(VoutSpacing);
    send_vout(2000);
    step(VoutSpacing);
    expect_clean();

    // past, suspect past, past: the suspect beat breaks the pair
    send_vout(2500);
    step(VoutSpacing);
    send_vout(2500, 1'b0);
    step(VoutSpacing);
    send_vout(2500);
    step();
    expect_clean();
    step(VoutSpacing - 1);

    // past, inside, past: the valid beat inside breaks it
    send_vout(2000);
    step(VoutSpacing);
    send_vout(2500);
    step(VoutSpacing);
    send_vout(2400);
    step(VoutSpacing);
    send_vout(2500);
    step();
    expect_clean();
    step(VoutSpacing - 1);

    // past, enable low for a clock, past
    send_vout(2000);
    step(VoutSpacing);
    send_vout(2500);
    step(VoutSpacing - 1);
    enable = 1'b0;
    step();
    enable = 1'b1;
    send_vout(2500);
    step();
    expect_clean();
    step(VoutSpacing - 1);

    // opposite sides are no pair either
    send_vout(1000);
    step(VoutSpacing);
    send_vout(3000);
    step();
    expect_clean();
    step(VoutSpacing - 1);

    // the next valid beat past completes a pair
    send_vout(2500);
    step();
    check(kill && fault_new, "OV pair did not kill");
    check(status.sticky == 5'b00010 && status.first_class == FaultOv, "OV pair status");
    measure_hiccup(kill_clocks);

    // still past after the restart: every further valid beat is detected
    clear = 1'b1;
    step();
    check(!status.first_valid, "clear");
    send_vout(2600);
    step();
    check(kill && fault_new && status.sticky == 5'b00010, "OV not detected again on a further beat");
    measure_hiccup(kill_clocks);
    clear = 1'b1;
    step();
    send_vout(2000);
    step(VoutSpacing);
    expect_clean();

    // UV needs power good in the clocks of both beats
    pgood = 1'b0;
    send_vout(1000);
    step(VoutSpacing - 1);
    pgood = 1'b1;
    step();
    send_vout(1000);
    step();
    expect_clean();
    step(VoutSpacing - 1);
    send_vout(1000);
    step();
    check(kill && fault_new && status.sticky == 5'b00100, "UV pair did not kill");
    check(status.first_class == FaultUv && status.first_chan == 4'(ChanVout), "UV pair first");
  endtask

  task automatic test_driver_bound();
    enable = 1'b1;
    step();
    drv_fault[4] = 1'b1;
    step();
    check(kill, "driver kill one clock after input");
    check(status.drv_phases == 8'b0001_0000, "driver phase");
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "prot_oc_cut";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle  = 0;
    errors = 0;
    defaults();
    reset_dut();

    case (test_name)
      "prot_oc_cut":       test_oc_cut();
      "prot_oc_escalate": begin
        test_oc_escalate();
        defaults();
        reset_dut();
        test_oc_zero_escalate();
      end
      "prot_hiccup": begin
        test_hiccup();
        defaults();
        reset_dut();
        test_good_run();
      end
      "prot_blank_strobe": test_blank_strobe();
      "prot_relatch":      test_relatch();
      "prot_ovuv_pairs":   test_ovuv_pairs();
      "prot_classes": begin
        test_classes();
        defaults();
        reset_dut();
        test_driver_bound();
      end
      default:             $fatal(1, "unknown test %s", test_name);
    endcase

    step(4);
    if (errors != 0) $fatal(1, "%s: %0d errors", test_name, errors);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
