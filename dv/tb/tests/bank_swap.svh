// Coefficient bank swaps under load. The compensator checker follows every
// update bit by bit, so a lost history or a swap inside an update shows there.
task automatic test_bank_swap();
  tb_op_t op;
  int coef[7];
  int rate;
  int unsigned status;

  tb_watchdog(900_000);
  op = tb_op_default();
  op.load_share = 0.6;
  mdl_start(op);
  tb_vadc_config(2.0, 0.0, 0, 0.0, 0.0);
  if (tb_coef_lookup(op.phases, op.fsw_khz, op.vin_mv, op.vout_mv, rate, coef) != 0) begin
    tb_fail("no coefficients for the default plant");
    return;
  end

  for (int round = 0; round < 4; round++) begin
    int bank;
    int base;
    int swaps_seen;
    longint applied;
    bank = (round + 1) % 2;

    // the inactive bank gets a gain of 3/4 or the original set back
    base = ag_reg(bank ? "COEF1_B0" : "COEF0_B0");
    for (int i = 0; i < 7; i++) begin
      int value;
      value = (coef[i] <<< 8) >>> 8;  // the case file may hold 24-bit codes
      if (i < 4 && bank == 1) value = value * 3 / 4;
      ag_reg_write(base + 4 * i, value & 32'h00ff_ffff);
    end
    mdl_busy_wait(mdl_us(5.0));

    tb_track_start(op.vout_mv / 1000.0, 0.01 * op.vout_mv / 1000.0);
    swaps_seen = mdl_bank_changes;
    ag_reg_write(ag_reg("COMP_CFG"), (bank << 8) | (rate & 7));
    ag_commit();
    applied = mdl_last_commit;
    mdl_busy_wait(mdl_us(30.0));
    swaps_seen = mdl_bank_changes - swaps_seen;
    ag_reg_read(ag_reg("STATUS"), status);
    $display("swap to bank %0d at cycle %0d: deviation peak %0.2f mV, duty moved %0d LSB across it",
             bank, applied, 1000.0 * tb_track_peak(), mdl_duty_across(applied));
    tb_check(status[26] == bank[0], $sformatf("STATUS BANK %0d, expected %0d", status[26], bank));
    tb_check(u_dut.comp_bank === bank[0], "compensator still on the old bank");
    tb_check(swaps_seen == 1, $sformatf("bank output changed %0d times", swaps_seen));
    tb_check(tb_track_inside() && tb_track_peak() < 0.01 && tb_track_peak() > -0.01,
             "output left the 1% band at a swap");
    mdl_busy_wait(mdl_us(10.0));
  end
  tb_check(mdl_comp_mismatches() == 0, "compensator checker mismatches");
  tb_check(u_dut.u_comp_check.compared > 100, "too few compensator updates checked");
  tb_expect_no_fault("bank swaps");
endtask
