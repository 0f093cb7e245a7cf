// APB register tests on the whole top with idle sample ports.
`timescale 1ns / 1ps

module tb_apb;
  import ag_pkg::*;

  localparam realtime ClockPeriod = 3.0ns;
  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned MaxWaits = 16;
  localparam int unsigned WrapTimeout = 4000;

  typedef enum int {
    KindRo     = 0,
    KindRw     = 1,
    KindShadow = 2,
    KindW1c    = 3,
    KindWo     = 4,
    KindCommit = 5,
    KindCoef   = 6,
    KindRam    = 7
  } kind_e;

  // REGISTER HEADER
  import "DPI-C" function int apb_hdr_count();
  import "DPI-C" function int apb_hdr_offset(input int index);
  import "DPI-C" function int apb_hdr_kind(input int index);
  import "DPI-C" function int apb_hdr_mask(input int index);
  import "DPI-C" function int apb_hdr_reset(input int index);
  import "DPI-C" function string apb_hdr_name(input int index);
  import "DPI-C" function int apb_hdr_field(input string name, input int value);
  import "DPI-C" function int apb_hdr_field_get(input string name, input int word);
  import "DPI-C" function int apb_hdr_offset_of(input string name);

  // CLOCK, RESET AND PINS
  logic clk = 1'b0;
  logic rst_n;

  always #(ClockPeriod / 2) clk = ~clk;

  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  phase_mask_t pwmh;
  phase_mask_t pwml;
  logic        irq;

  ag_top dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .apb_psel_i    (psel),
    .apb_penable_i (penable),
    .apb_pwrite_i  (pwrite),
    .apb_paddr_i   (paddr),
    .apb_pwdata_i  (pwdata),
    .apb_pstrb_i   (pstrb),
    .apb_pprot_i   (pprot),
    .apb_prdata_o  (prdata),
    .apb_pready_o  (pready),
    .apb_pslverr_o (pslverr),
    .vout_code_i   ('0),
    .vout_stb_i    (1'b0),
    .iph_code_i    ('0),
    .iph_stb_i     ('0),
    .vin_code_i    ('0),
    .vin_stb_i     (1'b0),
    .pwmh_o        (pwmh),
    .pwml_o        (pwml),
    .drv_fault_i   ('0),
    .irq_o         (irq)
  );

  // CYCLE COUNT AND WATCHDOG
  int unsigned cyc = 0;
  string       test_name;
  int unsigned errors = 0;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WatchdogCycles) begin
      $fatal(1, "watchdog: %s still running after %0d cycles", test_name, cyc);
    end
  end

  // RANDOM NUMBERS
  // A local generator keeps the sequence the same in every simulator.
  int unsigned rng = 32'h1234_5678;

  function automatic int unsigned rand32();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  function automatic int unsigned rand_below(int unsigned limit);
    return rand32() % limit;
  endfunction

  // CHECKS
  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $error("%s: %s", test_name, what);
    end
  endtask

  task automatic check_word(input logic [31:0] seen, input logic [31:0] expected,
                            input string what);
    check(seen === expected, $sformatf("%s: read %08h, expected %08h", what, seen, expected));
  endtask

  // REGISTER TABLE
  int          num_regs;
  int          reg_offset[$];
  kind_e       reg_kind[$];
  logic [31:0] reg_mask[$];
  logic [31:0] reg_reset[$];
  string       reg_name[$];
  logic [31:0] model[int];  // expected contents by offset

  function automatic void load_table();
    num_regs = apb_hdr_count();
    for (int i = 0; i < num_regs; i++) begin
      reg_offset.push_back(apb_hdr_offset(i));
      reg_kind.push_back(kind_e'(apb_hdr_kind(i)));
      reg_mask.push_back(apb_hdr_mask(i));
      reg_reset.push_back(apb_hdr_reset(i));
      reg_name.push_back(apb_hdr_name(i));
    end
  endfunction

  function automatic void model_reset();
    for (int i = 0; i < num_regs; i++) begin
      model[reg_offset[i]] = reg_reset[i];
    end
  endfunction

  function automatic int index_of(int offset);
    for (int i = 0; i < num_regs; i++) begin
      if (reg_offset[i] == offset) return i;
    end
    return -1;
  endfunction

  function automatic int offset_of(string name);
    int offset = apb_hdr_offset_of(name);
    if (offset < 0) $fatal(1, "header has no register %s", name);
    return offset;
  endfunction

  function automatic bit plain_rw(int i);
    return reg_kind[i] inside {KindRw, KindShadow, KindCoef};
  endfunction

  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // Read view of a stored coefficient: 24 bits, sign-extended
  function automatic logic [31:0] read_view(int i, logic [31:0] stored);
    if (reg_kind[i] == KindCoef) return {{8{stored[23]}}, stored[23:0]};
    return stored;
  endfunction

  // STAND-INS FOR OTHER UNITS
  // Tests that need a unit's output at a chosen clock force the top's net.
  logic          sb_wrap = 1'b0;
  logic          sb_event_open = 1'b0;
  logic          pulse_event = 1'b0;
  logic          sb_fault_new = 1'b0;
  logic          sb_ramp_done = 1'b0;
  logic          sb_pgood = 1'b0;
  logic          sb_run = 1'b0;
  logic          sb_comp_bank = 1'b0;
  logic          sb_kill = 1'b0;
  logic          sb_ss_active = 1'b0;
  logic          sb_ramp_busy = 1'b0;
  fault_status_t sb_fault_status = '0;
  vcode_t        sb_vref = '0;
  duty_t         sb_duty = '0;
  phase_mask_t   sb_active = '0;
  phase_cnt_t    sb_n_active = '0;
  vsample_t      sb_vout = '0;
  vinsample_t    sb_vin = '0;
  isum_t         sb_isum = '0;
  logic          sb_evt_logged = 1'b0;
  logic          sb_cap_done = 1'b0;
  evt_entry_t    sb_log_entry = '0;
  log_status_t   sb_log_status = '0;
  pest_status_t  sb_pest_status = '0;
  cap_status_t   sb_cap_status = '0;

  // Forces go on the register file's own inputs, so that the other units
  // and their assertions keep seeing their real outputs.
  task automatic force_commit_inputs();
    force dut.u_regs.wrap_i = sb_wrap;
    force dut.u_regs.event_open_i = sb_event_open;
  endtask

  task automatic force_events();
    force dut.u_regs.fault_new_i = sb_fault_new;
    force dut.u_regs.ramp_done_i = sb_ramp_done;
    force dut.u_regs.pgood_i = sb_pgood;
    force dut.u_regs.run_i = sb_run;
    force dut.u_regs.evt_logged_i = sb_evt_logged;
    force dut.u_regs.cap_done_i = sb_cap_done;
  endtask

  task automatic force_status();
    force_events();
    force dut.u_regs.comp_bank_i = sb_comp_bank;
    force dut.u_regs.kill_i = sb_kill;
    force dut.u_regs.ss_active_i = sb_ss_active;
    force dut.u_regs.ramp_busy_i = sb_ramp_busy;
    force dut.u_regs.fault_status_i = sb_fault_status;
    force dut.u_regs.vref_i = sb_vref;
    force dut.u_regs.duty_i = sb_duty;
    force dut.u_regs.active_i = sb_active;
    force dut.u_regs.n_active_i = sb_n_active;
    force dut.u_regs.vout_i = sb_vout;
    force dut.u_regs.vin_i = sb_vin;
    force dut.u_regs.isum_i = sb_isum;
  endtask

  task automatic force_log_status();
    force dut.u_regs.log_entry_i = sb_log_entry;
    force dut.u_regs.log_status_i = sb_log_status;
    force dut.u_regs.pest_status_i = sb_pest_status;
    force dut.u_regs.cap_status_i = sb_cap_status;
  endtask

  // Stand-in for the capture RAM: the word at an address is a fixed
  // function of it, returned in the clock after the request.
  logic          sb_rd_valid = 1'b0;
  logic [63:0]   sb_rd_data = '0;
  int unsigned   cap_requests[$];

  function automatic logic [63:0] cap_word(int unsigned addr);
    return {32'(addr) * 32'h9E37_79B1, 32'(addr) ^ 32'h5A5A_0000};
  endfunction

  always @(posedge clk) begin
    if (dut.u_regs.cap_rd_req_o === 1'b1) begin
      cap_requests.push_back(dut.u_regs.cap_rd_addr_o);
      sb_rd_valid <= 1'b1;
      sb_rd_data  <= cap_word(dut.u_regs.cap_rd_addr_o);
    end else begin
      sb_rd_valid <= 1'b0;
      sb_rd_data  <= {2{32'hDEAD_BEEF}};
    end
  end

  task automatic force_cap_ram();
    force dut.u_regs.cap_status_i = sb_cap_status;
    force dut.u_regs.cap_rd_valid_i = sb_rd_valid;
    force dut.u_regs.cap_rd_data_i = sb_rd_data;
  endtask

  // APB MASTER
  // Requests change at the falling edge and the DUT samples them at the
  // rising edge. A transfer returns a quarter period after the falling edge
  // of its last cycle, so a call straight after it starts the next setup
  // with no idle cycle.
  typedef enum int {
    HookNone,
    HookWrap,
    HookFaultNew,
    HookRampDone,
    HookEvtLogged,
    HookCapDone
  } hook_e;

  int unsigned last_done;   // cycle whose closing edge completed the last transfer
  int unsigned last_waits;  // wait cycles of the last transfer
  hook_e       access_hook = HookNone;

  // One-clock pulses: a pulse raised in cycle c drops at the falling edge of
  // cycle c + 1, so the DUT samples it at exactly one rising edge.
  int unsigned pulse_end = 0;

  function automatic void pulse_hook(hook_e hook);
    case (hook)
      HookWrap:     sb_wrap = 1'b1;
      HookFaultNew: sb_fault_new = 1'b1;
      HookRampDone: sb_ramp_done = 1'b1;
      HookEvtLogged: sb_evt_logged = 1'b1;
      HookCapDone:  sb_cap_done = 1'b1;
      default:      ;
    endcase
    pulse_end = cyc + 1;
  endfunction

  always @(negedge clk) begin
    if (cyc >= pulse_end) begin
      sb_wrap       = 1'b0;
      sb_event_open = sb_event_open && !pulse_event;
      sb_fault_new  = 1'b0;
      sb_ramp_done  = 1'b0;
      sb_evt_logged = 1'b0;
      sb_cap_done   = 1'b0;
      pulse_event   = 1'b0;
    end
  end

  // A single driver process runs every transfer, and the test tasks queue
  // requests for it. This keeps the timed code in one place.
  typedef struct {
    bit          write;
    logic [11:0] addr;
    logic [31:0] wdata;
    logic [3:0]  strb;
    hook_e       hook;
  } request_t;

  request_t    requests[$];
  int unsigned requested = 0;
  int unsigned answered = 0;
  logic [31:0] answer_data;
  logic        answer_err;

  initial begin : bus_driver
    request_t request;
    forever begin
      wait (requests.size() != 0);
      request = requests.pop_front();
      @(negedge clk);
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = request.write;
      paddr   = request.addr;
      pwdata  = request.write ? request.wdata : rand32();
      pstrb   = request.write ? request.strb : 4'b0000;
      pprot   = 3'(rand32());
      @(negedge clk);
      penable = 1'b1;
      if (request.hook != HookNone) pulse_hook(request.hook);
      last_waits = 0;
      #(ClockPeriod / 4);
      while (pready !== 1'b1) begin
        @(negedge clk);
        #(ClockPeriod / 4);
        last_waits++;
        if (last_waits > MaxWaits) begin
          $fatal(1, "%s: PREADY stuck low at %03h", test_name, request.addr);
        end
      end
      answer_data = prdata;
      answer_err  = pslverr;
      last_done   = cyc;
      answered++;
    end
  end

  task automatic xfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                      input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    requests.push_back('{write: write, addr: addr, wdata: wdata, strb: strb, hook: access_hook});
    access_hook = HookNone;
    requested++;
    wait (answered == requested);
    rdata = answer_data;
    err   = answer_err;
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;
    end
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF, input bit expect_err = 1'b0);
    logic [31:0] rdata;
    logic        err;
    xfer(1'b1, addr, data, strb, rdata, err);
    check(err === expect_err,
          $sformatf("write %03h: PSLVERR %b, expected %b", addr, err, expect_err));
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data,
                          input bit expect_err = 1'b0);
    logic err;
    xfer(1'b0, addr, '0, '0, data, err);
    check(err === expect_err,
          $sformatf("read %03h: PSLVERR %b, expected %b", addr, err, expect_err));
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] expected,
                            input string what = "");
    logic [31:0] data;
    read_reg(addr, data);
    check_word(data, expected, $sformatf("%s %03h", what, addr));
  endtask

  // Writes a register the way software does and keeps the model up to date
  task automatic write_model(input int i, input logic [31:0] data, input logic [3:0] strb = 4'hF);
    logic [31:0] bits = strobe_mask(strb) & reg_mask[i];
    write_reg(12'(reg_offset[i]), data, strb);
    if (plain_rw(i)) model[reg_offset[i]] = (model[reg_offset[i]] & ~bits) | (data & bits);
  endtask

  task automatic check_all_rw(input string what);
    for (int i = 0; i < num_regs; i++) begin
      if (plain_rw(i)) begin
        expect_reg(12'(reg_offset[i]), read_view(i, model[reg_offset[i]]),
                   {what, " ", reg_name[i]});
      end
    end
  endtask

  // RESET
  task automatic apply_reset(int unsigned cycles = 4);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
    rst_n   = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
  endtask

  task automatic wait_ready();
    while (dut.rst_n !== 1'b1) @(negedge clk);
  endtask

  // PULSE AND CHANGE MONITORS
  typedef logic [$bits(cfg_core_t) + $bits(cfg_plant_t) + $bits(cfg_dpwm_t) + $bits(cfg_comp_t)
                 + $bits(cfg_pm_t) + $bits(cfg_seq_t) + $bits(cfg_prot_t)
                 + $bits(cfg_sense_t) + $bits(cfg_tdet_t) + $bits(cfg_cbs_t)
                 + $bits(cfg_pest_t) - 1:0] cfg_all_t;

  int unsigned commit_cycles[$];
  int unsigned cfg_change_cycles[$];
  int unsigned wrap_cycles[$];
  int unsigned fault_clear_cycles[$];
  int unsigned vref_go_cycles[$];
  int unsigned log_latch_cycles[$];
  int unsigned pest_reset_cycles[$];
  int unsigned cap_arm_cycles[$];
  int unsigned cap_sw_trigger_cycles[$];
  cfg_all_t    cfg_last;

  always @(negedge clk) begin
    cfg_all_t cfg_now;
    cfg_now = {dut.cfg_core, dut.cfg_plant, dut.cfg_dpwm, dut.cfg_comp, dut.cfg_pm, dut.cfg_seq,
               dut.cfg_prot, dut.cfg_sense, dut.cfg_tdet, dut.cfg_cbs, dut.cfg_pest};
    if (cfg_now !== cfg_last) cfg_change_cycles.push_back(cyc);
    cfg_last = cfg_now;
    if (dut.commit === 1'b1) commit_cycles.push_back(cyc);
    if (dut.wrap === 1'b1) wrap_cycles.push_back(cyc);
    if (dut.fault_clear === 1'b1) fault_clear_cycles.push_back(cyc);
    if (dut.vref_go === 1'b1) vref_go_cycles.push_back(cyc);
    if (dut.log_latch === 1'b1) log_latch_cycles.push_back(cyc);
    if (dut.pest_reset === 1'b1) pest_reset_cycles.push_back(cyc);
    if (dut.cap_arm === 1'b1) cap_arm_cycles.push_back(cyc);
    if (dut.cap_sw_trigger === 1'b1) cap_sw_trigger_cycles.push_back(cyc);
  end

  function automatic void clear_monitors();
    commit_cycles.delete();
    cfg_change_cycles.delete();
    wrap_cycles.delete();
    fault_clear_cycles.delete();
    vref_go_cycles.delete();
    log_latch_cycles.delete();
    pest_reset_cycles.delete();
    cap_arm_cycles.delete();
    cap_sw_trigger_cycles.delete();
  endfunction

  function automatic string cycles_text(int unsigned cycles[$]);
    string text = "";
    foreach (cycles[i]) text = {text, $sformatf(" %0d", cycles[i])};
    return (text == "") ? " none" : text;
  endfunction

  task automatic expect_none(input int unsigned seen[$], input string what);
    check(seen.size() == 0, $sformatf("%s at cycles%s, expected none", what, cycles_text(seen)));
  endtask

  task automatic expect_cycles(input int unsigned seen[$], input int unsigned expected[$],
                               input string what);
    check(seen == expected, $sformatf("%s at cycles%s, expected%s", what, cycles_text(seen),
                                      cycles_text(expected)));
  endtask

  task automatic pulse_wrap(output int unsigned wrap_cycle, input bit event_open = 1'b0);
    @(negedge clk);
    pulse_hook(HookWrap);
    sb_event_open = event_open;
    pulse_event   = event_open;
    wrap_cycle    = cyc;
    @(negedge clk);
  endtask

  // Configuration records expected from the shadow words, field by field
  function automatic logic [31:0] fld(string name);
    int dot = 0;
    while (dot < name.len() && name[dot] != ".") dot++;
    return apb_hdr_field_get(name, model[offset_of(name.substr(0, dot - 1))]);
  endfunction

  task automatic check_field(input logic [31:0] seen, input string name, input string what);
    check(seen === fld(name), $sformatf("%s: %s is %0h, expected %0h", what, name, seen, fld(name)));
  endtask

  task automatic check_cfg(input string what);
    logic [31:0] seen[$];
    string       names[$];
    seen.push_back(32'(dut.cfg_core.mode));
    names.push_back("MODE.MODE");
    seen.push_back(dut.cfg_core.phases);
    names.push_back("PHASES.COUNT");
    seen.push_back(dut.cfg_core.phases_min);
    names.push_back("PHASES.MIN");
    seen.push_back(dut.cfg_plant.l_nh);
    names.push_back("PLANT_L.NH");
    seen.push_back(dut.cfg_plant.c_uf);
    names.push_back("PLANT_C.UF");
    seen.push_back(dut.cfg_plant.esr_uohm);
    names.push_back("PLANT_ESR.UOHM");
    seen.push_back(dut.cfg_plant.vin_mv);
    names.push_back("PLANT_VIN.MV");
    seen.push_back(dut.cfg_dpwm.period);
    names.push_back("DPWM_PERIOD.TICKS");
    seen.push_back(dut.cfg_dpwm.dead_hl);
    names.push_back("DPWM_DEAD.HL");
    seen.push_back(dut.cfg_dpwm.dead_lh);
    names.push_back("DPWM_DEAD.LH");
    seen.push_back(32'(!dut.cfg_dpwm.dt_comp_en));
    names.push_back("DPWM_DEAD.COMP_OFF");
    seen.push_back(dut.cfg_dpwm.min_on);
    names.push_back("DPWM_MINTIME.MIN_ON");
    seen.push_back(dut.cfg_dpwm.min_off);
    names.push_back("DPWM_MINTIME.MIN_OFF");
    seen.push_back(dut.cfg_dpwm.dither_en);
    names.push_back("DPWM_MINTIME.DITHER");
    seen.push_back(dut.cfg_comp.rate_log2);
    names.push_back("COMP_CFG.RATE");
    seen.push_back(dut.cfg_comp.bank);
    names.push_back("COMP_CFG.BANK");
    seen.push_back(dut.cfg_comp.err_step);
    names.push_back("COMP_STEP.STEP");
    seen.push_back(dut.cfg_comp.duty_min);
    names.push_back("COMP_DUTY_LIM.MIN");
    seen.push_back(dut.cfg_comp.duty_max);
    names.push_back("COMP_DUTY_LIM.MAX");
    seen.push_back(dut.cfg_pm.rotate_cycles);
    names.push_back("PM_ROTATE.CYCLES");
    seen.push_back(dut.cfg_pm.bal_shift);
    names.push_back("PM_BALANCE.SHIFT");
    seen.push_back(dut.cfg_pm.bal_trim_max);
    names.push_back("PM_BALANCE.TRIM_MAX");
    seen.push_back($unsigned(dut.cfg_pm.add_thresh));
    names.push_back("PM_SHED_THRESH.ADD");
    seen.push_back($unsigned(dut.cfg_pm.shed_thresh));
    names.push_back("PM_SHED_THRESH.SHED");
    seen.push_back(dut.cfg_pm.add_dwell);
    names.push_back("PM_DWELL.ADD");
    seen.push_back(dut.cfg_pm.shed_dwell);
    names.push_back("PM_DWELL.SHED");
    seen.push_back(dut.cfg_pm.handover_cycles);
    names.push_back("PM_HANDOVER.CYCLES");
    seen.push_back(dut.cfg_pm.handover_zero);
    names.push_back("PM_HANDOVER.ZERO");
    seen.push_back(dut.cfg_seq.ss_slew);
    names.push_back("SEQ_SS_SLEW.UV_PER_US");
    seen.push_back(dut.cfg_prot.oc_limit);
    names.push_back("PROT_OC.LIMIT");
    seen.push_back(dut.cfg_prot.oc_escalate);
    names.push_back("PROT_OC.ESCALATE");
    seen.push_back(dut.cfg_prot.ov_thresh);
    names.push_back("PROT_OVUV.OV");
    seen.push_back(dut.cfg_prot.uv_thresh);
    names.push_back("PROT_OVUV.UV");
    seen.push_back(dut.cfg_prot.latch);
    names.push_back("PROT_RESP.LATCH");
    seen.push_back(dut.cfg_prot.retries);
    names.push_back("PROT_RESP.RETRIES");
    seen.push_back(dut.cfg_prot.hiccup_time);
    names.push_back("PROT_HICCUP.TIME");
    seen.push_back(dut.cfg_sense.v_lo);
    names.push_back("SENSE_V_RANGE.LO");
    seen.push_back(dut.cfg_sense.v_hi);
    names.push_back("SENSE_V_RANGE.HI");
    seen.push_back(dut.cfg_sense.i_lo);
    names.push_back("SENSE_I_RANGE.LO");
    seen.push_back(dut.cfg_sense.i_hi);
    names.push_back("SENSE_I_RANGE.HI");
    seen.push_back(dut.cfg_sense.vin_lo);
    names.push_back("SENSE_VIN_RANGE.LO");
    seen.push_back(dut.cfg_sense.vin_hi);
    names.push_back("SENSE_VIN_RANGE.HI");
    seen.push_back(dut.cfg_sense.stuck_v);
    names.push_back("SENSE_STUCK.V");
    seen.push_back(dut.cfg_sense.stuck_i);
    names.push_back("SENSE_STUCK.I");
    seen.push_back(dut.cfg_sense.stuck_vin);
    names.push_back("SENSE_STUCK_VIN.VIN");
    seen.push_back(dut.cfg_sense.timeout_v);
    names.push_back("SENSE_TIMEOUT.V");
    seen.push_back(dut.cfg_sense.timeout_i);
    names.push_back("SENSE_TIMEOUT.I");
    seen.push_back(dut.cfg_sense.timeout_vin);
    names.push_back("SENSE_TIMEOUT.VIN");
    seen.push_back(dut.cfg_sense.hampel_k_v);
    names.push_back("SENSE_HAMPEL_V.K");
    seen.push_back(dut.cfg_sense.hampel_floor_v);
    names.push_back("SENSE_HAMPEL_V.FLOOR");
    seen.push_back(dut.cfg_sense.hampel_tol_v);
    names.push_back("SENSE_HAMPEL_V.TOL");
    seen.push_back(dut.cfg_sense.hampel_k_i);
    names.push_back("SENSE_HAMPEL_I.K");
    seen.push_back(dut.cfg_sense.hampel_floor_i);
    names.push_back("SENSE_HAMPEL_I.FLOOR");
    seen.push_back(dut.cfg_sense.hampel_tol_i);
    names.push_back("SENSE_HAMPEL_I.TOL");
    seen.push_back(dut.cfg_sense.hampel_k_vin);
    names.push_back("SENSE_HAMPEL_VIN.K");
    seen.push_back(dut.cfg_sense.hampel_floor_vin);
    names.push_back("SENSE_HAMPEL_VIN.FLOOR");
    seen.push_back(dut.cfg_sense.hampel_tol_vin);
    names.push_back("SENSE_HAMPEL_VIN.TOL");
    seen.push_back(dut.cfg_sense.persist_v);
    names.push_back("SENSE_PERSIST.V");
    seen.push_back(dut.cfg_sense.persist_i);
    names.push_back("SENSE_PERSIST.I");
    seen.push_back(dut.cfg_sense.persist_vin);
    names.push_back("SENSE_PERSIST.VIN");
    seen.push_back(dut.cfg_sense.isum_age);
    names.push_back("SENSE_ISUM_AGE.CLOCKS");
    seen.push_back(dut.cfg_tdet.th_high);
    names.push_back("TDET_THRESH.HIGH");
    seen.push_back(dut.cfg_tdet.th_low);
    names.push_back("TDET_THRESH.LOW");
    seen.push_back(dut.cfg_tdet.release_band);
    names.push_back("TDET_RELEASE.BAND");
    seen.push_back(dut.cfg_tdet.release_count);
    names.push_back("TDET_RELEASE.COUNT");
    seen.push_back(dut.cfg_tdet.window);
    names.push_back("TDET_RELEASE.WINDOW");
    seen.push_back($unsigned(dut.cfg_tdet.slope_min));
    names.push_back("TDET_SLOPE.MIN");
    seen.push_back(dut.cfg_tdet.plaus_rel);
    names.push_back("TDET_PLAUS.REL");
    seen.push_back($unsigned(dut.cfg_tdet.plaus_abs));
    names.push_back("TDET_PLAUS.ABS");
    seen.push_back($unsigned(dut.cfg_tdet.second_step));
    names.push_back("TDET_SECOND.STEP");
    seen.push_back(dut.cfg_tdet.second_count);
    names.push_back("TDET_SECOND.COUNT");
    seen.push_back(32'(dut.cfg_tdet.false_band));
    names.push_back("TDET_FALSE.BAND");
    seen.push_back($unsigned(dut.cfg_cbs.i_max));
    names.push_back("CBS_WINDOW.I_MAX");
    seen.push_back($unsigned(dut.cfg_cbs.i_min));
    names.push_back("CBS_WINDOW.I_MIN");
    seen.push_back(dut.cfg_cbs.t_on_max);
    names.push_back("CBS_TMAX.T_ON_MAX");
    seen.push_back(dut.cfg_cbs.t_off_max);
    names.push_back("CBS_TMAX.T_OFF_MAX");
    seen.push_back(dut.cfg_cbs.t_hold_max);
    names.push_back("CBS_THOLD.T_HOLD_MAX");
    seen.push_back(dut.cfg_cbs.headroom_mv);
    names.push_back("CBS_HEADROOM.MV");
    seen.push_back(dut.cfg_cbs.settle_band);
    names.push_back("CBS_SETTLE.BAND");
    seen.push_back(dut.cfg_cbs.settle_count);
    names.push_back("CBS_SETTLE.COUNT");
    seen.push_back(dut.cfg_cbs.settle_timeout);
    names.push_back("CBS_TIMEOUT.PERIODS");
    seen.push_back(dut.cfg_pest.gain_shift);
    names.push_back("PEST_GAIN.SHIFT");
    seen.push_back(dut.cfg_pest.l_min_nh);
    names.push_back("PEST_L_BOUNDS.MIN");
    seen.push_back(dut.cfg_pest.l_max_nh);
    names.push_back("PEST_L_BOUNDS.MAX");
    seen.push_back(dut.cfg_pest.c_min_uf);
    names.push_back("PEST_C_BOUNDS.MIN");
    seen.push_back(dut.cfg_pest.c_max_uf);
    names.push_back("PEST_C_BOUNDS.MAX");
    seen.push_back(32'(dut.cfg_cap.trigger));
    names.push_back("CAP_CTRL.TRIGGER");
    seen.push_back(dut.cfg_cap.pre);
    names.push_back("CAP_COUNT.PRE");
    seen.push_back(dut.cfg_cap.post);
    names.push_back("CAP_COUNT.POST");
    foreach (seen[i]) check_field(seen[i], names[i], what);
  endtask

  // Shadow model of what the last apply committed
  logic [31:0] committed[int];

  function automatic void snapshot_committed();
    for (int i = 0; i < num_regs; i++) begin
      if (reg_kind[i] == KindShadow) committed[reg_offset[i]] = model[reg_offset[i]];
    end
  endfunction

  // Runs check_cfg against the committed copy rather than the shadow
  task automatic check_committed(input string what);
    logic [31:0] saved[int];
    saved = model;
    foreach (committed[offset]) model[offset] = committed[offset];
    check_cfg(what);
    model = saved;
  endtask

  task automatic randomize_shadows();
    for (int i = 0; i < num_regs; i++) begin
      if (reg_kind[i] == KindShadow) write_model(i, rand32());
    end
  endtask

  `include "tb_apb_tests.svh"

  // MAIN
  initial begin
    int unsigned seed;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "apb_reset_values";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng = 32'h9E37_79B9 ^ (seed * 32'h0101_0101);
    if (rng == 0) rng = 1;
    load_table();
    model_reset();
    apply_reset();

    case (test_name)
      "apb_reset_values":   test_reset_values();
      "apb_rw_masks":       test_rw_masks();
      "apb_ro_writes":      test_ro_writes();
      "apb_unmapped":       test_unmapped();
      "apb_back_to_back":   test_back_to_back();
      "apb_commit_disabled": test_commit_disabled();
      "apb_commit_forced":  test_commit_forced();
      "apb_commit_wrap":    test_commit_wrap();
      "apb_coef_lock":      test_coef_lock();
      "apb_commands":       test_commands();
      "apb_status_fields":  test_status_fields();
      "apb_irq":            test_irq();
      "apb_reset_mid":      test_reset_mid();
      "apb_first_access":   test_first_access();
      "apb_cap_wait":       test_cap_wait();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    idle(2);
    if (errors != 0) $fatal(1, "%s: %0d checks failed", test_name, errors);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
