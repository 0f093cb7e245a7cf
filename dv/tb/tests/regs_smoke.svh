// Identity, reset values, read-back, byte strobes and error responses at the top.
task automatic test_regs_smoke();
  int unsigned value;
  bit slverr;
  string rw_names[4] = '{"VREF_TARGET", "PLANT_L", "PLANT_C", "PROT_HICCUP"};

  tb_watchdog(50_000);
  apb_idle_max = 3;

  ag_reg_read(ag_reg("ID"), value);
  tb_check(value == 32'h4147_5057, $sformatf("ID reads 0x%08h", value));

  // reset values
  ag_reg_read(ag_reg("CTRL"), value);
  tb_check(value == 0, $sformatf("CTRL reset 0x%08h", value));
  ag_reg_read(ag_reg("VREF_TARGET"), value);
  tb_check(value == 1000, $sformatf("VREF_TARGET reset %0d", value));
  ag_reg_read(ag_reg("PHASES"), value);
  tb_check(value == 32'h0108, $sformatf("PHASES reset 0x%08h", value));
  ag_reg_read(ag_reg("DPWM_PERIOD"), value);
  tb_check(value == 333, $sformatf("DPWM_PERIOD reset %0d", value));
  ag_reg_read(ag_reg("DPWM_DEAD"), value);
  tb_check(value == 32'h0404, $sformatf("DPWM_DEAD reset 0x%08h", value));
  ag_reg_read(ag_reg("DPWM_MINTIME"), value);
  tb_check(value == 32'h1_0a0a, $sformatf("DPWM_MINTIME reset 0x%08h", value));
  ag_reg_read(ag_reg("STATUS"), value);
  tb_check(value[StatusRun] == 1'b0 && value[StatusKill] == 1'b0,
           $sformatf("STATUS after reset 0x%08h", value));

  // read-back
  foreach (rw_names[i]) begin
    int unsigned pattern;
    pattern = $urandom_range(16'hffff, 1);
    ag_reg_write(ag_reg(rw_names[i]), pattern);
    ag_reg_read(ag_reg(rw_names[i]), value);
    if (rw_names[i] == "VREF_TARGET") pattern &= 32'h7ff;
    tb_check(value == pattern, $sformatf("%s reads 0x%08h after 0x%08h", rw_names[i], value,
                                         pattern));
  end

  // byte strobes
  ag_reg_write(ag_reg("PLANT_L"), 32'h0000_1234);
  ag_apb_access(1'b1, ag_reg("PLANT_L"), 32'h0000_5678, 4'b0001, value, slverr);
  ag_reg_read(ag_reg("PLANT_L"), value);
  tb_check(value == 32'h0000_1278, $sformatf("PLANT_L after a low-byte write 0x%08h", value));
  ag_reg_write(ag_reg("PLANT_L"), 120);

  // errors
  ag_apb_read(12'h03c, value, slverr);
  tb_check(slverr, "no PSLVERR on an unmapped read");
  ag_apb_write(12'h11c, 0, slverr);
  tb_check(slverr, "no PSLVERR on a reserved write");
  ag_apb_write(12'h224, 0, slverr);
  tb_check(slverr, "no PSLVERR on a write to a reserved word of the event range");
  ag_apb_write(ag_reg("ID"), 0, slverr);
  tb_check(slverr, "no PSLVERR on a write to ID");
  ag_reg_read(ag_reg("ID"), value);
  tb_check(value == 32'h4147_5057, "ID changed by a write");
  $display("registers: %0d transfers, %0d error responses", apb_transfers, apb_slverrs);
endtask
