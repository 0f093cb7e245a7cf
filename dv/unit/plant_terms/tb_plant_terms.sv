// Plant terms testbench against the exact quotients of the C reference.
`timescale 1ns / 1ps

module tb_plant_terms;
  import ag_pkg::*;

  import "DPI-C" function void plant_ref(
    input  int vin_mv,
    input  int vref,
    input  int l_nh,
    input  int esr_uohm,
    input  int phases,
    output int inv_vin,
    output int duty_ff,
    output int slope_up,
    output int slope_down,
    output int inv_m1,
    output int inv_m2,
    output int inv_esr
  );

  import "DPI-C" function int plant_l_round(input int l_q4);

  import "DPI-C" function void plant_ref_transient(
    input  int c_q4,
    input  int esr_uohm,
    output int c_gain,
    output int inv_c,
    output int esr_gain,
    output int inv_tau
  );

  // SETTINGS
  localparam time ClockPeriod = 3.0ns;
  localparam int RefreshBound = 450;  // clocks for one full set
  localparam int NumCases = 400;
  localparam int WatchdogCycles = 2 * NumCases * RefreshBound + 10_000;

  logic         clk;
  logic         rst_n;
  cfg_plant_t   cfg;
  plant_eff_t   eff;
  vinsample_t   vin;
  vcode_t       vref;
  phase_cnt_t   phases;
  plant_terms_t terms;

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  ag_plant_terms u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .cfg_plant_i(cfg),
      .eff_i      (eff),
      .vin_i      (vin),
      .vref_i     (vref),
      .n_active_i (phases),
      .terms_o    (terms)
  );

  // CHECKING
  int errors;
  int checked;
  int saturated;
  int saturated_c;

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  task automatic compare(int vin_mv);
    int inv_vin, duty_ff, slope_up, slope_down, inv_m1, inv_m2, inv_esr;
    int c_gain, inv_c, esr_gain, inv_tau;
    int l_nh;
    l_nh = plant_l_round(int'(eff.l_nh));
    plant_ref(vin_mv, int'(vref), l_nh, int'(cfg.esr_uohm), int'(phases), inv_vin, duty_ff,
              slope_up, slope_down, inv_m1, inv_m2, inv_esr);
    plant_ref_transient(int'(eff.c_uf), int'(cfg.esr_uohm), c_gain, inv_c, esr_gain, inv_tau);
    if (int'(terms.c_gain) != c_gain || int'(terms.inv_c) != inv_c ||
        int'(terms.esr_gain) != esr_gain || int'(terms.inv_tau) != inv_tau) begin
      fail($sformatf(
           "C %0d/16 ESR %0d: got c_gain %0d inv_c %0d esr_gain %0d inv_tau %0d, expected %0d %0d %0d %0d",
           eff.c_uf,
           cfg.esr_uohm,
           terms.c_gain,
           terms.inv_c,
           terms.esr_gain,
           terms.inv_tau,
           c_gain,
           inv_c,
           esr_gain,
           inv_tau
           ));
    end
    if (c_gain == (1 << 24) - 1 || inv_c == (1 << 24) - 1 || esr_gain == (1 << 20) - 1 ||
        inv_tau == (1 << 24) - 1) begin
      saturated_c++;
    end
    if (!terms.valid) fail("terms not valid");
    if (int'(terms.inv_vin) != inv_vin || int'(terms.duty_ff) != duty_ff ||
        int'(terms.slope_up) != slope_up || int'(terms.slope_down) != slope_down ||
        int'(terms.inv_m1) != inv_m1 || int'(terms.inv_m2) != inv_m2 ||
        int'(terms.inv_esr) != inv_esr) begin
      fail($sformatf(
           {
             "vin %0d vref %0d L %0d ESR %0d N %0d: got %0d %0d %0d %0d %0d %0d %0d,",
             " expected %0d %0d %0d %0d %0d %0d %0d"
           },
           vin_mv,
           vref,
           l_nh,
           cfg.esr_uohm,
           phases,
           terms.inv_vin,
           terms.duty_ff,
           terms.slope_up,
           terms.slope_down,
           terms.inv_m1,
           terms.inv_m2,
           terms.inv_esr,
           inv_vin,
           duty_ff,
           slope_up,
           slope_down,
           inv_m1,
           inv_m2,
           inv_esr
           ));
    end
    if (inv_m1 == (1 << 24) - 1 || slope_up == (1 << 18) - 1 || inv_esr == (1 << 20) - 1) begin
      saturated++;
    end
    checked++;
  endtask

  // STIMULUS
  function automatic int pick(int lo, int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic int spread(int hi);
    // Values over every magnitude up to hi
    return int'($urandom_range(hi) >> $urandom_range(15));
  endfunction

  task automatic send_vin(vincode_t code, logic ok);
    @(negedge clk);
    vin.beat = 1'b1;
    vin.ok   = ok;
    vin.code = code;
    @(negedge clk);
    vin.beat = 1'b0;
  endtask

  string    test_name;
  int       seed;
  int       vin_mv;
  vincode_t code;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "plant_terms";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));

    rst_n        = 1'b0;
    vin          = '0;
    vref         = vcode_t'(2000);
    phases       = phase_cnt_t'(8);
    cfg.l_nh     = 16'd120;
    cfg.c_uf     = 16'd1000;
    cfg.esr_uohm = 16'd300;
    cfg.vin_mv   = 16'd12000;
    eff.l_nh     = eff_t'(120 * 16);
    eff.c_uf     = eff_t'(1000 * 16);
    repeat (3) @(negedge clk);

    // Control flags of the divider take their reset values
    if (test_name == "plant_terms_reset" &&
        (u_dut.zero_q !== 1'b0 || u_dut.den_zero_q !== 1'b0 || u_dut.out_max_q !== '1)) begin
      fail($sformatf(
           "flags in reset: zero %b, den_zero %b, out_max %h",
           u_dut.zero_q,
           u_dut.den_zero_q,
           u_dut.out_max_q
           ));
    end

    rst_n = 1'b1;
    @(negedge clk);
    if (terms.valid) fail("valid before the first set");

    // Before any Vin sample the register value is used
    repeat (2 * RefreshBound) @(negedge clk);
    compare(int'(cfg.vin_mv));
    if (test_name == "plant_terms_reset") begin
      if (errors != 0) $fatal(1, "%0d errors", errors);
      $display("PASS %s", test_name);
      $finish;
    end
    send_vin(vincode_t'(1000), 1'b0);
    repeat (2 * RefreshBound) @(negedge clk);
    compare(int'(cfg.vin_mv));

    for (int i = 0; i < NumCases; i++) begin
      case (i % 4)
        0: begin
          cfg.l_nh     = 16'(pick(20, 1000));
          cfg.esr_uohm = 16'(pick(50, 5000));
          vref         = vcode_t'(pick(800, 3000));
          phases       = phase_cnt_t'(pick(1, 8));
        end
        1: begin
          cfg.l_nh     = 16'(spread(65535));
          cfg.esr_uohm = 16'(spread(65535));
          vref         = vcode_t'(spread(4095));
          phases       = phase_cnt_t'(pick(0, 8));
        end
        default: begin
          cfg.l_nh     = 16'(pick(60, 480));
          cfg.esr_uohm = 16'(pick(100, 1000));
          vref         = vcode_t'(pick(1000, 3000));
          phases       = phase_cnt_t'(pick(1, 8));
        end
      endcase
      // The effective values replace L and C, and L is rounded to whole nH
      eff.l_nh = eff_t'(int'(cfg.l_nh) * 16 + pick(-8, 7));
      if (cfg.l_nh == 0) eff.l_nh = eff_t'(pick(0, 7));
      cfg.l_nh = 16'(pick(1, 65535));
      case (i % 5)
        0: eff.c_uf = eff_t'(spread((1 << EffW) - 1));
        1: eff.c_uf = eff_t'(pick(0, 300));
        2: eff.l_nh = eff_t'(pick(65530 * 16, (1 << EffW) - 1));
        default: eff.c_uf = eff_t'(pick(100 * 16, 10000 * 16));
      endcase
      cfg.vin_mv = 16'(spread(65535));
      code = vincode_t'((i % 4 == 1) ? spread(4095) : pick(1250, 3000));
      if (i % 8 == 3) code = vincode_t'(pick(0, 300));  // Vo above Vin
      send_vin(code, 1'b1);
      if ($urandom_range(3) == 0) send_vin(vincode_t'($urandom()), 1'b0);
      vin_mv = int'(code) * VinMvPerLsb;
      repeat (2 * RefreshBound) @(negedge clk);
      compare(vin_mv);
    end

    if (checked < NumCases || saturated == 0 || saturated_c == 0) begin
      fail("too few cases or no saturation");
    end
    $display(
        "checked %0d sets, %0d with a saturated main-path term, %0d with a saturated C or ESR term",
        checked, saturated, saturated_c);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS %s", test_name);
    $finish;
  end

  // REFRESH PERIOD
  int since_change;

  always @(posedge clk) begin
    if (!rst_n) since_change <= 0;
    else since_change <= since_change + 1;
  end

  initial begin
    wait (rst_n);
    wait (terms.valid);
    if (since_change > RefreshBound) fail($sformatf("first set after %0d clocks", since_change));
  end

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog");
  end

endmodule
