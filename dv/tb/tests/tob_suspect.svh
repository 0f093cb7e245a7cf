// SUSPECT SAMPLES IN AN EVENT
// Each event is a step of TsuStep on TsuBase in TOB on the default plant.
// Clean events come first and serve as the reference for the events that
// carry a suspect sample at one point. Sample k is the k-th voltage strobe
// after the step, so samples 0 and 1 are the trip pair of a clean event.
localparam real TsuBase = 40.0;
localparam real TsuStep = 80.0;
localparam int TsuOutlierLsb = -300;  // looks like 150 mV more droop
localparam int TsuCurrentOutlier = 300;  // 28 A on one phase
localparam int TsuVrefCode = 2000;
int tsu_settle_band = 20;  // CBS_SETTLE.BAND as programmed

typedef enum int {
  TsuNone,
  TsuOutlier,  // one voltage outlier at sample k
  TsuMissing,  // strobes k to k + 2 dropped, so sample k - 1 leaves by the timeout
  TsuSumStale,  // phase 0 drops two strobes from the first one at or after sample k
  TsuCurrent  // one outlier on phase 0 at its first strobe at or after sample k
} tsu_kind_e;

typedef struct {
  tob_step_t step;
  tsu_kind_e kind;
  int        at_sample;
  longint    measure_end;  // last strobe the log measures, -1 when unknown
  tb_cap_entry_t entries[$];
} tsu_event_t;

// The entry sets IRQ_STATUS.EVENT, and an irq_o edge first seen in clock r
// puts the record's valid in clock r - 3. The log delays each beat by three
// clocks, so it measures the strobes up to r - 16.
int tsu_rises_before;

task automatic tsu_irq_arm();
  ag_reg_write(ag_reg("IRQ_STATUS"), 32'h10);
  tsu_rises_before = evw_irq_rises;
endtask

function automatic longint tsu_measure_end();
  return evw_irq_rises > tsu_rises_before ? evw_irq_rise - 16 : -1;
endfunction

// VOLTAGE VERDICTS
// The front end's verdict on a logged voltage strobe by the rules of its
// note, from the codes the rig sent: a Hampel test against the seven strobes
// before it, confirmation by the next one, and the timeout of the next one.
// Every code of these tests is inside the reset range window.
localparam int TsuHampelK = 48;  // Q4.4
localparam int TsuHampelFloor = 4;
localparam int TsuHampelTol = 24;
localparam int TsuTimeoutV = 24;

function automatic int tsu_fourth(input int values[7]);
  int sorted[7];
  sorted = values;
  sorted.sort();
  return sorted[3];
endfunction

function automatic int tsu_abs(input int value);
  return value < 0 ? -value : value;
endfunction

function automatic int tsu_median(input longint index);
  int window[7];
  for (int j = 0; j < 7; j++) window[j] = vlog_code[(index - 7 + j) % VlogDepth];
  return tsu_fourth(window);
endfunction

function automatic bit tsu_hampel_fails(input longint index);
  int median;
  int spread[7];
  int mad;
  if (index < 7) return 1'b0;
  median = tsu_median(index);
  for (int j = 0; j < 7; j++) spread[j] = tsu_abs(vlog_code[(index - 7 + j) % VlogDepth] - median);
  mad = tsu_fourth(spread);
  return 16 * tsu_abs(vlog_code[index % VlogDepth] - median) >
         TsuHampelK * (mad > TsuHampelFloor ? mad : TsuHampelFloor);
endfunction

// Sample n + 1 confirms n when it stays on the same side of n's window at
// half the distance or more, and its step is inside the tolerance or grows
// in the direction of d(n) by up to |d(n)|. A failed sample has d(n) != 0.
function automatic bit tsu_confirms(input longint index);
  int median;
  int distance;
  int next_distance;
  int step;
  bit same_side;
  bit reach;
  median = tsu_median(index);
  distance = vlog_code[index % VlogDepth] - median;
  next_distance = vlog_code[(index + 1) % VlogDepth] - median;
  step = vlog_code[(index + 1) % VlogDepth] - vlog_code[index % VlogDepth];
  same_side = ((next_distance > 0 && distance > 0) || (next_distance < 0 && distance < 0)) &&
              2 * tsu_abs(next_distance) >= tsu_abs(distance);
  reach = tsu_abs(step) <= TsuHampelTol ||
          (((step > 0 && distance > 0) || (step < 0 && distance < 0)) &&
           tsu_abs(step) <= TsuHampelTol + tsu_abs(distance));
  return same_side && reach;
endfunction

// -1 while the next strobe is not logged yet
function automatic int tsu_volt_suspect(input longint index);
  longint gap;
  if (index + 1 >= vlog_count) return -1;
  gap = vlog_clock[(index + 1) % VlogDepth] - vlog_clock[index % VlogDepth];
  if (gap > TsuTimeoutV) return 1;
  if (!tsu_hampel_fails(index)) return 0;
  return tsu_confirms(index) ? 0 : 1;
endfunction

function automatic int tsu_suspect_at(input longint clock);
  longint index;
  index = vlog_at_or_after(clock);
  if (index < 0 || vlog_clock[index % VlogDepth] != clock) return -1;
  return tsu_volt_suspect(index);
endfunction

function automatic string tsu_kind_name(input tsu_kind_e kind);
  case (kind)
    TsuOutlier: return "voltage outlier";
    TsuMissing: return "missing voltage strobe";
    TsuSumStale: return "stale phase-current sample";
    TsuCurrent: return "phase-current outlier";
    default: return "none";
  endcase
endfunction

// ONE EVENT
// The capture is armed on the transient trigger and spans the override, so
// the verdicts and the override bit of every beat can be read afterwards.
task automatic tsu_event(input tsu_kind_e kind, input int at_sample, input real to_amps,
                         output tsu_event_t result);
  int unsigned status;
  ag_capture_arm(TRANSIENT, 4, 160);
  tsu_irq_arm();
  tob_step_begin(to_amps, 0.0, 1.0, result.step, 1'b0);
  result.kind = kind;
  result.at_sample = at_sample;
  if (kind != TsuNone) begin
    repeat (at_sample) @(posedge clk iff vout_stb === 1'b1);
    case (kind)
      TsuOutlier: tb_vadc_inject(TsuOutlierLsb, 1);
      TsuMissing: tb_vadc_drop(3);
      TsuCurrent: tb_iadc_inject(0, TsuCurrentOutlier, 1);
      default: tb_iadc_drop(0, 2);
    endcase
  end
  tob_step_end(1.0, NumPhases, 200.0, result.step);
  result.measure_end = tsu_measure_end();
  ag_reg_read(ag_reg("CAP_STATUS"), status);
  result.entries.delete();
  if (status[2]) ag_capture_dump(result.entries, 40_000);
endtask

// The beats of the capture as one line: strobe counted in samples from the
// step, then ! for a suspect voltage, s for an invalid sum, o for the override.
function automatic string tsu_beats(input tsu_event_t event_seen, input int count);
  string text;
  text = "";
  foreach (event_seen.entries[i]) begin
    longint clock;
    if (i >= count) break;
    clock = tob_ts_clock_after(event_seen.entries[i].ts, event_seen.step.step_clock - 4096);
    text = {text, $sformatf(" %0d%s%s%s", (clock - event_seen.step.t0) / NominalSpacing,
                            event_seen.entries[i].v_ok ? "" : "!",
                            event_seen.entries[i].isum_ok ? "" : "s",
                            event_seen.entries[i].override_run ? "o" : "")};
  end
  return text;
endfunction

// Every captured voltage verdict against the rules, and the placed sample
// among the suspect ones.
function automatic void tsu_check_flagged(input tsu_event_t event_seen, input string where);
  int differ;
  differ = 0;
  foreach (event_seen.entries[i]) begin
    longint clock;
    int expected;
    clock = tob_ts_clock_after(event_seen.entries[i].ts, event_seen.step.step_clock - 4096);
    expected = tsu_suspect_at(clock);
    if (expected < 0) continue;
    if (expected == int'(event_seen.entries[i].v_ok)) begin
      differ++;
      if (differ <= 3) begin
        longint index;
        string codes;
        index = vlog_at_or_after(clock);
        codes = "";
        for (longint j = index - 7; j <= index + 1; j++)
          if (j >= 0) codes = {codes, $sformatf(" %0d", vlog_code[j % VlogDepth])};
        $display("%s: sample %0d clocks after the first one left %s, the rules give %s (codes from seven before to one after:%s)",
                 where, clock - event_seen.step.t0,
                 event_seen.entries[i].v_ok ? "valid" : "suspect", expected ? "suspect" : "valid",
                 codes);
      end
    end
  end
  tb_check(differ == 0, $sformatf("%s: %0d voltage verdicts differ from the rules", where, differ));
  if (event_seen.kind == TsuOutlier)
    tb_check(tsu_suspect_at(event_seen.step.t0 + NominalSpacing * event_seen.at_sample) == 1,
             $sformatf("%s: the rules pass the placed outlier", where));
endfunction

// dv_peak and settle from the strobe log with the suspect samples left out.
// The log measures from the second sample of the trip pair to the close.
function automatic void tsu_check_measured(input tsu_event_t event_seen, input string where);
  longint index;
  int peak;
  longint last_out;
  tob_step_t step;
  step = event_seen.step;
  if (!step.entry.valid || step.trip_clock < 0) return;
  if (event_seen.measure_end < 0) begin
    tb_fail($sformatf("%s: no irq_o edge for the entry", where));
    return;
  end
  index = vlog_at_or_after(step.trip_clock + 1);
  peak = 0;
  last_out = -1;
  for (longint i = index; i >= 0 && i < vlog_count; i++) begin
    longint clock;
    int dev;
    clock = vlog_clock[i % VlogDepth];
    if (clock > event_seen.measure_end) break;
    if (tsu_volt_suspect(i) != 0) continue;
    dev = vlog_code[i % VlogDepth] - TsuVrefCode;
    if ((dev < 0 ? -dev : dev) > (peak < 0 ? -peak : peak)) peak = dev;
    if (dev > tsu_settle_band || dev < -tsu_settle_band) last_out = clock;
  end
  tb_check(step.entry.dv_peak == peak,
           $sformatf("%s: dv_peak %0d LSB, the valid samples give %0d", where, step.entry.dv_peak,
                     peak));
  tb_check(last_out < 0 ? step.entry.settle_cycles == 0
                        : step.entry.settle_cycles == int'(last_out - step.trip_clock),
           $sformatf("%s: settle %0d clocks, the valid samples give %0d", where,
                     step.entry.settle_cycles, last_out < 0 ? 0 : last_out - step.trip_clock));
endfunction

// The spread of a few clean events, which the events with a suspect
// sample must stay inside. A re-solve from the placed outlier would see
// about 150 uC of charge deficit and stretch the high side by some 60 ticks.
// The overshoot after the low side varies with noise from one clean event to
// the next by about a factor of two, so the rise may reach twice the largest
// clean one plus 5 mV.
typedef struct {
  int  t_on_min;
  int  t_on_max;
  real droop_max;  // V
  real rise_max;  // V above the reference
  int  events;
} tsu_ref_t;

function automatic void tsu_ref_add(inout tsu_ref_t reference, input tsu_event_t event_seen);
  tob_step_t step;
  step = event_seen.step;
  if (!step.entry.valid) return;
  if (reference.events == 0 || step.entry.t_on_ticks < reference.t_on_min)
    reference.t_on_min = step.entry.t_on_ticks;
  if (reference.events == 0 || step.entry.t_on_ticks > reference.t_on_max)
    reference.t_on_max = step.entry.t_on_ticks;
  if (reference.events == 0 || 1.0 - step.vmin > reference.droop_max)
    reference.droop_max = 1.0 - step.vmin;
  if (reference.events == 0 || step.vmax - 1.0 > reference.rise_max)
    reference.rise_max = step.vmax - 1.0;
  reference.events++;
endfunction

// Both samples of the trip pair are valid by the rules.
function automatic void tsu_check_pair(input tsu_event_t event_seen, input string where);
  longint index;
  if (!event_seen.step.entry.valid || event_seen.step.trip_clock < 0) return;
  index = vlog_at_or_after(event_seen.step.trip_clock);
  tb_check(index >= 0 && vlog_clock[index % VlogDepth] == event_seen.step.trip_clock &&
           tsu_volt_suspect(index) == 0 && tsu_volt_suspect(index + 1) == 0,
           $sformatf("%s: the trip pair holds a suspect sample", where));
endfunction

function automatic void tsu_check_like(input tsu_event_t event_seen, input tsu_ref_t reference,
                                       input string where);
  tob_step_t step;
  real tol_on;
  step = event_seen.step;
  if (!step.entry.valid || reference.events == 0) return;
  tol_on = 10.0 + 0.15 * reference.t_on_max;
  tb_check(step.entry.t_on_ticks >= reference.t_on_min - tol_on &&
           step.entry.t_on_ticks <= reference.t_on_max + tol_on && step.entry.t_hold == 0,
           $sformatf("%s: t_on %0d t_hold %0d, the clean events %0d to %0d and 0", where,
                     step.entry.t_on_ticks, step.entry.t_hold, reference.t_on_min,
                     reference.t_on_max));
  tb_check(1.0 - step.vmin <= 1.15 * reference.droop_max + 0.002 &&
           step.vmax - 1.0 <= 2.0 * reference.rise_max + 0.005,
           $sformatf("%s: output %0.2f to %0.2f mV, the clean events down to %0.2f and up to %0.2f mV",
                     where, 1000.0 * (step.vmin - 1.0), 1000.0 * (step.vmax - 1.0),
                     -1000.0 * reference.droop_max, 1000.0 * reference.rise_max));
endfunction

task automatic tsu_begin(input int mode = TOB);
  tb_op_t op;
  tb_watchdog(40_000_000);
  op = tb_op_default();
  tob_start(op, mode);
  ag_reg_write(ag_reg("IRQ_ENABLE"), 32'h10);
  tob_load_slow(TsuBase);
endtask

// Steps up and back down, so that each event starts from the same load.
task automatic tsu_run(input tsu_kind_e kind, input int at_sample, input tsu_ref_t reference,
                       input int reason, input string where, output tsu_event_t event_seen);
  string name;
  name = $sformatf("%s, %s at sample %0d", where, tsu_kind_name(kind), at_sample);
  tsu_event(kind, at_sample, TsuBase + TsuStep, event_seen);
  $display("%s: %s", name, tob_step_text(event_seen.step));
  $display("%s: beats%s", name, tsu_beats(event_seen, 40));
  tob_check_logged(event_seen.step, name, reason);
  tsu_check_flagged(event_seen, name);
  tsu_check_pair(event_seen, name);
  tsu_check_measured(event_seen, name);
  // a suspect sample up to the trip sample can only delay the trip
  if (reason == TbFallbackNone && kind != TsuNone && at_sample > 2)
    tsu_check_like(event_seen, reference, name);
  tob_expect_recovered(1.0, name);
  tob_load_slow(TsuBase);
endtask

// Five clean events give the spread.
localparam int TsuReferences = 5;

task automatic tsu_references(input string where, output tsu_ref_t reference);
  tsu_event_t event_seen;
  reference.events = 0;
  for (int i = 0; i < TsuReferences; i++) begin
    tsu_run(TsuNone, 0, reference, TbFallbackNone, {where, " reference"}, event_seen);
    tsu_ref_add(reference, event_seen);
  end
  $display("%s: clean events t_on %0d to %0d, output down to %0.2f and up to %0.2f mV", where,
           reference.t_on_min, reference.t_on_max, -1000.0 * reference.droop_max,
           1000.0 * reference.rise_max);
endtask

// VOLTAGE SAMPLES
// An outlier, or three dropped strobes after a sample, at every sample from
// the trip pair through the first interval and the capacitor check, and at
// three later points in the low side and the settle phase. None may change
// the event, except that one up to the trip sample may delay the trip.
localparam int TsuPoints[17] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 14, 24, 48, 60};

task automatic test_tob_suspect_volt(input tsu_kind_e kind);
  tsu_ref_t reference;
  tsu_event_t event_seen;
  string where;
  where = kind == TsuOutlier ? "tob_suspect_outlier" : "tob_suspect_missing";
  tsu_begin();
  tsu_references(where, reference);
  foreach (TsuPoints[i]) begin
    // a missing strobe 0 falls before the step is seen, so it is left out
    if (kind == TsuMissing && TsuPoints[i] == 0) continue;
    tsu_run(kind, TsuPoints[i], reference, TbFallbackNone, where, event_seen);
  end
endtask

// SUMMED CURRENT
// Phase 0 drops two strobes, so its last valid sample ages past
// SENSE_ISUM_AGE and the sum is invalid for a few beats, or it reads one
// outlier, which the front end flags while the sum stays valid on the last
// good sample. Inside the event neither changes it. At the trip the drop is
// FallbackSumInvalid, which tob_fb_sum_invalid covers.
task automatic test_tob_suspect_sum();
  tsu_ref_t reference;
  tsu_event_t event_seen;
  tsu_begin();
  tsu_references("tob_suspect_sum", reference);
  foreach (TsuPoints[i]) begin
    if (TsuPoints[i] < 4) continue;
    tsu_run(TsuSumStale, TsuPoints[i], reference, TbFallbackNone, "tob_suspect_sum", event_seen);
    tsu_run(TsuCurrent, TsuPoints[i], reference, TbFallbackNone, "tob_suspect_sum", event_seen);
  end
endtask

// CLOSE BY THE TIMEOUT
// The settle count cannot be reached before CBS_TIMEOUT, so the event closes
// at the timeout, in a clock on the beat grid of the trip. An outlier on each
// sample around the one whose beat meets the close must not reach dv_peak.
localparam int TsuTimeout = 120;  // voltage-sample periods

task automatic test_tob_suspect_close();
  tsu_ref_t reference;
  tsu_event_t event_seen;
  tsu_begin();
  tsu_settle_band = 4095;
  ag_reg_write(ag_reg("CBS_SETTLE"), (255 << 16) | tsu_settle_band);
  ag_reg_write(ag_reg("CBS_TIMEOUT"), TsuTimeout);
  ag_commit();
  reference.events = 0;
  for (int offset = -3; offset <= 3; offset++)
    tsu_run(TsuOutlier, 1 + TsuTimeout + offset, reference, TbFallbackNotSettled,
            "tob_suspect_close", event_seen);
endtask

// SECOND STEP
// 60 A on 40 A, and 60 A more 40 clocks after the first override edge, as
// in tob_second_step. A suspect sample, or a stale current sample, at each of
// the first samples after the second step must neither count towards the
// second-step rule nor restart it, so the event still takes the total.
localparam int TsuSecondPoints[6] = '{0, 1, 2, 3, 4, 6};

task automatic tsu_second(input tsu_kind_e kind, input int at_sample, input string where);
  tsu_event_t event_seen;
  longint edge_at;
  string name;
  name = $sformatf("%s, %s at sample %0d of the second step", where, tsu_kind_name(kind),
                   at_sample);
  tsu_irq_arm();
  tob_step_begin(TsuBase + 60.0, 0.0, 1.0, event_seen.step, 1'b0);
  event_seen.kind = TsuNone;
  event_seen.at_sample = at_sample;
  tob_wait_override_edge(400, edge_at);
  tb_check(edge_at >= 0, $sformatf("%s: no override edge within 400 clocks", name));
  tb_wait_clocks(40);
  @(posedge clk iff vout_stb === 1'b1);
  tb_load(TsuBase + 120.0, 0.0);
  event_seen.step.to_a = TsuBase + 120.0;
  repeat (at_sample) @(posedge clk iff vout_stb === 1'b1);
  case (kind)
    TsuOutlier: tb_vadc_inject(TsuOutlierLsb, 1);
    TsuMissing: tb_vadc_drop(3);
    default: tb_iadc_drop(0, 2);
  endcase
  tob_step_end(1.0, NumPhases, 200.0, event_seen.step);
  event_seen.measure_end = tsu_measure_end();
  $display("%s: %s", name, tob_step_text(event_seen.step));
  tb_check(event_seen.step.total_after - event_seen.step.total_before == 1,
           $sformatf("%s: %0d events for a second step inside the first", name,
                     event_seen.step.total_after - event_seen.step.total_before));
  tob_check_logged(event_seen.step, name, TbFallbackNone);
  tob_check_estimate(event_seen.step, name);
  tsu_check_pair(event_seen, name);
  tsu_check_measured(event_seen, name);
  tob_expect_recovered(1.0, name);
  tob_load_slow(TsuBase);
endtask

task automatic test_tob_suspect_second();
  tsu_begin();
  foreach (TsuSecondPoints[i]) begin
    tsu_second(TsuOutlier, TsuSecondPoints[i], "tob_suspect_second");
    tsu_second(TsuSumStale, TsuSecondPoints[i], "tob_suspect_second");
  end
endtask

// CLOSE BY A KILL
// A driver fault closes the event at once with FallbackProtection. The fault
// is raised a chosen number of clocks after the strobe two samples before an
// outlier, and over the sweep the close meets the outlier's beat in at least
// one event, whatever the latency from the fault to the record.
localparam int TsuKillSample = 8;
localparam int TsuKillSweep = 32;  // clocks
localparam int TsuKillHiccup = 4;  // PROT_HICCUP

task automatic tsu_kill(input int delay);
  tsu_event_t event_seen;
  longint pgood_clocks;
  bit ok;
  string name;
  name = $sformatf("tob_suspect_kill, fault %0d clocks after strobe %0d", delay,
                   TsuKillSample - 2);
  tsu_irq_arm();
  tob_step_begin(TsuBase + TsuStep, 0.0, 1.0, event_seen.step, 1'b0);
  event_seen.kind = TsuOutlier;
  event_seen.at_sample = TsuKillSample;
  repeat (TsuKillSample - 1) @(posedge clk iff vout_stb === 1'b1);
  fork
    begin
      @(posedge clk iff vout_stb === 1'b1);
      tb_vadc_inject(TsuOutlierLsb, 1);
    end
    begin
      tb_wait_clocks(delay);
      ag_driver_fault(3, 1'b1);
    end
  join

  // a kill leaves a current-source load to pull the output below zero
  tb_load_resistor(1.0 / (TsuBase + TsuStep));
  tb_load(0.0, 0.0);
  tb_wait_clocks(64);
  ag_driver_fault(3, 1'b0);
  tb_kill_disarm();
  tob_step_finish(1.0, NumPhases, 10.0, event_seen.step);
  event_seen.measure_end = tsu_measure_end();
  $display("%s: %s", name, tb_event_text(event_seen.step.entry));
  tob_check_logged(event_seen.step, name, TbFallbackProtection);
  tsu_check_measured(event_seen, name);

  // back to regulation at the step's load, then down to the base
  tb_wait_pgood(longint'(TsuKillHiccup) * 1024 + 200_000, pgood_clocks, ok);
  tb_check(ok, $sformatf("%s: no power good after the hiccup", name));
  ag_reg_write(ag_reg("FAULT_CLEAR"), 1);
  tb_load(TsuBase + TsuStep, 0.0);
  tb_load_resistor(0.0);
  tb_wait_us(40.0);
  tob_wait_closed(400_000);
  tob_load_slow(TsuBase);
  tob_expect_recovered(1.0, name);
endtask

task automatic test_tob_suspect_kill();
  tsu_begin();
  ag_reg_write(ag_reg("PROT_HICCUP"), TsuKillHiccup);
  ag_commit();
  for (int delay = 0; delay < TsuKillSweep; delay++) tsu_kill(delay);
endtask
