// MODEL IMPORTS
import "DPI-C" function int model_selftest_run();
import "DPI-C" function int model_dpi_ontime(input int duty, input int period);
import "DPI-C" function int model_dpi_ramp_steps(input int from_code, input int to_code,
                                                 input int slew_uv_per_us);
import "DPI-C" function int model_dpi_kill_bound(input int fault_class, input int min_on,
                                                 input int next_strobe, input int which);
import "DPI-C" function int model_dpi_ramp_steps_fine(input longint from_fine, input int to_code,
                                                      input int slew_uv_per_us);

// CYCLE COUNT AND PROBES
// OV and UV need two valid samples past the code, and the second one's verdict
// waits for the strobe after it, so it comes two spacings after clock 0.
localparam int VerdictSpacing = 2 * NominalSpacing;

// A value sampled at the rising edge that ends cycle n belongs to cycle n, so
// every bound below counts cycles exactly as the specification does.
longint      mdl_cycle = 0;
longint      mdl_ts_cycle[1 << TsW];  // strobe cycle of every timestamp
longint      mdl_last_any_on = -1;
longint      mdl_last_low_on = -1;
longint      mdl_kill_rise = -1;
longint      mdl_over_cycle = -1;
longint      mdl_first_over = -1;  // cleared by a test
longint      mdl_kill_over = -1;   // last over pulse up to the last kill rise
longint      mdl_sensor_rise = -1;
longint      mdl_drv_rise = -1;
longint      mdl_last_wrap = -1;
longint      mdl_commit_wrap = -1;  // last wrap at or before the last commit
int          mdl_wrap_count = 0;
int          mdl_wraps_at_write = 0;
int          mdl_wraps_at_commit = 0;
longint      mdl_last_commit = -1;
longint      mdl_commit_write = -1;  // cycle whose edge completed a COMMIT write
int          mdl_kill_count = 0;
longint      mdl_cfg_change = -1;  // last cycle in which the committed core record changed
cfg_core_t   mdl_cfg_q = '0;
int          mdl_over_count = 0;
int          mdl_preset_count = 0;
int          mdl_bank_changes = 0;
int          mdl_oc_events[NumPhases];  // cut starts per phase, cleared by a test
bit          mdl_bank_q = 1'b0;
bit          mdl_kill_q = 1'b0;
bit          mdl_sensor_q = 1'b0;
phase_mask_t mdl_drv_q = '0;

// first of two consecutive valid output samples past a threshold, armed by a test
int          mdl_v_watch = 0;  // 1 above, -1 below
int          mdl_v_level = 0;
longint      mdl_v_strobe = -1;
longint      mdl_v_past = -1;  // strobe of the previous beat when it was valid and past

always @(posedge clk) begin
  mdl_cycle++;
  mdl_ts_cycle[u_dut.now] = mdl_cycle;
  if (|pwmh || |pwml) mdl_last_any_on = mdl_cycle;
  if (|pwml) mdl_last_low_on = mdl_cycle;
  for (int k = 0; k < NumPhases; k++) if (u_dut.oc_event[k] === 1'b1) mdl_oc_events[k]++;
  if (|u_dut.over) begin
    mdl_over_cycle = mdl_cycle;
    if (mdl_first_over < 0) mdl_first_over = mdl_cycle;
    mdl_over_count++;
  end
  if (u_dut.kill === 1'b1 && !mdl_kill_q) begin
    mdl_kill_rise = mdl_cycle;
    mdl_kill_over = mdl_over_cycle;
    mdl_kill_count++;
  end
  mdl_kill_q = u_dut.kill === 1'b1;
  if ((u_dut.sensor_fault.vout || u_dut.sensor_fault.vin ||
       |(u_dut.sensor_fault.iph & u_dut.carry)) && !mdl_sensor_q)
    mdl_sensor_rise = mdl_cycle;
  mdl_sensor_q = u_dut.sensor_fault.vout || u_dut.sensor_fault.vin ||
                 |(u_dut.sensor_fault.iph & u_dut.carry);
  if (|(drv_fault & ~mdl_drv_q)) mdl_drv_rise = mdl_cycle;
  mdl_drv_q = drv_fault;
  if (u_dut.wrap === 1'b1) begin
    mdl_last_wrap = mdl_cycle;
    mdl_wrap_count++;
  end
  if (u_dut.commit === 1'b1) begin
    mdl_last_commit = mdl_cycle;
    mdl_commit_wrap = mdl_last_wrap;
    mdl_wraps_at_commit = mdl_wrap_count;
  end
  if (apb_psel && apb_penable && apb_pready === 1'b1 && apb_pwrite && apb_pwdata[0] &&
      apb_paddr == ApbAddrW'(tb_reg_offset("COMMIT")))
  begin
    mdl_commit_write = mdl_cycle;
    mdl_wraps_at_write = mdl_wrap_count;
  end
  if (u_dut.comp_bank !== mdl_bank_q) mdl_bank_changes++;
  mdl_bank_q = u_dut.comp_bank;
  if (u_dut.cfg_core !== mdl_cfg_q) mdl_cfg_change = mdl_cycle;
  mdl_cfg_q = u_dut.cfg_core;
  if (u_dut.seq_preset === 1'b1) begin
    mdl_preset_count++;
  end
  if (mdl_v_watch == 0) begin
    mdl_v_past = -1;
  end else if (mdl_v_strobe < 0 && u_dut.vout.beat) begin
    if (u_dut.vout.ok &&
        ((mdl_v_watch > 0 && int'(u_dut.vout.code) > mdl_v_level) ||
         (mdl_v_watch < 0 && int'(u_dut.vout.code) < mdl_v_level && u_dut.pgood))) begin
      if (mdl_v_past >= 0) mdl_v_strobe = mdl_v_past;
      mdl_v_past = mdl_ts_cycle[u_dut.vout.ts];
    end else begin
      mdl_v_past = -1;
    end
  end
end

// BUS TRAFFIC
// The bus driver serves one process, so traffic runs in place of a wait:
// reads of live registers with random idle cycles until the time is up or a
// kill is seen.
task automatic mdl_busy_wait(input longint cycles, input bit stop_at_kill = 1'b0);
  string names[5] = '{"STATUS", "TELEM_V", "TELEM_I", "TELEM_DUTY", "VREF_NOW"};
  longint end_cycle;
  longint kills;
  int unsigned value;
  end_cycle = mdl_cycle + cycles;
  kills = mdl_kill_count;
  while (mdl_cycle < end_cycle && !(stop_at_kill && mdl_kill_count != kills)) begin
    ag_reg_read(ag_reg(names[$urandom_range(4, 0)]), value);
    repeat ($urandom_range(40, 0)) @(posedge clk);
  end
endtask

function automatic longint mdl_us(input real us);
  return longint'(us * ClockMhz);
endfunction

// FAULT BOUNDS
// Gate-off cycles are measured from clock 0 once the kill has been held long
// enough for every gate to have settled.
task automatic mdl_check_kill(input string cls, input int fault_class, input longint clock0);
  int kill_bound;
  int low_bound;
  int all_bound;
  longint kill_at;
  longint low_off;
  longint all_off;
  int waited;
  kill_bound = model_dpi_kill_bound(fault_class, shadow_committed.min_on, VerdictSpacing, 0);
  low_bound = model_dpi_kill_bound(fault_class, shadow_committed.min_on, VerdictSpacing, 1);
  all_bound = model_dpi_kill_bound(fault_class, shadow_committed.min_on, VerdictSpacing, 2);
  waited = 0;
  while (mdl_kill_rise < clock0 && waited < 200_000) begin
    @(posedge clk);
    waited++;
  end
  if (mdl_kill_rise < clock0) begin
    tb_fail($sformatf("%s: no kill within %0d cycles of clock 0", cls, waited));
    return;
  end
  repeat (64) @(posedge clk);
  kill_at = mdl_kill_rise - clock0;
  low_off = (mdl_last_low_on < clock0 ? clock0 : mdl_last_low_on + 1) - clock0;
  all_off = (mdl_last_any_on < clock0 ? clock0 : mdl_last_any_on + 1) - clock0;
  $display("%s: clock 0 at cycle %0d, kill at +%0d (bound %0d), low sides off at +%0d (bound %0d), all gates off at +%0d (bound %0d)",
           cls, clock0, kill_at, kill_bound, low_off, low_bound, all_off, all_bound);
  tb_check(u_dut.kill === 1'b1, $sformatf("%s: kill did not hold", cls));
  tb_check(kill_at <= kill_bound, $sformatf("%s: kill %0d cycles after clock 0, bound %0d", cls,
                                            kill_at, kill_bound));
  tb_check(low_off <= low_bound, $sformatf("%s: low sides off %0d cycles after clock 0, bound %0d",
                                           cls, low_off, low_bound));
  tb_check(all_off <= all_bound, $sformatf("%s: gates off %0d cycles after clock 0, bound %0d",
                                           cls, all_off, all_bound));
endtask

function automatic int mdl_min_on();
  return shadow_committed.min_on > 1 ? shadow_committed.min_on : 1;
endfunction

task automatic mdl_expect_first(input int cls, input int chan);
  int unsigned first;
  ag_reg_read(ag_reg("FAULT_FIRST"), first);
  tb_check(first[0] && first[6:4] == cls[2:0] && first[11:8] == chan[3:0],
           $sformatf("FAULT_FIRST 0x%08h, expected class %0d channel %0d", first, cls, chan));
endtask

// Programs one protection field and commits it while running.
task automatic mdl_prot_ovuv(input int ov, input int uv);
  ag_reg_write(ag_reg("PROT_OVUV"), (uv << 16) | ov);
  ag_commit();
endtask

// CURRENT CONVERTER SETTINGS
// A channel is moved to an 8-clock period just after one of its strobes, so the
// next strobe still keeps its spacing.
task automatic mdl_iadc_set(input int phase, input real noise_lsb, input real outlier_rate,
                            input int outlier_lsb, input int offset_code);
  @(posedge clk iff iph_stb[phase] === 1'b1);
  tb_iadc_config(phase, 8, int'((tb_clock() - 1) % 8), noise_lsb, outlier_rate, outlier_lsb,
                 offset_code);
endtask

// STEADY START
task automatic mdl_start(input tb_op_t op);
  longint pgood_clocks;
  tb_vadc_config(0.0, 0.0, 0, 0.0, 0.0);
  tb_start(op, 30_000, pgood_clocks);
  tb_wait_us(20.0);
endtask

// DUTY HISTORY
// Compensator updates as seen at its boundary, for bump checks.
int mdl_duty_log[$];
longint mdl_duty_cycle[$];

always @(posedge clk) begin
  if (u_dut.duty_update === 1'b1) begin
    mdl_duty_log.push_back(int'(u_dut.duty));
    mdl_duty_cycle.push_back(mdl_cycle);
    if (mdl_duty_log.size() > 4096) begin
      void'(mdl_duty_log.pop_front());
      void'(mdl_duty_cycle.pop_front());
    end
  end
end

// Largest change between consecutive updates in the given cycle window.
function automatic int mdl_duty_step_max(input longint from_cycle, input longint to_cycle);
  int worst;
  worst = 0;
  for (int i = 1; i < mdl_duty_log.size(); i++) begin
    if (mdl_duty_cycle[i] >= from_cycle && mdl_duty_cycle[i] <= to_cycle) begin
      int step;
      step = mdl_duty_log[i] - mdl_duty_log[i-1];
      if (step < 0) step = -step;
      if (step > worst) worst = step;
    end
  end
  return worst;
endfunction

// Change of the duty across a boundary cycle, from the last update before it to
// the first after it.
function automatic int mdl_duty_across(input longint boundary);
  int prior;
  int next;
  prior = -1;
  next = -1;
  for (int i = 0; i < mdl_duty_log.size(); i++) begin
    if (mdl_duty_cycle[i] < boundary) prior = mdl_duty_log[i];
    else if (next < 0) next = mdl_duty_log[i];
  end
  if (prior < 0 || next < 0) return -1;
  return next > prior ? next - prior : prior - next;
endfunction

function automatic int mdl_comp_mismatches();
  return int'(u_dut.u_comp_check.mismatches + u_dut.u_comp_check.strays);
endfunction
