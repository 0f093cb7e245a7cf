// Copy of the DPWM's override progress, with the running interval's kind, age and rest.
module ag_cbs_seq_track
  import ag_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  override_t       override_i,
    input  logic            cut_on_i,    // with a load, t_on was limited at its maximum
    input  logic            cut_off_i,
    input  logic            cut_hold_i,
    output logic            busy_o,
    output cbs_seg_e        seg_o,       // interval running in this clock
    output logic            first_o,     // the running interval is the first of the sequence
    output logic            last_o,      // the running interval is the last of the sequence
    output tick_t           remain_o,    // clocks of the running interval from this one on
    output logic      [7:0] age_o,       // clocks since the running kind began, saturated
    output logic            cut_end_o,   // a cut interval ends at this edge
    output logic            release_o    // the sequence ends at this edge
);

  `include "ag_assert.svh"

  localparam int unsigned AgeW = 8;

  typedef logic [AgeW-1:0] age_t;

  typedef enum logic [1:0] {
    PartIdle  = 2'd0,
    PartFirst = 2'd1,
    PartHold  = 2'd2,
    PartLast  = 2'd3
  } part_e;

  function automatic cbs_seg_e kind_of(input part_e part, input logic high_first);
    case (part)
      PartFirst: kind_of = high_first ? CbsSegHigh : CbsSegLow;
      PartHold:  kind_of = CbsSegHold;
      PartLast:  kind_of = high_first ? CbsSegLow : CbsSegHigh;
      PartIdle:  kind_of = CbsSegFree;
    endcase
  endfunction

  // STATE
  part_e    part_q;
  part_e    part_d;
  tick_t    remain_q;
  tick_t    remain_d;
  logic     high_first_q;
  logic     high_first_d;
  tick_t    hold_len_q;
  tick_t    last_len_q;
  logic     first_cut_q;
  logic     hold_cut_q;
  logic     last_cut_q;
  age_t     age_q;
  age_t     age_d;
  cbs_seg_e kind;
  cbs_seg_e kind_d;

  // LOAD
  tick_t    load_first_len;
  tick_t    load_last_len;
  logic     loading;

  assign loading        = override_i.load && !override_i.abort;
  assign load_first_len = override_i.high_first ? override_i.t_on : override_i.t_off;
  assign load_last_len  = override_i.high_first ? override_i.t_off : override_i.t_on;

  // NEXT PART
  // Same order of decisions as the DPWM's override sequencer, so both step together.
  always_comb begin
    part_d   = part_q;
    remain_d = remain_q - tick_t'(1);

    if (override_i.abort) begin
      part_d   = PartIdle;
      remain_d = '0;
    end else if (override_i.load) begin
      if (load_first_len != '0) begin
        part_d   = PartFirst;
        remain_d = load_first_len;
      end else if (override_i.t_hold != '0) begin
        part_d   = PartHold;
        remain_d = override_i.t_hold;
      end else if (load_last_len != '0) begin
        part_d   = PartLast;
        remain_d = load_last_len;
      end else begin
        part_d   = PartIdle;
        remain_d = '0;
      end
    end else if (part_q != PartIdle && remain_q == tick_t'(1)) begin
      if (part_q == PartFirst && hold_len_q != '0) begin
        part_d   = PartHold;
        remain_d = hold_len_q;
      end else if (part_q != PartLast && last_len_q != '0) begin
        part_d   = PartLast;
        remain_d = last_len_q;
      end else begin
        part_d   = PartIdle;
        remain_d = '0;
      end
    end else if (part_q == PartIdle) begin
      remain_d = '0;
    end
  end

  // KIND AND AGE
  assign high_first_d = loading ? override_i.high_first : high_first_q;
  assign kind         = kind_of(part_q, high_first_q);
  assign kind_d       = kind_of(part_d, high_first_d);
  assign age_d        = (kind_d != kind) ? '0 : age_q + age_t'(age_q != '1);

  // CUT INTERVALS
  logic part_cut;
  logic part_ends;

  always_comb begin
    case (part_q)
      PartFirst: part_cut = first_cut_q;
      PartHold:  part_cut = hold_cut_q;
      PartLast:  part_cut = last_cut_q;
      PartIdle:  part_cut = 1'b0;
    endcase
  end

  assign part_ends = part_q != PartIdle && remain_q == tick_t'(1) && !override_i.load
      && !override_i.abort;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_q       <= PartIdle;
      remain_q     <= '0;
      high_first_q <= 1'b0;
      hold_len_q   <= '0;
      last_len_q   <= '0;
      first_cut_q  <= 1'b0;
      hold_cut_q   <= 1'b0;
      last_cut_q   <= 1'b0;
      age_q        <= '0;
    end else begin
      part_q       <= part_d;
      remain_q     <= remain_d;
      high_first_q <= high_first_d;
      age_q        <= age_d;
      if (loading) begin
        hold_len_q  <= override_i.t_hold;
        last_len_q  <= load_last_len;
        first_cut_q <= override_i.high_first ? cut_on_i : cut_off_i;
        hold_cut_q  <= cut_hold_i;
        last_cut_q  <= override_i.high_first ? cut_off_i : cut_on_i;
      end
    end
  end

  // OUTPUTS
  assign busy_o    = part_q != PartIdle;
  assign seg_o     = kind;
  assign first_o   = part_q == PartFirst;
  assign last_o    = part_q == PartLast;
  assign remain_o  = remain_q;
  assign age_o     = age_q;
  assign cut_end_o = part_ends && part_cut;
  assign release_o = busy_o && part_d == PartIdle;

  // The hold duty matters to the DPWM alone
  duty_t unused_hold_duty;
  assign unused_hold_duty = override_i.hold_duty;

  // CHECKS
  `AG_ASSERT(BusyHasTicks, busy_o |-> remain_q != '0)
  `AG_ASSERT(IdleHasNone, !busy_o |-> remain_q == '0)
  `AG_ASSERT_KNOWN(PartKnown, part_q)
  `AG_COVER(CutIntervalEnds, cut_end_o)

endmodule
