// SPREAD OF THE PHASES BETWEEN EVENTS
// The window promise of transient, Current window, holds with the phases as
// they stand at the takeover, also when an event opens before the balance
// loop has evened the phases of the last one. The stage is 112.2 nH, 720 uF
// and 0.311 mOhm against the reset PLANT values, with the detector, window
// and settle settings of tob_provisional_order. The load moves between 31 A
// and 92 A, each step 500 to 3,000 clocks after the detector has re-armed,
// so that the events come close together.
localparam int SpreadSteps = 120;
localparam real SpreadLowAmps = 31.0;
localparam real SpreadHighAmps = 92.0;
localparam int SpreadDelayMin = 500;  // clocks after the re-arm
localparam int SpreadDelayMax = 3000;
localparam int SpreadMeanClocks = 1000;
localparam int SpreadReleaseCount = 14;  // TDET_RELEASE.COUNT below
localparam int SpreadRingDepth = 1 << 17;  // clocks, about 393 us

// Running sum of each phase's current, one slot a clock
bit     spread_on = 1'b0;
real    spread_sum[NumPhases];
real    spread_ring[SpreadRingDepth][NumPhases];
longint spread_clock_ring[SpreadRingDepth];

always @(posedge clk) begin
  if (spread_on) begin
    int slot;
    longint now;
    now = tb_clock();
    slot = int'(now % SpreadRingDepth);
    for (int k = 0; k < NumPhases; k++) begin
      spread_sum[k] += tb_iph(k);
      spread_ring[slot][k] = spread_sum[k];
    end
    spread_clock_ring[slot] = now;
  end
end

// Samples in a row inside TDET_RELEASE.BAND. A trip needs two samples past
// TDET_THRESH.LOW, which lies above the band here, so the count restarts at
// every trip sample.
int spread_band = 9;
int spread_vref_code = 2000;
int spread_inside = 0;

always @(posedge clk) begin
  if (spread_on && rst_n === 1'b1 && vout_stb === 1'b1) begin
    int dev;
    dev = int'(vout_code) - spread_vref_code;
    if (dev <= spread_band && dev >= -spread_band) spread_inside++;
    else spread_inside = 0;
  end
end

// Each phase's mean over the clocks [clock - span, clock), false when the
// ring no longer holds them.
function automatic bit spread_means(input longint clock, input int span, output real means[NumPhases]);
  int last;
  int first;
  last = int'((clock - 1) % SpreadRingDepth);
  first = int'((clock - 1 - span) % SpreadRingDepth);
  if (clock - 1 - span < 0 || spread_clock_ring[last] != clock - 1 ||
      spread_clock_ring[first] != clock - 1 - span)
    return 1'b0;
  for (int k = 0; k < NumPhases; k++)
    means[k] = (spread_ring[last][k] - spread_ring[first][k]) / real'(span);
  return 1'b1;
endfunction

function automatic bit spread_currents(input longint clock, output real amps[NumPhases]);
  int slot;
  int previous;
  slot = int'(clock % SpreadRingDepth);
  previous = int'((clock - 1) % SpreadRingDepth);
  if (clock < 1 || spread_clock_ring[slot] != clock || spread_clock_ring[previous] != clock - 1)
    return 1'b0;
  for (int k = 0; k < NumPhases; k++) amps[k] = spread_ring[slot][k] - spread_ring[previous][k];
  return 1'b1;
endfunction

function automatic string spread_text(input real amps[NumPhases], input int phases);
  string text;
  real low;
  real high;
  text = "";
  low = 1e9;
  high = -1e9;
  for (int k = 0; k < phases; k++) begin
    text = {text, $sformatf(" %0.2f", amps[k])};
    if (amps[k] < low) low = amps[k];
    if (amps[k] > high) high = amps[k];
  end
  return $sformatf("%s A, spread %0.2f A", text, high - low);
endfunction

// Reads the entries logged since the last read, oldest first, and prints
// the phases before and at each takeover. The read also judges each entry
// against the window.
task automatic spread_read_log(input int phases, inout int read_total, inout real worst_spread);
  int total;
  int lost;
  ag_event_count(total, lost);
  if (total - read_total > 16) begin
    tb_fail($sformatf("tob_window_spread: %0d entries not read before the log wrapped",
                      total - read_total - 16));
    read_total = total - 16;
  end
  for (int age = total - read_total - 1; age >= 0; age--) begin
    tb_event_t entry;
    ag_event_read(age, entry);
    $display("tob_window_spread: %s", tb_event_text(entry));
    if (entry.valid && entry.takeover != 0 && tb_ts_known()) begin
      longint takeover;
      real means[NumPhases];
      real amps[NumPhases];
      takeover = tb_ts_clock(entry.trip_ts) + entry.takeover;
      if (spread_means(takeover, SpreadMeanClocks, means)) begin
        real low;
        real high;
        $display("tob_window_spread: seq %0d phase means over %0d clocks before the takeover:%s",
                 entry.seq, SpreadMeanClocks, spread_text(means, phases));
        low = 1e9;
        high = -1e9;
        for (int k = 0; k < phases; k++) begin
          if (means[k] < low) low = means[k];
          if (means[k] > high) high = means[k];
        end
        if (high - low > worst_spread) worst_spread = high - low;
      end
      if (spread_currents(takeover, amps))
        $display("tob_window_spread: seq %0d phase currents at the takeover:%s", entry.seq,
                 spread_text(amps, phases));
    end
  end
  read_total = total;
endtask

// Waits for the re-arm after an event: TDET_RELEASE.COUNT samples in a row
// inside the band after the event was seen open. A step that opens no event
// leaves the detector armed.
task automatic spread_wait_armed(input int count);
  longint start;
  start = tb_clock();
  while (spread_inside < count && tb_clock() - start < 400_000) @(posedge clk);
  if (spread_inside < count)
    tb_fail($sformatf("tob_window_spread: no re-arm within %0d clocks", tb_clock() - start));
endtask

// Waits up to a limit for an event to open, polling STATUS.
task automatic spread_wait_open(input int limit, output bit opened);
  int unsigned status;
  longint start;
  opened = 1'b0;
  start = tb_clock();
  while (tb_clock() - start < limit) begin
    tob_status(status);
    if (status[StatusEventOpen]) begin
      opened = 1'b1;
      break;
    end
    repeat (4) @(posedge clk);
  end
endtask

// The delay before the next step, restarted at the re-arm after any event
// that opens on the way. An event still open from before does not count.
task automatic spread_delay(input int count, input int phases, inout int read_total,
                            inout real worst_spread, output int delay, output int retrips);
  int unsigned status;
  bit was_open;
  bit opened;
  longint start;
  retrips = 0;
  tob_status(status);
  was_open = status[StatusEventOpen];
  forever begin
    delay = $urandom_range(SpreadDelayMax, SpreadDelayMin);
    opened = 1'b0;
    start = tb_clock();
    while (tb_clock() - start < delay && !opened) begin
      repeat (4) @(posedge clk);
      tob_status(status);
      opened = status[StatusEventOpen] && !was_open;
      was_open = status[StatusEventOpen];
    end
    if (!opened) break;
    retrips++;
    spread_wait_armed(count);
    spread_read_log(phases, read_total, worst_spread);
  end
endtask

task automatic test_tob_window_spread();
  tb_op_t op;
  int read_total;
  int lost;
  int judged;
  int unplaced;
  int events;
  real worst_spread;
  bit killed;
  tb_watchdog(4_000_000);
  op = tb_op_default();
  tob_ov_extra_mv = 450;
  tob_start(op, TOB);
  for (int k = 0; k < NumPhases; k++) tb_plant_phase(k, 112.2, TobDcrMohm);
  tb_plant_output(720.0, 0.311);
  ag_reg_write(ag_reg("TDET_RELEASE"), 32'h0B0E0009);
  ag_reg_write(ag_reg("TDET_THRESH"), 32'h000A002E);
  ag_reg_write(ag_reg("TDET_SLOPE"), 32'h0000FEDE);
  ag_reg_write(ag_reg("TDET_PLAUS"), 32'h006B0030);
  ag_reg_write(ag_reg("TDET_SECOND"), 32'h00040140);
  ag_reg_write(ag_reg("CBS_WINDOW"), 32'h06B001BE);
  ag_reg_write(ag_reg("CBS_SETTLE"), 32'h00140028);
  ag_commit();
  spread_band = 9;
  spread_vref_code = tb_code_of(op.vout_mv);
  $display("tob_window_spread: CBS_WINDOW %0.2f to %0.2f A, PROT_OV %0d mV", win_min_amps(),
           win_max_amps(), tob_ov_mv(op));
  tob_load_slow(SpreadLowAmps, 40.0);
  ag_event_count(read_total, lost);
  judged = win_checked;
  unplaced = win_unplaced;
  worst_spread = 0.0;
  spread_on = 1'b1;
  tb_wait_clocks(SpreadMeanClocks + 10);

  killed = 1'b0;
  for (int n = 0; n < SpreadSteps && !killed; n++) begin
    real amps;
    bit opened;
    int delay;
    int retrips;
    amps = n % 2 == 0 ? SpreadHighAmps : SpreadLowAmps;
    @(posedge clk);
    while (vout_stb !== 1'b1) @(posedge clk);
    tb_load(amps, 0.0);
    spread_wait_open(4_000, opened);
    if (opened) spread_wait_armed(SpreadReleaseCount);
    spread_delay(SpreadReleaseCount, op.phases, read_total, worst_spread, delay, retrips);
    $display("tob_window_spread step %0d: %0.0f A, %s, %0d more events, next step %0d clocks after the re-arm",
             n, amps, opened ? "event opened" : "no event", retrips, delay);
    tob_killed(1.0, $sformatf("tob_window_spread step %0d", n), killed);
    spread_read_log(op.phases, read_total, worst_spread);
  end
  if (!killed) begin
    tob_wait_closed(400_000);
    spread_read_log(op.phases, read_total, worst_spread);
  end
  spread_on = 1'b0;
  ag_event_count(events, lost);
  tb_check(win_unplaced == unplaced,
           $sformatf("tob_window_spread: %0d overrides not placed", win_unplaced - unplaced));
  tb_check(win_checked - judged >= SpreadSteps / 2,
           $sformatf("tob_window_spread: only %0d overrides judged", win_checked - judged));
  $display("tob_window_spread: %0d events, %0d overrides judged, largest spread of the means before a takeover %0.2f A",
           events, win_checked - judged, worst_spread);
  if (!killed) tb_expect_no_fault("tob_window_spread");
endtask
