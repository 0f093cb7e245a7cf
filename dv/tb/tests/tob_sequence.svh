// The requirements' programming sequence on a running converter, with a step
// up before the event read and a release that triggers the capture.
task automatic test_tob_sequence();
  localparam real BaseAmps = 40.0;
  localparam real StepAmps = 80.0;
  localparam int Pre = 256;
  localparam int Post = 768;
  tb_op_t op;
  tb_op_t op6;
  longint pgood_clocks;
  longint start;
  int unsigned status;
  tob_step_t up;
  tob_step_t down;
  tob_ideal_t ideal;
  tb_event_t entry;
  tb_cap_entry_t entries[$];
  int vref_code;

  tb_watchdog(1_500_000);
  op = tb_op_default();
  watch_period = tb_period_ticks(op.fsw_khz);
  tb_start(op, tb_soft_slew(op), pgood_clocks);
  tb_wait_us(20.0);
  tb_ts_calibrate();

  ag_mode(TOB_ADAPTIVE);
  ag_phases(6);
  ag_plant(120, 1000, 300, 12000);
  ag_commit();
  ag_vref_ramp(900, 2);

  // the ramp runs 50 us, and the step waits for it
  start = tb_clock();
  tob_status(status);
  while ((status[StatusRampBusy] || tb_clock() - start < 1000) && tb_clock() - start < 200_000) begin
    repeat (64) @(posedge clk);
    tob_status(status);
  end
  tb_check(!status[StatusRampBusy], "ramp to 900 mV not done after 200,000 clocks");

  // the two leaving phases hand over one after the other, 50 to 70 cycles each
  while (status[11:8] != 4'd6 && tb_clock() - start < 300_000) begin
    repeat (64) @(posedge clk);
    tob_status(status);
  end
  tb_check(status[11:8] == 4'd6, $sformatf("STATUS.N_ACTIVE %0d after the commit, STATUS 0x%08h",
                                           status[11:8], status));
  tb_load(BaseAmps, 1000.0);
  tb_wait_us(40.0);
  op6 = tb_op(6, 1000, 12000, 900, BaseAmps / (RatedPhaseAmps * 6));
  vref_code = 1800;

  tob_step_begin(BaseAmps + StepAmps, 0.0, 0.9, up);
  tob_step_end(0.9, 6, 150.0, up);
  ideal = tob_ideal(op6, up);
  $display("sequence step: %s, ideal peak %0.2f mV, settled in %0.2f us", tob_step_text(up),
           1000.0 * ideal.peak_v, ideal.settle_us);

  ag_event_read(0, entry);
  tb_check(entry.valid, "ag_event_read(0) returned no entry");
  up.entry = entry;
  tob_check_logged(up, "sequence step up", TbFallbackNone);
  tob_check_trip(up, vref_code, "sequence step up");
  tob_check_measured(up, vref_code, TobSettleBand, "sequence step up");
  tob_check_estimate(up, "sequence step up");
  tob_check_times(op6, up, ideal, "sequence step up");
  tob_check_latency(up, "sequence step up");

  ag_capture_arm(TRANSIENT, Pre, Post);
  tb_wait_clocks((Pre + 16) * NominalSpacing);
  tob_step_begin(BaseAmps, 0.0, 0.9, down, 1'b0);
  tob_step_end(0.9, 6, 150.0, down);
  ag_capture_dump(entries, 200_000);
  tob_check_logged(down, "sequence release", TbFallbackNone);
  tob_check_latency(down, "sequence release");
  tob_check_dump(entries, Pre, Post, down, op6, "sequence capture");
  tob_print_latency("tob_sequence");
  tob_expect_recovered(0.9, "tob_sequence");
endtask

// CAPTURE CHECK
// Every entry is a strobe the rig sent, in order and with no gap, with its
// code and timestamp. The trip's second sample is the last pre-trigger entry.
// The verdict bits are the block's own and are printed only. The gates must
// match the pins in one fixed cycle relative to the beat. The
// summed current is judged outside events only, within one phase's ripple,
// because the front end advances each phase by the slope of its gate state
// five clocks before the beat, so a phase that switched since is off by up to
// its ripple. The override's common edges move every phase at once.
function automatic void tob_check_dump(ref tb_cap_entry_t entries[$], input int pre,
                                       input int post, input tob_step_t step, input tb_op_t op,
                                       input string where);
  longint index;
  int bad_code;
  int bad_ts;
  int bad_valid;
  real isum_err;
  real run_err;
  int worst;
  int gate_match[4];
  int open_first;
  int run_count;
  $display("%s: %0d entries", where, entries.size());
  tb_check(entries.size() == pre + post,
           $sformatf("%s: %0d entries, expected %0d", where, entries.size(), pre + post));
  if (entries.size() == 0) return;
  index = tb_cap_align(entries, 16);
  if (index < 0) begin
    tb_fail($sformatf("%s: the first entries match no run of strobes", where));
    return;
  end
  bad_code = 0;
  bad_ts = 0;
  bad_valid = 0;
  isum_err = 0.0;
  run_err = 0.0;
  worst = -1;
  open_first = -1;
  run_count = 0;
  for (int j = 0; j < 4; j++) gate_match[j] = 0;
  for (int i = 0; i < entries.size(); i++) begin
    longint slot;
    longint beat;
    real err;
    slot = index + i;
    if (slot >= vlog_count) begin
      bad_ts++;
      continue;
    end
    if (entries[i].code != vlog_code[slot % VlogDepth]) bad_code++;
    if (entries[i].ts != tb_ts_of(vlog_clock[slot % VlogDepth])) bad_ts++;
    if (!entries[i].v_ok || !entries[i].isum_ok) bad_valid++;
    err = entries[i].isum * AmpsPerLsb - vlog_amps[slot % VlogDepth];
    if (err < 0.0) err = -err;
    if (entries[i].event_open) begin
      if (err > run_err) run_err = err;
    end else if (err > isum_err) begin
      isum_err = err;
      worst = i;
    end
    if (i >= pre - 3 && i <= pre + 6)
      $display("%s: entry %0d ts %0d code %0d ok %0d, sum %0d (stage %0.1f A), open %0d, override %0d, high %02h",
               where, i, entries[i].ts, entries[i].code, entries[i].v_ok, entries[i].isum,
               vlog_amps[slot % VlogDepth], entries[i].event_open, entries[i].override_run,
               entries[i].high);
    // the beat of a sample is issued two clocks after the next strobe
    beat = slot + 1 < vlog_count ? vlog_clock[(slot + 1) % VlogDepth] + 2 : -1;
    for (int j = 0; j < 4; j++)
      if (beat >= 0 && entries[i].high == pin_high_at(beat - 1 + j)) gate_match[j]++;
    if (entries[i].event_open && open_first < 0) open_first = i;
    if (entries[i].override_run) run_count++;
    tb_check(!entries[i].kill, $sformatf("%s: entry %0d shows a kill", where, i));
  end
  $display("%s: %0d code and %0d timestamp mismatches, %0d suspect, summed current within %0.2f A of the stage (%0.2f A in the event), gates matched %0d/%0d/%0d/%0d at beat -1..+2, event open from entry %0d, override in %0d entries",
           where, bad_code, bad_ts, bad_valid, isum_err, run_err, gate_match[0], gate_match[1],
           gate_match[2], gate_match[3], open_first, run_count);
  tb_check(bad_code == 0 && bad_ts == 0, $sformatf("%s: entries differ from the samples sent", where));
  if (worst >= 0)
    $display("%s: largest summed-current error outside the event at entry %0d", where, worst);
  tb_check(isum_err <= 2.0 * tob_ripple_half(op), $sformatf("%s: summed current %0.2f A off the stage outside the event",
                                      where, isum_err));
  tb_check(gate_match[0] == entries.size() || gate_match[1] == entries.size() ||
           gate_match[2] == entries.size() || gate_match[3] == entries.size(),
           $sformatf("%s: high-side gates match the pins in no fixed cycle", where));
  tb_check(run_count > 0, $sformatf("%s: no entry shows the override running", where));
  if (step.trip_clock >= 0 && entries.size() > pre) begin
    tb_check(entries[pre - 1].ts == tb_ts_of(step.trip_clock + NominalSpacing),
             $sformatf("%s: last pre-trigger entry at ts %0d, trip pair second sample at %0d", where,
                       entries[pre - 1].ts, tb_ts_of(step.trip_clock + NominalSpacing)));
    tb_check(open_first >= pre - 1 && open_first <= pre + 1,
             $sformatf("%s: event open from entry %0d, trigger at entry %0d", where, open_first,
                       pre));
  end else begin
    tb_fail($sformatf("%s: no trip to place the trigger", where));
  end
endfunction
