// Age and cut flags of the override interval that the DPWM is running.
module ag_cbs_seq_progress
  import ag_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  ts_t                   now_i,
    input  ts_t                   sample_ts_i,        // strobe of the detector's beat
    input  override_state_t       override_state_i,
    input  logic                  load_i,             // command register of the sequencer
    input  logic                  abort_i,
    input  logic                  high_first_i,
    input  logic                  cut_on_i,           // the loaded result cut t_on at its maximum
    input  logic                  cut_off_i,
    input  logic                  cut_hold_i,
    output logic            [7:0] age_o,              // clocks the running kind has run, saturated
    output logic                  strobed_in_kind_o,
    output logic                  cut_end_o           // an interval cut at its maximum ends
);

  `include "ag_assert.svh"

  localparam int unsigned AgeW = 8;

  typedef logic [AgeW-1:0] age_t;

  // OVERRIDE PROGRESS
  // The DPWM reports the running interval. The sequencer keeps only how long
  // its kind has run and which of the loaded intervals were cut.
  logic     track_busy;
  cbs_seg_e track_seg;
  logic     track_first;
  logic     track_last;
  tick_t    track_remain;
  age_t     track_age;
  logic     track_cut_end;
  logic     kind_fresh;

  assign track_busy   = override_state_i.busy;
  assign track_seg    = override_state_i.seg;
  assign track_first  = override_state_i.first;
  assign track_last   = override_state_i.last;
  assign track_remain = override_state_i.remain;

  cbs_seg_e seg_prev_q;
  age_t     age_next_q;
  ts_t      kind_start_q;  // clock in which the running kind began
  logic     first_cut_q;
  logic     hold_cut_q;
  logic     last_cut_q;
  logic     part_cut;
  logic     part_ends;
  logic     loading;

  assign kind_fresh = track_seg != seg_prev_q;
  assign track_age  = kind_fresh ? '0 : age_next_q;

  // A sample was strobed while the running kind ran when its strobe is not
  // before the kind began. Comparing strobe times keeps the clock count out
  // of this path.
  ts_t since_start;

  assign since_start = sample_ts_i - kind_start_q;
  assign strobed_in_kind_o = !kind_fresh && (age_next_q == '1 || !since_start[TsW-1]);

  assign loading = load_i && !abort_i;
  assign part_ends = track_busy && track_remain == tick_t'(1) && !load_i && !abort_i;

  always_comb begin
    if (track_first) begin
      part_cut = first_cut_q;
    end else if (track_last) begin
      part_cut = last_cut_q;
    end else begin
      part_cut = track_busy && hold_cut_q;
    end
  end

  assign track_cut_end = part_ends && part_cut;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_prev_q   <= CbsSegFree;
      age_next_q   <= age_t'(1);
      kind_start_q <= '0;
      first_cut_q  <= 1'b0;
      hold_cut_q   <= 1'b0;
      last_cut_q   <= 1'b0;
    end else begin
      seg_prev_q <= track_seg;
      age_next_q <= track_age + age_t'(track_age != '1);
      if (kind_fresh) begin
        kind_start_q <= now_i;
      end
      if (loading) begin
        first_cut_q <= high_first_i ? cut_on_i : cut_off_i;
        hold_cut_q  <= cut_hold_i;
        last_cut_q  <= high_first_i ? cut_off_i : cut_on_i;
      end
    end
  end

  assign age_o     = track_age;
  assign cut_end_o = track_cut_end;

  logic unused_fields;
  assign unused_fields = override_state_i.release_edge;

  // CHECKS
  `AG_ASSERT(
      ProgressKinds,
      track_busy |-> track_seg != CbsSegFree && (track_seg == CbsSegHigh) == override_state_i.high && (track_seg == CbsSegHold) == override_state_i.hold)
  `AG_COVER(CoverCutEnds, track_cut_end)

endmodule
