// Single current outliers must neither trip OC nor drop the summed current's
// valid bit.

localparam real OutlierRate = 1e-3;
localparam int OutlierLsb = 600;  // lands on the top code, far above the OC limit

int     mdl_isum_beats = 0;
int     mdl_isum_bad = 0;
int     mdl_isum_excused = 0;
int     mdl_iph_suspects = 0;
bit     mdl_isum_watch = 1'b0;
int     mdl_iph_bad_run[NumPhases];
longint mdl_iph_bad_cycle[NumPhases];

initial for (int k = 0; k < NumPhases; k++) mdl_iph_bad_run[k] = 0;

// A phase with two suspect verdicts in a row may drop the valid bit (its age
// passes ISUM_AGE), so such beats are excused for two voltage periods.
always @(posedge clk) begin
  for (int k = 0; k < NumPhases; k++) begin
    if (u_dut.iph[k].beat === 1'b1) begin
      if (u_dut.iph[k].ok === 1'b1) mdl_iph_bad_run[k] = 0;
      else begin
        mdl_iph_bad_run[k]++;
        if (mdl_isum_watch) mdl_iph_suspects++;
        if (mdl_iph_bad_run[k] >= 2) mdl_iph_bad_cycle[k] = mdl_cycle;
      end
    end
  end
  if (mdl_isum_watch && u_dut.isum.beat === 1'b1) begin
    bit excused;
    excused = 1'b0;
    for (int k = 0; k < NumPhases; k++)
      if (mdl_iph_bad_run[k] >= 2 || mdl_cycle - mdl_iph_bad_cycle[k] < 32) excused = 1'b1;
    mdl_isum_beats++;
    if (u_dut.isum.ok !== 1'b1) begin
      if (excused) mdl_isum_excused++;
      else begin
        mdl_isum_bad++;
        if (mdl_isum_bad <= 5)
          $error("summed current invalid at cycle %0d with no phase suspect twice in a row",
                 mdl_cycle);
      end
    end
  end
end

task automatic mdl_outlier_setup(input tb_op_t op);
  mdl_start(op);
  for (int k = 0; k < NumPhases; k++) begin
    mdl_iph_bad_cycle[k] = -1000;
    mdl_iadc_set(k, 1.0, OutlierRate, OutlierLsb, 0);
  end
endtask

task automatic test_oc_outliers();
  tb_op_t op;
  int unsigned faults;
  int unsigned status;
  longint outliers_before;
  int kills_before;
  int presets_before;

  tb_watchdog(1_500_000);
  op = tb_op_default();
  op.load_share = 0.6;
  mdl_outlier_setup(op);
  outliers_before = tb_adc_outliers();
  kills_before = mdl_kill_count;
  presets_before = mdl_preset_count;
  mdl_over_count = 0;
  mdl_busy_wait(mdl_us(1000.0));

  ag_reg_read(ag_reg("FAULT_STATUS"), faults);
  ag_reg_read(ag_reg("STATUS"), status);
  $display("outliers: %0d injected, %0d over pulses, FAULT_STATUS 0x%08h, STATUS 0x%08h",
           tb_adc_outliers() - outliers_before, mdl_over_count, faults, status);
  tb_check(tb_adc_outliers() - outliers_before > 100, "too few outliers injected");
  tb_check(mdl_over_count == 0, "a single outlier gave an over pulse");
  tb_check(faults == 0, "fault raised by single outliers");
  tb_check(mdl_kill_count == kills_before, "kill raised by single outliers");
  tb_check(mdl_preset_count == presets_before, "soft start redone during the outliers");
  tb_check(status[StatusPgood] && status[StatusRun], "power good lost during the outliers");
endtask

task automatic test_isum_single_reject();
  tb_op_t op;
  longint outliers_before;

  tb_watchdog(1_200_000);
  op = tb_op_default();
  op.load_share = 0.4;
  mdl_outlier_setup(op);
  outliers_before = tb_adc_outliers();
  mdl_isum_watch = 1'b1;
  mdl_busy_wait(mdl_us(800.0));
  mdl_isum_watch = 1'b0;
  $display("summed current: %0d beats, %0d suspect phase verdicts, %0d invalid beats excused, %0d not",
           mdl_isum_beats, mdl_iph_suspects, mdl_isum_excused, mdl_isum_bad);
  tb_check(mdl_iph_suspects > 50, "too few rejected phase samples");
  tb_check(mdl_isum_bad == 0, "summed current dropped its valid bit on single rejects");
  tb_expect_no_fault("single current rejects");
endtask
