// Override sequencer shared by every phase: on, hold and off intervals in ticks.
module ag_dpwm_override
  import ag_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  override_t override_i,
    input  period_t   period_i,
    output logic      busy_o,
    output logic      high_o,       // on interval
    output logic      hold_o,       // hold interval, each phase on its own carrier
    output logic      release_o,    // the sequence ends at this edge
    output ontime_t   hold_time_o,
    output cbs_seg_e  seg_o,        // kind of the running interval
    output logic      first_o,      // the running interval is the first of the sequence
    output logic      last_o,       // the running interval is the last of the sequence
    output tick_t     remain_o,     // clocks of the running interval from this one on
    output logic      hold_next_o   // a hold follows the running low interval
);

  `include "ag_assert.svh"

  localparam int unsigned HoldProductW = DutyW + PeriodW;

  typedef enum logic [1:0] {
    SegIdle  = 2'd0,
    SegFirst = 2'd1,
    SegHold  = 2'd2,
    SegLast  = 2'd3
  } segment_e;

  segment_e                    segment_q;
  segment_e                    segment_d;
  tick_t                       remain_q;
  tick_t                       remain_d;
  logic                        high_first_q;
  tick_t                       hold_len_q;
  tick_t                       last_len_q;
  ontime_t                     hold_time_q;  // ticks with 4 fraction bits

  // LOAD
  tick_t                       load_first_len;
  tick_t                       load_last_len;
  logic     [HoldProductW-1:0] hold_product;

  assign load_first_len = override_i.high_first ? override_i.t_on : override_i.t_off;
  assign load_last_len  = override_i.high_first ? override_i.t_off : override_i.t_on;
  assign hold_product   = HoldProductW'(override_i.hold_duty) * HoldProductW'(period_i);

  // NEXT SEGMENT
  always_comb begin
    segment_d = segment_q;
    remain_d  = remain_q - tick_t'(1);

    if (override_i.abort) begin
      segment_d = SegIdle;
      remain_d  = '0;
    end else if (override_i.load) begin
      if (load_first_len != '0) begin
        segment_d = SegFirst;
        remain_d  = load_first_len;
      end else if (override_i.t_hold != '0) begin
        segment_d = SegHold;
        remain_d  = override_i.t_hold;
      end else if (load_last_len != '0) begin
        segment_d = SegLast;
        remain_d  = load_last_len;
      end else begin
        segment_d = SegIdle;
        remain_d  = '0;
      end
    end else if (segment_q != SegIdle && remain_q == tick_t'(1)) begin
      if (segment_q == SegFirst && hold_len_q != '0) begin
        segment_d = SegHold;
        remain_d  = hold_len_q;
      end else if (segment_q != SegLast && last_len_q != '0) begin
        segment_d = SegLast;
        remain_d  = last_len_q;
      end else begin
        segment_d = SegIdle;
        remain_d  = '0;
      end
    end else if (segment_q == SegIdle) begin
      remain_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      segment_q    <= SegIdle;
      remain_q     <= '0;
      high_first_q <= 1'b0;
      hold_len_q   <= '0;
      last_len_q   <= '0;
      hold_time_q  <= '0;
    end else begin
      segment_q <= segment_d;
      remain_q  <= remain_d;
      if (override_i.load && !override_i.abort) begin
        high_first_q <= override_i.high_first;
        hold_len_q   <= override_i.t_hold;
        last_len_q   <= load_last_len;
        hold_time_q  <= ontime_t'(hold_product >> (DutyW - OnTimeFracW));
      end
    end
  end

  // OUTPUTS
  assign busy_o = segment_q != SegIdle;
  assign release_o = busy_o && segment_d == SegIdle;
  assign high_o       = (segment_q == SegFirst && high_first_q) || (segment_q == SegLast && !high_first_q);
  assign hold_o = segment_q == SegHold;
  assign hold_time_o = hold_time_q;
  assign first_o = segment_q == SegFirst;
  assign last_o = segment_q == SegLast;
  assign remain_o = remain_q;
  assign hold_next_o = segment_q == SegFirst && !high_first_q && hold_len_q != '0;

  always_comb begin
    if (hold_o) begin
      seg_o = CbsSegHold;
    end else if (high_o) begin
      seg_o = CbsSegHigh;
    end else if (busy_o) begin
      seg_o = CbsSegLow;
    end else begin
      seg_o = CbsSegFree;
    end
  end

  // CHECKS
  `AG_ASSERT(BusyHasTicks, busy_o |-> remain_q != '0)
  `AG_ASSERT(IdleHasNone, !busy_o |-> remain_q == '0)
  `AG_ASSERT_KNOWN(SegmentKnown, segment_q)
  `AG_COVER(LoadWhileBusy, busy_o && override_i.load)
  `AG_COVER(AbortWhileBusy, busy_o && override_i.abort)

endmodule
