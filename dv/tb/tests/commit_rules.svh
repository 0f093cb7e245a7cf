// Commit timing while disabled and while running, and mode changes without a
// duty bump.

// Cycle stamps come from the monitor, which samples every signal at the same
// edge. A commit that is not seen within the limit returns -1.
task automatic mdl_wait_commit(input longint limit, output longint written,
                               output longint applied);
  longint start;
  @(negedge clk);  // the monitor has taken the completing edge
  written = mdl_commit_write;
  start = mdl_cycle;
  while (mdl_last_commit <= written && mdl_cycle - start < limit) @(posedge clk);
  repeat (2) @(posedge clk);
  applied = mdl_last_commit > written ? mdl_last_commit : -1;
endtask

task automatic test_commit_disabled();
  longint done;
  longint seen;
  int unsigned value;

  tb_watchdog(50_000);
  ag_reg_write(ag_reg("PHASES"), (1 << 8) | 5);
  ag_reg_write(ag_reg("MODE"), LINEAR_SHED);
  repeat (20) @(posedge clk);
  tb_check(u_dut.cfg_core.phases == 4'd8, "shadow PHASES reached the units before a commit");
  tb_check(u_dut.cfg_core.mode == ModeLinear, "shadow MODE reached the units before a commit");

  ag_reg_write(ag_reg("COMMIT"), 1);
  mdl_wait_commit(8, done, seen);
  if (seen < 0) begin
    tb_fail("no commit pulse within 8 cycles of a commit while disabled");
  end else begin
    $display("commit while disabled: write done at cycle %0d, commit pulse in cycle %0d, new record from cycle %0d",
             done, seen, mdl_cfg_change);
    // The write is taken at the edge ending cycle W and the commit at the next
    // edge, so the new record is seen in cycle W + 2.
    tb_check(mdl_cfg_change - done <= 2,
             $sformatf("commit while disabled reached the units after %0d cycles",
                       mdl_cfg_change - done));
  end
  tb_check(u_dut.cfg_core.phases == 4'd5, "PHASES not committed");
  tb_check(u_dut.cfg_core.mode == ModeLinearShed, "MODE not committed");
  ag_reg_read(ag_reg("COMMIT"), value);
  tb_check(value[0] == 1'b0, "commit still pending while disabled");
  ag_reg_read(ag_reg("STATUS"), value);
  tb_check(value[25:24] == 2'(LINEAR_SHED), $sformatf("STATUS MODE %0d", value[25:24]));
  tb_check(value[2] == 1'b0, "STATUS COMMIT_PENDING high after the commit");
endtask

task automatic test_commit_enabled();
  tb_op_t op;
  longint done;
  longint applied;
  longint wraps_between;
  int unsigned value;
  bit pending_seen;

  tb_watchdog(600_000);
  op = tb_op_default();
  op.fsw_khz = 500;  // a long master cycle leaves time to see the pending bit
  op.load_share = 0.3;
  mdl_start(op);

  for (int round = 0; round < 4; round++) begin
    int count;
    count = round[0] ? 8 : 6;
    ag_phases(count);
    repeat ($urandom_range(700, 1)) @(posedge clk);
    tb_check(int'(u_dut.cfg_core.phases) == (round[0] ? 6 : 8), "shadow reached the units early");

    ag_reg_write(ag_reg("COMMIT"), 1);
    mdl_wait_commit(4000, done, applied);
    wraps_between = mdl_wraps_at_commit - mdl_wraps_at_write - 1;
    if (applied < 0) begin
      tb_fail($sformatf("round %0d: no commit within 2000 cycles", round));
      continue;
    end
    $display("round %0d: commit written at cycle %0d, applied at cycle %0d, last wrap at %0d, %0d wraps skipped",
             round, done, applied, mdl_commit_wrap, wraps_between);
    tb_check(applied - mdl_commit_wrap <= 1,
             $sformatf("round %0d: commit applied %0d cycles after a wrap", round,
                       applied - mdl_commit_wrap));
    tb_check(wraps_between <= 0, $sformatf("round %0d: commit waited past %0d wraps", round,
                                           wraps_between));
    repeat (4) @(posedge clk);
    tb_check(int'(u_dut.cfg_core.phases) == count, "PHASES not committed");
    ag_reg_read(ag_reg("IRQ_STATUS"), value);
    tb_check(value[2], "IRQ_STATUS COMMIT applied not set");
    ag_reg_write(ag_reg("IRQ_STATUS"), 32'h4);
    mdl_busy_wait(mdl_us(100.0));
  end

  // pending bit seen through the bus before the wrap
  ag_reg_write(ag_reg("VREF_SLEW"), 1000);
  @(posedge clk iff u_dut.wrap === 1'b1);
  repeat (20) @(posedge clk);
  ag_reg_write(ag_reg("COMMIT"), 1);
  ag_reg_read(ag_reg("COMMIT"), value);
  pending_seen = value[0];
  ag_reg_read(ag_reg("STATUS"), value);
  tb_check(pending_seen && value[2], "pending bit not seen between a commit and its wrap");
  tb_expect_no_fault("enabled commits");
endtask

// LINEAR to LINEAR_SHED and back at a boundary: the duty across the commit
// moves by no more than the loop's own largest update step just before it.
task automatic test_mode_bump();
  tb_op_t op;
  int modes[2] = '{LINEAR_SHED, LINEAR};

  tb_watchdog(700_000);
  op = tb_op_default();
  op.load_share = 0.5;
  mdl_start(op);
  tb_vadc_config(2.0, 0.0, 0, 0.0, 0.0);
  mdl_busy_wait(mdl_us(30.0));

  for (int round = 0; round < 6; round++) begin
    longint applied;
    int presets;
    int step;
    int across;
    mdl_busy_wait(mdl_us(5.0 + $urandom_range(300, 0) / 100.0));
    presets = mdl_preset_count;
    ag_mode(modes[round % 2]);
    ag_commit();
    applied = mdl_last_commit;
    mdl_busy_wait(mdl_us(5.0));
    step = mdl_duty_step_max(applied - 20_000, applied - 1);
    across = mdl_duty_across(applied);
    $display("mode %0d at cycle %0d: duty moved %0d LSB across the boundary, largest loop step before %0d",
             modes[round % 2], applied, across, step);
    tb_check(across >= 0, "no compensator update around the mode change");
    tb_check(across <= step + 1, "duty bump at the mode change");
    tb_check(mdl_preset_count == presets, "compensator preset at a mode change");
    tb_check(u_dut.cfg_core.mode == mode_e'(modes[round % 2]), "mode not committed");
  end
  tb_check(mdl_comp_mismatches() == 0, "compensator checker mismatches");
  tb_expect_no_fault("mode changes");
endtask
