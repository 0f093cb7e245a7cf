// Order, count and snapshot properties of the event log, proved with FORMAL and asserted in simulation otherwise.
module ag_evcap_log_props
  import ag_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input evt_rec_t                   evt_i,
    input logic                       latch_i,
    input logic        [ LogIdxW-1:0] age_i,
    input evt_entry_t                 entry_o,
    input log_status_t                status_o,
    input logic                       logged_o,
    input evt_entry_t  [LogDepth-1:0] entries,   // unit state, for the proof lemmas
    input logic        [ LogIdxW-1:0] wr_ptr
);

  `include "ag_assert.svh"

  typedef logic [LogIdxW-1:0] index_t;
  typedef logic [SeqNumW-1:0] seq_t;

  // The fields that the log copies from the record. The peak and the settle
  // time are measured by the log itself and are left to the unit bench.
  typedef struct packed {
    logic        valid;
    seq_t        seq;
    logic        dir_up;
    fallback_e   fallback;
    isum_val_t   di_est;
    tick_t       t_on;
    tick_t       t_off;
    tick_t       t_hold;
    logic [15:0] takeover;
    ts_t         trip_ts;
  } kept_t;

  function automatic kept_t kept(input evt_entry_t entry);
    kept_t value;
    value.valid    = entry.valid;
    value.seq      = entry.seq;
    value.dir_up   = entry.dir_up;
    value.fallback = entry.fallback;
    value.di_est   = entry.di_est;
    value.t_on     = entry.t_on;
    value.t_off    = entry.t_off;
    value.t_hold   = entry.t_hold;
    value.takeover = entry.takeover;
    value.trip_ts  = entry.trip_ts;
    return value;
  endfunction

  // REFERENCE LOG
  // Every record enters the reference in the clock after it, when the log
  // shows it too.
  evt_rec_t                record_q;
  logic                    record_valid_q;
  kept_t    [LogDepth-1:0] model_q;
  index_t                  model_ptr_q;
  seq_t                    model_total_q;
  logic     [   LogIdxW:0] model_held_q;
  logic     [        15:0] model_lost_q;
  kept_t                   model_new;

  always_comb begin
    model_new          = '0;
    model_new.valid    = 1'b1;
    model_new.seq      = model_total_q + 1'b1;
    model_new.dir_up   = record_q.dir_up;
    model_new.fallback = record_q.fallback;
    model_new.di_est   = record_q.di_est;
    model_new.t_on     = record_q.t_on;
    model_new.t_off    = record_q.t_off;
    model_new.t_hold   = record_q.t_hold;
    model_new.takeover = record_q.takeover;
    model_new.trip_ts  = record_q.trip_ts;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_q       <= '0;
      record_valid_q <= 1'b0;
      model_q        <= '0;
      model_ptr_q    <= '0;
      model_total_q  <= '0;
      model_held_q   <= '0;
      model_lost_q   <= '0;
    end else begin
      record_q       <= evt_i;
      record_valid_q <= evt_i.valid;
      if (record_valid_q) begin
        model_q[model_ptr_q] <= model_new;
        model_ptr_q          <= model_ptr_q + 1'b1;
        model_total_q        <= model_new.seq;
        if (model_held_q == (LogIdxW + 1)'(LogDepth)) begin
          model_lost_q <= model_lost_q + 16'(model_lost_q != '1);
        end else begin
          model_held_q <= model_held_q + 1'b1;
        end
      end
    end
  end

  // EXPECTED ENTRY
  // Age a is the record with sequence number total - a, while fewer than
  // held records are newer, and reads as zero otherwise.
  index_t expected_index;
  kept_t  expected;

  assign expected_index = model_ptr_q - 1'b1 - age_i;
  assign expected = ({1'b0, age_i} < model_held_q) ? model_q[expected_index] : '0;

  // SNAPSHOT HISTORY
  logic       valid_q;
  evt_entry_t entry_q;
  logic       write_seen_q;  // a record was logged since the last latch

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= 1'b0;
      entry_q      <= '0;
      write_seen_q <= 1'b0;
    end else begin
      valid_q      <= 1'b1;
      entry_q      <= entry_o;
      write_seen_q <= !latch_i && (write_seen_q || logged_o);
    end
  end

  // LEMMA TERMS
  logic [LogDepth-1:0] entry_matches;

  always_comb begin
    for (int k = 0; k < LogDepth; k++) begin
      entry_matches[k] = kept(entries[k]) == model_q[k];
    end
  end

  // PROPERTIES
`ifdef FORMAL
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  LogTotal :
  assert property (@(posedge clk_i) !rst_ni || status_o.total == model_total_q);
  LogHeld :
  assert property (@(posedge clk_i) !rst_ni || status_o.held == model_held_q);
  LogLost :
  assert property (@(posedge clk_i) !rst_ni || status_o.lost == model_lost_q);
  LogOnePerRecord :
  assert property (@(posedge clk_i) !rst_ni || logged_o == record_valid_q);
  LatchShowsAge :
  assert property (@(posedge clk_i) !rst_ni || !latch_i || kept(entry_o) == expected);
  SnapshotHolds :
  assert property (@(posedge clk_i) !rst_ni || !valid_q || latch_i || entry_o == entry_q);

  LogMatchesModel :
  assert property (@(posedge clk_i) !rst_ni || entry_matches == '1);
  PointerMatches :
  assert property (@(posedge clk_i) !rst_ni || wr_ptr == model_ptr_q);

  SnapshotOverWrite :
  cover property (@(posedge clk_i) rst_ni && valid_q && !latch_i && write_seen_q && entry_o.valid);
  LogFullAndLost :
  cover property (@(posedge clk_i) rst_ni && latch_i && status_o.lost == 16'd2 && age_i == index_t'(LogDepth - 1) && entry_o.valid);
`else
  `AG_ASSERT(LogTotal, status_o.total == model_total_q)
  `AG_ASSERT(LogHeld, status_o.held == model_held_q)
  `AG_ASSERT(LogLost, status_o.lost == model_lost_q)
  `AG_ASSERT(LogOnePerRecord, logged_o == $past(evt_i.valid))
  `AG_ASSERT(LatchShowsAge, latch_i |-> kept(entry_o) == expected)
  `AG_ASSERT(SnapshotHolds, valid_q && !latch_i |-> entry_o == $past(entry_o))

  `AG_ASSERT(LogMatchesModel, entry_matches == '1)
  `AG_ASSERT(PointerMatches, wr_ptr == model_ptr_q)

  `AG_COVER(SnapshotOverWrite, valid_q && !latch_i && write_seen_q && entry_o.valid)
  `AG_COVER(LogFullAndLost,
            latch_i && status_o.lost == 16'd2 && age_i == index_t'(LogDepth - 1) && entry_o.valid)
`endif

endmodule
