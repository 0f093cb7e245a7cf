// Master carrier, configuration capture and interleave offsets.
module ag_dpwm_carrier
  import ag_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  period_t                     period_i,
    input  phase_idx_t  [NumPhases-1:0] slot_i,
    input  phase_cnt_t                  n_slots_i,
    input  phase_mask_t                 active_i,
    output period_t                     period_o,        // in force this cycle
    output period_t                     period_ahead_o,  // in force three cycles later
    output logic                        wrap_o,
    output phase_mask_t                 cstart_o,
    output phase_mask_t                 cstart_next_o
);

  `include "ag_assert.svh"

  localparam period_t PeriodMin = period_t'(167);
  localparam period_t PeriodMax = period_t'(667);
  localparam period_t CaptureLead = period_t'(4);  // capture this many cycles before the wrap
  localparam period_t AheadLead = period_t'(3);  // must stay below CaptureLead
  localparam int unsigned RecipShift = 16;
  localparam int unsigned RecipW = RecipShift + 1;
  localparam int unsigned StepW = PeriodW + RecipW;
  localparam int unsigned OffsetProductW = StepW + PhaseIdxW;

  typedef logic [RecipW-1:0] recip_t;
  typedef logic [StepW-1:0] step_t;
  typedef logic [OffsetProductW-1:0] offset_product_t;

  // ceil(2^16 / n), exact floor division for every slot x period below 2^13
  function automatic recip_t slot_recip(input phase_cnt_t n_slots);
    case (n_slots)
      phase_cnt_t'(1): slot_recip = recip_t'(65536);
      phase_cnt_t'(2): slot_recip = recip_t'(32768);
      phase_cnt_t'(3): slot_recip = recip_t'(21846);
      phase_cnt_t'(4): slot_recip = recip_t'(16384);
      phase_cnt_t'(5): slot_recip = recip_t'(13108);
      phase_cnt_t'(6): slot_recip = recip_t'(10923);
      phase_cnt_t'(7): slot_recip = recip_t'(9363);
      default: slot_recip = recip_t'(8192);
    endcase
  endfunction

  // INPUT CLAMPS
  period_t    period_clamped;
  phase_cnt_t slots_clamped;
  phase_idx_t [NumPhases-1:0] slot_valid;

  always_comb begin
    if (period_i < PeriodMin) begin
      period_clamped = PeriodMin;
    end else if (period_i > PeriodMax) begin
      period_clamped = PeriodMax;
    end else begin
      period_clamped = period_i;
    end

    if (n_slots_i == '0) begin
      slots_clamped = phase_cnt_t'(1);
    end else if (n_slots_i > phase_cnt_t'(NumPhases)) begin
      slots_clamped = phase_cnt_t'(NumPhases);
    end else begin
      slots_clamped = n_slots_i;
    end

    for (int unsigned p = 0; p < NumPhases; p++) begin
      slot_valid[p] = ({1'b0, slot_i[p]} < slots_clamped) ? slot_i[p] : '0;
    end
  end

  // MASTER COUNT
  // The wrap is decoded a clock ahead into end_q, to keep the period compare
  // off the carrier start decode that the gate guards wait on.
  period_t master_q;
  period_t master_d;
  period_t period_q;
  period_t period_d;
  logic    at_end;
  logic    end_q;
  logic    end_d;
  logic    at_capture;

  assign at_end     = end_q;
  assign end_d      = !at_end && (master_q + period_t'(2) == period_q);
  assign at_capture = master_q == period_q - CaptureLead;
  assign master_d   = at_end ? '0 : master_q + period_t'(1);

  // CAPTURE STAGE
  // The slot step is multiplied from the captured values in the clock after
  // the capture, to keep the slot count from the phase manager off the
  // multiplier. The offsets are still staged one clock ahead of the wrap.
  period_t                    capture_period_q;
  recip_t                     capture_recip_q;
  step_t                      capture_step_q;
  phase_idx_t [NumPhases-1:0] capture_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_period_q <= PeriodMin;
      capture_recip_q  <= '0;
      capture_slot_q   <= '0;
    end else if (at_capture) begin
      capture_period_q <= period_clamped;
      capture_recip_q  <= slot_recip(slots_clamped);
      capture_slot_q   <= slot_valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_step_q <= '0;
    end else begin
      capture_step_q <= step_t'(capture_period_q) * step_t'(capture_recip_q);
    end
  end

  // MEMBERSHIP
  // A phase has carrier starts only once a capture has seen it active and it
  // has stayed active since. A phase added after the capture would otherwise
  // start at the stale offset of its idle slot, in step with slot 0, for a
  // whole cycle.
  phase_mask_t capture_member_q;
  phase_mask_t capture_member_d;
  phase_mask_t member_q;
  phase_mask_t member_d;

  assign capture_member_d = at_capture ? active_i : capture_member_q & active_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_member_q <= '0;
    end else begin
      capture_member_q <= capture_member_d;
    end
  end

  // OFFSET STAGE
  period_t [NumPhases-1:0] staged_offset_q;
  phase_mask_t             staged_zero_d;  // staged offset is zero
  period_t [NumPhases-1:0] offset_q;
  period_t [NumPhases-1:0] offset_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_offset_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPhases; p++) begin
        offset_product_t product;
        product = offset_product_t'(capture_slot_q[p]) * offset_product_t'(capture_step_q);
        staged_offset_q[p] <= period_t'(product >> RecipShift);
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NumPhases; p++) begin
      offset_product_t product;
      product = offset_product_t'(capture_slot_q[p]) * offset_product_t'(capture_step_q);
      staged_zero_d[p] = period_t'(product >> RecipShift) == '0;
    end
  end

  // APPLY AT THE WRAP
  assign period_d = at_end ? capture_period_q : period_q;
  assign offset_d = at_end ? staged_offset_q : offset_q;
  assign member_d = (at_end ? capture_member_q : member_q) & active_i;

  phase_mask_t cstart_d;
  phase_mask_t cstart_q;
  logic        wrap_q;
  logic        ahead_d;
  logic        ahead_q;
  period_t     capture_period_next;
  period_t     period_ahead_d;
  period_t     period_ahead_q;

  // CARRIER START DECODE
  // The start of the next clock is decoded a clock ahead into start_q, all but
  // the phase's own active bit, so a carrier start is one gate after the flops.
  phase_mask_t hit_d;
  phase_mask_t start_q;
  phase_mask_t start_d;

  always_comb begin
    for (int unsigned p = 0; p < NumPhases; p++) begin
      hit_d[p]   = at_end ? staged_offset_q[p] == period_t'(1) : master_q + period_t'(2) == offset_q[p];
      start_d[p] = end_d ? capture_member_d[p] && staged_zero_d[p] : member_d[p] && hit_d[p];
    end
  end

  assign cstart_d = start_q & active_i;

  assign ahead_d             = master_d >= period_d - AheadLead;

  // The period ahead is registered because it feeds every phase's on-time
  // multiplier; selecting it after the flops missed the clock.
  assign capture_period_next = at_capture ? period_clamped : capture_period_q;
  assign period_ahead_d      = ahead_d ? capture_period_next : period_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      master_q <= PeriodMin - CaptureLead;
      end_q <= 1'b0;
      start_q <= '0;
      period_q <= PeriodMin;
      offset_q <= '0;
      member_q <= '0;
      cstart_q <= '0;
      wrap_q <= 1'b0;
      ahead_q <= 1'b0;
      period_ahead_q <= PeriodMin;
    end else begin
      master_q <= master_d;
      end_q <= end_d;
      start_q <= start_d;
      period_q <= period_d;
      offset_q <= offset_d;
      member_q <= member_d;
      cstart_q <= cstart_d;
      wrap_q <= at_end;
      ahead_q <= ahead_d;
      period_ahead_q <= period_ahead_d;
    end
  end

  // OUTPUTS
  assign period_o       = period_q;
  assign period_ahead_o = period_ahead_q;
  assign wrap_o         = wrap_q;
  assign cstart_o       = cstart_q;
  assign cstart_next_o  = cstart_d;

  // CHECKS
  `AG_ASSERT(PeriodAheadRegistered, period_ahead_q == (ahead_q ? capture_period_q : period_q))
  `AG_ASSERT(MasterInPeriod, master_q < period_q)
  `AG_ASSERT(PeriodInRange, period_q >= PeriodMin && period_q <= PeriodMax)
  `AG_ASSERT(WrapIsMasterZero, wrap_q == (master_q == '0))
  `AG_ASSERT(EndDecoded, end_q == (master_q == period_q - period_t'(1)))
  `AG_ASSERT_KNOWN(CstartKnown, cstart_q)
  `AG_ASSERT_NEVER(IdleCstart, |(cstart_q & ~member_q))

  for (genvar p = 0; p < NumPhases; p++) begin : g_check
    `AG_ASSERT(OffsetInPeriod, offset_q[p] < period_q)
    `AG_ASSERT(StartDecoded, start_q[p] == (at_end ? capture_member_q[p] && staged_offset_q[p] == '0 :
                                           member_q[p] && master_q + period_t'(1) == offset_q[p]))
  end

endmodule
