// RESET VALUES
task automatic test_reset_values();
  logic [31:0] data;
  logic [31:0] expected;
  wait_ready();
  for (int i = 0; i < num_regs; i++) begin
    expected = read_view(i, reg_reset[i]);
    if (reg_kind[i] == KindWo) expected = '0;
    read_reg(12'(reg_offset[i]), data);
    // the capture RAM is not cleared by reset, see apb_cap_wait
    if (reg_kind[i] == KindRam) continue;
    check_word(data, expected, {"reset value of ", reg_name[i]});
  end
  check_cfg("after reset");
  check(dut.enable === 1'b0, "enable_o high after reset");
  check(dut.vref_target_mv === 11'(apb_hdr_field_get("VREF_TARGET.MV", model[offset_of(
        "VREF_TARGET")])), "vref_target_o after reset");
  check(irq === 1'b0, "irq_o high after reset");
  expect_none(commit_cycles, "commit_o after reset");
endtask

// READ-WRITE MASKS
task automatic test_rw_masks();
  logic [31:0] data;
  wait_ready();
  for (int i = 0; i < num_regs; i++) begin
    if (!plain_rw(i)) continue;

    // walking one, then all ones and all zeros
    for (int b = 0; b < 32; b++) begin
      write_model(i, 32'b1 << b);
      expect_reg(12'(reg_offset[i]), read_view(i, model[reg_offset[i]]),
                 $sformatf("%s walking bit %0d", reg_name[i], b));
    end
    write_model(i, '1);
    expect_reg(12'(reg_offset[i]), read_view(i, model[reg_offset[i]]), {reg_name[i], " ones"});
    write_model(i, '0);
    expect_reg(12'(reg_offset[i]), read_view(i, model[reg_offset[i]]), {reg_name[i], " zeros"});

    // every byte strobe pattern, from a random start
    write_model(i, rand32());
    for (int strb = 0; strb < 16; strb++) begin
      write_model(i, rand32(), 4'(strb));
      expect_reg(12'(reg_offset[i]), read_view(i, model[reg_offset[i]]),
                 $sformatf("%s strobes %04b", reg_name[i], strb[3:0]));
    end

    // leave the block disabled so the coefficient banks stay writable
    if (reg_name[i] == "CTRL") write_model(i, '0);
  end
  check_all_rw("after the mask walk");
endtask

// READ-ONLY WRITES
task automatic test_ro_writes();
  logic [31:0] first_read;
  logic [31:0] second_read;
  wait_ready();
  randomize_shadows();
  for (int i = 0; i < num_regs; i++) begin
    // capture RAM words are refused without a read, which would move CAP_INDEX
    if (reg_kind[i] == KindRam) begin
      write_reg(12'(reg_offset[i]), rand32(), 4'hF, 1'b1);
      write_reg(12'(reg_offset[i]), rand32(), 4'h0, 1'b1);
      continue;
    end
    if (reg_kind[i] != KindRo) continue;
    read_reg(12'(reg_offset[i]), first_read);
    write_reg(12'(reg_offset[i]), ~first_read, 4'hF, 1'b1);
    write_reg(12'(reg_offset[i]), rand32(), 4'h0, 1'b1);
    read_reg(12'(reg_offset[i]), second_read);
    check_word(second_read, first_read, {reg_name[i], " after a refused write"});
  end

  // write-only and command registers read back zero without error
  expect_reg(12'(offset_of("FAULT_CLEAR")), '0, "FAULT_CLEAR read");
  expect_reg(12'(offset_of("PEST_CTRL")), '0, "PEST_CTRL read");
  expect_reg(12'(offset_of("CAP_CMD")), '0, "CAP_CMD read");
  write_reg(12'(offset_of("COMMIT")), 32'hFFFF_FFFE);
  idle(2);
  expect_reg(12'(offset_of("COMMIT")), '0, "COMMIT after a write of zero to bit 0");
  expect_none(commit_cycles, "commit_o after COMMIT writes of zero");
  check_all_rw("after the read-only writes");
endtask

// UNMAPPED AND RESERVED ADDRESSES
task automatic test_unmapped();
  logic [31:0] data;
  int          hits = 0;
  wait_ready();
  for (int word = 0; word < 1024; word++) begin
    if (index_of(word * 4) >= 0) continue;
    hits++;
    read_reg(12'(word * 4), data, 1'b1);
    check_word(data, '0, $sformatf("PRDATA of the refused read at %03h", word * 4));
    write_reg(12'(word * 4), rand32(), 4'(rand32()), 1'b1);
  end
  check(hits > 900, $sformatf("only %0d unmapped words tried", hits));

  // paddr[1:0] selects nothing
  for (int low = 1; low < 4; low++) begin
    expect_reg(12'(offset_of("ID") + low), reg_reset[index_of(offset_of("ID"))], "ID, unaligned");
  end
  write_model(index_of(offset_of("PLANT_L")), 32'h0000_1357);
  write_reg(12'(offset_of("PLANT_C") + 2), 32'h0000_2468);
  model[offset_of("PLANT_C")] = 32'h0000_2468;
  check_all_rw("after the unmapped accesses");
endtask

// BACK-TO-BACK TRAFFIC
// Random reads and writes with and without idle cycles, against the model.
task automatic test_back_to_back();
  logic [31:0] data;
  logic        err;
  int          i;
  int          addr;
  bit          write;
  logic [3:0]  strb;
  logic [31:0] wdata;
  int unsigned back_to_back = 0;
  wait_ready();
  for (int n = 0; n < 3000; n++) begin
    if (rand_below(10) == 0) begin
      addr = 4 * rand_below(1024);
    end else begin
      addr = reg_offset[rand_below(num_regs)];
    end
    i     = index_of(addr);
    write = rand_below(2) == 1;
    strb  = 4'(rand32());
    wdata = rand32();

    // keep the block disabled and no commit requested
    if (i >= 0 && reg_kind[i] inside {KindCommit, KindWo}) write = 1'b0;
    if (i >= 0 && reg_name[i] == "CTRL") wdata[0] = 1'b0;

    xfer(write, 12'(addr), wdata, strb, data, err);
    if (i < 0) begin
      check(err === 1'b1, $sformatf("no PSLVERR at unmapped %03h", addr));
    end else if (write) begin
      check(err === (reg_kind[i] inside {KindRo, KindRam}),
            $sformatf("PSLVERR %b on write to %s", err, reg_name[i]));
      if (plain_rw(i)) begin
        model[addr] = (model[addr] & ~(strobe_mask(strb) & reg_mask[i]))
                    | (wdata & strobe_mask(strb) & reg_mask[i]);
      end
    end else begin
      check(err === 1'b0, $sformatf("PSLVERR on read of %s", reg_name[i]));
      if (plain_rw(i)) check_word(data, read_view(i, model[addr]), {"read of ", reg_name[i]});
      if (reg_name[i] == "CAP_DATA_HI") begin
        model[offset_of("CAP_INDEX")] = (model[offset_of("CAP_INDEX")] + 1) % 1024;
      end
      if (reg_name[i] == "ID") check_word(data, reg_reset[i], "read of ID");
    end

    if (rand_below(2) == 0) begin
      back_to_back++;
    end else begin
      idle(1 + rand_below(3));
    end
  end
  check(back_to_back > 1000, "too few back-to-back transfers");
  check_all_rw("after random traffic");
endtask

// COMMIT WHILE DISABLED
task automatic test_commit_disabled();
  logic [31:0] data;
  int unsigned done;
  wait_ready();
  snapshot_committed();
  randomize_shadows();
  idle(3);
  check_committed("shadow writes alone");
  clear_monitors();

  // applied at the first clock edge after the COMMIT write
  write_reg(12'(offset_of("COMMIT")), 32'h1);
  done = last_done;
  read_reg(12'(offset_of("COMMIT")), data);
  check_word(data, 32'h1, "COMMIT read right behind the request");
  idle(2);
  expect_cycles(commit_cycles, {done + 2}, "commit_o");
  expect_cycles(cfg_change_cycles, {done + 2}, "configuration change");
  snapshot_committed();
  check_committed("after the commit");
  expect_reg(12'(offset_of("COMMIT")), '0, "COMMIT after the apply");
  read_reg(12'(offset_of("STATUS")), data);
  check(apb_hdr_field_get("STATUS.COMMIT_PENDING", data) == 0, "STATUS.COMMIT_PENDING stays set");
  check(apb_hdr_field_get("STATUS.MODE", data) == fld("MODE.MODE"), "STATUS.MODE is not the committed mode");
  read_reg(12'(offset_of("IRQ_STATUS")), data);
  check(apb_hdr_field_get("IRQ.COMMIT", data) == 1, "IRQ_STATUS.COMMIT not set");

  // a request needs bit 0 and its byte strobe
  clear_monitors();
  write_reg(12'(offset_of("COMMIT")), 32'h0);
  write_reg(12'(offset_of("COMMIT")), 32'h1, 4'b1110);
  idle(4);
  expect_none(commit_cycles, "commit_o without a request");

  // a second round commits again and only changes what was written
  write_model(index_of(offset_of("MODE")), fld("MODE.MODE") ^ 32'h3);
  write_reg(12'(offset_of("COMMIT")), 32'h1);
  done = last_done;
  idle(3);
  expect_cycles(commit_cycles, {done + 2}, "commit_o, second round");
  snapshot_committed();
  check_committed("second round");
endtask

// COMMIT AT A WRAP, WITH THE WRAP AND EVENT FORCED
task automatic test_commit_forced();
  logic [31:0] data;
  logic [31:0] mode_a;
  logic [31:0] mode_b;
  int unsigned wrap;
  int unsigned done;
  int          mode_index = index_of(offset_of("MODE"));
  force_commit_inputs();
  wait_ready();
  snapshot_committed();
  write_reg(12'(offset_of("CTRL")), 32'h1);

  // pending until a wrap outside an event
  randomize_shadows();
  clear_monitors();
  write_reg(12'(offset_of("COMMIT")), 32'h1);
  for (int n = 0; n < 5; n++) begin
    expect_reg(12'(offset_of("COMMIT")), 32'h1, "COMMIT pending before any wrap");
    idle(rand_below(5));
  end
  pulse_wrap(wrap, 1'b1);
  idle(3);
  expect_none(commit_cycles, "commit_o at a wrap inside an event");
  expect_reg(12'(offset_of("COMMIT")), 32'h1, "COMMIT pending after a wrap inside an event");
  check_committed("before the apply");
  pulse_wrap(wrap);
  idle(2);
  expect_cycles(commit_cycles, {wrap + 1}, "commit_o");
  expect_cycles(cfg_change_cycles, {wrap + 1}, "configuration change");
  snapshot_committed();
  check_committed("at the wrap");
  expect_reg(12'(offset_of("COMMIT")), '0, "COMMIT after the apply");

  // a second request merges, and shadow writes before the apply are taken
  clear_monitors();
  write_model(mode_index, rand32());
  write_reg(12'(offset_of("COMMIT")), 32'h1);
  write_model(index_of(offset_of("PLANT_L")), rand32());
  write_reg(12'(offset_of("COMMIT")), 32'h1);
  write_model(index_of(offset_of("PHASES")), rand32());
  idle(rand_below(4));
  pulse_wrap(wrap);
  idle(2);
  expect_cycles(commit_cycles, {wrap + 1}, "commit_o after two requests");
  snapshot_committed();
  check_committed("merged requests");
  clear_monitors();
  pulse_wrap(wrap);
  idle(2);
  expect_none(commit_cycles, "commit_o at a wrap with nothing pending");

  // a shadow write completing at the apply edge stays in the shadow
  clear_monitors();
  mode_a = fld("MODE.MODE") ^ 32'h1;
  mode_b = mode_a ^ 32'h2;
  write_model(mode_index, mode_a);
  write_reg(12'(offset_of("COMMIT")), 32'h1);
  snapshot_committed();
  access_hook = HookWrap;
  write_model(mode_index, mode_b);
  done = last_done;
  idle(2);
  expect_cycles(commit_cycles, {done + 1}, "commit_o at the edge of a shadow write");
  check_committed("shadow write at the apply edge");
  check(dut.cfg_core.mode == mode_e'(mode_a[1:0]), "the apply took the late shadow write");
  expect_reg(12'(offset_of("MODE")), mode_b, "shadow MODE after a write at the apply edge");
  expect_reg(12'(offset_of("COMMIT")), '0, "COMMIT after an apply with a late shadow write");
  write_reg(12'(offset_of("COMMIT")), 32'h1);
  pulse_wrap(wrap);
  idle(2);
  snapshot_committed();
  check_committed("late shadow write, next commit");

  // a request completing at the apply edge is served by that apply
  clear_monitors();
  write_model(index_of(offset_of("PLANT_C")), rand32());
  write_reg(12'(offset_of("COMMIT")), 32'h1);
  access_hook = HookWrap;
  write_reg(12'(offset_of("COMMIT")), 32'h1);
  done = last_done;
  idle(2);
  expect_reg(12'(offset_of("COMMIT")), '0, "COMMIT after a request at the apply edge");
  pulse_wrap(wrap);
  idle(2);
  expect_cycles(commit_cycles, {done + 1}, "commit_o with a request at the apply edge");
  snapshot_committed();
  check_committed("request at the apply edge");

  // clearing ENABLE applies a pending commit at the next clock
  clear_monitors();
  write_model(index_of(offset_of("PLANT_ESR")), rand32());
  write_reg(12'(offset_of("COMMIT")), 32'h1);
  idle(3);
  write_reg(12'(offset_of("CTRL")), 32'h0);
  done = last_done;
  idle(3);
  expect_cycles(commit_cycles, {done + 2}, "commit_o after ENABLE cleared");
  snapshot_committed();
  check_committed("after ENABLE cleared");
endtask

// COMMIT AT A WRAP OF THE RUNNING CARRIER
// Needs the modulator to produce wraps while the block is enabled.
task automatic test_commit_wrap();
  int unsigned waited = 0;
  wait_ready();
  write_reg(12'(offset_of("CTRL")), 32'h1);
  write_model(index_of(offset_of("MODE")), 32'h2);
  write_model(index_of(offset_of("PLANT_L")), 32'h0000_0096);
  clear_monitors();
  write_reg(12'(offset_of("COMMIT")), 32'h1);
  idle(1);
  while (commit_cycles.size() == 0 && waited < WrapTimeout) begin
    idle(1);
    waited++;
  end
  check(commit_cycles.size() == 1, $sformatf("no commit within %0d cycles (wraps at%s)",
                                             WrapTimeout, cycles_text(wrap_cycles)));
  if (commit_cycles.size() == 1) begin
    check(wrap_cycles.size() > 0 && wrap_cycles[$] == commit_cycles[0] - 1,
          $sformatf("commit at %0d does not follow a wrap (wraps at%s)", commit_cycles[0],
                    cycles_text(wrap_cycles)));
  end
  snapshot_committed();
  check_committed("at a carrier wrap");
  expect_reg(12'(offset_of("COMMIT")), '0, "COMMIT after the apply");
  write_reg(12'(offset_of("CTRL")), 32'h0);
endtask

// COEFFICIENT BANK LOCK
task automatic test_coef_lock();
  logic [31:0] data;
  int unsigned wrap;
  force dut.u_regs.comp_bank_i = sb_comp_bank;
  force_commit_inputs();
  wait_ready();

  // disabled: both banks take writes
  for (int i = 0; i < num_regs; i++) begin
    if (reg_kind[i] == KindCoef) write_model(i, rand32());
  end
  check_all_rw("coefficients while disabled");

  // enabled on bank 0: bank 0 refuses, bank 1 takes writes
  sb_comp_bank = 1'b0;
  write_model(index_of(offset_of("CTRL")), 32'h1);
  for (int bank = 0; bank < 2; bank++) begin
    for (int k = 0; k < 7; k++) begin
      int i = index_of(offset_of($sformatf("COEF%0d_B0", bank)) + 4 * k);
      if (bank == 0) begin
        write_reg(12'(reg_offset[i]), rand32(), 4'hF, 1'b1);
        write_reg(12'(reg_offset[i]), rand32(), 4'h0, 1'b1);
      end else begin
        write_model(i, rand32());
      end
    end
  end
  check_all_rw("bank 0 in use");

  // bank 1 committed, compensator still on bank 0: both refuse
  write_model(index_of(offset_of("COMP_CFG")), 32'h0000_0102);
  write_reg(12'(offset_of("COMMIT")), 32'h1);
  pulse_wrap(wrap);
  idle(2);
  check(dut.cfg_comp.bank === 1'b1, "bank 1 not committed");
  write_reg(12'(offset_of("COEF0_A1")), rand32(), 4'hF, 1'b1);
  write_reg(12'(offset_of("COEF1_A1")), rand32(), 4'hF, 1'b1);

  // compensator on bank 1: bank 0 is free again
  sb_comp_bank = 1'b1;
  write_model(index_of(offset_of("COEF0_A1")), rand32());
  write_reg(12'(offset_of("COEF1_A1")), rand32(), 4'hF, 1'b1);
  read_reg(12'(offset_of("STATUS")), data);
  check(apb_hdr_field_get("STATUS.BANK", data) == 1, "STATUS.BANK does not follow the compensator");
  check_all_rw("bank 1 in use");

  // disabled again: both banks writable
  write_model(index_of(offset_of("CTRL")), 32'h0);
  write_model(index_of(offset_of("COEF0_B0")), 32'h00FF_FFFF);
  write_model(index_of(offset_of("COEF1_B0")), 32'h0080_0000);
  expect_reg(12'(offset_of("COEF0_B0")), 32'hFFFF_FFFF, "negative coefficient sign-extended");
  expect_reg(12'(offset_of("COEF1_B0")), 32'hFF80_0000, "most negative coefficient");
  check(dut.coef[0][0] == 24'hFF_FFFF && dut.coef[1][0] == 24'h80_0000,
        "coefficient outputs do not follow the registers");
  check_all_rw("disabled again");
endtask

// COMMAND REGISTERS
task automatic test_commands();
  int unsigned done;
  force_events();
  force dut.u_regs.ss_active_i = sb_ss_active;
  wait_ready();
  clear_monitors();

  // FAULT_CLEAR pulses once, one clock after the write
  write_reg(12'(offset_of("FAULT_CLEAR")), 32'h1);
  done = last_done;
  write_reg(12'(offset_of("FAULT_CLEAR")), 32'h0);
  write_reg(12'(offset_of("FAULT_CLEAR")), 32'h1, 4'b1110);
  write_reg(12'(offset_of("FAULT_CLEAR")), 32'hFFFF_FFFE);
  idle(3);
  expect_cycles(fault_clear_cycles, {done + 1}, "fault_clear_o");

  // VREF_TARGET starts a ramp only while running
  sb_run = 1'b0;
  write_model(index_of(offset_of("VREF_TARGET")), 32'd900);
  done = last_done;
  idle(1);
  check(dut.vref_target_mv === 11'd900, "vref_target_o after a write while stopped");
  sb_run = 1'b1;
  write_model(index_of(offset_of("VREF_TARGET")), 32'd1100);
  done = last_done;
  write_model(index_of(offset_of("VREF_TARGET")), 32'hFFFF_F800, 4'b1100);
  idle(2);
  expect_cycles(vref_go_cycles, {done + 1}, "vref_go_o");
  check(dut.vref_target_mv === 11'd1100, "vref_target_o after a write while running");
  clear_monitors();
  write_model(index_of(offset_of("VREF_TARGET")), 32'h0000_0500, 4'b0010);
  done = last_done;
  idle(2);
  expect_cycles(vref_go_cycles, {done + 1}, "vref_go_o on a high-byte write");
  check(dut.vref_target_mv === 11'(model[offset_of("VREF_TARGET")]), "vref_target_o merge");
  sb_run = 1'b0;

  // a soft start counts as running
  clear_monitors();
  sb_ss_active = 1'b1;
  write_model(index_of(offset_of("VREF_TARGET")), 32'd800);
  done = last_done;
  idle(2);
  expect_cycles(vref_go_cycles, {done + 1}, "vref_go_o during a soft start");
  sb_ss_active = 1'b0;

  // slew and enable act directly
  write_model(index_of(offset_of("VREF_SLEW")), 32'd2500);
  idle(1);
  check(dut.vref_slew === 16'd2500, "vref_slew_o");
  write_reg(12'(offset_of("CTRL")), 32'h1);
  done = last_done;
  check(dut.enable === 1'b0, "enable_o before the write edge");
  idle(1);
  check(dut.enable === 1'b1, "enable_o after the write edge");
  write_reg(12'(offset_of("CTRL")), 32'h0);
  idle(1);
  check(dut.enable === 1'b0, "enable_o after clearing");

  // PEST_CTRL and CAP_CMD pulse one clock after the write, per bit and strobe
  clear_monitors();
  write_reg(12'(offset_of("PEST_CTRL")), 32'h1);
  done = last_done;
  write_reg(12'(offset_of("PEST_CTRL")), 32'h1, 4'b1110);
  write_reg(12'(offset_of("PEST_CTRL")), 32'hFFFF_FFFE);
  idle(3);
  expect_cycles(pest_reset_cycles, {done + 1}, "pest_reset_o");
  write_reg(12'(offset_of("CAP_CMD")), apb_hdr_field("CAP_CMD.ARM", 1));
  done = last_done;
  write_reg(12'(offset_of("CAP_CMD")), apb_hdr_field("CAP_CMD.TRIGGER", 1));
  idle(1);
  write_reg(12'(offset_of("CAP_CMD")), 32'hFFFF_FFFF, 4'b1110);
  idle(3);
  expect_cycles(cap_arm_cycles, {done + 1}, "cap_arm_o");
  expect_cycles(cap_sw_trigger_cycles, {done + 3}, "cap_sw_trigger_o");
  clear_monitors();
  write_reg(12'(offset_of("CAP_CMD")), 32'h3);
  done = last_done;
  idle(3);
  expect_cycles(cap_arm_cycles, {done + 1}, "cap_arm_o with both bits");
  expect_cycles(cap_sw_trigger_cycles, {done + 1}, "cap_sw_trigger_o with both bits");

  // EVT_INDEX latches in the clock after the write, with the new age
  clear_monitors();
  write_model(index_of(offset_of("EVT_INDEX")), 32'h0000_0007);
  done = last_done;
  idle(1);
  check(dut.log_age === 4'd7, "log_age_o after the EVT_INDEX write edge");
  write_model(index_of(offset_of("EVT_INDEX")), 32'h0000_0005, 4'b1110);
  idle(3);
  expect_cycles(log_latch_cycles, {done + 1}, "log_latch_o");
  check(dut.log_age === 4'd7, "log_age_o after a write without PSTRB[0]");

  // the capture settings act at once
  write_model(index_of(offset_of("CAP_CTRL")), 32'h2);
  write_model(index_of(offset_of("CAP_COUNT")), 32'h0123_0456);
  idle(1);
  check(dut.cfg_cap.trigger === TrigSoftware && dut.cfg_cap.pre === 11'h456
        && dut.cfg_cap.post === 11'h123, "cfg_cap_o after the writes");
  check_all_rw("after the commands");
endtask

// STATUS AND TELEMETRY FIELDS
task automatic test_status_fields();
  logic [31:0] expected;
  logic [31:0] data;
  force_status();
  force dut.u_regs.event_open_i = sb_event_open;
  wait_ready();

  // a committed mode to report
  write_model(index_of(offset_of("MODE")), 32'h3);
  write_reg(12'(offset_of("COMMIT")), 32'h1);
  idle(3);

  for (int n = 0; n < 40; n++) begin
    @(negedge clk);
    {sb_run, sb_pgood, sb_ss_active, sb_ramp_busy, sb_kill, sb_event_open, sb_comp_bank} =
        7'(rand32());
    sb_fault_status = fault_status_t'($bits(fault_status_t)'({rand32(), rand32()}));
    sb_fault_status.first_class = fault_class_e'(rand_below(NumFaultClasses));
    sb_n_active = phase_cnt_t'(rand_below(9));
    sb_active = phase_mask_t'(rand32());
    sb_vref = vcode_t'(rand32());
    sb_duty = duty_t'(rand32());
    idle(1);

    expected = apb_hdr_field("STATUS.RUN", sb_run) | apb_hdr_field("STATUS.PGOOD", sb_pgood)
             | apb_hdr_field("STATUS.SOFT_START", sb_ss_active)
             | apb_hdr_field("STATUS.RAMP_BUSY", sb_ramp_busy)
             | apb_hdr_field("STATUS.KILL", sb_kill)
             | apb_hdr_field("STATUS.LATCHED", sb_fault_status.latched)
             | apb_hdr_field("STATUS.EVENT_OPEN", sb_event_open)
             | apb_hdr_field("STATUS.N_ACTIVE", sb_n_active)
             | apb_hdr_field("STATUS.ACTIVE", sb_active) | apb_hdr_field("STATUS.MODE", 3)
             | apb_hdr_field("STATUS.BANK", sb_comp_bank);
    expect_reg(12'(offset_of("STATUS")), expected, "STATUS");

    expected = apb_hdr_field("FAULT_STATUS.STICKY", sb_fault_status.sticky)
             | apb_hdr_field("FAULT_STATUS.OC_PHASES", sb_fault_status.oc_phases)
             | apb_hdr_field("FAULT_STATUS.DRV_PHASES", sb_fault_status.drv_phases)
             | apb_hdr_field("FAULT_STATUS.LATCHED", sb_fault_status.latched)
             | apb_hdr_field("FAULT_STATUS.HICCUP", sb_fault_status.hiccup)
             | apb_hdr_field("FAULT_STATUS.RETRY_COUNT", sb_fault_status.retry_count);
    expect_reg(12'(offset_of("FAULT_STATUS")), expected, "FAULT_STATUS");

    expected = apb_hdr_field("FAULT_FIRST.VALID", sb_fault_status.first_valid)
             | apb_hdr_field("FAULT_FIRST.CLASS", sb_fault_status.first_class)
             | apb_hdr_field("FAULT_FIRST.CHAN", sb_fault_status.first_chan);
    expect_reg(12'(offset_of("FAULT_FIRST")), expected, "FAULT_FIRST");

    expect_reg(12'(offset_of("VREF_NOW")), apb_hdr_field("VREF_NOW.CODE", sb_vref), "VREF_NOW");
    expect_reg(12'(offset_of("TELEM_DUTY")), apb_hdr_field("TELEM_DUTY.DUTY", sb_duty),
               "TELEM_DUTY");
  end

  // telemetry keeps the last valid voltage samples and the last current sum
  begin
    vcode_t    vout_code;
    vincode_t  vin_code;
    isum_val_t amps;
    logic      amps_ok;
    for (int n = 0; n < 20; n++) begin
      vout_code = vcode_t'(rand32());
      vin_code  = vincode_t'(rand32());
      amps      = isum_val_t'(rand32());
      amps_ok   = 1'(rand32());
      @(negedge clk);
      sb_vout = '{beat: 1'b1, ok: 1'b1, why: '0, code: vout_code, ts: 16'(rand32())};
      sb_vin  = '{beat: 1'b1, ok: 1'b1, why: '0, code: vin_code, ts: 16'(rand32())};
      sb_isum = '{beat: 1'b1, ok: amps_ok, amps: amps, ts: 16'(rand32())};
      @(negedge clk);
      sb_vout = '{beat: 1'b0, ok: 1'b1, why: '0, code: ~vout_code, ts: '0};
      sb_vin  = '{beat: 1'b0, ok: 1'b1, why: '0, code: ~vin_code, ts: '0};
      sb_isum = '{beat: 1'b0, ok: 1'b1, amps: ~amps, ts: '0};
      @(negedge clk);
      // suspect voltage samples are not taken
      sb_vout = '{beat: 1'b1, ok: 1'b0, why: 4'b0001, code: ~vout_code, ts: '0};
      sb_vin  = '{beat: 1'b1, ok: 1'b0, why: 4'b0010, code: ~vin_code, ts: '0};
      @(negedge clk);
      sb_vout = '0;
      sb_vin  = '0;
      idle(1);
      expected = apb_hdr_field("TELEM_V.VOUT", vout_code) | apb_hdr_field("TELEM_V.VIN", vin_code);
      expect_reg(12'(offset_of("TELEM_V")), expected, "TELEM_V");
      expected = apb_hdr_field("TELEM_I.AMPS", int'(amps)) | apb_hdr_field("TELEM_I.VALID", amps_ok);
      expect_reg(12'(offset_of("TELEM_I")), expected, "TELEM_I");
    end
  end

  // event log snapshot, estimator and capture status as the units report them
  force_log_status();
  for (int n = 0; n < 40; n++) begin
    @(negedge clk);
    sb_log_entry = evt_entry_t'($bits(evt_entry_t)'({rand32(), rand32(), rand32(), rand32(),
                                                     rand32()}));
    sb_log_entry.fallback = fallback_e'(rand_below(9));
    sb_log_status = log_status_t'($bits(log_status_t)'({rand32(), rand32()}));
    sb_pest_status = pest_status_t'($bits(pest_status_t)'({rand32(), rand32(), rand32()}));
    sb_cap_status = cap_status_t'($bits(cap_status_t)'(rand32()));
    idle(1);

    expected = apb_hdr_field("EVT_INFO.VALID", sb_log_entry.valid)
             | apb_hdr_field("EVT_INFO.DIR", sb_log_entry.dir_up)
             | apb_hdr_field("EVT_INFO.FALLBACK", sb_log_entry.fallback)
             | apb_hdr_field("EVT_INFO.SEQ", sb_log_entry.seq);
    expect_reg(12'(offset_of("EVT_INFO")), expected, "EVT_INFO");
    expect_reg(12'(offset_of("EVT_PEAK")), 32'(sb_log_entry.dv_peak), "EVT_PEAK sign-extended");
    expect_reg(12'(offset_of("EVT_DI")), 32'(sb_log_entry.di_est), "EVT_DI sign-extended");
    expected = apb_hdr_field("EVT_TIMES.T_ON", sb_log_entry.t_on)
             | apb_hdr_field("EVT_TIMES.T_OFF", sb_log_entry.t_off);
    expect_reg(12'(offset_of("EVT_TIMES")), expected, "EVT_TIMES");
    expect_reg(12'(offset_of("EVT_HOLD")), apb_hdr_field("EVT_HOLD.T_HOLD", sb_log_entry.t_hold),
               "EVT_HOLD");
    expect_reg(12'(offset_of("EVT_SETTLE")),
               apb_hdr_field("EVT_SETTLE.CLOCKS", sb_log_entry.settle), "EVT_SETTLE");
    expected = apb_hdr_field("EVT_TAKEOVER.CLOCKS", sb_log_entry.takeover)
             | apb_hdr_field("EVT_TAKEOVER.TRIP_TS", sb_log_entry.trip_ts);
    expect_reg(12'(offset_of("EVT_TAKEOVER")), expected, "EVT_TAKEOVER");
    expected = apb_hdr_field("EVT_COUNT.TOTAL", sb_log_status.total)
             | apb_hdr_field("EVT_COUNT.LOST", sb_log_status.lost);
    expect_reg(12'(offset_of("EVT_COUNT")), expected, "EVT_COUNT");

    expect_reg(12'(offset_of("PEST_L")), apb_hdr_field("PEST_L.NH_Q4", sb_pest_status.eff.l_nh),
               "PEST_L");
    expect_reg(12'(offset_of("PEST_C")), apb_hdr_field("PEST_C.UF_Q4", sb_pest_status.eff.c_uf),
               "PEST_C");
    expected = apb_hdr_field("PEST_COUNT.USED", sb_pest_status.used)
             | apb_hdr_field("PEST_COUNT.IGNORED", sb_pest_status.ignored);
    expect_reg(12'(offset_of("PEST_COUNT")), expected, "PEST_COUNT");

    expected = apb_hdr_field("CAP_STATUS.ARMED", sb_cap_status.armed)
             | apb_hdr_field("CAP_STATUS.TRIGGERED", sb_cap_status.triggered)
             | apb_hdr_field("CAP_STATUS.DONE", sb_cap_status.done)
             | apb_hdr_field("CAP_STATUS.COUNT", sb_cap_status.count)
             | apb_hdr_field("CAP_STATUS.START", sb_cap_status.start);
    expect_reg(12'(offset_of("CAP_STATUS")), expected, "CAP_STATUS");
  end
endtask

// INTERRUPTS
task automatic test_irq();
  logic [31:0] data;
  logic [31:0] fault_bit = apb_hdr_field("IRQ.FAULT", 1);
  logic [31:0] pgood_bit = apb_hdr_field("IRQ.PGOOD", 1);
  logic [31:0] commit_bit = apb_hdr_field("IRQ.COMMIT", 1);
  logic [31:0] ramp_bit = apb_hdr_field("IRQ.RAMP", 1);
  logic [31:0] event_bit = apb_hdr_field("IRQ.EVENT", 1);
  logic [31:0] capture_bit = apb_hdr_field("IRQ.CAPTURE", 1);
  logic [31:0] all_bits = fault_bit | pgood_bit | commit_bit | ramp_bit | event_bit | capture_bit;
  int unsigned cycle;
  force_events();
  wait_ready();
  sb_pgood = 1'b0;

  // every source sets its bit, and irq_o stays low while nothing is enabled
  pulse_hook(HookFaultNew);
  idle(2);
  expect_reg(12'(offset_of("IRQ_STATUS")), fault_bit, "IRQ_STATUS after a fault");
  @(negedge clk);
  sb_pgood = 1'b1;
  idle(2);
  expect_reg(12'(offset_of("IRQ_STATUS")), fault_bit | pgood_bit, "IRQ_STATUS after PGOOD rose");
  pulse_hook(HookRampDone);
  write_reg(12'(offset_of("COMMIT")), 32'h1);
  idle(3);
  expect_reg(12'(offset_of("IRQ_STATUS")), fault_bit | pgood_bit | commit_bit | ramp_bit,
             "IRQ_STATUS after a ramp and a commit");
  pulse_hook(HookEvtLogged);
  idle(2);
  expect_reg(12'(offset_of("IRQ_STATUS")), all_bits & ~capture_bit,
             "IRQ_STATUS after an event was logged");
  pulse_hook(HookCapDone);
  idle(2);
  expect_reg(12'(offset_of("IRQ_STATUS")), all_bits, "IRQ_STATUS with every source");
  check(irq === 1'b0, "irq_o with nothing enabled");
  write_reg(12'(offset_of("IRQ_STATUS")), event_bit | capture_bit);
  expect_reg(12'(offset_of("IRQ_STATUS")), fault_bit | pgood_bit | commit_bit | ramp_bit,
             "IRQ_STATUS after clearing EVENT and CAPTURE");

  // enabling a set bit raises irq_o at the write edge
  write_reg(12'(offset_of("IRQ_ENABLE")), ramp_bit);
  check(irq === 1'b0, "irq_o before the enable write edge");
  @(posedge clk);
  #(ClockPeriod / 4);
  check(irq === 1'b1, "irq_o after the enable write edge");

  // W1C clears only the written ones with their strobes
  write_reg(12'(offset_of("IRQ_STATUS")), ramp_bit, 4'b0000);
  write_reg(12'(offset_of("IRQ_STATUS")), 32'h0);
  expect_reg(12'(offset_of("IRQ_STATUS")), fault_bit | pgood_bit | commit_bit | ramp_bit,
             "IRQ_STATUS after writes that clear nothing");
  write_reg(12'(offset_of("IRQ_STATUS")), ramp_bit | fault_bit);
  idle(1);
  check(irq === 1'b0, "irq_o after its bit was cleared");
  expect_reg(12'(offset_of("IRQ_STATUS")), pgood_bit | commit_bit, "IRQ_STATUS after W1C");

  // PGOOD sets again only on a new rise
  write_reg(12'(offset_of("IRQ_STATUS")), pgood_bit);
  idle(3);
  expect_reg(12'(offset_of("IRQ_STATUS")), commit_bit, "IRQ_STATUS with PGOOD held high");
  @(negedge clk);
  sb_pgood = 1'b0;
  @(negedge clk);
  sb_pgood = 1'b1;
  idle(1);
  expect_reg(12'(offset_of("IRQ_STATUS")), commit_bit | pgood_bit, "IRQ_STATUS after a new rise");

  // an event in the clock of its own clear wins
  write_reg(12'(offset_of("IRQ_ENABLE")), all_bits);
  write_reg(12'(offset_of("IRQ_STATUS")), all_bits);
  idle(1);
  check(irq === 1'b0, "irq_o after clearing everything");
  access_hook = HookFaultNew;
  write_reg(12'(offset_of("IRQ_STATUS")), fault_bit);
  idle(1);
  expect_reg(12'(offset_of("IRQ_STATUS")), fault_bit, "fault event against its own clear");
  check(irq === 1'b1, "irq_o after a fault event met its clear");

  access_hook = HookEvtLogged;
  write_reg(12'(offset_of("IRQ_STATUS")), event_bit);
  idle(1);
  expect_reg(12'(offset_of("IRQ_STATUS")), fault_bit | event_bit,
             "logged event against its own clear");
  access_hook = HookCapDone;
  write_reg(12'(offset_of("IRQ_STATUS")), capture_bit | event_bit);
  idle(1);
  expect_reg(12'(offset_of("IRQ_STATUS")), fault_bit | capture_bit,
             "capture done against its own clear");
  write_reg(12'(offset_of("IRQ_STATUS")), capture_bit);

  // a clear of one bit beside a new event on another
  access_hook = HookRampDone;
  write_reg(12'(offset_of("IRQ_STATUS")), fault_bit);
  idle(1);
  expect_reg(12'(offset_of("IRQ_STATUS")), ramp_bit, "ramp event beside a fault clear");

  // the new sources raise irq_o only through their own enables
  write_reg(12'(offset_of("IRQ_STATUS")), all_bits);
  write_reg(12'(offset_of("IRQ_ENABLE")), event_bit);
  pulse_hook(HookCapDone);
  idle(2);
  check(irq === 1'b0, "irq_o from CAPTURE with only EVENT enabled");
  pulse_hook(HookEvtLogged);
  idle(2);
  check(irq === 1'b1, "irq_o from EVENT with EVENT enabled");
  write_reg(12'(offset_of("IRQ_ENABLE")), all_bits);

  // a commit applied in the clock of a COMMIT-bit clear
  write_reg(12'(offset_of("IRQ_STATUS")), all_bits);
  write_reg(12'(offset_of("COMMIT")), 32'h1);
  write_reg(12'(offset_of("IRQ_STATUS")), commit_bit);
  idle(1);
  expect_reg(12'(offset_of("IRQ_STATUS")), '0, "COMMIT bit cleared after the apply");

  write_reg(12'(offset_of("IRQ_ENABLE")), 32'h0);
  idle(1);
  check(irq === 1'b0, "irq_o with everything disabled");
endtask

// RESET IN MID-TRAFFIC
task automatic start_access(input bit write, input logic [11:0] addr, input logic [31:0] data);
  @(negedge clk);
  psel    = 1'b1;
  penable = 1'b0;
  pwrite  = write;
  paddr   = addr;
  pwdata  = data;
  pstrb   = 4'hF;
  @(negedge clk);
  penable = 1'b1;
endtask

task automatic fill_registers();
  randomize_shadows();
  write_reg(12'(offset_of("COMMIT")), 32'h1);
  for (int i = 0; i < num_regs; i++) begin
    if (reg_kind[i] == KindCoef) write_model(i, rand32());
  end
  write_model(index_of(offset_of("IRQ_ENABLE")), 32'hF);
  write_model(index_of(offset_of("VREF_TARGET")), 32'd700);
  write_model(index_of(offset_of("VREF_SLEW")), 32'd3000);
  idle(2);
endtask

task automatic check_reset_state(input string what);
  logic [31:0] data;
  check(dut.enable === 1'b0 && irq === 1'b0, {what, ": enable or irq high"});
  for (int i = 0; i < num_regs; i++) begin
    if (plain_rw(i) || reg_kind[i] inside {KindW1c, KindCommit}) begin
      expect_reg(12'(reg_offset[i]), read_view(i, reg_reset[i]), {what, " ", reg_name[i]});
    end
  end
  check_cfg(what);
endtask

task automatic test_reset_mid();
  logic [31:0] data;
  int unsigned waits;
  force_commit_inputs();
  wait_ready();

  // reset in the access cycle of a write, requester gives up
  fill_registers();
  write_reg(12'(offset_of("CTRL")), 32'h1);
  write_reg(12'(offset_of("COMMIT")), 32'h1);
  clear_monitors();
  start_access(1'b1, 12'(offset_of("MODE")), 32'h2);
  #(ClockPeriod / 4);
  rst_n = 1'b0;
  #(ClockPeriod / 8);
  check(pready === 1'b0, "PREADY high right after rst_ni fell");
  idle(3);
  rst_n = 1'b1;
  model_reset();
  wait_ready();
  expect_none(commit_cycles, "commit_o around the reset");
  check_reset_state("reset in a write");

  // reset in a setup cycle
  fill_registers();
  @(negedge clk);
  psel    = 1'b1;
  penable = 1'b0;
  pwrite  = 1'b1;
  paddr   = 12'(offset_of("PLANT_L"));
  pwdata  = 32'h1111;
  #(ClockPeriod / 4);
  rst_n = 1'b0;
  idle(2);
  rst_n = 1'b1;
  model_reset();
  wait_ready();
  check_reset_state("reset in a setup cycle");

  // a write held through the reset completes after it, on the reset state
  fill_registers();
  start_access(1'b1, 12'(offset_of("PLANT_L")), 32'h0000_4321);
  #(ClockPeriod / 4);
  rst_n = 1'b0;
  repeat (3) @(negedge clk);
  rst_n = 1'b1;
  model_reset();
  waits = 0;
  while (pready !== 1'b1) begin
    @(negedge clk);
    waits++;
  end
  check(waits == 2, $sformatf("held write waited %0d clocks after rst_ni rose, expected 2", waits));
  check(pslverr === 1'b0, "PSLVERR on the held write");
  idle(1);
  model[offset_of("PLANT_L")] = 32'h0000_4321;
  check_all_rw("write held through reset");

  // a read held through the reset returns the reset value
  write_model(index_of(offset_of("VREF_TARGET")), 32'd650);
  start_access(1'b0, 12'(offset_of("VREF_TARGET")), '0);
  #(ClockPeriod / 4);
  rst_n = 1'b0;
  repeat (2) @(negedge clk);
  rst_n = 1'b1;
  model_reset();
  while (pready !== 1'b1) @(negedge clk);
  check_word(prdata, reg_reset[index_of(offset_of("VREF_TARGET"))], "read held through reset");
  idle(1);
  check_reset_state("read held through reset");
endtask

// FIRST ACCESS AFTER RESET
// The setup cycle is the one in which rst_ni rises. The internal reset ends
// two rising edges later, so the access cycle waits exactly once.
task automatic first_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata);
  int unsigned waits;
  rst_n = 1'b0;
  idle(3);
  psel    = 1'b1;
  penable = 1'b0;
  pwrite  = write;
  paddr   = addr;
  pwdata  = wdata;
  pstrb   = 4'hF;
  rst_n   = 1'b1;
  model_reset();
  check(pready === 1'b0, "PREADY high in the cycle rst_ni rose");
  @(negedge clk);
  penable = 1'b1;
  waits   = 0;
  while (pready !== 1'b1) begin
    @(negedge clk);
    waits++;
    if (waits > MaxWaits) $fatal(1, "PREADY never rose after reset");
  end
  check(waits == 1, $sformatf("first access waited %0d clocks, expected 1", waits));
  check(pslverr === 1'b0, "PSLVERR on the first access");
  rdata = prdata;
endtask

task automatic test_first_access();
  logic [31:0] data;
  first_access(1'b0, 12'(offset_of("ID")), '0, data);
  check_word(data, reg_reset[index_of(offset_of("ID"))], "ID as the first access");
  idle(1);

  first_access(1'b0, 12'(offset_of("PHASES")), '0, data);
  check_word(data, reg_reset[index_of(offset_of("PHASES"))], "PHASES as the first access");
  idle(1);

  first_access(1'b1, 12'(offset_of("VREF_TARGET")), 32'd1234, data);
  idle(1);
  model[offset_of("VREF_TARGET")] = 32'd1234;
  check_all_rw("write as the first access");

  // one cycle later there is no wait at all
  rst_n = 1'b0;
  idle(3);
  rst_n = 1'b1;
  model_reset();
  write_reg(12'(offset_of("PLANT_ESR")), 32'h55);
  check(last_waits == 0, $sformatf("access from the second cycle waited %0d clocks", last_waits));
  model[offset_of("PLANT_ESR")] = 32'h55;
  check_all_rw("access one cycle later");
endtask

// CAPTURE READ-OUT
// The capture RAM and its status are stand-ins on the register file's inputs.
task automatic read_cap_entry(input int unsigned index, input int unsigned start,
                              input string what);
  logic [31:0] data;
  int unsigned addr = (start + index) % 1024;
  // an entry the capture does not hold reads as zero
  logic [63:0] word = (index < sb_cap_status.count) ? cap_word(addr) : '0;
  cap_requests.delete();
  read_reg(12'(offset_of("CAP_DATA_LO")), data);
  check(last_waits == 1, $sformatf("%s: CAP_DATA_LO waited %0d clocks, expected 1", what,
                                   last_waits));
  check(cap_requests.size() == 1 && cap_requests[0] == addr,
        $sformatf("%s: RAM requests %s, expected one at %0d", what, cycles_text(cap_requests),
                  addr));
  check_word(data, word[31:0], {what, " CAP_DATA_LO"});
  read_reg(12'(offset_of("CAP_DATA_HI")), data);
  check(last_waits == 0, $sformatf("%s: CAP_DATA_HI waited %0d clocks", what, last_waits));
  check_word(data, word[63:32], {what, " CAP_DATA_HI"});
  model[offset_of("CAP_INDEX")] = (index + 1) % 1024;
  expect_reg(12'(offset_of("CAP_INDEX")), model[offset_of("CAP_INDEX")],
             {what, " CAP_INDEX after the high word"});
endtask

task automatic test_cap_wait();
  logic [31:0] data;
  logic [31:0] high;
  int unsigned start;
  int unsigned index;
  force_cap_ram();
  wait_ready();

  // the high word is zero until the first low-word read, and its read moves the index
  expect_reg(12'(offset_of("CAP_DATA_HI")), '0, "CAP_DATA_HI after reset");
  expect_reg(12'(offset_of("CAP_INDEX")), 32'h1, "CAP_INDEX after the first high-word read");

  // idle capture: one wait state, the word at START + CAP_INDEX
  sb_cap_status = '0;
  for (int n = 0; n < 12; n++) begin
    start = rand_below(1024);
    index = (n < 2) ? 1022 + n : rand_below(1024);
    sb_cap_status.start = 10'(start);
    sb_cap_status.count = 11'(rand_below(1025));
    write_model(index_of(offset_of("CAP_INDEX")), index);
    if (n % 2 == 1) idle(1 + rand_below(3));
    read_cap_entry(index, start, $sformatf("idle entry %0d", n));
  end

  // a done capture reads the same way, and reads follow each other directly
  sb_cap_status.armed = 1'b0;
  sb_cap_status.triggered = 1'b1;
  sb_cap_status.done = 1'b1;
  start = 1000;
  sb_cap_status.start = 10'(start);
  sb_cap_status.count = 11'd1024;
  write_model(index_of(offset_of("CAP_INDEX")), 20);
  for (int n = 20; n < 30; n++) read_cap_entry(n, start, $sformatf("done entry %0d", n));
  for (int n = 0; n < 4; n++) begin
    read_reg(12'(offset_of("CAP_DATA_LO")), data);
    check(last_waits == 1, $sformatf("repeated low word waited %0d clocks", last_waits));
    check_word(data, 32'(cap_word((start + 30) % 1024)), "repeated low word");
  end
  read_reg(12'(offset_of("CAP_DATA_HI")), high);
  check_word(high, 32'(cap_word((start + 30) % 1024) >> 32), "high word after repeated low words");
  model[offset_of("CAP_INDEX")] = 31;

  // armed and not done: PSLVERR, zero data, no wait and no RAM request
  sb_cap_status.armed = 1'b1;
  sb_cap_status.triggered = 1'b0;
  sb_cap_status.done = 1'b0;
  for (int n = 0; n < 4; n++) begin
    cap_requests.delete();
    read_reg(12'(offset_of("CAP_DATA_LO")), data, 1'b1);
    check_word(data, '0, "PRDATA of a refused CAP_DATA_LO read");
    check(last_waits == 0, $sformatf("refused read waited %0d clocks", last_waits));
    check(cap_requests.size() == 0, "RAM request for a refused read");
    sb_cap_status.triggered = (n >= 2);
  end

  // the other capture registers stay readable, and the high word is kept
  read_reg(12'(offset_of("CAP_STATUS")), data);
  check(apb_hdr_field_get("CAP_STATUS.ARMED", data) == 1, "CAP_STATUS.ARMED while armed");
  read_reg(12'(offset_of("CAP_DATA_HI")), data);
  check_word(data, high, "CAP_DATA_HI kept across refused reads");
  model[offset_of("CAP_INDEX")] = 32;
  expect_reg(12'(offset_of("CAP_INDEX")), 32'd32, "CAP_INDEX while armed");

  // armed and done together is not refused
  sb_cap_status.done = 1'b1;
  read_cap_entry(32, start, "armed and done");

  // writes to the RAM words are refused and change nothing
  sb_cap_status = '0;
  write_reg(12'(offset_of("CAP_DATA_LO")), rand32(), 4'hF, 1'b1);
  write_reg(12'(offset_of("CAP_DATA_HI")), rand32(), 4'hF, 1'b1);
  expect_reg(12'(offset_of("CAP_INDEX")), model[offset_of("CAP_INDEX")],
             "CAP_INDEX after refused writes");
  check_all_rw("after the capture reads");
endtask
