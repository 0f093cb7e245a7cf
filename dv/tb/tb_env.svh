// OPERATING POINTS
localparam real RatedPhaseAmps = 25.0;
localparam real ClockMhz = 1000.0 * 1000.0 / ClockPs;

typedef struct {
  int  phases;
  int  fsw_khz;
  int  vin_mv;
  int  vout_mv;
  real load_share;  // of rated current of the active phases
  int  l_nh;
  int  c_uf;
  int  esr_uohm;
} tb_op_t;

function automatic tb_op_t tb_op(input int phases, input int fsw_khz, input int vin_mv,
                                 input int vout_mv, input real load_share);
  tb_op_t op;
  op.phases = phases;
  op.fsw_khz = fsw_khz;
  op.vin_mv = vin_mv;
  op.vout_mv = vout_mv;
  op.load_share = load_share;
  op.l_nh = 120;
  op.c_uf = 1000;
  op.esr_uohm = 300;
  return op;
endfunction

function automatic tb_op_t tb_op_default();
  return tb_op(8, 1000, 12000, 1000, 0.2);
endfunction

function automatic int tb_period_ticks(input int fsw_khz);
  return $rtoi(ClockMhz * 1000.0 / fsw_khz + 0.5);
endfunction

// Soft-start slew that charges the output capacitor with at most a quarter of
// the rated current of the active phases, and never faster than 20 mV/us.
function automatic int tb_soft_slew(input tb_op_t op);
  int slew;
  slew = $rtoi(0.25 * RatedPhaseAmps * op.phases / op.c_uf * 1e6);
  return slew > 20_000 ? 20_000 : slew;
endfunction

// output voltage code of a level in mV
function automatic int tb_code_of(input real mv);
  return $rtoi(mv * 2.0 + 0.5);
endfunction

function automatic real tb_op_load(input tb_op_t op);
  return op.load_share * RatedPhaseAmps * op.phases;
endfunction

function automatic string tb_op_text(input tb_op_t op);
  return $sformatf("%0d phases, %0d kHz, %0.1f V in, %0.3f V out, %0.1f A", op.phases,
                   op.fsw_khz, op.vin_mv / 1000.0, op.vout_mv / 1000.0, tb_op_load(op));
endfunction

// PLANT SET-UP
task automatic tb_plant_setup(input tb_op_t op);
  for (int k = 0; k < NumPhases; k++) tb_plant_phase(k, op.l_nh, 0.2);
  tb_plant_output(op.c_uf, op.esr_uohm / 1000.0);
  tb_plant_vin(op.vin_mv / 1000.0);
endtask

// COMPENSATOR COEFFICIENTS
// Taken from the case file for the operating point, never from the block.
// +COEF_FILE=<path> reads another file of the same form.
task automatic tb_coef_program(input tb_op_t op, input int bank);
  int coef[7];
  int rate;
  int base;
  if (tb_coef_lookup(op.phases, op.fsw_khz, op.vin_mv, op.vout_mv, rate, coef) != 0) begin
    tb_fail($sformatf("no compensator coefficients for %s", tb_op_text(op)));
    return;
  end
  base = ag_reg(bank ? "COEF1_B0" : "COEF0_B0");
  for (int i = 0; i < 7; i++) ag_reg_write(base + 4 * i, coef[i] & 32'h00ff_ffff);
  ag_reg_write(ag_reg("COMP_CFG"), (bank << 8) | (rate & 7));
  $display("coefficients for %s: rate %0d, b %0d %0d %0d %0d, a %0d %0d %0d", tb_op_text(op),
           rate, coef[0], coef[1], coef[2], coef[3], coef[4], coef[5], coef[6]);
endtask

// BRING-UP
// The plant starts discharged unless the test says otherwise, and the load is
// placed after power good. OV and UV sit at 120% and 80% of the target.
task automatic tb_program(input tb_op_t op, input int ss_slew_uv_per_us);
  ag_plant(op.l_nh, op.c_uf, op.esr_uohm, op.vin_mv);
  ag_phases(op.phases);
  ag_mode(LINEAR);
  ag_reg_write(ag_reg("DPWM_PERIOD"), tb_period_ticks(op.fsw_khz));
  tb_coef_program(op, 0);
  ag_reg_write(ag_reg("PROT_OVUV"), (tb_code_of(op.vout_mv * 0.8) << 16) |
                                    tb_code_of(op.vout_mv * 1.2));
  ag_reg_write(ag_reg("SEQ_SS_SLEW"), ss_slew_uv_per_us);
  ag_reg_write(ag_reg("VREF_TARGET"), op.vout_mv);
  ag_commit();
endtask

task automatic tb_wait_pgood(input longint timeout_clocks, output longint clocks, output bit ok);
  int unsigned status;
  longint start;
  start = tb_clock();
  ok = 0;
  while (tb_clock() - start < timeout_clocks) begin
    ag_reg_read(ag_reg("STATUS"), status);
    if (status[1]) begin
      ok = 1;
      break;
    end
    repeat (64) @(posedge clk);
  end
  clocks = tb_clock() - start;
endtask

// Soft start at the given slew, then the load. Returns with the output in
// regulation or with an error counted.
task automatic tb_start(input tb_op_t op, input int ss_slew_uv_per_us, output longint pgood_clocks);
  bit ok;
  longint ramp_clocks;
  tb_plant_setup(op);
  tb_program(op, ss_slew_uv_per_us);
  ramp_clocks = longint'(op.vout_mv) * 1000 * longint'(ClockMhz) / ss_slew_uv_per_us;
  ag_enable(1'b1);
  tb_wait_pgood(2 * ramp_clocks + 20_000, pgood_clocks, ok);
  if (!ok) tb_fail($sformatf("no power good within %0d clocks (output %0.4f V)", pgood_clocks,
                             tb_vout()));
  tb_load(tb_op_load(op), 1000.0);
endtask

// MEASUREMENT
typedef struct {
  real vmean;
  real vmin;
  real vmax;
  real imean[NumPhases];
  real ipp[NumPhases];
} tb_window_t;

task automatic tb_measure(input real us, output tb_window_t result);
  tb_stats_clear();
  tb_wait_us(us);
  result.vmean = tb_stats_vmean();
  result.vmin = tb_stats_vmin();
  result.vmax = tb_stats_vmax();
  for (int k = 0; k < NumPhases; k++) begin
    result.imean[k] = tb_stats_imean(k);
    result.ipp[k] = tb_stats_imax(k) - tb_stats_imin(k);
  end
endtask

// BENCH PWM
// Interleaved trailing-edge modulation with dead time, for running the stage
// without the block.
int bench_period = 333;
int bench_on = 28;
int bench_dead = 4;
int bench_phases = 8;
longint bench_count = 0;
phase_mask_t bench_hold_high = '0;  // gates while the modulator is off
phase_mask_t bench_hold_low = '0;

always @(posedge clk) begin
  if (!bench_pwm_on) begin
    bench_pwmh <= bench_hold_high;
    bench_pwml <= bench_hold_low;
  end else begin
    for (int k = 0; k < NumPhases; k++) begin
      int position;
      position = int'((bench_count + longint'(k * bench_period / bench_phases)) % bench_period);
      bench_pwmh[k] <= k < bench_phases && position < bench_on;
      bench_pwml[k] <= k < bench_phases && position >= bench_on + bench_dead &&
                       position < bench_period - bench_dead;
    end
    bench_count <= bench_count + 1;
  end
end

// Holds phase 0 of the bench gates for a number of clocks.
task automatic tb_bench_gate(input bit high, input bit low, input int clocks);
  bench_hold_high = {7'd0, high};
  bench_hold_low = {7'd0, low};
  repeat (clocks) @(posedge clk);
endtask

// SAMPLE MONITOR
// Averages what the converters hand to the block, and checks that no phase
// strobes more often than once every 8 clocks.
localparam int StrobeSpacingMin = 8;

longint mon_v_sum;
longint mon_v_count;
longint mon_i_sum[NumPhases];
longint mon_i_count[NumPhases];
longint mon_vin_sum;
longint mon_vin_count;
longint mon_i_last[NumPhases];
int     mon_spacing_errors = 0;

function automatic void tb_monitor_clear();
  mon_v_sum = 0;
  mon_v_count = 0;
  mon_vin_sum = 0;
  mon_vin_count = 0;
  for (int k = 0; k < NumPhases; k++) begin
    mon_i_sum[k] = 0;
    mon_i_count[k] = 0;
  end
endfunction

initial begin
  tb_monitor_clear();
  for (int k = 0; k < NumPhases; k++) mon_i_last[k] = -1000;
end

always @(posedge clk) begin
  longint now;
  now = tb_clock();
  if (vout_stb) begin
    mon_v_sum += longint'(vout_code);
    mon_v_count++;
  end
  if (vin_stb) begin
    mon_vin_sum += longint'(vin_code);
    mon_vin_count++;
  end
  for (int k = 0; k < NumPhases; k++) begin
    if (iph_stb[k]) begin
      if (now - mon_i_last[k] < StrobeSpacingMin) mon_spacing_errors++;
      mon_i_last[k] = now;
      mon_i_sum[k] += longint'(iph_code[k]) - longint'(IZeroCode);
      mon_i_count[k]++;
    end
  end
end

function automatic real tb_monitor_vout();
  return mon_v_count ? 0.5e-3 * real'(mon_v_sum) / real'(mon_v_count) : -1.0;
endfunction

function automatic real tb_monitor_vin();
  return mon_vin_count ? 4e-3 * real'(mon_vin_sum) / real'(mon_vin_count) : -1.0;
endfunction

function automatic real tb_monitor_iph(input int phase);
  return mon_i_count[phase] ? 0.09375 * real'(mon_i_sum[phase]) / real'(mon_i_count[phase]) : -1e9;
endfunction

// STATUS
localparam int StatusRun = 0;
localparam int StatusPgood = 1;
localparam int StatusKill = 5;
localparam int StatusLatched = 6;

task automatic tb_status(output int unsigned status);
  ag_reg_read(ag_reg("STATUS"), status);
endtask

// A kill or a sticky fault during a test that expects none is an error.
task automatic tb_expect_no_fault(input string where);
  int unsigned status;
  int unsigned faults;
  ag_reg_read(ag_reg("STATUS"), status);
  ag_reg_read(ag_reg("FAULT_STATUS"), faults);
  if (status[StatusKill] || faults[4:0] != 0)
    tb_fail($sformatf("%s: fault seen, STATUS 0x%08h FAULT_STATUS 0x%08h", where, status, faults));
endtask

// Waits until the tracked output has stayed inside its band for 20 us, or
// until the limit.
task automatic tb_wait_step(input real limit_us);
  localparam real QuietUs = 20.0;
  longint start;
  start = tb_clock();
  while (tb_clock() - start < longint'(limit_us * ClockMhz)) begin
    tb_wait_us(1.0);
    if (tb_track_inside() &&
        tb_clock() - start - tb_track_settle() > longint'(QuietUs * ClockMhz)) break;
  end
endtask

// FAULT RESPONSE
// Bounds from clock 0 to all gates off, per class, at the programmed minimum
// on-time. Voltage faults count from the first of two samples past the code
// and assume 8 clocks to the second and 8 more to the one that carries its
// verdict.
localparam int KillOc = 0;
localparam int KillOvUv = 1;
localparam int KillSensor = 2;
localparam int KillDriver = 3;

function automatic int tb_kill_bound(input int kind);
  int min_on;
  min_on = shadow_committed.min_on < 1 ? 1 : shadow_committed.min_on;
  case (kind)
    KillOc:     return 3 + min_on;
    KillOvUv:   return 16 + 3 + min_on;
    KillSensor: return 1 + min_on;
    default:    return 3 + min_on;
  endcase
endfunction

function automatic void tb_kill_arm(input int kind, input longint clock0, input string cause);
  kill_armed = 1'b1;
  kill_clock0 = clock0;
  kill_deadline = clock0 + tb_kill_bound(kind);
  kill_cause = cause;
  kill_seen_off = -1;
endfunction

function automatic void tb_kill_disarm();
  kill_armed = 1'b0;
endfunction

// Raises or drops a driver fault at the next falling edge, which is clock 0 of
// the driver class, and arms the bound on a rise.
task automatic ag_driver_fault(input int phase, input bit on);
  if (on) tb_kill_arm(KillDriver, tb_clock(), $sformatf("driver fault on phase %0d", phase));
  tb_drv_fault(phase, on);
endtask

// TRACE
// +TRACE_US=<n> prints the stage and the block's status every n microseconds.
initial begin
  real trace_us;
  if ($value$plusargs("TRACE_US=%f", trace_us)) begin
    forever begin
      tb_wait_us(trace_us);
      $display("trace %8.2f us: vout %0.4f V, load %0.1f A, phases %0.1f %0.1f %0.1f %0.1f %0.1f %0.1f %0.1f %0.1f A, gates %02h/%02h",
               tb_us(), tb_vout(), tb_iload(), tb_iph(0), tb_iph(1), tb_iph(2), tb_iph(3), tb_iph(4),
               tb_iph(5), tb_iph(6), tb_iph(7), pwmh, pwml);
    end
  end
end
