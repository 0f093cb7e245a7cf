// Random and directed runs of the DPWM and protection units with the formal property files bound in.
module tb_props;
  import ag_pkg::*;

  localparam int unsigned DpwmCycles = 60_000;
  localparam int unsigned ProtCycles = 120_000;
  localparam int unsigned WatchdogCycles = 200_000;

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

  // DPWM
  cfg_dpwm_t                   dpwm_cfg;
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
  ts_t                         now;
  isum_t                       isum;
  duty_t                       duty_ff;
  slope_t                      slope_up;
  slope_t                      slope_down;
  phase_mask_t                 pwmh;
  phase_mask_t                 pwml;
  gate_t       [NumPhases-1:0] gate;
  logic                        wrap;
  phase_mask_t                 cstart;
  phase_mask_t                 blank;
  logic                        switching;
  logic                        override_busy;

  ag_dpwm u_dpwm (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (dpwm_cfg),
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
      .pwmh_o         (pwmh),
      .pwml_o         (pwml),
      .gate_o         (gate),
      .wrap_o         (wrap),
      .cstart_o       (cstart),
      .blank_o        (blank),
      .switching_o    (switching),
      .override_busy_o(override_busy)
  );

  // PROTECTION
  cfg_prot_t     prot_cfg;
  logic          enable;
  logic          clear;
  vsample_t      vout;
  phase_mask_t   over;
  phase_mask_t   prot_blank;
  sensor_fault_t sensor_fault;
  phase_mask_t   carry;
  phase_mask_t   drv_fault;
  logic          pgood;
  phase_mask_t   prot_cstart;
  logic          prot_kill;
  phase_mask_t   prot_cut;
  phase_mask_t   prot_event;
  logic          restart;
  fault_status_t status;
  logic          fault_new;

  ag_prot u_prot (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (prot_cfg),
      .enable_i      (enable),
      .clear_i       (clear),
      .vout_i        (vout),
      .over_i        (over),
      .blank_i       (prot_blank),
      .sensor_fault_i(sensor_fault),
      .carry_i       (carry),
      .drv_fault_i   (drv_fault),
      .pgood_i       (pgood),
      .cstart_i      (prot_cstart),
      .kill_o        (prot_kill),
      .oc_cut_o      (prot_cut),
      .oc_event_o    (prot_event),
      .restart_o     (restart),
      .status_o      (status),
      .fault_new_o   (fault_new)
  );

  // HELPERS
  function automatic bit chance(input int unsigned per_thousand);
    return ($urandom % 1000) < per_thousand;
  endfunction

  function automatic int unsigned pick(input int unsigned low, input int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  task automatic idle_inputs();
    dpwm_cfg = '{
        period: 10'd333,
        dead_hl: 6'd4,
        dead_lh: 6'd4,
        min_on: 8'd10,
        min_off: 8'd10,
        dither_en: 1'b1,
        dt_comp_en: 1'b1
    };
    run = 1'b0;
    active = '0;
    n_slots = phase_cnt_t'(NumPhases);
    override_cmd = '0;
    kill = 1'b0;
    oc_cut = '0;
    low_disable = 1'b0;
    duty_ff = duty_t'(16'h1555);
    isum = '0;
    iph = '0;
    now = '0;
    slope_up = slope_t'($urandom);
    slope_down = slope_t'($urandom);
    for (int p = 0; p < NumPhases; p++) begin
      slot[p] = phase_idx_t'(p);
      duty[p] = duty_t'(16'h4000);
      iph_avg[p] = '0;
    end

    prot_cfg = '{
        oc_limit: 10'd907,
        oc_escalate: 8'd8,
        ov_thresh: 12'd2400,
        uv_thresh: 12'd1600,
        latch: '0,
        retries: 4'd3,
        hiccup_time: 16'd1
    };
    enable = 1'b0;
    clear = 1'b0;
    vout = '0;
    over = '0;
    prot_blank = '0;
    sensor_fault = '0;
    carry = '1;
    drv_fault = '0;
    pgood = 1'b0;
    prot_cstart = '0;
  endtask

  // Reset is pulled between edges, as the pin can be
  task automatic pulse_reset();
    #1.0 rst_n = 1'b0;
    repeat (pick(1, 3)) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // DPWM RANDOM RUN
  task automatic random_dpwm_config();
    dpwm_cfg.period     = period_t'(chance(100) ? pick(100, 800) : pick(167, 400));
    dpwm_cfg.dead_hl    = chance(100) ? 6'(pick(0, 63)) : 6'(pick(0, 6));
    dpwm_cfg.dead_lh    = chance(100) ? 6'(pick(0, 63)) : 6'(pick(0, 6));
    dpwm_cfg.min_on     = chance(100) ? 8'(pick(0, 255)) : 8'(pick(0, 20));
    dpwm_cfg.min_off    = chance(100) ? 8'(pick(0, 255)) : 8'(pick(0, 20));
    dpwm_cfg.dither_en  = chance(500);
    dpwm_cfg.dt_comp_en = chance(500);
    n_slots             = phase_cnt_t'(pick(0, 9));
  endtask

  task automatic run_dpwm();
    int unsigned kill_left = 0;
    int unsigned disable_left = 0;
    int unsigned cut_left[NumPhases];

    foreach (cut_left[p]) cut_left[p] = 0;
    random_dpwm_config();
    run    = 1'b1;
    active = '1;

    repeat (DpwmCycles) begin
      @(negedge clk);

      if (chance(2)) random_dpwm_config();
      if (chance(3)) active = phase_mask_t'($urandom);
      if (chance(2)) run = !run || chance(900);
      for (int p = 0; p < NumPhases; p++) begin
        if (chance(20)) duty[p] = duty_t'($urandom);
        if (chance(20)) iph_avg[p] = ival_t'($urandom);
        iph[p] = '0;
        if (chance(100)) begin
          iph[p].beat = 1'b1;
          iph[p].ok   = chance(900);
          iph[p].amps = ival_t'($urandom);
          iph[p].ts   = now - ts_t'($urandom_range(0, 40));
        end
      end
      now = now + ts_t'(1);
      if (chance(5)) duty_ff = duty_t'($urandom);
      if (chance(5)) slope_up = slope_t'($urandom);
      if (chance(5)) slope_down = slope_t'($urandom);

      override_cmd = '0;
      if (chance(2)) begin
        override_cmd.load       = 1'b1;
        override_cmd.high_first = chance(500);
        override_cmd.t_on       = tick_t'(pick(0, 60));
        override_cmd.t_hold     = tick_t'(chance(500) ? pick(0, 400) : 0);
        override_cmd.t_off      = tick_t'(pick(0, 60));
        override_cmd.hold_duty  = duty_t'($urandom);
      end
      override_cmd.abort = chance(1);

      if (kill_left == 0 && chance(3)) kill_left = pick(1, 40);
      kill = kill_left != 0;
      if (kill_left != 0) kill_left--;

      if (disable_left == 0 && chance(2)) disable_left = pick(1, 60);
      low_disable = disable_left != 0;
      if (disable_left != 0) disable_left--;

      for (int p = 0; p < NumPhases; p++) begin
        if (cut_left[p] == 0 && chance(4)) cut_left[p] = pick(1, 30);
        oc_cut[p] = cut_left[p] != 0;
        if (cut_left[p] != 0) cut_left[p]--;
      end

      if (chance(1)) pulse_reset();
    end
  endtask

  // PROTECTION RANDOM RUN
  task automatic random_prot_config();
    prot_cfg.oc_escalate = 8'(pick(0, 4));
    prot_cfg.latch       = chance(300) ? 5'($urandom) : '0;
    prot_cfg.retries     = 4'(pick(0, 3));
    prot_cfg.hiccup_time = 16'(pick(0, 1));
  endtask

  task automatic run_prot();
    int unsigned carrier[NumPhases];

    foreach (carrier[p]) carrier[p] = pick(0, 40);
    random_prot_config();
    enable = 1'b1;
    pgood  = 1'b1;

    repeat (ProtCycles) begin
      @(negedge clk);

      if (chance(1)) random_prot_config();
      if (chance(1)) enable = !enable || chance(950);
      if (chance(2)) pgood = !pgood;
      clear = chance(2);
      if (chance(5)) carry = chance(700) ? '1 : phase_mask_t'($urandom);

      vout = '0;
      if (cycle % 8 == 0) begin
        vout.beat = 1'b1;
        vout.ok   = chance(950);
        vout.code = vcode_t'(chance(3) ? pick(0, 4095) : pick(1700, 2300));
      end

      for (int p = 0; p < NumPhases; p++) begin
        carrier[p]++;
        prot_cstart[p] = carrier[p] >= 40;
        if (prot_cstart[p]) carrier[p] = 0;
        prot_blank[p] = carrier[p] < 3;
        over[p]       = chance(15);
      end

      if (chance(1)) sensor_fault = sensor_fault_t'($urandom);
      else if (chance(50)) sensor_fault = '0;
      if (chance(1)) drv_fault = phase_mask_t'($urandom);
      else if (chance(50)) drv_fault = '0;

      if (chance(1)) pulse_reset();
    end
  endtask

  // A latched fault, enable low for two clocks, then enable high again in a
  // clock that holds a driver fault, which is set to hiccup
  task automatic run_relatch();
    prot_cfg.latch       = 5'(1 << FaultSensor);
    prot_cfg.retries     = 4'd3;
    prot_cfg.hiccup_time = 16'd1;
    enable               = 1'b1;
    pgood                = 1'b1;

    @(negedge clk);
    sensor_fault.vout = 1'b1;
    @(negedge clk);
    sensor_fault.vout = 1'b0;
    repeat (3) @(negedge clk);
    if (!status.latched || !prot_kill) $error("sensor fault did not latch");

    enable = 1'b0;
    repeat (2) @(negedge clk);
    enable    = 1'b1;
    drv_fault = 8'h01;
    @(negedge clk);
    drv_fault = '0;
    repeat (3) @(negedge clk);

    if (!prot_kill) $error("latched fault lost its kill");
    if (status.latched && status.hiccup) begin
      $error("latched fault also runs a hiccup (retry count %0d)", status.retry_count);
    end
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "props_dpwm";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));

    idle_inputs();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    case (test_name)
      "props_dpwm":    run_dpwm();
      "props_prot":    run_prot();
      "props_relatch": run_relatch();
      default:         $fatal(1, "unknown test %s", test_name);
    endcase

    repeat (4) @(negedge clk);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule

// PROPERTY BINDINGS
bind ag_gate_guard ag_gate_guard_props u_props (
    .*,
    .timer_high_on (high_on_q),
    .timer_high_off(high_off_q),
    .timer_low_off (low_off_q)
);

bind ag_dpwm ag_dpwm_props u_props (.*);

bind ag_prot ag_prot_props u_props (
    .*,
    .escalation_run(run_q),
    .hiccup_timer  (timer_q),
    .ov_first      (ov_first_q),
    .uv_first      (uv_first_q)
);
