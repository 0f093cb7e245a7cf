// Event log of the last 16 transients with the peak and settling time of each.
module ag_evcap_log
  import ag_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  dev_t                      settle_band_i,
    input  vsample_t                  vout_i,
    input  vcode_t                    vref_i,
    input  logic                      event_open_i,
    input  logic                      trip_i,
    input  evt_rec_t                  evt_i,
    input  logic                      latch_i,
    input  logic        [LogIdxW-1:0] age_i,
    output evt_entry_t                entry_o,
    output log_status_t               status_o,
    output logic                      logged_o
);

  `include "ag_assert.svh"

  localparam int unsigned AlignDepth = 3;  // detector beat behind the sense beat
  localparam int unsigned MagW = DevW - 1;
  localparam logic [SettleW-1:0] SettleTop = '1;
  localparam logic [15:0] LostTop = '1;

  typedef logic [MagW-1:0] mag_t;
  typedef logic [SettleW-1:0] span_t;

  typedef struct packed {
    logic beat;
    logic ok;
    dev_t dev;   // v - vref
    ts_t  ts;
  } aligned_t;

  function automatic mag_t magnitude(dev_t value);
    return value[DevW-1] ? mag_t'(-value) : mag_t'(value);
  endfunction

  // SAMPLE ALIGNMENT
  // Samples are delayed to the detector's beat, so the trip arrives with its
  // own sample and a close after a beat includes that beat.
  aligned_t                  sample;
  aligned_t [AlignDepth-1:0] align_q;
  aligned_t                  aligned;

  assign sample.beat = vout_i.beat;
  assign sample.ok   = vout_i.ok;
  assign sample.dev  = dev_t'(signed'({1'b0, vout_i.code})) - dev_t'(signed'({1'b0, vref_i}));
  assign sample.ts   = vout_i.ts;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      align_q <= '0;
    end else begin
      align_q <= {align_q[AlignDepth-2:0], sample};
    end
  end

  assign aligned = align_q[AlignDepth-1];

  // MEASUREMENT
  // The span counts clocks from the trip sample's strobe through the 16-bit
  // timestamp steps of later beats, so a settle past 65535 clocks still fits.
  logic active_q;
  dev_t peak_q;
  mag_t peak_mag_q;
  ts_t last_ts_q;
  ts_t first_ts_q;
  span_t span_q;
  logic out_seen_q;
  span_t out_span_q;

  logic start;
  logic take;
  mag_t mag;
  logic signed [DevW:0] mag_signed;
  logic signed [DevW:0] band_signed;
  logic outside;
  ts_t ts_step;  // modulo 2^16, so a timestamp wrap is a small step
  logic [SettleW:0] span_sum;
  span_t span_next;
  logic peak_next_new;
  logic out_next_new;

  // A trip that takes a false trip's event over meets that event's record
  assign start = trip_i && (!event_open_i || evt_i.valid);
  assign take = active_q && aligned.beat;
  assign mag = magnitude(aligned.dev);
  assign mag_signed = {2'b00, mag};
  assign band_signed = {settle_band_i[DevW-1], settle_band_i};
  assign outside = aligned.ok && (mag_signed > band_signed);
  assign ts_step = aligned.ts - last_ts_q;
  assign span_sum = {1'b0, span_q} + (SettleW + 1)'(ts_step);
  assign span_next = span_sum[SettleW] ? SettleTop : span_sum[SettleW-1:0];

  // Strictly larger, so the earliest sample wins a tie
  assign peak_next_new = take && aligned.ok && (mag > peak_mag_q);
  assign out_next_new = take && outside;

  // Figures with the beat of this clock folded in
  dev_t  fold_peak;
  logic  fold_out_seen;
  span_t fold_out_span;

  assign fold_peak = peak_next_new ? aligned.dev : peak_q;
  assign fold_out_seen = out_seen_q || out_next_new;
  assign fold_out_span = out_next_new ? span_next : out_span_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q   <= 1'b0;
      peak_q     <= '0;
      peak_mag_q <= '0;
      last_ts_q  <= '0;
      first_ts_q <= '0;
      span_q     <= '0;
      out_seen_q <= 1'b0;
      out_span_q <= '0;
    end else if (start) begin
      active_q   <= 1'b1;
      peak_q     <= aligned.ok ? aligned.dev : '0;
      peak_mag_q <= aligned.ok ? mag : '0;
      last_ts_q  <= aligned.ts;
      first_ts_q <= aligned.ts;
      span_q     <= '0;
      out_seen_q <= outside;
      out_span_q <= '0;
    end else begin
      if (evt_i.valid) begin
        active_q <= 1'b0;
      end
      if (take) begin
        last_ts_q <= aligned.ts;
        span_q    <= span_next;
      end
      if (peak_next_new) begin
        peak_q     <= aligned.dev;
        peak_mag_q <= mag;
      end
      if (out_next_new) begin
        out_seen_q <= 1'b1;
        out_span_q <= span_next;
      end
    end
  end

  // CLOSE
  // The record and the measured figures are registered first, and the entry
  // is written in the next clock.
  evt_rec_t record_q;
  dev_t     close_peak_q;
  logic     close_out_q;
  span_t    close_span_q;
  ts_t      close_offset_q;
  logic     write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q        <= 1'b0;
      record_q       <= '0;
      close_peak_q   <= '0;
      close_out_q    <= 1'b0;
      close_span_q   <= '0;
      close_offset_q <= '0;
    end else begin
      write_q <= evt_i.valid;
      if (evt_i.valid) begin
        record_q       <= evt_i;
        close_peak_q   <= active_q ? fold_peak : '0;
        close_out_q    <= active_q && fold_out_seen;
        close_span_q   <= fold_out_span;
        close_offset_q <= first_ts_q - evt_i.trip_ts;
      end
    end
  end

  logic  [SettleW:0] settle_sum;
  span_t             settle;

  assign settle_sum = {1'b0, close_span_q} + (SettleW + 1)'(close_offset_q);
  assign settle = !close_out_q ? '0 : (settle_sum[SettleW] ? SettleTop : settle_sum[SettleW-1:0]);

  // LOG STORAGE
  // A ring of flops, written at the pointer. Age a is at pointer - 1 - a.
  evt_entry_t [LogDepth-1:0] entries_q;
  logic       [ LogIdxW-1:0] wr_ptr_q;
  logic       [   LogIdxW:0] held_q;
  logic       [ SeqNumW-1:0] total_q;
  logic       [        15:0] lost_q;
  evt_entry_t                new_entry;
  logic       [ SeqNumW-1:0] seq_next;
  logic                      full;

  assign seq_next = total_q + 1'b1;
  assign full     = (held_q == (LogIdxW + 1)'(LogDepth));

  always_comb begin
    new_entry          = '0;
    new_entry.valid    = 1'b1;
    new_entry.seq      = seq_next;
    new_entry.dir_up   = record_q.dir_up;
    new_entry.fallback = record_q.fallback;
    new_entry.dv_peak  = close_peak_q;
    new_entry.di_est   = record_q.di_est;
    new_entry.t_on     = record_q.t_on;
    new_entry.t_off    = record_q.t_off;
    new_entry.t_hold   = record_q.t_hold;
    new_entry.settle   = settle;
    new_entry.takeover = record_q.takeover;
    new_entry.trip_ts  = record_q.trip_ts;
  end

  for (genvar k = 0; k < LogDepth; k++) begin : g_entry
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entries_q[k] <= '0;
      end else if (write_q && (wr_ptr_q == LogIdxW'(k))) begin
        entries_q[k] <= new_entry;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      held_q   <= '0;
      total_q  <= '0;
      lost_q   <= '0;
    end else if (write_q) begin
      wr_ptr_q <= wr_ptr_q + 1'b1;
      total_q  <= seq_next;
      if (full) begin
        lost_q <= (lost_q == LostTop) ? lost_q : lost_q + 1'b1;
      end else begin
        held_q <= held_q + 1'b1;
      end
    end
  end

  // SNAPSHOT
  // The entry at the requested age is shown in the latch clock as well, so a
  // read set up in that clock already returns it. Both views see the log as
  // it stood before a write at the same edge.
  logic       [LogIdxW-1:0] read_index;
  evt_entry_t               selected;
  evt_entry_t               snapshot_q;

  assign read_index = wr_ptr_q - 1'b1 - age_i;
  assign selected   = ({1'b0, age_i} < held_q) ? entries_q[read_index] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snapshot_q <= '0;
    end else if (latch_i) begin
      snapshot_q <= selected;
    end
  end

  assign entry_o        = latch_i ? selected : snapshot_q;
  assign status_o.total = total_q;
  assign status_o.lost  = lost_q;
  assign status_o.held  = held_q;
  assign logged_o       = write_q;

  logic unused_record;

  assign unused_record = ^{record_q.valid, record_q.second, record_q.interrupted, vout_i.why};

  // ASSERTIONS
  `AG_ASSERT(HeldInRange, held_q <= (LogIdxW + 1)'(LogDepth))
  `AG_ASSERT(TripOnBeat, trip_i |-> aligned.beat)
  `AG_ASSERT(StartOnValid, start |-> aligned.ok)
  `AG_ASSERT(WriteIsPulse, write_q |=> !write_q)
  `AG_ASSERT_KNOWN(LoggedKnown, logged_o)
  `AG_ASSERT_KNOWN(LatchKnown, latch_i)
  `AG_COVER(LogWraps, write_q && full)
  `AG_COVER(LatchMeetsWrite, write_q && latch_i)

endmodule
