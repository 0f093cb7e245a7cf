// PHASE WINDOW CHECK
// The plant's per-phase current extremes are kept for every voltage-sample
// interval. Every event read from the log with an override is held against
// them from its trip to one interval past its handback, and the committed
// CBS_WINDOW may be passed by no more than WinTolerance. Each sequence number
// is judged once, at its first read, because the trip timestamp wraps after
// 65,536 clocks.
localparam int WinRingDepth = 1 << 18;  // intervals, about 6.3 ms
localparam real WinTolerance = 1.0;  // A, Transient path, Current window
localparam int WinReports = 5;

real    win_hi_ring[WinRingDepth];
real    win_lo_ring[WinRingDepth];
byte    win_hi_phase[WinRingDepth];
byte    win_lo_phase[WinRingDepth];
longint win_clock_ring[WinRingDepth];
longint win_ring_count = 0;
bit     win_seen[65536];
int     win_resets = 0;  // reset_count the seen list belongs to
int     win_checked = 0;
int     win_unplaced = 0;
int     win_failures = 0;
real    win_worst_excess = -1e9;

always @(posedge clk) begin
  if (tb_clock() % NominalSpacing == 0) begin
    int slot;
    real hi;
    real lo;
    slot = int'(win_ring_count % WinRingDepth);
    win_hi_ring[slot] = -1e9;
    win_lo_ring[slot] = 1e9;
    for (int k = 0; k < NumPhases; k++) begin
      tb_iph_span(k, lo, hi);
      if (hi > win_hi_ring[slot]) begin
        win_hi_ring[slot] = hi;
        win_hi_phase[slot] = 8'(k);
      end
      if (lo < win_lo_ring[slot]) begin
        win_lo_ring[slot] = lo;
        win_lo_phase[slot] = 8'(k);
      end
    end
    win_clock_ring[slot] = tb_clock();
    win_ring_count++;
  end
end

function automatic real win_max_amps();
  return real'(shadow_committed.window_max) * AmpsPerLsb;
endfunction

function automatic real win_min_amps();
  return real'(shadow_committed.window_min) * AmpsPerLsb;
endfunction

function automatic void win_check_entry(input tb_event_t entry);
  longint trip;
  longint last;
  longint first;
  real tolerance;
  real excess;
  real worst;
  longint worst_clock;
  int worst_phase;
  // a reset empties the log and restarts the sequence numbers
  if (win_resets != reset_count) begin
    foreach (win_seen[i]) win_seen[i] = 1'b0;
    win_resets = reset_count;
  end
  if (!entry.valid || entry.takeover == 0 || win_seen[entry.seq & 16'hffff]) return;
  win_seen[entry.seq & 16'hffff] = 1'b1;
  first = win_ring_count > WinRingDepth ? win_ring_count - WinRingDepth : 0;
  if (!tb_ts_known() || win_ring_count == 0) begin
    win_unplaced++;
    return;
  end
  trip = tb_ts_clock(entry.trip_ts);
  last = trip + entry.takeover + entry.t_on_ticks + entry.t_off_ticks + entry.t_hold +
         NominalSpacing;
  if (trip < win_clock_ring[first % WinRingDepth] || last > tb_clock()) begin
    win_unplaced++;
    return;
  end
  tolerance = WinTolerance;
  worst = -1e9;
  worst_clock = -1;
  worst_phase = -1;
  for (longint i = win_ring_count - 1; i >= first; i--) begin
    int slot;
    slot = int'(i % WinRingDepth);
    if (win_clock_ring[slot] < trip) break;
    if (win_clock_ring[slot] > last + NominalSpacing) continue;
    excess = win_hi_ring[slot] - win_max_amps();
    if (excess > worst) begin
      worst = excess;
      worst_clock = win_clock_ring[slot];
      worst_phase = win_hi_phase[slot];
    end
    excess = win_min_amps() - win_lo_ring[slot];
    if (excess > worst) begin
      worst = excess;
      worst_clock = win_clock_ring[slot];
      worst_phase = win_lo_phase[slot];
    end
  end
  win_checked++;
  if (worst > win_worst_excess) win_worst_excess = worst;
  if (worst > tolerance) begin
    win_failures++;
    if (win_failures <= WinReports)
      tb_fail($sformatf("window check: event seq %0d, phase %0d passes CBS_WINDOW (%0.2f to %0.2f A) by %0.2f A at %0d clocks after the trip, tolerance %0.2f A",
                        entry.seq, worst_phase, win_min_amps(), win_max_amps(), worst,
                        worst_clock - trip, tolerance));
  end
endfunction

// Reads whatever the log holds at the end of a test, so that every override
// is judged even where the test read no entry.
task automatic win_check_log();
  int total;
  int lost;
  tb_event_t entry;
  if (rst_n !== 1'b1) return;
  ag_event_count(total, lost);
  for (int age = 0; age < 16 && age < total; age++) ag_event_read(age, entry);
endtask

function automatic void win_summary();
  $display("window check: %0d overrides judged, %0d not placed, %0d past the window, largest excess %0.2f A",
           win_checked, win_unplaced, win_failures, win_checked > 0 ? win_worst_excess : 0.0);
endfunction
