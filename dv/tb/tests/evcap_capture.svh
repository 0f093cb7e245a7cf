// EXPECTED CAPTURE
// With strobes 8 clocks apart, the front end issues the beat of the sample
// strobed in clock s in clock s + 10. An arm whose write completes at edge A
// records the beats from clock A + 1 on, and a trigger in clock T keeps the
// beats up to clock T as the pre-trigger part. The bench knows A and T from
// the bus watch (a software trigger) or from the trip sample (a transient
// trigger), and takes the strobes from its own log.
localparam int EvcBeatDelay = 10;
localparam int EvcDepth = 1024;

typedef struct {
  int pre;  // entries kept before the trigger
  int post;
  longint first;  // strobe log index of the oldest entry
} evc_plan_t;

function automatic evc_plan_t evc_plan(input longint arm_edge, input longint trigger_clock,
                                       input int pre, input int post);
  evc_plan_t plan;
  longint first_recorded;
  longint last_pre;
  longint recorded;
  int pre_limit;
  int post_limit;
  pre_limit = pre > EvcDepth ? EvcDepth : pre;
  post_limit = pre_limit + post > EvcDepth ? EvcDepth - pre_limit : post;
  first_recorded = vlog_at_or_after(arm_edge + 1 - EvcBeatDelay);
  last_pre = vlog_at_or_after(trigger_clock - EvcBeatDelay + 1) - 1;
  if (last_pre < -1) last_pre = vlog_count - 1;  // no strobe after the trigger yet
  recorded = first_recorded < 0 ? 0 : last_pre - first_recorded + 1;
  if (recorded < 0) recorded = 0;
  plan.pre = recorded < pre_limit ? int'(recorded) : pre_limit;
  plan.post = post_limit;
  plan.first = last_pre - plan.pre + 1;
  return plan;
endfunction

// Every entry against the strobe it should hold: code, timestamp and a valid
// verdict (no converter impairment is programmed in these tests).
function automatic int evc_compare(ref tb_cap_entry_t entries[$], input evc_plan_t plan,
                                   input string where, input bit report = 1'b1,
                                   input bit check_ok = 1'b1);
  int bad;
  int suspect;
  bad = 0;
  suspect = 0;
  if (entries.size() != plan.pre + plan.post) begin
    if (report)
      tb_fail($sformatf("%s: %0d entries, expected %0d before and %0d after the trigger", where,
                        entries.size(), plan.pre, plan.post));
    return -1;
  end
  foreach (entries[i]) begin
    longint index;
    longint clock;
    index = plan.first + i;
    if (index >= vlog_count) begin
      bad++;
      continue;
    end
    clock = vlog_clock[index % VlogDepth];
    if (!entries[i].v_ok) suspect++;
    if (entries[i].code != vlog_code[index % VlogDepth] || entries[i].ts != tb_ts_of(clock) ||
        (check_ok && !entries[i].v_ok)) begin
      bad++;
      if (report && bad <= 4)
        $display("%s: entry %0d holds code %0d ts %0d ok %0d, the strobe at clock %0d sent code %0d ts %0d",
                 where, i, entries[i].code, entries[i].ts, entries[i].v_ok, clock,
                 vlog_code[index % VlogDepth], tb_ts_of(clock));
    end
  end
  if (report) begin
    if (!check_ok) $display("%s: %0d entries carry a suspect verdict", where, suspect);
    tb_check(bad == 0, $sformatf("%s: %0d of %0d entries differ from the strobes sent", where, bad,
                                 entries.size()));
  end
  return bad;
endfunction

task automatic evc_status(output int unsigned status);
  ag_reg_read(ag_reg("CAP_STATUS"), status);
endtask

function automatic string evc_status_text(input int unsigned status);
  return $sformatf("ARMED %0d TRIGGERED %0d DONE %0d COUNT %0d START %0d", status[0], status[1],
                   status[2], status[14:4], status[25:16]);
endfunction

// Waits a number of voltage strobes.
task automatic evc_wait_strobes(input int count);
  repeat (count) @(posedge clk iff vout_stb === 1'b1);
endtask

// A software capture: arm, the trigger after a number of strobes, the dump
// and its check. COUNT and START are checked once while armed against the
// beats recorded up to the read's setup clock.
task automatic evc_software(input int pre, input int post, input int strobes_before,
                            input string where);
  tb_cap_entry_t entries[$];
  int unsigned status;
  evc_plan_t plan;
  longint arm_edge;
  longint recorded;
  int expected_count;
  int expected_start;
  ag_capture_arm(SOFTWARE, pre, post);
  arm_edge = evw_arm_edge;
  evc_wait_strobes(strobes_before);
  evc_status(status);
  // beats counted at the edge ending their clock, so those up to clock setup - 1
  recorded = vlog_at_or_after(evw_last_setup - 1 - EvcBeatDelay + 1) -
             vlog_at_or_after(arm_edge + 1 - EvcBeatDelay);
  if (vlog_at_or_after(evw_last_setup - EvcBeatDelay) < 0)
    recorded = vlog_count - vlog_at_or_after(arm_edge + 1 - EvcBeatDelay);
  expected_count = recorded > EvcDepth ? EvcDepth : int'(recorded);
  expected_start = recorded > EvcDepth ? int'((recorded - EvcDepth) % EvcDepth) : 0;
  tb_check(status[0] && !status[1] && !status[2] && status[14:4] == expected_count &&
           status[25:16] == expected_start,
           $sformatf("%s: armed with %0d beats recorded, CAP_STATUS %s", where, recorded,
                     evc_status_text(status)));
  ag_capture_trigger();
  plan = evc_plan(arm_edge, evw_trigger_edge, pre, post);
  ag_capture_dump(entries, 40_000);
  evc_status(status);
  $display("%s: PRE %0d POST %0d, trigger after %0d strobes: %0d entries (%0d + %0d expected), %s",
           where, pre, post, strobes_before, entries.size(), plan.pre, plan.post,
           evc_status_text(status));
  void'(evc_compare(entries, plan, where));
endtask

// LIMITS OF PRE AND POST
task automatic test_evcap_cap_limits();
  tb_op_t op;
  longint pgood_clocks;
  int unsigned value;
  tb_watchdog(1_500_000);
  op = tb_op_default();
  tb_start(op, tb_soft_slew(op), pgood_clocks);
  tb_wait_us(10.0);
  ag_reg_read(ag_reg("CAP_DATA_HI"), value);
  tb_check(value == 0, $sformatf("CAP_DATA_HI reads 0x%08h before any CAP_DATA_LO read", value));
  tb_ts_calibrate();

  evc_software(0, 1024, 20, "PRE 0, POST 1024");
  evc_software(1024, 0, 1100, "PRE 1024, POST 0, more than 1024 recorded");
  evc_software(1024, 1024, 30, "PRE 1024, POST 1024, trigger after 30");
  evc_software(2000, 5, 1030, "PRE 2000 acts as 1024");
  evc_software(0, 0, 10, "PRE 0, POST 0");
  evc_software(1, 1, 10, "PRE 1, POST 1");
  evc_software(333, 777, 400, "PRE 333, POST 777");
  evc_software(301, 9, 40, "PRE 301, trigger after 40");
  evc_software(7, 1017, 1040, "PRE 7, POST 1017");
endtask

// BUS ACCESS AROUND A CAPTURE
task automatic test_evcap_cap_access();
  tb_op_t op;
  longint pgood_clocks;
  tb_cap_entry_t entries[$];
  int unsigned status;
  int unsigned value;
  int unsigned high_word;
  int unsigned index;
  bit slverr;
  evc_plan_t plan;
  longint arm_edge;
  tb_watchdog(1_000_000);
  op = tb_op_default();
  tb_start(op, tb_soft_slew(op), pgood_clocks);
  tb_wait_us(10.0);
  tb_ts_calibrate();

  // after the capture: one wait state, and CAP_DATA_HI keeps the high word
  ag_reg_write(ag_reg("CAP_INDEX"), 3);
  ag_apb_read(ag_reg("CAP_DATA_LO"), value, slverr);
  tb_check(!slverr && evw_last_waits == 1,
           $sformatf("CAP_DATA_LO after a capture: PSLVERR %0d, %0d wait states", slverr,
                     evw_last_waits));
  ag_reg_read(ag_reg("CAP_DATA_HI"), high_word);
  ag_reg_read(ag_reg("CAP_INDEX"), index);
  tb_check(index == 4, $sformatf("CAP_INDEX %0d after reading entry 3", index));

  // refused while armed: PSLVERR, zero data, no wait, CAP_DATA_HI kept
  ag_capture_arm(SOFTWARE, 100, 200);
  evc_wait_strobes(50);
  ag_apb_read(ag_reg("CAP_DATA_LO"), value, slverr);
  tb_check(slverr && value == 0 && evw_last_waits == 0,
           $sformatf("CAP_DATA_LO while armed: PSLVERR %0d, data 0x%08h, %0d wait states", slverr,
                     value, evw_last_waits));
  ag_reg_read(ag_reg("CAP_DATA_HI"), value);
  tb_check(value == high_word,
           $sformatf("CAP_DATA_HI 0x%08h after a refused read, 0x%08h before", value, high_word));

  // re-arm while armed, trigger after fewer than PRE beats
  evc_wait_strobes(10);
  ag_capture_arm(SOFTWARE, 100, 200);
  arm_edge = evw_arm_edge;
  evc_wait_strobes(30);
  ag_capture_trigger();
  plan = evc_plan(arm_edge, evw_trigger_edge, 100, 200);
  evc_wait_strobes(100);
  ag_apb_read(ag_reg("CAP_DATA_LO"), value, slverr);
  tb_check(slverr && value == 0 && evw_last_waits == 0,
           $sformatf("CAP_DATA_LO after the trigger: PSLVERR %0d, data 0x%08h, %0d wait states",
                     slverr, value, evw_last_waits));
  ag_capture_dump(entries, 40_000);
  $display("re-arm: %0d entries, %0d + %0d expected", entries.size(), plan.pre, plan.post);
  void'(evc_compare(entries, plan, "re-arm while armed"));
  ag_apb_read(ag_reg("CAP_DATA_LO"), value, slverr);
  tb_check(!slverr && evw_last_waits == 1,
           $sformatf("CAP_DATA_LO after DONE: PSLVERR %0d, %0d wait states", slverr,
                     evw_last_waits));

  // a trigger while not armed, and ARM with TRIGGER in one write
  ag_capture_trigger();
  tb_wait_clocks(8);
  evc_status(status);
  tb_check(status[2] && !status[0], $sformatf("trigger while done: %s", evc_status_text(status)));
  ag_reg_write(ag_reg("CAP_CTRL"), SOFTWARE);
  ag_reg_write(ag_reg("CAP_COUNT"), (4 << 16) | 4);
  ag_reg_write(ag_reg("CAP_CMD"), 3);
  tb_wait_clocks(40);
  evc_status(status);
  tb_check(status[0] && !status[1] && !status[2],
           $sformatf("ARM with TRIGGER: %s", evc_status_text(status)));

  // another source is ignored, TRIGGER 3 acts as software
  ag_reg_write(ag_reg("CAP_CTRL"), FAULT);
  ag_capture_trigger();
  tb_wait_clocks(40);
  evc_status(status);
  tb_check(status[0] && !status[1], $sformatf("software trigger with CAP_CTRL FAULT: %s",
                                              evc_status_text(status)));
  ag_reg_write(ag_reg("CAP_CTRL"), 3);
  ag_capture_trigger();
  ag_capture_dump(entries, 20_000);
  tb_check(entries.size() == 8, $sformatf("CAP_CTRL 3 with a software trigger: %0d entries",
                                          entries.size()));
  ag_reg_read(ag_reg("IRQ_STATUS"), value);
  tb_check(value[5], $sformatf("IRQ_STATUS 0x%08h after a capture", value));
endtask

// TRANSIENT TRIGGER
// The trip opens the trigger in the clock of its beat, three clocks after the
// beat of the pair's second sample, so that sample is the last pre-trigger
// entry. Two captures: PRE 17 with POST 1023 (POST cut to 1007) and PRE 513
// with POST 511.
task automatic evc_transient(input int pre, input int post, input real amps,
                             input string where);
  tb_cap_entry_t entries[$];
  tob_step_t step;
  evc_plan_t plan;
  longint arm_edge;
  longint trip_index;
  longint second;
  ag_capture_arm(TRANSIENT, pre, post);
  arm_edge = evw_arm_edge;
  evc_wait_strobes(pre + 20);
  tob_step_begin(amps, 0.0, 1.0, step, 1'b0);
  tob_step_end(1.0, NumPhases, 150.0, step);
  ag_capture_dump(entries, 40_000);
  tob_check_logged(step, where, -1);
  if (step.trip_clock < 0) return;
  trip_index = vlog_at_or_after(step.trip_clock);
  if (trip_index < 0 || vlog_clock[trip_index % VlogDepth] != step.trip_clock) begin
    tb_fail($sformatf("%s: trip_ts %0d is no strobe of the rig", where, step.entry.trip_ts));
    return;
  end
  second = vlog_clock[(trip_index + 1) % VlogDepth];
  plan = evc_plan(arm_edge, second + EvcBeatDelay + 3, pre, post);
  $display("%s: trip pair at clocks %0d and %0d, %0d entries (%0d + %0d expected)", where,
           step.trip_clock, second, entries.size(), plan.pre, plan.post);
  // the front end may judge samples of the step itself suspect
  void'(evc_compare(entries, plan, where, 1'b1, 1'b0));
  tob_expect_recovered(1.0, where);
endtask

task automatic test_evcap_cap_transient();
  tb_op_t op;
  tb_watchdog(1_500_000);
  op = tb_op_default();
  tob_start(op, TOB);
  tob_load_slow(40.0);
  evc_transient(17, 1023, 120.0, "transient PRE 17 POST 1023");
  tob_load_slow(40.0);
  evc_transient(513, 511, 120.0, "transient PRE 513 POST 511");
endtask

// FAULT TRIGGER AND RESET
// A driver fault triggers a capture with PRE 5 and POST 1024 (cut to 1019).
// The trigger clock lies a few clocks after the fault bit rises, so each of
// the clocks up to eight later is tried and the first that fits is printed.
// A reset then ends a software capture halfway, and the first access after
// reset is driven on the pins.
task automatic evc_reset_access(input int late, input int unsigned addr, input int unsigned expected,
                                input string where);
  int waits;
  int unsigned data;
  bit slverr;
  @(posedge clk);
  #1ns;
  rst_n = 1'b0;
  reset_count++;
  apb_psel = 1'b0;
  apb_penable = 1'b0;
  tb_shadow_reset();
  repeat (4) @(posedge clk);
  if (late) begin
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
  end
  // setup cycle in the clock in which rst_ni rises, or one clock later
  apb_psel <= 1'b1;
  apb_penable <= 1'b0;
  apb_pwrite <= 1'b0;
  apb_paddr <= addr[ApbAddrW-1:0];
  apb_pstrb <= 4'b0000;
  apb_pprot <= 3'b000;
  if (!late) begin
    @(negedge clk);
    rst_n = 1'b1;
  end
  @(posedge clk);
  apb_penable <= 1'b1;
  waits = 0;
  forever begin
    @(negedge clk);
    if (apb_pready === 1'b1 || waits > 8) break;
    waits++;
  end
  data = apb_prdata;
  slverr = apb_pslverr;
  @(posedge clk);
  apb_psel <= 1'b0;
  apb_penable <= 1'b0;
  $display("%s: %0d wait states, data 0x%08h, PSLVERR %0d", where, waits, data, slverr);
  tb_check(waits == (late ? 0 : 1) && data == expected && !slverr,
           $sformatf("%s: %0d wait states, data 0x%08h, PSLVERR %0d; expected %0d, 0x%08h", where,
                     waits, data, slverr, late ? 0 : 1, expected));
endtask

task automatic test_evcap_cap_reset();
  tb_op_t op;
  longint pgood_clocks;
  tb_cap_entry_t entries[$];
  int unsigned status;
  int unsigned value;
  evc_plan_t plan;
  longint arm_edge;
  longint fault_clock;
  int fit;
  bit slverr;
  tb_watchdog(1_500_000);
  op = tb_op_default();
  tb_start(op, tb_soft_slew(op), pgood_clocks);
  tb_wait_us(10.0);
  tb_ts_calibrate();

  // fault trigger
  tb_load(0.0, 1000.0);
  tb_wait_us(5.0);
  ag_capture_arm(FAULT, 5, 1024);
  arm_edge = evw_arm_edge;
  evc_wait_strobes(20);
  @(posedge clk);
  #1ns;
  fault_clock = tb_clock();
  ag_driver_fault(1, 1'b1);
  ag_capture_dump(entries, 40_000);
  ag_driver_fault(1, 1'b0);
  tb_kill_disarm();
  fit = -1;
  for (int d = 0; d <= 8 && fit < 0; d++) begin
    plan = evc_plan(arm_edge, fault_clock + d, 5, 1024);
    if (evc_compare(entries, plan, "fault", 1'b0) == 0) fit = d;
  end
  $display("fault trigger: %0d entries, matching a trigger %0d clocks after the fault bit", entries.size(),
           fit);
  plan = evc_plan(arm_edge, fault_clock + (fit < 0 ? 2 : fit), 5, 1024);
  if (fit < 0) void'(evc_compare(entries, plan, "fault trigger"));
  tb_check(entries.size() == 5 + 1019, $sformatf("fault trigger: %0d entries, expected 1024",
                                                 entries.size()));

  // reset halfway through a software capture
  ag_reg_write(ag_reg("FAULT_CLEAR"), 1);
  ag_capture_arm(SOFTWARE, 200, 600);
  evc_wait_strobes(250);
  ag_capture_trigger();
  ag_reg_write(ag_reg("CAP_INDEX"), 5);
  evc_wait_strobes(300);
  evc_status(status);
  tb_check(status[0] && status[1] && !status[2],
           $sformatf("before the reset: %s", evc_status_text(status)));
  tb_reset(3);
  repeat (4) @(posedge clk);
  evc_status(status);
  tb_check(status == 0, $sformatf("CAP_STATUS 0x%08h after the reset", status));
  ag_reg_read(ag_reg("CAP_CTRL"), value);
  tb_check(value == 0, $sformatf("CAP_CTRL 0x%08h after the reset", value));
  ag_reg_read(ag_reg("CAP_COUNT"), value);
  tb_check(value == 32'h0300_0100, $sformatf("CAP_COUNT 0x%08h after the reset", value));
  ag_reg_read(ag_reg("CAP_INDEX"), value);
  tb_check(value == 0, $sformatf("CAP_INDEX 0x%08h after the reset", value));
  ag_reg_read(ag_reg("CAP_DATA_HI"), value);
  tb_check(value == 0, $sformatf("CAP_DATA_HI 0x%08h after the reset", value));
  ag_reg_read(ag_reg("IRQ_STATUS"), value);
  tb_check(value == 0, $sformatf("IRQ_STATUS 0x%08h after the reset", value));
  ag_apb_read(ag_reg("CAP_DATA_LO"), value, slverr);
  tb_check(!slverr && evw_last_waits == 1,
           $sformatf("CAP_DATA_LO after the reset: PSLVERR %0d, %0d wait states", slverr,
                     evw_last_waits));
  tb_wait_clocks(200);
  evc_status(status);
  tb_check(status == 0, $sformatf("CAP_STATUS 0x%08h 200 clocks after the reset", status));

  // first access after reset
  evc_reset_access(0, ag_reg("CAP_COUNT"), 32'h0300_0100, "setup in the clock rst_ni rises");
  evc_reset_access(1, ag_reg("CAP_COUNT"), 32'h0300_0100, "setup one clock later");
  evc_reset_access(0, ag_reg("CAP_STATUS"), 0, "CAP_STATUS in the clock rst_ni rises");
endtask
