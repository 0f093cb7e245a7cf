// Range, stuck, missing-strobe and outlier verdicts of one sample channel.
module ag_sense_chan
  import ag_pkg::*;
#(
    parameter int unsigned CodeW           = VCodeW,
    parameter int unsigned WinW            = CodeW,    // wider when the channel tracks a drift
    parameter int unsigned DriftW          = 14,
    parameter int unsigned TimeoutW        = 8,
    parameter bit          EndCodesSuspect = 1'b0,
    parameter int unsigned WinLen          = 7,
    parameter int unsigned ThrW            = WinW + 8
) (
    input logic              clk_i,
    input logic              rst_ni,
    input ts_t               now_i,
    input logic [DriftW-1:0] drift_i, // expected movement, wraps

    // SETTINGS
    input logic [   CodeW-1:0] lo_i,
    input logic [   CodeW-1:0] hi_i,
    input logic [        15:0] stuck_i,
    input logic [TimeoutW-1:0] timeout_i,
    input logic [         7:0] tol_i,
    input logic [         7:0] persist_i,
    input logic                switching_i,      // taken at the strobe
    input logic                suspect_count_i,  // suspect samples add to the persistence
    input logic                persist_clear_i,

    // ADC
    input logic             stb_i,
    input logic [CodeW-1:0] code_i,

    // RAW SAMPLE
    output logic             raw_stb_o,
    output logic [CodeW-1:0] raw_code_o,

    // WINDOW JOB
    output logic                        job_o,
    output logic                        job_slot_o,     // valid from the clock after job_o
    output logic [WinLen-1:0][WinW-1:0] window_o,
    input  logic                        stat_we_i,
    input  logic                        stat_slot_i,
    input  logic [  WinW-1:0]           stat_median_i,
    input  logic [  ThrW-1:0]           stat_thresh_i,

    // VERDICT
    output logic                 verdict_o,  // beat of the next clock
    output ts_t                  pend_ts_o,
    output logic                 beat_o,
    output logic                 ok_o,
    output suspect_t             why_o,
    output logic     [CodeW-1:0] code_o,
    output ts_t                  ts_o,
    output logic                 fault_o
);

  `include "ag_assert.svh"

  localparam int unsigned FillW = $clog2(WinLen + 1);
  localparam int unsigned RunW = 16;
  localparam int unsigned PersistW = 8;
  localparam int unsigned ScaleShift = 4;  // k is Q4.4
  localparam int unsigned ArithW = WinW + 2;
  localparam int unsigned CompareW = ThrW + ArithW;
  localparam bit Tracked = WinW > CodeW;
  localparam logic [CodeW-1:0] CodeTop = '1;
  localparam logic [FillW-1:0] FillFull = FillW'(WinLen);
  localparam logic [WinW-1:0] Bias = Tracked ? WinW'(1 << CodeW) : '0;
  localparam logic signed [DriftW-1:0] DeltaHi = DriftW'((1 << (WinW - 1)) - 1);
  localparam logic signed [DriftW-1:0] DeltaLo = -DeltaHi - 1;
  localparam logic signed [ArithW-1:0] EntryHi = ArithW'((1 << WinW) - 1);

  typedef logic [WinLen-1:0][WinW-1:0] window_t;
  typedef logic signed [WinW-1:0] delta_t;
  typedef logic signed [ArithW-1:0] arith_t;

  // INPUT REGISTERS
  logic             stb_q;
  logic [CodeW-1:0] code_q;
  ts_t              ts_q;
  logic             switching_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stb_q       <= 1'b0;
      code_q      <= '0;
      ts_q        <= '0;
      switching_q <= 1'b0;
    end else begin
      stb_q <= stb_i;
      if (stb_i) begin
        code_q      <= code_i;
        ts_q        <= now_i;
        switching_q <= switching_i;
      end
    end
  end

  // RANGE
  logic in_window;
  logic end_code;
  logic in_range;

  assign in_window = (code_q >= lo_i) && (code_q <= hi_i);
  assign end_code  = EndCodesSuspect && ((code_q == '0) || (code_q == CodeTop));
  assign in_range  = in_window && !end_code;

  // EXPECTED MOVEMENT
  // A phase current ramps with its gate between two strobes. The drift input
  // integrates that slope, and its change since the last strobe moves the
  // history and the confirmation along with the current, so that ripple ramps
  // are not taken for outliers.
  delta_t delta;

  if (Tracked) begin : gen_delta
    // The movement is formed in the strobe clock, one clock ahead of the
    // checks that read it, so that the wide difference stays off the verdict.
    logic        [DriftW-1:0] drift_q;
    logic signed [DriftW-1:0] drift_step;
    delta_t                   delta_q;

    assign drift_step = drift_i - drift_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        drift_q <= '0;
        delta_q <= '0;
      end else if (stb_i) begin
        drift_q <= drift_i;
        delta_q <= (drift_step > DeltaHi) ? WinW'(DeltaHi) :
                   (drift_step < DeltaLo) ? WinW'(DeltaLo) : WinW'(drift_step);
      end
    end

    assign delta = delta_q;
  end else begin : gen_no_delta
    /* verilator lint_off UNUSEDSIGNAL */
    // Only channels that track a drift read it.
    logic [DriftW-1:0] unused_drift;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_drift = drift_i;
    assign delta = '0;
  end

  // HISTORY
  // Entries are held with a bias that keeps them positive, and each is moved
  // to the newest sample's time when a sample enters.
  window_t             window_q;
  window_t             window_d;
  logic    [ WinW-1:0] code_biased;
  logic    [FillW-1:0] fill_q;
  logic    [FillW-1:0] fill_d;

  assign code_biased = WinW'(arith_t'({1'b0, code_q}) + arith_t'({1'b0, Bias}));
  assign fill_d = (fill_q == FillFull) ? fill_q : fill_q + 1'b1;

  always_comb begin
    window_d[0] = code_biased;
    for (int i = 1; i < WinLen; i++) begin
      arith_t moved;
      moved = arith_t'({1'b0, window_q[i-1]}) + arith_t'(delta);
      if (moved < 0) begin
        window_d[i] = '0;
      end else if (moved > EntryHi) begin
        window_d[i] = WinW'(EntryHi);
      end else begin
        window_d[i] = WinW'(moved);
      end
    end
  end

  // STUCK
  logic [RunW-1:0] run_q;
  logic [RunW-1:0] run_d;
  logic            repeated;
  logic            stuck;

  assign repeated = (fill_q != '0) && (code_biased == window_q[0]);

  always_comb begin
    if (!switching_q || !repeated) begin
      run_d = '0;
    end else if (run_q == '1) begin
      run_d = run_q;
    end else begin
      run_d = run_q + 1'b1;
    end
  end

  assign stuck = (stuck_i != '0) && (run_d >= stuck_i);

  // MISSING STROBE
  // The timer restarts at 1 so that a timeout falls exactly timeout_i clocks
  // after the last strobe and then every timeout_i clocks while none comes.
  logic [TimeoutW-1:0] timer_q;
  logic                timeout_hit;

  assign timeout_hit = !stb_q && (timeout_i != '0) && (timer_q >= timeout_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q <= '0;
    end else if (stb_q || timeout_hit) begin
      timer_q <= TimeoutW'(1);
    end else if (timer_q != '1) begin
      timer_q <= timer_q + 1'b1;
    end
  end

  // PENDING SAMPLE
  logic                         pend_q;
  logic   [CodeW-1:0]           pend_code_q;
  ts_t                          pend_ts_q;
  logic                         pend_range_q;
  logic                         pend_stuck_q;
  logic                         pend_slot_q;
  delta_t                       pend_delta_q;
  logic                         next_slot_q;

  // STATISTICS SLOTS
  // Two slots per channel, by sample parity, because the statistics for
  // sample n+1 can land before the verdict on sample n has read its own.
  logic   [      1:0][WinW-1:0] slot_median_q;
  logic   [      1:0][ThrW-1:0] slot_thresh_q;
  logic   [      1:0]           slot_armed_q;
  logic   [      1:0]           slot_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_median_q <= '0;
      slot_thresh_q <= '0;
      slot_armed_q  <= '0;
      slot_ready_q  <= '1;
    end else begin
      if (stb_q) begin
        slot_armed_q[!next_slot_q] <= fill_d == FillFull;
        slot_ready_q[!next_slot_q] <= 1'b0;
      end
      if (stat_we_i) begin
        slot_median_q[stat_slot_i] <= stat_median_i;
        slot_thresh_q[stat_slot_i] <= stat_thresh_i;
        slot_ready_q[stat_slot_i]  <= 1'b1;
      end
    end
  end

  // HAMPEL TEST
  arith_t                pend_center;
  arith_t                pend_offset;
  logic   [  ArithW-1:0] pend_dev;
  logic   [CompareW-1:0] pend_dev_scaled;
  logic                  pend_far;

  assign pend_center = arith_t'({1'b0, slot_median_q[pend_slot_q]}) + arith_t'(pend_delta_q);
  assign pend_offset = arith_t'({1'b0, pend_code_q}) + arith_t'({1'b0, Bias}) - pend_center;
  assign pend_dev = (pend_offset < 0) ? ArithW'(-pend_offset) : ArithW'(pend_offset);
  assign pend_dev_scaled = CompareW'(pend_dev) << ScaleShift;
  assign pend_far = slot_armed_q[pend_slot_q] &&
                    (pend_dev_scaled > CompareW'(slot_thresh_q[pend_slot_q]));

  // CONFIRMATION
  // A step that goes on in the direction in which the pending sample left its
  // window may grow by that sample's distance beyond the tolerance, because a
  // load edge and the droop behind it keep moving for several samples. The
  // next sample must also stay at least half that distance out on the same
  // side, so that a sample back at the old level never confirms an outlier
  // smaller than the tolerance. Both are prepared a clock ahead, where the
  // statistics are already final.
  logic   [ArithW-1:0] reach_q;
  logic                reach_down_q;
  arith_t              centre_q;
  arith_t              step;
  logic   [ArithW-1:0] step_size;
  logic   [  ArithW:0] allowed;
  arith_t              side_offset;
  logic   [ArithW-1:0] side_dev;
  logic                same_side;
  logic                confirm;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reach_q      <= '0;
      reach_down_q <= 1'b0;
      centre_q     <= '0;
    end else begin
      reach_q      <= slot_armed_q[pend_slot_q] ? pend_dev : '0;
      reach_down_q <= pend_offset < 0;
      centre_q     <= pend_center - arith_t'({1'b0, Bias});
    end
  end

  assign step = arith_t'({1'b0, code_q}) - arith_t'({1'b0, pend_code_q}) - arith_t'(delta);
  assign step_size = (step < 0) ? ArithW'(-step) : ArithW'(step);
  assign allowed = (ArithW + 1)'(tol_i) +
      (((step < 0) == reach_down_q) ? (ArithW + 1)'(reach_q) : '0);

  assign side_offset = arith_t'({1'b0, code_q}) - centre_q - arith_t'(delta);
  assign side_dev = (side_offset < 0) ? ArithW'(-side_offset) : ArithW'(side_offset);
  assign same_side = ((side_offset < 0) == reach_down_q) &&
      ({side_dev, 1'b0} >= (ArithW + 1)'(reach_q));

  assign confirm = stb_q && in_range && same_side && ((ArithW + 1)'(step_size) <= allowed);

  // VERDICT
  logic     verdict;
  suspect_t why_d;

  assign verdict       = (stb_q || timeout_hit) && pend_q;
  assign why_d.outlier = pend_far && !confirm;
  assign why_d.missing = timeout_hit;
  assign why_d.stuck   = pend_stuck_q;
  assign why_d.range   = pend_range_q;

  logic                 beat_q;
  logic                 ok_q;
  suspect_t             why_q;
  logic     [CodeW-1:0] out_code_q;
  ts_t                  out_ts_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q     <= 1'b0;
      ok_q       <= 1'b0;
      why_q      <= '0;
      out_code_q <= '0;
      out_ts_q   <= '0;
    end else begin
      beat_q <= verdict;
      if (verdict) begin
        ok_q       <= why_d == '0;
        why_q      <= why_d;
        out_code_q <= pend_code_q;
        out_ts_q   <= pend_ts_q;
      end
    end
  end

  // SAMPLE INTAKE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q       <= 1'b0;
      pend_code_q  <= '0;
      pend_ts_q    <= '0;
      pend_range_q <= 1'b0;
      pend_stuck_q <= 1'b0;
      pend_slot_q  <= 1'b0;
      pend_delta_q <= '0;
      next_slot_q  <= 1'b0;
      window_q     <= '0;
      fill_q       <= '0;
      run_q        <= '0;
    end else if (stb_q) begin
      pend_q       <= 1'b1;
      pend_code_q  <= code_q;
      pend_ts_q    <= ts_q;
      pend_range_q <= !in_range;
      pend_stuck_q <= stuck;
      pend_slot_q  <= next_slot_q;
      pend_delta_q <= delta;
      next_slot_q  <= !next_slot_q;
      window_q     <= window_d;
      fill_q       <= fill_d;
      run_q        <= run_d;
    end else if (timeout_hit) begin
      pend_q <= 1'b0;
    end
  end

  // PERSISTENCE
  // A timeout with no sample pending issues no beat but still counts once.
  // An idle phase reads a flat code or gets no strobes, so its count is held
  // at zero to let it rejoin the sum without a fault.
  logic                idle_timeout_q;
  logic [PersistW-1:0] persist_q;
  logic [PersistW-1:0] persist_d;
  logic                fault_q;

  always_comb begin
    if (persist_clear_i || (beat_q && ok_q)) begin
      persist_d = '0;
    end else if (suspect_count_i && (beat_q || idle_timeout_q) && (persist_q != '1)) begin
      persist_d = persist_q + 1'b1;
    end else begin
      persist_d = persist_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_timeout_q <= 1'b0;
      persist_q      <= '0;
      fault_q        <= 1'b0;
    end else begin
      idle_timeout_q <= timeout_hit && !pend_q;
      persist_q      <= persist_d;
      fault_q        <= (persist_i != '0) && (persist_d >= persist_i);
    end
  end

  // OUTPUTS
  assign raw_stb_o  = stb_q;
  assign raw_code_o = code_q;
  assign job_o      = stb_q;
  assign job_slot_o = next_slot_q;
  assign window_o   = window_q;
  assign verdict_o  = verdict;
  assign pend_ts_o  = pend_ts_q;
  assign beat_o     = beat_q;
  assign ok_o       = ok_q;
  assign why_o      = why_q;
  assign code_o     = out_code_q;
  assign ts_o       = out_ts_q;
  assign fault_o    = fault_q;

  // ASSERTIONS
  `AG_ASSERT_KNOWN(chan_beat_known, beat_o)
  `AG_ASSERT_KNOWN(chan_fault_known, fault_o)
  `AG_ASSERT(chan_ok_matches_why, beat_o |-> (ok_o == (why_o == '0)))
  `AG_ASSERT(chan_stats_in_time, verdict |-> slot_ready_q[pend_slot_q])
  logic pend_ready;
  assign pend_ready = slot_ready_q[pend_slot_q];
  `AG_ASSERT(chan_reach_in_time, stb_q && pend_q |-> $past(pend_ready))
  `AG_ASSERT_NEVER(chan_stats_overrun, stb_q && stat_we_i && (stat_slot_i == !next_slot_q))
  `AG_ASSERT(chan_missing_alone, beat_o && why_o.missing |-> !$past(stb_q))

`ifndef SYNTHESIS
  // Strobes of one channel come at least eight clocks apart.
  localparam int unsigned MinSpacing = StrobeClocks;
  int unsigned since_strobe;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_strobe <= MinSpacing;
    end else if (stb_q) begin
      since_strobe <= 1;
    end else if (since_strobe < MinSpacing) begin
      since_strobe <= since_strobe + 1;
    end
  end

  `AG_ASSERT_NEVER(chan_strobe_spacing, stb_q && (since_strobe < MinSpacing))
`endif

endmodule
