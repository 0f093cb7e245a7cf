// MODEL IMPORTS
import "DPI-C" function int tb_tob_ideal(
  input int phases,
  input real l_nh,
  input real c_uf,
  input real esr_mohm,
  input real vin_v,
  input real vref_v,
  input real i_max_a,
  input real i_min_a,
  input int t_on_max,
  input int t_off_max,
  input int t_hold_max,
  input real dcr_mohm,
  input real i_from_a,
  input real i_to_a,
  input real edge_ns,
  input real delay_ns,
  input real band_v,
  output real peak_v,
  output real settle_ns,
  output real t_on_ns,
  output real t_off_ns,
  output real t_hold_ns,
  output int high_first
);

import "DPI-C" function void tb_tob_ideal_carriers(
  input int period,
  input int position0,
  input int position1,
  input int position2,
  input int position3,
  input int position4,
  input int position5,
  input int position6,
  input int position7
);

// TRANSIENT SETTINGS
// Reset values of the transient registers, as the register map gives them.
localparam int TobLatencyLimit = 48;  // three voltage samples plus 24 clocks
localparam int TobTakeoverBudget = 44;  // trip by 21, solve 20, override 3
localparam real TobRatedAmps = 200.0;
localparam int TobTimeMax = 8000;  // CBS_TMAX and CBS_THOLD reset values
localparam int TobSettleBand = 20;  // CBS_SETTLE.BAND reset value
localparam real TobDcrMohm = 0.2;
localparam int StatusEventOpen = 7;
localparam int StatusRampBusy = 4;
localparam int StatusCommitPending = 2;

// Register fields taken from the header at time zero. A test that programs
// CBS_WINDOW sets the window variables, which the ideal model then keeps.
int tob_thresh_low;
int tob_window_max_code;  // per phase, current LSB
int tob_window_min_code;
bit tob_window_programmed = 1'b0;
real tob_window_max_amps;
real tob_window_min_amps;

initial begin
  tob_thresh_low = tm_reset("TDET_THRESH.LOW");
  tob_window_max_code = tm_reset("CBS_WINDOW.I_MAX");
  tob_window_min_code = tb_sext(tm_reset("CBS_WINDOW.I_MIN"), 11);
  tob_window_amps();
end

function automatic void tob_window_amps();
  tob_window_max_amps = tob_window_max_code * 0.09375;
  tob_window_min_amps = tob_window_min_code * 0.09375;
endfunction

// I_MAX at the OC limit minus half the peak-to-peak ripple, as software must
// program it where the reset value would let the ripple reach the limit
function automatic void tob_window_for_ripple(input tb_op_t op);
  real vin_v, vout_v, ripple_a, oc_a;
  vin_v = op.vin_mv / 1000.0;
  vout_v = op.vout_mv / 1000.0;
  ripple_a = (vin_v - vout_v) * (vout_v / vin_v) / (op.l_nh * 1e-9 * op.fsw_khz * 1e3);
  oc_a = (tm_reset("PROT_OC.LIMIT") - 427) * 0.09375;
  tob_window_max_code = $rtoi($floor((oc_a - ripple_a / 2.0) / 0.09375));
  tob_window_programmed = 1'b1;
  tob_window_amps();
  $display("CBS_WINDOW.I_MAX %0d (%0.2f A): OC limit %0.2f A, ripple %0.2f A peak to peak",
           tob_window_max_code, tob_window_max_amps, oc_a, ripple_a);
endfunction

task automatic tob_program_window();
  ag_reg_write(ag_reg("CBS_WINDOW"), ((tob_window_min_code & 32'h7ff) << 16) |
                                     (tob_window_max_code & 32'h7ff));
  ag_commit();
endtask

int tob_t_off_max = TobTimeMax;  // the test's own CBS_TMAX, for the ideal model
int tob_t_on_max = TobTimeMax;
int tob_worst_latency = -1;
int tob_latency_checked = 0;

// PIN RECORD
// Gates of the last 262,144 cycles, numbered as the pin watch numbers them.
localparam int PinRingDepth = 1 << 18;

byte unsigned pin_high_ring[PinRingDepth];
byte unsigned pin_low_ring[PinRingDepth];

always @(posedge clk) begin
  longint cycle;
  cycle = tb_clock() - 1;
  if (cycle >= 0) begin
    pin_high_ring[cycle % PinRingDepth] = rst_n === 1'b1 ? pwmh : 8'h00;
    pin_low_ring[cycle % PinRingDepth] = rst_n === 1'b1 ? pwml : 8'h00;
  end
end

function automatic int pin_high_at(input longint cycle);
  return int'(pin_high_ring[cycle % PinRingDepth]);
endfunction

function automatic int pin_low_at(input longint cycle);
  return int'(pin_low_ring[cycle % PinRingDepth]);
endfunction

// Phases whose low side falls or whose high side rises in the cycle. The
// override moves every active phase in the same cycle, while the interleaved
// carriers never start two phases together.
function automatic int pin_up_edges(input longint cycle);
  int falls;
  int rises;
  falls = pin_low_at(cycle - 1) & ~pin_low_at(cycle);
  rises = pin_high_at(cycle) & ~pin_high_at(cycle - 1);
  return $countones(8'(falls | rises));
endfunction

function automatic longint pin_first_coincident(input longint from, input longint to,
                                                input int phases);
  int need;
  need = phases < 2 ? 1 : 2;
  for (longint c = from; c <= to; c++) if (pin_up_edges(c) >= need) return c;
  return -1;
endfunction

// cycles in which every phase of a mask has its high side on
function automatic int pin_all_high_cycles(input longint from, input longint to, input int mask);
  int count;
  count = 0;
  for (longint c = from; c <= to; c++) if ((pin_high_at(c) & mask) == mask) count++;
  return count;
endfunction

// Waits for the first cycle in which the override moves two phases together.
// The cycle before the present one is judged, because the ring may not hold
// the present one yet.
task automatic tob_wait_override_edge(input longint limit, output longint edge_at);
  longint start;
  edge_at = -1;
  start = tb_clock();
  while (edge_at < 0 && tb_clock() - start < limit) begin
    @(posedge clk);
    if (pin_up_edges(tb_clock() - 2) >= 2) edge_at = tb_clock() - 2;
  end
endtask

// PLANT RECORD
// The rig steps the plant once per voltage-sample interval, at clocks that are
// multiples of NominalSpacing, so the summed inductor current, the load and the
// output are kept once per interval over the last 32,768 intervals.
localparam int PlantRingDepth = 1 << 15;

bit     tob_ring_on = 1'b0;
longint plant_ring_count = 0;
longint plant_clock_ring[PlantRingDepth];
real    plant_isum_ring[PlantRingDepth];
real    plant_iload_ring[PlantRingDepth];
real    plant_vout_ring[PlantRingDepth];

always @(posedge clk) begin
  if (tob_ring_on && tb_clock() % NominalSpacing == 0) begin
    int slot;
    real amps;
    slot = int'(plant_ring_count % PlantRingDepth);
    amps = 0.0;
    for (int k = 0; k < NumPhases; k++) amps += tb_iph(k);
    plant_clock_ring[slot] = tb_clock();
    plant_isum_ring[slot] = amps;
    plant_iload_ring[slot] = tb_iload();
    plant_vout_ring[slot] = tb_vout();
    plant_ring_count++;
  end
end

// Plant values at a past clock, interpolated between the two records around
// it. Returns 0 when the record no longer holds that clock.
function automatic bit plant_at(input longint clock, output real isum, output real iload,
                                output real vout);
  longint first;
  first = plant_ring_count > PlantRingDepth ? plant_ring_count - PlantRingDepth : 0;
  for (longint i = plant_ring_count - 1; i > first; i--) begin
    int now;
    int earlier;
    now = int'(i % PlantRingDepth);
    earlier = int'((i - 1) % PlantRingDepth);
    if (plant_clock_ring[earlier] <= clock && plant_clock_ring[now] >= clock) begin
      real weight;
      weight = real'(clock - plant_clock_ring[earlier]) /
               real'(plant_clock_ring[now] - plant_clock_ring[earlier]);
      isum = plant_isum_ring[earlier] + weight * (plant_isum_ring[now] - plant_isum_ring[earlier]);
      iload = plant_iload_ring[earlier] + weight * (plant_iload_ring[now] - plant_iload_ring[earlier]);
      vout = plant_vout_ring[earlier] + weight * (plant_vout_ring[now] - plant_vout_ring[earlier]);
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

function automatic int tob_mask(input int phases);
  return (1 << phases) - 1;
endfunction

// SET-UP
int tob_ov_extra_mv = 0;  // OV above the output, 0 for 50% of it

function automatic int tob_ov_mv(input tb_op_t op);
  return op.vout_mv + (tob_ov_extra_mv > 0 ? tob_ov_extra_mv : op.vout_mv / 2);
endfunction

// Starts in LINEAR as every closed-loop test does, then commits the mode and
// calibrates the timestamps against the strobe log.
task automatic tob_start(input tb_op_t op, input int mode, input int coef_fsw_khz = 0,
                         input int coef_vin_mv = 0);
  longint pgood_clocks;
  watch_period = tb_period_ticks(op.fsw_khz);
  tob_model_c_uf = op.c_uf;
  tob_model_esr_uohm = op.esr_uohm;
  tob_t_off_max = TobTimeMax;
  tob_t_on_max = TobTimeMax;
  if (coef_fsw_khz != 0) begin
    // A point that the case file lacks runs on the coefficients of a
    // neighbouring point. The bench programs them after tb_program.
    tb_op_t lookup;
    lookup = op;
    lookup.fsw_khz = coef_fsw_khz;
    lookup.vin_mv = coef_vin_mv;
    tb_plant_setup(op);
    ag_plant(op.l_nh, op.c_uf, op.esr_uohm, op.vin_mv);
    ag_phases(op.phases);
    ag_mode(LINEAR);
    ag_reg_write(ag_reg("DPWM_PERIOD"), tb_period_ticks(op.fsw_khz));
    tb_coef_program(lookup, 0);
    ag_reg_write(ag_reg("PROT_OVUV"), (tb_code_of(op.vout_mv * 0.8) << 16) |
                                      tb_code_of(op.vout_mv * 1.2));
    ag_reg_write(ag_reg("SEQ_SS_SLEW"), tb_soft_slew(op));
    ag_reg_write(ag_reg("VREF_TARGET"), op.vout_mv);
    ag_commit();
    ag_enable(1'b1);
    begin
      bit ok;
      tb_wait_pgood(2 * longint'(op.vout_mv) * 1000 * longint'(ClockMhz) / tb_soft_slew(op) + 20_000,
                    pgood_clocks, ok);
      if (!ok) tb_fail($sformatf("no power good within %0d clocks", pgood_clocks));
    end
    tb_load(tb_op_load(op), 1000.0);
  end else begin
    tb_start(op, tb_soft_slew(op), pgood_clocks);
  end
  tb_wait_us(20.0);
  // OV at 120% would end full-load releases that even the ideal response
  // cannot keep below it, so the transient tests move it up
  ag_reg_write(ag_reg("PROT_OVUV"), (tb_code_of(op.vout_mv * 0.8) << 16) |
                                    (tob_ov_mv(op) * 2 > 4095 ? 4095 : tob_ov_mv(op) * 2));
  ag_mode(mode);
  ag_commit();
  tb_wait_us(5.0);
  tb_ts_calibrate();
endtask

// Moves the load slowly, so that no event opens on the way, and waits for the
// loop to settle there.
task automatic tob_load_slow(input real amps, input real settle_us = 25.0);
  real edge_us;
  edge_us = (amps > tb_iload() ? amps - tb_iload() : tb_iload() - amps) / 4.0;
  if (edge_us < 1.0) edge_us = 1.0;
  tb_load(amps, edge_us * 1000.0);
  tb_wait_us(edge_us);
  tob_wait_closed(400_000);
  tb_wait_us(settle_us);
endtask

// EVENTS
task automatic tob_status(output int unsigned status);
  ag_reg_read(ag_reg("STATUS"), status);
endtask

// Waits until no event is open, up to a limit in clocks.
task automatic tob_wait_closed(input longint limit);
  int unsigned status;
  longint start;
  start = tb_clock();
  tob_status(status);
  while (status[StatusEventOpen] && tb_clock() - start < limit) begin
    repeat (16) @(posedge clk);
    tob_status(status);
  end
  if (status[StatusEventOpen]) tb_fail($sformatf("event still open after %0d clocks", limit));
endtask

// One step and what the bench saw of it.
typedef struct {
  real    from_a;
  real    to_a;
  real    edge_ns;
  longint step_clock;  // first tick with the new load
  longint t0;  // strobe of the first voltage sample after the step starts
  longint opened;  // first poll that saw EVENT_OPEN, -1 for none
  longint closed;
  int     total_before;
  int     total_after;
  tb_event_t entry;
  longint trip_clock;  // rig clock of trip_ts, -1 without an entry
  longint takeover_clock;
  longint end_point;  // latency end point at the pins, -1 when none
  int     latency;
  real    peak_v;  // signed v - vref at the largest deviation, tick resolution
  real    settle_us;
  real    vmin;
  real    vmax;
  real    imin[NumPhases];
  real    imax[NumPhases];
  int     code_min[NumPhases];
  int     code_max[NumPhases];
  string  trip_window;  // verdicts around the trigger, from a small capture
  bit     model_tripped;
  longint model_trip_clock;  // strobe of the first sample of the model's trip pair
  longint model_beat_clock;  // clock of the model's trip beat, the ideal's takeover
  longint handback_clock;  // takeover plus the logged intervals, -1 without an override
  real    handback_isum;  // plant's summed inductor current there
  real    handback_iload;
  real    handback_dev_v;
  real    after_peak_v;  // largest output deviation from the handback on
} tob_step_t;

// current codes seen during a step, per phase
int  tob_code_min[NumPhases];
int  tob_code_max[NumPhases];

always @(posedge clk) begin
  for (int k = 0; k < NumPhases; k++) begin
    if (rst_n === 1'b1 && iph_stb[k] === 1'b1) begin
      if (int'(iph_code[k]) < tob_code_min[k]) tob_code_min[k] = int'(iph_code[k]);
      if (int'(iph_code[k]) > tob_code_max[k]) tob_code_max[k] = int'(iph_code[k]);
    end
  end
end

function automatic void tob_codes_clear();
  for (int k = 0; k < NumPhases; k++) begin
    tob_code_min[k] = 1 << 20;
    tob_code_max[k] = -1;
  end
endfunction

// Applies a step in the clock after a voltage strobe, so that the first
// sample to see it is a whole interval later, and starts the trackers.
task automatic tob_step_begin(input real amps, input real edge_ns, input real vref_v,
                              output tob_step_t step, input bit watch_trip = 1'b1);
  int total;
  int lost;
  // a small capture on the trip shows the verdicts of the samples around it
  if (watch_trip) ag_capture_arm(TRANSIENT, 6, 6);
  step.trip_window = "";
  ag_event_count(total, lost);
  step.total_before = total;
  step.from_a = tb_iload();
  step.to_a = amps;
  step.edge_ns = edge_ns;
  step.opened = -1;
  step.closed = -1;
  step.trip_clock = -1;
  step.takeover_clock = -1;
  step.end_point = -1;
  step.latency = -1;
  step.t0 = -1;
  step.entry.valid = 0;
  step.model_tripped = 1'b0;
  step.model_trip_clock = -1;
  step.model_beat_clock = -1;
  step.handback_clock = -1;
  @(posedge clk);
  while (vout_stb !== 1'b1) @(posedge clk);
  tb_stats_clear();
  tob_codes_clear();
  tb_track_start(vref_v, 0.01 * vref_v);
  tob_ring_on = 1'b1;
  tb_load(amps, edge_ns);
  step.step_clock = tb_clock();
endtask

// Follows the event from its opening to its close, polling STATUS.
task automatic tob_step_follow(inout tob_step_t step, input longint open_limit = 4_000,
                               input longint close_limit = 300_000);
  int unsigned status;
  longint start;
  tob_find_t0(step);
  start = tb_clock();
  tob_status(status);
  while (tb_clock() - start < open_limit) begin
    if (status[StatusEventOpen]) begin
      step.opened = tb_clock();
      break;
    end
    repeat (4) @(posedge clk);
    tob_status(status);
  end
  if (step.opened >= 0) begin
    while (status[StatusEventOpen] && tb_clock() - start < close_limit) begin
      repeat (16) @(posedge clk);
      tob_status(status);
    end
    if (status[StatusEventOpen]) tb_fail($sformatf("event open for %0d clocks", close_limit));
    else step.closed = tb_clock();
  end
endtask

// The strobe log spans 65,536 clocks, so the first sample after the step is
// looked up soon after the step.
task automatic tob_find_t0(inout tob_step_t step);
  longint index;
  if (step.t0 >= 0) return;
  while (tb_clock() - step.step_clock < 2 * NominalSpacing + 2) @(posedge clk);
  index = vlog_at_or_after(step.step_clock);
  step.t0 = index < 0 ? -1 : vlog_clock[index % VlogDepth];
endtask

// the rig clock of a timestamp taken at most 65,536 clocks after a clock
function automatic longint tob_ts_clock_after(input int ts, input longint from);
  longint ahead;
  ahead = (longint'(ts) + ts_base - from) % 65536;
  if (ahead < 0) ahead += 65536;
  return from + ahead;
endfunction

// Waits until the output has been inside 1% for 20 us, then collects the
// figures and the log entry.
task automatic tob_step_finish(input real vref_v, input int phases, input real settle_limit_us,
                               inout tob_step_t step);
  longint index;
  int lost;
  tb_wait_step(settle_limit_us);
  step.peak_v = tb_stats_vmax() - vref_v > vref_v - tb_stats_vmin() ? tb_stats_vmax() - vref_v
                                                                   : tb_stats_vmin() - vref_v;
  step.settle_us = tb_track_settle() / ClockMhz;
  step.vmin = tb_stats_vmin();
  step.vmax = tb_stats_vmax();
  for (int k = 0; k < NumPhases; k++) begin
    step.imin[k] = tb_stats_imin(k);
    step.imax[k] = tb_stats_imax(k);
    step.code_min[k] = tob_code_min[k];
    step.code_max[k] = tob_code_max[k];
  end

  tob_find_t0(step);
  tob_trip_window(step);
  ag_event_count(step.total_after, lost);
  // the first event after the step, which later events push to a higher age
  if (step.total_after != step.total_before)
    ag_event_read((step.total_after - step.total_before - 1) & 15, step.entry);
  if (step.entry.valid && tb_ts_known()) begin
    step.trip_clock = tob_ts_clock_after(step.entry.trip_ts, step.step_clock - 64);
    if (step.entry.takeover != 0) step.takeover_clock = step.trip_clock + step.entry.takeover;
  end
  tob_end_point(phases, step);
  tob_model_trip(vref_v, step);
  tob_handback(vref_v, step);
endtask

// Reads the small trip capture, if it completed, as code and verdict of each
// sample with its strobe counted from the first sample after the step.
task automatic tob_trip_window(inout tob_step_t step);
  int unsigned status;
  tb_cap_entry_t entries[$];
  ag_reg_read(ag_reg("CAP_STATUS"), status);
  if (!status[2] || !tb_ts_known() || step.t0 < 0) return;
  ag_capture_dump(entries, 1000);
  step.trip_window = "";
  foreach (entries[i])
    step.trip_window = {step.trip_window, $sformatf(" %0d:%0d%s",
                                                    tob_ts_clock_after(entries[i].ts, step.step_clock - 4096) - step.t0,
                                                    entries[i].code, entries[i].v_ok ? "" : "!")};
endtask

// MODEL DETECTOR
// The detector model runs on the codes the rig sent, from 40 samples before
// the step, with the reset settings and the programmed plant. Every strobe
// enters as valid, because the scored steps inject no outlier, stuck code or
// missing strobe. The front end gives its verdict on the pair's second sample
// two clocks after the next strobe, and the detector adds three, which places
// the model's trip beat.
localparam int TobModelLead = 40;  // samples before the step
localparam int TobModelSpan = 16;  // samples after the first one in which a trip counts
localparam int TobBeatAfterStrobe = 5;

real tob_model_c_uf = 1000.0;
real tob_model_esr_uohm = 300.0;

function automatic void tob_model_trip(input real vref_v, inout tob_step_t step);
  longint first;
  int vref_code;
  step.model_tripped = 1'b0;
  step.model_trip_clock = -1;
  step.model_beat_clock = -1;
  if (step.t0 < 0) return;
  vref_code = $rtoi(vref_v * 2000.0 + 0.5);
  tm_init();
  tm_config(tm_reset("TDET_THRESH.HIGH"), tm_reset("TDET_THRESH.LOW"), tm_reset("TDET_SLOPE.MIN"),
            tm_reset("TDET_RELEASE.BAND"), tm_reset("TDET_RELEASE.COUNT"),
            tm_reset("TDET_RELEASE.WINDOW"), tm_reset("TDET_PLAUS.REL"), tm_reset("TDET_PLAUS.ABS"),
            tm_reset("TDET_SECOND.STEP"), tm_reset("TDET_SECOND.COUNT"));
  tm_plant(tob_model_c_uf, tob_model_esr_uohm);
  first = vlog_at_or_after(step.step_clock - TobModelLead * NominalSpacing);
  for (longint i = first; i >= 0 && i < vlog_count; i++) begin
    longint clock;
    int dev, slope, win_ok, i_load, trip, dir_up, trip_ts, i_base, di_cur, chk, di_cap;
    int plaus, margin, held, second, di_second;
    real slope_exact;
    clock = vlog_clock[i % VlogDepth];
    if (clock > step.t0 + TobModelSpan * NominalSpacing) break;
    tm_beat(1, 1, vlog_code[i % VlogDepth], int'(clock % 65536), vref_code,
            $rtoi(vlog_amps[i % VlogDepth] / AmpsPerLsb), 1, 0, 0, dev, slope, win_ok, i_load,
            trip, dir_up, trip_ts, i_base, di_cur, chk, di_cap, plaus, margin, held, second,
            di_second, slope_exact);
    if (trip && clock >= step.step_clock) begin
      step.model_tripped = 1'b1;
      step.model_trip_clock = clock - ((longint'(clock % 65536) - trip_ts + 65536) % 65536);
      step.model_beat_clock = (i + 1 < vlog_count ? vlog_clock[(i + 1) % VlogDepth]
                                                  : clock + NominalSpacing) + TobBeatAfterStrobe;
      break;
    end
  end
endfunction

// The ideal's takeover: the model's trip beat, or the latest instant that the
// latency target allows when the model does not trip on the step.
function automatic longint tob_ideal_takeover(input tob_step_t step);
  return step.model_tripped ? step.model_beat_clock : step.t0 + TobLatencyLimit;
endfunction

// HANDBACK
// The override ends after the logged intervals, counted from the takeover.
function automatic void tob_handback(input real vref_v, inout tob_step_t step);
  real vout;
  step.handback_clock = -1;
  if (!step.entry.valid || step.takeover_clock < 0) return;
  step.handback_clock = step.takeover_clock + step.entry.t_on_ticks + step.entry.t_off_ticks +
                        step.entry.t_hold;
  if (!plant_at(step.handback_clock, step.handback_isum, step.handback_iload, vout)) begin
    step.handback_clock = -1;
    return;
  end
  step.handback_dev_v = vout - vref_v;
  step.after_peak_v = 0.0;
  for (longint i = plant_ring_count - 1; i >= 0 && i > plant_ring_count - PlantRingDepth; i--) begin
    real dev;
    if (plant_clock_ring[i % PlantRingDepth] < step.handback_clock) break;
    dev = plant_vout_ring[i % PlantRingDepth] - vref_v;
    if ((dev < 0.0 ? -dev : dev) > (step.after_peak_v < 0.0 ? -step.after_peak_v
                                                             : step.after_peak_v))
      step.after_peak_v = dev;
  end
endfunction

function automatic string tob_handback_text(input tob_step_t step);
  if (step.handback_clock < 0) return "no handback";
  return $sformatf("handback %0d clocks after the step: current %0.2f A against a load of %0.2f A (%0.2f A), output %0.2f mV, largest deviation after it %0.2f mV, last outside 1%% %0d clocks after it",
                   step.handback_clock - step.step_clock, step.handback_isum, step.handback_iload,
                   step.handback_isum - step.handback_iload, 1000.0 * step.handback_dev_v,
                   1000.0 * step.after_peak_v,
                   $rtoi(step.settle_us * ClockMhz) - (step.handback_clock - step.step_clock));
endfunction

task automatic tob_step_end(input real vref_v, input int phases, input real settle_limit_us,
                            inout tob_step_t step);
  tob_step_follow(step);
  tob_step_finish(vref_v, phases, settle_limit_us, step);
endtask

// LATENCY
// A step up ends at the first cycle in which the override moves two phases
// together (a low-side fall or a high-side rise). A release ends at the
// first forced high-side fall, or at the logged takeover when no phase is high
// there. The release needs the log, because a forced fall of one phase looks
// like its own carrier at the pins.
function automatic void tob_end_point(input int phases, inout tob_step_t step);
  if (step.t0 < 0 || step.opened < 0) return;
  if (step.to_a > step.from_a) begin
    step.end_point = pin_first_coincident(step.t0, step.t0 + 2000, phases);
  end else if (step.takeover_clock >= 0) begin
    longint c;
    c = step.takeover_clock;
    if ((pin_high_at(c) & tob_mask(phases)) == 0) begin
      step.end_point = c;
    end else begin
      step.end_point = -1;
      for (longint d = c + 1; d < c + 400; d++) begin
        if ((pin_high_at(d - 1) & ~pin_high_at(d) & tob_mask(phases)) != 0) begin
          step.end_point = d;
          break;
        end
      end
    end
  end
  if (step.end_point >= 0) step.latency = int'(step.end_point - step.t0);
endfunction

// Judges the latency of a step of 20% of rated current or more whose edge
// ends within one voltage sample period; slower edges are printed only.
function automatic void tob_check_latency(input tob_step_t step, input string where);
  real size;
  size = step.to_a > step.from_a ? step.to_a - step.from_a : step.from_a - step.to_a;
  if (size < 0.2 * TobRatedAmps || step.edge_ns > 24.0) return;
  tob_latency_checked++;
  if (step.latency < 0) begin
    tb_fail($sformatf("%s: no latency end point found (event opened %0d, takeover %0d)", where,
                      step.opened, step.takeover_clock));
    return;
  end
  if (step.latency > tob_worst_latency) tob_worst_latency = step.latency;
  if (step.latency > TobLatencyLimit)
    $display("%s: samples around the trigger (clock from the first sample:code, ! suspect):%s", where,
             step.trip_window);
  tb_check(step.latency <= TobLatencyLimit,
           $sformatf("%s: latency %0d clocks from the first sample to the end point, limit %0d",
                     where, step.latency, TobLatencyLimit));
endfunction

function automatic void tob_print_latency(input string test);
  $display("%s: worst latency %0d clocks over %0d judged steps (limit %0d)", test,
           tob_worst_latency, tob_latency_checked, TobLatencyLimit);
endfunction

function automatic string tob_step_text(input tob_step_t step);
  return $sformatf("%0.1f A to %0.1f A: peak %0.2f mV, settled in %0.2f us, latency %0d, takeover %0d, end point at takeover %0s%0d",
                   step.from_a, step.to_a, 1000.0 * step.peak_v, step.settle_us, step.latency,
                   step.entry.valid ? step.entry.takeover : -1,
                   step.end_point >= step.takeover_clock ? "+" : "",
                   step.end_point >= 0 && step.takeover_clock >= 0 ?
                   step.end_point - step.takeover_clock : 0);
endfunction

// IDEAL RESPONSE
// The ideal controller takes over at the model's trip (tob_ideal_takeover).
typedef struct {
  int  status;
  real peak_v;
  real settle_us;
  real t_on_ticks;
  real t_off_ticks;
  real t_hold_ticks;
  bit  high_first;
} tob_ideal_t;

// Each phase's carrier position at the step, from its last high-side rise
// before it. That is the stage's steady state, before the block acts.
function automatic void tob_ideal_carriers(input tb_op_t op, input tob_step_t step);
  int period;
  int positions[NumPhases];
  period = tb_period_ticks(op.fsw_khz);
  for (int k = 0; k < NumPhases; k++) begin
    positions[k] = 0;
    for (longint c = step.step_clock; c > step.step_clock - 2 * period; c--) begin
      int now;
      int earlier;
      now = pin_high_at(c);
      earlier = pin_high_at(c - 1);
      if (now[k] && !earlier[k]) begin
        positions[k] = int'(step.step_clock - c);
        break;
      end
    end
  end
  tb_tob_ideal_carriers(period, positions[0], positions[1], positions[2], positions[3],
                        positions[4], positions[5], positions[6], positions[7]);
endfunction

function automatic tob_ideal_t tob_ideal(input tb_op_t op, input tob_step_t step);
  return tob_ideal_from(op, step, tob_ideal_takeover(step));
endfunction

function automatic tob_ideal_t tob_ideal_from(input tb_op_t op, input tob_step_t step,
                                              input longint takeover);
  tob_ideal_t ideal;
  real settle_ns;
  real t_on_ns;
  real t_off_ns;
  real t_hold_ns;
  int high_first;
  tob_ideal_carriers(op, step);
  ideal.status = tb_tob_ideal(op.phases, op.l_nh, op.c_uf, op.esr_uohm / 1000.0,
                              op.vin_mv / 1000.0, op.vout_mv / 1000.0, tob_window_max_amps,
                              tob_window_min_amps, tob_t_on_max, tob_t_off_max, TobTimeMax,
                              TobDcrMohm, step.from_a, step.to_a, step.edge_ns,
                              3.0 * (takeover - step.step_clock), 0.01 * op.vout_mv / 1000.0,
                              ideal.peak_v, settle_ns, t_on_ns, t_off_ns, t_hold_ns, high_first);
  ideal.settle_us = settle_ns / 1000.0;
  ideal.t_on_ticks = t_on_ns / 3.0;
  ideal.t_off_ticks = t_off_ns / 3.0;
  ideal.t_hold_ticks = t_hold_ns / 3.0;
  ideal.high_first = high_first != 0;
  return ideal;
endfunction

// Peak within 15% of the ideal's and settling within 1.5 times the ideal's.
// An ideal that never leaves the band asks the same of the design.
function automatic bit tob_meets(input tob_step_t step, input tob_ideal_t ideal,
                                 output bit peak_ok, output bit settle_ok);
  real peak;
  real ideal_peak;
  peak = step.peak_v < 0.0 ? -step.peak_v : step.peak_v;
  ideal_peak = ideal.peak_v < 0.0 ? -ideal.peak_v : ideal.peak_v;
  peak_ok = ideal.status == 0 && peak <= 1.15 * ideal_peak;
  if (ideal.settle_us <= 0.0) settle_ok = ideal.status == 0 && step.settle_us <= 0.0;
  else settle_ok = ideal.status == 0 && step.settle_us <= 1.5 * ideal.settle_us;
  return peak_ok && settle_ok;
endfunction

// PHASE WINDOW
// The solver limits the sum of the phase currents, so a phase may pass the
// window by its own offset from the mean, which is at most half its ripple.
function automatic real tob_ripple_half(input tb_op_t op);
  real vin;
  real vo;
  vin = op.vin_mv / 1000.0;
  vo = op.vout_mv / 1000.0;
  return 0.5 * (vin - vo) * vo / vin / (op.l_nh * 1e-9) / (op.fsw_khz * 1e3);
endfunction

function automatic void tob_check_window(input tb_op_t op, input tob_step_t step,
                                         input string where);
  real margin;
  real worst_hi;
  real worst_lo;
  margin = tob_ripple_half(op) + 1.0;
  worst_hi = -1e9;
  worst_lo = 1e9;
  for (int k = 0; k < op.phases; k++) begin
    if (step.imax[k] > worst_hi) worst_hi = step.imax[k];
    if (step.imin[k] < worst_lo) worst_lo = step.imin[k];
    tb_check(step.code_min[k] > 0 && step.code_max[k] < 1023 &&
             step.code_min[k] >= 1 && step.code_max[k] <= 1022,
             $sformatf("%s: phase %0d current codes %0d to %0d reach the sense range ends", where,
                       k, step.code_min[k], step.code_max[k]));
  end
  $display("%s: phase currents %0.2f to %0.2f A, window %0.2f to %0.2f A with %0.2f A for ripple",
           where, worst_lo, worst_hi, tob_window_min_amps, tob_window_max_amps, margin);
  tb_check(worst_hi <= tob_window_max_amps + margin && worst_lo >= tob_window_min_amps - margin,
           $sformatf("%s: phase currents %0.2f to %0.2f A leave the window", where, worst_lo,
                     worst_hi));
endfunction

// RECOVERY
// After an event the output is back inside 1%, power good holds, no fault is
// recorded and no event is left open.
task automatic tob_expect_recovered(input real vref_v, input string where);
  int unsigned status;
  tb_window_t window;
  tb_measure(10.0, window);
  tob_status(status);
  $display("%s: output %0.4f to %0.4f V after the event, STATUS 0x%08h", where, window.vmin,
           window.vmax, status);
  tb_check(window.vmin > 0.99 * vref_v && window.vmax < 1.01 * vref_v,
           $sformatf("%s: output %0.4f to %0.4f V, not back inside 1%%", where, window.vmin,
                     window.vmax));
  tb_check(status[StatusPgood], $sformatf("%s: power good is low", where));
  tb_check(!status[StatusEventOpen], $sformatf("%s: an event is still open", where));
  tb_expect_no_fault(where);
endtask

// A kill or a recorded fault ends a stepping test, since the load current
// source would pull the output far below zero once the gates are off. The
// load goes to a resistor that draws the same current at the reference.
task automatic tob_killed(input real vref_v, input string where, output bit killed);
  int unsigned status;
  int unsigned faults;
  ag_reg_read(ag_reg("STATUS"), status);
  ag_reg_read(ag_reg("FAULT_STATUS"), faults);
  killed = status[StatusKill] || faults[4:0] != 0;
  if (killed) begin
    real amps;
    amps = tb_iload() > 1.0 ? tb_iload() : 1.0;
    tb_fail($sformatf("%s: kill or fault, STATUS 0x%08h FAULT_STATUS 0x%08h; the test stops here",
                      where, status, faults));
    tb_load_resistor(vref_v / amps);
    tb_load(0.0, 0.0);
  end
endtask

// The first event after the step is the one judged, with the next sequence
// number. The recovery can trip the detector again by the rules of the note
// (two samples past TDET_THRESH.LOW with the slope), so later events are
// printed and not judged.
task automatic tob_check_logged(input tob_step_t step, input string where, input int reason);
  tb_check(step.total_after > step.total_before, $sformatf("%s: no event logged", where));
  if (step.total_after > step.total_before + 1) begin
    $display("%s: %0d more events followed the first", where,
             step.total_after - step.total_before - 1);
    for (int age = step.total_after - step.total_before - 2; age >= 0 && age < 16; age--) begin
      tb_event_t other;
      ag_event_read(age, other);
      $display("%s: later event at age %0d: %s", where, age, tb_event_text(other));
    end
  end
  if (!step.entry.valid) begin
    tb_fail($sformatf("%s: no event entry", where));
    return;
  end
  $display("%s: %s", where, tb_event_text(step.entry));
  tb_check(step.entry.seq == ((step.total_before + 1) & 16'hffff),
           $sformatf("%s: entry seq %0d, EVT_COUNT.TOTAL %0d before the step", where,
                     step.entry.seq, step.total_before));
  tb_check(step.entry.dir == (step.to_a > step.from_a),
           $sformatf("%s: direction %0d logged", where, step.entry.dir));
  if (reason >= 0)
    tb_check(step.entry.fallback_reason == reason,
             $sformatf("%s: fallback %s logged, expected %s", where,
                       tb_fallback_name(step.entry.fallback_reason), tb_fallback_name(reason)));
endtask

// The trip sample is a strobe the rig sent, one of the first three after the
// step, and deviates by the low threshold at least.
function automatic void tob_check_trip(input tob_step_t step, input int vref_code,
                                       input string where);
  longint index;
  int dev;
  if (!step.entry.valid || step.trip_clock < 0) return;
  index = vlog_at_or_after(step.trip_clock);
  if (index < 0 || vlog_clock[index % VlogDepth] != step.trip_clock) begin
    tb_fail($sformatf("%s: trip_ts %0d is no strobe of the rig", where, step.entry.trip_ts));
    return;
  end
  dev = vref_code - vlog_code[index % VlogDepth];
  begin
    string codes;
    longint first;
    codes = "";
    first = vlog_at_or_after(step.t0 - 4 * NominalSpacing);
    for (longint i = first; i >= 0 && i < vlog_count && vlog_clock[i % VlogDepth] <= step.trip_clock + 8; i++)
      codes = {codes, $sformatf(" %0d", vlog_code[i % VlogDepth])};
    $display("%s: codes from four samples before the first one to the trip pair:%s", where, codes);
  end
  $display("%s: trip sample %0d clocks after the first sample, code %0d (deviation %0d LSB)",
           where, step.trip_clock - step.t0, vlog_code[index % VlogDepth], dev);
  tb_check(step.trip_clock >= step.t0 - 8 && step.trip_clock <= step.t0 + 16,
           $sformatf("%s: trip pair starts %0d clocks after the first sample", where,
                     step.trip_clock - step.t0));
  tb_check(step.to_a > step.from_a ? dev >= tob_thresh_low : dev <= -tob_thresh_low,
           $sformatf("%s: trip sample deviates by %0d LSB only", where, dev));
endfunction

// dv_peak and settle are measured by the log from the valid samples between
// the trip beat and the close, which the strobe log holds too. The trip beat
// is the beat of the second sample of the pair, and the close is taken at the
// poll that saw it, so only events that settle cleanly are judged here.
function automatic void tob_check_measured(input tob_step_t step, input int vref_code,
                                           input int band, input string where);
  longint index;
  int peak;
  int peak_alt;
  longint last_out;
  if (!step.entry.valid || step.trip_clock < 0 || step.closed < 0) return;
  index = vlog_at_or_after(step.trip_clock + 1);
  peak = 0;
  last_out = -1;
  for (longint i = index; i >= 0 && i < vlog_count; i++) begin
    longint clock;
    int dev;
    clock = vlog_clock[i % VlogDepth];
    if (clock > step.closed) break;
    dev = vlog_code[i % VlogDepth] - vref_code;
    if ((dev < 0 ? -dev : dev) > (peak < 0 ? -peak : peak)) peak = dev;
    if (dev > band || dev < -band) last_out = clock;
  end
  peak_alt = step.entry.dv_peak;
  tb_check(peak_alt == peak,
           $sformatf("%s: dv_peak %0d LSB, the samples sent give %0d", where, peak_alt, peak));
  tb_check(last_out < 0 ? step.entry.settle_cycles == 0
                        : step.entry.settle_cycles == int'(last_out - step.trip_clock),
           $sformatf("%s: settle %0d clocks, the samples sent give %0d", where,
                     step.entry.settle_cycles, last_out < 0 ? 0 : last_out - step.trip_clock));
endfunction

// The logged intervals against the ideal's, and the high-side time against
// the cycles in which every active phase was high at the pins. The intervals
// depend on where the sequence starts, so this ideal takes over at the
// logged takeover, whose own bound is checked below. The ideal passed in is
// the scoring one and is printed only.
function automatic void tob_check_times(input tb_op_t op, input tob_step_t step,
                                        input tob_ideal_t scoring, input string where);
  int pins_on;
  real tol_on;
  real tol_off;
  tob_ideal_t ideal;
  if (!step.entry.valid || step.takeover_clock < 0) return;
  ideal = tob_ideal_from(op, step, step.takeover_clock);
  $display("%s: scoring ideal t_on %0.1f t_off %0.1f t_hold %0.1f from the model's trip", where,
           scoring.t_on_ticks, scoring.t_off_ticks, scoring.t_hold_ticks);
  pins_on = pin_all_high_cycles(step.takeover_clock, step.takeover_clock + 9000,
                                tob_mask(op.phases));
  $display("%s: t_on %0d (ideal %0.1f, all phases high at the pins for %0d), t_off %0d (ideal %0.1f), t_hold %0d (ideal %0.1f)",
           where, step.entry.t_on_ticks, ideal.t_on_ticks, pins_on, step.entry.t_off_ticks,
           ideal.t_off_ticks, step.entry.t_hold, ideal.t_hold_ticks);
  tol_on = 10.0 + 0.15 * ideal.t_on_ticks;
  tol_off = 10.0 + 0.15 * ideal.t_off_ticks;
  tb_check(step.entry.t_on_ticks >= ideal.t_on_ticks - tol_on &&
           step.entry.t_on_ticks <= ideal.t_on_ticks + tol_on,
           $sformatf("%s: t_on %0d against the ideal %0.1f", where, step.entry.t_on_ticks,
                     ideal.t_on_ticks));
  tb_check(step.entry.t_off_ticks >= ideal.t_off_ticks - tol_off &&
           step.entry.t_off_ticks <= ideal.t_off_ticks + tol_off,
           $sformatf("%s: t_off %0d against the ideal %0.1f", where, step.entry.t_off_ticks,
                     ideal.t_off_ticks));
  tb_check(pins_on <= step.entry.t_on_ticks + 2 && pins_on + shadow_committed.dead_lh + 2 >=
           step.entry.t_on_ticks,
           $sformatf("%s: t_on %0d logged, every phase high for %0d cycles at the pins", where,
                     step.entry.t_on_ticks, pins_on));
  tb_check(step.entry.takeover <= TobTakeoverBudget,
           $sformatf("%s: takeover %0d clocks after trip_ts, budget %0d", where,
                     step.entry.takeover, TobTakeoverBudget));
endfunction

// The step estimate used against the step the bench applied: within 10 A
// plus 10%, which is tighter than the plausibility margin.
function automatic void tob_check_estimate(input tob_step_t step, input string where);
  real expected;
  real seen;
  if (!step.entry.valid) return;
  expected = (step.to_a - step.from_a) / AmpsPerLsb;
  seen = step.entry.di_est;
  tb_check(seen - expected <= (10.0 / AmpsPerLsb + 0.1 * (expected < 0 ? -expected : expected)) &&
           expected - seen <= (10.0 / AmpsPerLsb + 0.1 * (expected < 0 ? -expected : expected)),
           $sformatf("%s: di_est %0d LSB (%0.1f A) for a %0.1f A step", where, step.entry.di_est,
                     seen * AmpsPerLsb, step.to_a - step.from_a));
endfunction

// No clock in the event moved two phases together.
function automatic void tob_check_no_override(input tob_step_t step, input int phases,
                                              input string where);
  longint c;
  if (step.t0 < 0 || step.closed < 0) return;
  c = pin_first_coincident(step.t0, step.closed - 1, phases);
  tb_check(c < 0, $sformatf("%s: phases moved together %0d clocks after the first sample", where,
                            c - step.t0));
  if (step.entry.valid)
    tb_check(step.entry.takeover == 0 && step.entry.t_on_ticks == 0 &&
             step.entry.t_off_ticks == 0 && step.entry.t_hold == 0 && step.entry.di_est == 0,
             $sformatf("%s: a fallback at the trip logged an override: %s", where,
                       tb_event_text(step.entry)));
endfunction
