// COMMIT GRID
// Every phase count committed at each switching frequency while disabled, then
// a commit in every mode while regulating.
task automatic test_cover_commit();
  localparam int FrequenciesKhz[3] = '{2000, 1000, 500};
  localparam int Modes[4] = '{LINEAR_SHED, TOB, TOB_ADAPTIVE, LINEAR};
  tb_op_t op;
  longint pgood_clocks;
  int unsigned value;

  tb_watchdog(1_500_000);
  foreach (FrequenciesKhz[f]) begin
    for (int phases = 1; phases <= NumPhases; phases++) begin
      ag_phases(phases);
      ag_reg_write(ag_reg("DPWM_PERIOD"), tb_period_ticks(FrequenciesKhz[f]));
      ag_commit();
      ag_reg_read(ag_reg("PHASES"), value);
      tb_check(value[3:0] == phases, $sformatf("PHASES.COUNT %0d after committing %0d",
                                               value[3:0], phases));
      ag_reg_read(ag_reg("DPWM_PERIOD"), value);
      tb_check(value == tb_period_ticks(FrequenciesKhz[f]),
               $sformatf("DPWM_PERIOD %0d at %0d kHz", value, FrequenciesKhz[f]));
    end
  end

  // modes while running
  op = tb_op_default();
  tb_start(op, tb_soft_slew(op), pgood_clocks);
  tb_wait_us(20.0);
  foreach (Modes[m]) begin
    ag_mode(Modes[m]);
    ag_commit();
    tb_wait_us(10.0);
  end
  $display("cover_commit: %0d phase counts at %0d frequencies, %0d modes while running, output %0.4f V",
           NumPhases, 3, 4, tb_vout());
  tb_check(tb_vout() > 0.98 && tb_vout() < 1.02, "output outside 2% after the commits");
  tb_expect_no_fault("cover_commit");
endtask
