// REFERENCE MOTION IN TOB
// The loop lags a moving reference, and that lag is no load change. A soft
// start or a ramp in TOB must open no event, and the output must follow the
// reference as closely as LINEAR lets it.
localparam real RefNoiseLsb = 1.5;
localparam real RefOvMv = 1450.0;

// Largest |v - vref| while the reference moves and for a while after it,
// polled through VREF_NOW.
task automatic ref_follow(input longint clocks, inout real worst_v);
  int unsigned vref_now;
  longint start;
  real dev;
  start = tb_clock();
  while (tb_clock() - start < clocks) begin
    ag_reg_read(ag_reg("VREF_NOW"), vref_now);
    dev = tb_vout() - vref_now / 2000.0;
    if (dev < 0.0) dev = -dev;
    if (dev > worst_v) worst_v = dev;
    repeat (32) @(posedge clk);
  end
endtask

task automatic ref_print_events(input string name, input int total_before);
  int total;
  int lost;
  ag_event_count(total, lost);
  for (int which = 0; which < total - total_before && which < 16; which++) begin
    tb_event_t entry;
    ag_event_read((total - total_before - 1 - which) & 15, entry);
    $display("%s: event %0d: %s", name, which, tb_event_text(entry));
  end
endtask

// Four 100 mV ramps at a slew, each followed for 20 us.
task automatic ref_ramps(input real slew_mv_per_us, output real worst_v);
  worst_v = 0.0;
  for (int i = 0; i < 4; i++) begin
    ag_vref_ramp(i % 2 == 0 ? 1100 : 1000, slew_mv_per_us);
    ref_follow(longint'((100.0 / slew_mv_per_us + 20.0) * ClockMhz), worst_v);
  end
endtask

// One start from a discharged output into 31 A.
task automatic test_tob_start_lag(input int slew_uv);
  int slews[1];
  tb_op_t op;
  tb_watchdog(3_000_000);
  slews[0] = slew_uv;
  op = tb_op_default();
  tb_plant_setup(op);
  tb_vadc_config(RefNoiseLsb, 0.0, 0, 0.0, 0.0);
  foreach (slews[i]) begin
    int total_before;
    int total;
    int lost;
    int unsigned status;
    longint pgood_clocks;
    real worst_v;
    bit ok;
    tb_program(op, slews[i]);
    ag_mode(TOB);
    ag_commit();
    tb_load(31.0, 0.0);
    ag_event_count(total_before, lost);
    ag_enable(1'b1);
    worst_v = 0.0;
    ref_follow(longint'(1000.0 * 1000.0 / slews[i] * ClockMhz), worst_v);
    tb_wait_pgood(200_000, pgood_clocks, ok);
    ref_follow(longint'(20.0 * ClockMhz), worst_v);
    ag_event_count(total, lost);
    ref_print_events("tob_soft_start", total_before);
    ag_reg_read(ag_reg("STATUS"), status);
    $display("tob_soft_start: SEQ_SS_SLEW %0d: %0d events, power good %0d, largest |v - vref| %0.2f mV",
             slews[i], total - total_before, ok, 1000.0 * worst_v);
    tb_check(total == total_before, $sformatf("%0d events during a soft start at %0d uV/us",
                                              total - total_before, slews[i]));
    tb_check(ok, $sformatf("no power good at %0d uV/us", slews[i]));
    tb_expect_no_fault($sformatf("soft start at %0d uV/us", slews[i]));
  end
endtask

task automatic test_tob_ramp_lag_quiet();
  real slews[3] = '{65.535, 30.0, 2.0};
  real linear_v[3];
  tb_op_t op;
  tb_watchdog(6_000_000);
  op = tb_op_default();
  tb_vadc_config(RefNoiseLsb, 0.0, 0, 0.0, 0.0);
  tob_start(op, LINEAR);
  ag_reg_write(ag_reg("PROT_OVUV"), (tb_code_of(800.0) << 16) | tb_code_of(RefOvMv));
  ag_commit();
  tob_load_slow(36.0);
  foreach (slews[i]) ref_ramps(slews[i], linear_v[i]);
  ag_mode(TOB);
  ag_commit();
  tb_wait_us(20.0);
  foreach (slews[i]) begin
    int total_before;
    int total;
    int lost;
    real worst_v;
    ag_event_count(total_before, lost);
    ref_ramps(slews[i], worst_v);
    ag_event_count(total, lost);
    ref_print_events("tob_ramp_lag_quiet", total_before);
    $display("tob_ramp_lag_quiet: %0.3f mV/us: %0d events, largest |v - vref| %0.2f mV in TOB and %0.2f mV in LINEAR",
             slews[i], total - total_before, 1000.0 * worst_v, 1000.0 * linear_v[i]);
    tb_check(total == total_before, $sformatf("%0d events on ramps at %0.3f mV/us",
                                              total - total_before, slews[i]));
    tb_check(worst_v <= linear_v[i] + 0.005,
             $sformatf("output %0.2f mV from the reference at %0.3f mV/us against %0.2f mV in LINEAR",
                       1000.0 * worst_v, slews[i], 1000.0 * linear_v[i]));
  end
  tb_expect_no_fault("tob_ramp_lag_quiet");
endtask
