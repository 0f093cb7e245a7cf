// Seeded random bus traffic on a running regulator: reads of every mapped
// register, read-back of plain registers with byte strobes, unmapped and
// reserved addresses, random idle cycles, and a reset in the middle.

typedef struct {
  string       name;
  int unsigned mask;   // bits that read back as written
  int unsigned reset;  // read value after reset
  bit          signed24;
} mdl_plain_reg_t;

function automatic int unsigned mdl_unmapped_addr();
  case ($urandom_range(3, 0))
    0: return 12'h03C;
    1: return 12'h11C;
    2: return 12'h13C + 4 * $urandom_range(48, 0);
    default:
    if ($urandom_range(1, 0)) return 12'h224 + 4 * $urandom_range(2, 0);
    else return 12'h25C + 4 * $urandom_range(871, 0);
  endcase
endfunction

task automatic mdl_random_round(input int transfers, inout int unsigned model[string],
                                input mdl_plain_reg_t plain[], input string mapped[],
                                inout int errors_expected, inout int errors_seen);
  for (int n = 0; n < transfers; n++) begin
    int unsigned value;
    bit slverr;
    int pick;
    apb_idle_max = $urandom_range(6, 0);
    pick = $urandom_range(99, 0);
    if (pick < 15) begin
      int unsigned addr;
      addr = mdl_unmapped_addr();
      if ($urandom_range(1, 0)) ag_apb_write(addr, $urandom(), slverr);
      else ag_apb_read(addr, value, slverr);
      if (apb_aborted) continue;
      errors_expected++;
      if (slverr) errors_seen++;
      else tb_fail($sformatf("no PSLVERR at unmapped 0x%03h", addr));
    end else if (pick < 55) begin
      string name;
      name = mapped[$urandom_range(mapped.size() - 1, 0)];
      ag_apb_read(ag_reg(name), value, slverr);
      if (!apb_aborted) tb_check(!slverr, $sformatf("PSLVERR on a read of %s", name));
    end else begin
      mdl_plain_reg_t entry;
      int unsigned data;
      int unsigned expected;
      logic [3:0] strobes;
      int unsigned rdata;
      int resets_seen;
      entry = plain[$urandom_range(plain.size() - 1, 0)];
      data = $urandom();
      strobes = $urandom_range(15, 1);
      resets_seen = reset_count;
      ag_apb_access(1'b1, ag_reg(entry.name), data, strobes, rdata, slverr);
      if (apb_aborted) continue;
      tb_check(!slverr, $sformatf("PSLVERR on a write of %s", entry.name));
      for (int b = 0; b < 4; b++)
        if (strobes[b]) model[entry.name][8*b +: 8] = data[8*b +: 8];
      model[entry.name] &= entry.mask;
      ag_apb_read(ag_reg(entry.name), value, slverr);
      // A reset between the write and the read returns the register to its reset value
      if (apb_aborted || reset_count != resets_seen) continue;
      expected = model[entry.name];
      if (entry.signed24) expected = {{8{expected[23]}}, expected[23:0]};
      tb_check(value == expected && !slverr,
               $sformatf("%s read 0x%08h after a write of 0x%08h with strobes %b, expected 0x%08h",
                         entry.name, value, data, strobes, expected));
    end
  end
endtask

task automatic test_random_traffic();
  tb_op_t op;
  mdl_plain_reg_t plain[];
  string mapped[];
  int unsigned model[string];
  int errors_expected;
  int errors_seen;
  int resets_before;
  int unsigned value;

  tb_watchdog(1_200_000);
  plain = new[9];
  plain[0] = '{"IRQ_ENABLE", 32'h0000_003f, 32'h0, 1'b0};
  plain[1] = '{"VREF_SLEW", 32'h0000_ffff, 32'd1000, 1'b0};
  for (int i = 0; i < 7; i++) begin
    string names[7] = '{"COEF1_B0", "COEF1_B1", "COEF1_B2", "COEF1_B3", "COEF1_A1", "COEF1_A2",
                        "COEF1_A3"};
    plain[2 + i] = '{names[i], 32'h00ff_ffff, 32'h0, 1'b1};
  end
  mapped = '{"ID", "CTRL", "COMMIT", "STATUS", "IRQ_STATUS", "IRQ_ENABLE", "FAULT_STATUS",
             "FAULT_FIRST", "VREF_TARGET", "VREF_SLEW", "VREF_NOW", "TELEM_V", "TELEM_I",
             "TELEM_DUTY", "MODE", "PHASES", "PLANT_L", "PLANT_C", "PLANT_ESR", "PLANT_VIN",
             "DPWM_PERIOD", "DPWM_DEAD", "DPWM_MINTIME", "COMP_CFG", "COMP_DUTY_LIM",
             "PM_ROTATE", "PM_BALANCE", "PM_SHED_THRESH", "PM_DWELL", "PM_HANDOVER",
             "SEQ_SS_SLEW", "PROT_OC", "PROT_OVUV", "PROT_RESP", "PROT_HICCUP",
             "SENSE_V_RANGE", "SENSE_I_RANGE", "SENSE_VIN_RANGE", "SENSE_STUCK",
             "SENSE_STUCK_VIN", "SENSE_TIMEOUT", "SENSE_HAMPEL_V", "SENSE_HAMPEL_I",
             "SENSE_HAMPEL_VIN", "SENSE_PERSIST", "SENSE_ISUM_AGE", "COEF0_B0", "COEF0_A3",
             "COEF1_B0", "COEF1_A3"};

  op = tb_op_default();
  op.load_share = 0.4;
  mdl_start(op);

  // the running bank is left alone, the inactive one starts known
  for (int i = 2; i < 9; i++) begin
    ag_reg_write(ag_reg(plain[i].name), 0);
    model[plain[i].name] = 0;
  end
  ag_reg_read(ag_reg("IRQ_ENABLE"), value);
  model["IRQ_ENABLE"] = value;
  ag_reg_read(ag_reg("VREF_SLEW"), value);
  model["VREF_SLEW"] = value;

  errors_expected = 0;
  errors_seen = 0;
  mdl_random_round(600, model, plain, mapped, errors_expected, errors_seen);
  tb_expect_no_fault("random traffic");

  // reset lands somewhere in further traffic
  resets_before = reset_count;
  fork
    begin
      while (reset_count == resets_before)
        mdl_random_round(1, model, plain, mapped, errors_expected, errors_seen);
    end
    begin
      tb_wait_clocks($urandom_range(3000, 100));
      tb_reset($urandom_range(5, 1));
    end
  join
  foreach (plain[i]) model[plain[i].name] = plain[i].reset;
  for (int i = 0; i < 2; i++) begin
    ag_reg_read(ag_reg(plain[i].name), value);
    tb_check(value == plain[i].reset, $sformatf("%s 0x%08h after reset", plain[i].name, value));
  end
  for (int i = 2; i < 9; i++) begin
    ag_reg_write(ag_reg(plain[i].name), 0);
    model[plain[i].name] = 0;
  end

  mdl_random_round(400, model, plain, mapped, errors_expected, errors_seen);
  apb_idle_max = 2;
  $display("random traffic: %0d transfers, %0d error responses expected, %0d seen",
           apb_transfers, errors_expected, errors_seen);
  tb_check(apb_slverrs == errors_seen, $sformatf("%0d PSLVERR in all, %0d expected",
                                                  apb_slverrs, errors_seen));
endtask
