// One cut makes an OC fault here, so the first over-limit pair outside
// blanking is the triggering one. The offset keeps the codes inside the range
// window, so no sensor fault can come first.
task automatic test_kill_bound_oc();
  localparam int OffsetCode = 460;
  tb_op_t op;
  int unsigned faults;

  tb_watchdog(600_000);
  op = tb_op_default();
  op.load_share = 0.3;
  watch_period = tb_period_ticks(op.fsw_khz);
  mdl_start(op);
  ag_reg_write(ag_reg("PROT_OC"), (1 << 16) | watch_oc_limit);
  ag_commit();
  mdl_busy_wait(mdl_us(3.0) + $urandom_range(333, 0));

  watch_clear_pairs();
  watch_arm_oc = 1'b1;
  mdl_iadc_set(2, 1.0, 0.0, 0, OffsetCode);
  watch_check_kill("OC", NumPhases, watch_first_pair);
  ag_reg_read(ag_reg("FAULT_STATUS"), faults);
  $display("OC: FAULT_STATUS 0x%08h, %0d over-limit pairs on phase 2", faults, watch_over_pairs[2]);
  tb_check(faults[FaultClassOc] && faults[8+2], $sformatf("FAULT_STATUS 0x%08h after OC on phase 2",
                                                          faults));
  mdl_expect_first(FaultClassOc, 2);
  watch_disarm();
  mdl_iadc_set(2, 1.0, 0.0, 0, 0);
endtask

// A slow reference ramp past a moved threshold. The first sample past it is
// valid, because the ramp moves well under one LSB a sample.
task automatic kill_bound_voltage(input bit over);
  tb_op_t op;
  int unsigned faults;
  int unsigned status;

  tb_watchdog(600_000);
  op = tb_op_default();
  watch_period = tb_period_ticks(op.fsw_khz);
  mdl_start(op);
  if (over) mdl_prot_ovuv(2040, 1600);
  else mdl_prot_ovuv(2400, 1960);
  mdl_busy_wait(mdl_us(3.0));
  ag_reg_read(ag_reg("STATUS"), status);
  tb_check(status[StatusPgood], "no power good before the ramp");

  watch_v_level = over ? 2040 : 1960;
  watch_v_dir = over ? 1 : -1;
  watch_v_cross = -1;
  watch_arm_v = 1'b1;
  ag_vref_ramp(over ? 1040 : 960, 10.0);
  watch_check_kill(over ? "OV" : "UV", NumPhases);
  ag_reg_read(ag_reg("FAULT_STATUS"), faults);
  tb_check(faults[4:0] == (over ? 5'b00010 : 5'b00100),
           $sformatf("FAULT_STATUS 0x%08h after %s", faults, over ? "OV" : "UV"));
  mdl_expect_first(over ? FaultClassOv : FaultClassUv, ChannelVout);
  watch_v_dir = 0;
  watch_disarm();
endtask

task automatic test_kill_bound_ov();
  kill_bound_voltage(1'b1);
endtask

task automatic test_kill_bound_uv();
  kill_bound_voltage(1'b0);
endtask
