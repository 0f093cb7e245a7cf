// Handover ramps: the leaving and incoming phases' target currents and the gate-off condition.
module ag_pm_handover
  import ag_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        clear_i,
    input  logic        [          7:0] cycles_i,
    input  logic        [          7:0] zero_i,
    input  phase_mask_t                 leaving_i,
    input  phase_mask_t                 joining_i,
    input  logic                        start_i,
    input  logic                        wrap_i,
    input  logic                        hold_i,
    input  ival_t       [NumPhases-1:0] avg_i,
    input  phase_mask_t                 have_i,
    input  logic                        avg_valid_i,
    input  phase_idx_t                  avg_phase_i,
    input  ival_t                       avg_fresh_i,
    output ival_t                       target_o,
    output ival_t                       join_target_o,
    output logic                        done_o
);

  `include "ag_assert.svh"

  localparam int unsigned RecipW = 17;
  localparam int unsigned RampFracW = 16;
  localparam int unsigned RampW = IValW + RampFracW + 1;
  localparam int unsigned CycleW = 8;
  localparam int unsigned ElapsedW = CycleW + 1;
  localparam int unsigned OverrunCycles = 128;  // counted wraps allowed past the ramp

  typedef logic [ElapsedW-1:0] elapsed_t;

  typedef logic signed [RampW-1:0] ramp_t;

  localparam ramp_t RampHalf = ramp_t'(1) <<< (RampFracW - 1);
  localparam ramp_t RampMax = ramp_t'((1 << (IValW - 1)) - 1);
  localparam ramp_t RampMin = -ramp_t'(1 << (IValW - 1));

  typedef logic signed [IValW:0] pair_t;

  localparam pair_t PairMax = pair_t'((1 << (IValW - 1)) - 1);
  localparam pair_t PairMin = -pair_t'(1 << (IValW - 1));

  function automatic ival_t clamp_pair(pair_t value);
    if (value > PairMax) begin
      return ival_t'(PairMax);
    end else if (value < PairMin) begin
      return ival_t'(PairMin);
    end
    return ival_t'(value);
  endfunction

  // START VALUE
  ival_t start_avg;

  always_comb begin
    start_avg = '0;
    for (int p = 0; p < NumPhases; p++) begin
      if (leaving_i[p] && have_i[p]) begin
        start_avg = avg_i[p];
      end
    end
  end

  logic [RecipW-1:0] cycles_recip;
  logic [RecipW-1:0] cycles_recip_q;
  logic signed [RecipW:0] cycles_recip_signed;

  ag_pm_recip u_recip (
      .n_i    (cycles_i),
      .recip_o(cycles_recip)
  );

  // The table output is registered because the ramp length changes only on a commit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles_recip_q <= '0;
    end else begin
      cycles_recip_q <= cycles_recip;
    end
  end

  assign cycles_recip_signed = {1'b0, cycles_recip_q};

  // RAMP
  logic                  running_q;
  ival_t                 pair_q;  // leaving phase current when a rotation starts
  logic                  join_first;
  ival_t                 rebase;
  logic     [CycleW-1:0] cycle_q;
  ival_t                 start_q;
  ramp_t                 step_q;
  ramp_t                 ramp_q;
  ival_t                 target_q;
  logic                  done_q;
  elapsed_t              elapsed_q;
  logic                  timeout_q;
  elapsed_t              elapsed_limit;
  logic                  elapsed_over;
  ramp_t                 ramp_rounded;
  ival_t                 ramp_clamped;
  logic                  ramp_over;
  logic                  in_band;
  ival_t                 zero_band;

  assign ramp_rounded = (ramp_q + RampHalf) >>> RampFracW;

  always_comb begin
    if (ramp_rounded > RampMax) begin
      ramp_clamped = ival_t'(RampMax);
    end else if (ramp_rounded < RampMin) begin
      ramp_clamped = ival_t'(RampMin);
    end else begin
      ramp_clamped = ival_t'(ramp_rounded);
    end
  end
  assign ramp_over = cycle_q >= cycles_i;
  assign elapsed_limit = elapsed_t'(cycles_i) + elapsed_t'(OverrunCycles);
  assign elapsed_over = elapsed_q >= elapsed_limit;
  assign zero_band = ival_t'(zero_i);

  // A rotation's incoming phase starts at about half its ripple current, and
  // the leaving phase gives up as much. When the incoming phase's first average
  // arrives, the ramp restarts from the pair's current less that average, so
  // that the two targets add up to the pair's current from then on.
  assign join_first = avg_valid_i && joining_i[avg_phase_i] && !have_i[avg_phase_i];
  assign rebase = clamp_pair(pair_t'(pair_q) - pair_t'(avg_fresh_i));
  assign in_band = avg_fresh_i <= zero_band && avg_fresh_i >= -zero_band
      && target_q <= zero_band && target_q >= -zero_band;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      pair_q    <= '0;
      cycle_q   <= '0;
      start_q   <= '0;
      step_q    <= '0;
      ramp_q    <= '0;
      target_q  <= '0;
      done_q    <= 1'b0;
      elapsed_q <= '0;
      timeout_q <= 1'b0;
    end else begin
      step_q <= start_q * cycles_recip_signed;

      if (clear_i || leaving_i == '0) begin
        running_q <= 1'b0;
        cycle_q   <= '0;
        ramp_q    <= '0;
        target_q  <= '0;
        done_q    <= 1'b0;
        elapsed_q <= '0;
        timeout_q <= 1'b0;
      end else if (start_i) begin
        running_q <= 1'b1;
        pair_q    <= start_avg;
        cycle_q   <= '0;
        start_q   <= start_avg;
        ramp_q    <= ramp_t'(start_avg) <<< RampFracW;
        target_q  <= cycles_i == '0 ? '0 : start_avg;
        done_q    <= 1'b0;
        elapsed_q <= '0;
        timeout_q <= 1'b0;
      end else if (running_q && join_first) begin
        cycle_q  <= '0;
        start_q  <= rebase;
        ramp_q   <= ramp_t'(rebase) <<< RampFracW;
        target_q <= cycles_i == '0 ? '0 : rebase;
        if (wrap_i && !hold_i && !elapsed_over) begin
          elapsed_q <= elapsed_q + 1'b1;
        end
      end else if (running_q) begin
        if (wrap_i && !hold_i && !ramp_over) begin
          cycle_q <= cycle_q + 1'b1;
          ramp_q  <= ramp_q - step_q;
        end
        if (wrap_i && !hold_i && !elapsed_over) begin
          elapsed_q <= elapsed_q + 1'b1;
        end
        target_q <= ramp_over ? '0 : ramp_clamped;
        if (avg_valid_i && leaving_i[avg_phase_i] && in_band) begin
          done_q <= 1'b1;
        end
        if (elapsed_over && !done_q) begin
          done_q    <= 1'b1;
          timeout_q <= 1'b1;
        end
      end
    end
  end

  assign target_o      = target_q;
  assign join_target_o = clamp_pair(pair_t'(pair_q) - pair_t'(target_q));
  assign done_o        = done_q;

  // CHECKS
  `AG_ASSERT(LeavingOneHot, $onehot0(leaving_i))
  `AG_ASSERT(DoneWhileRunning, !done_q || running_q)
  `AG_ASSERT(TimeoutEndsHandover, !timeout_q || done_q)
  `AG_ASSERT(TargetZeroAfterRamp, !(running_q && ramp_over && $past(ramp_over)) || target_q == '0)
  `AG_COVER(CoverTimeout, timeout_q && !$past(timeout_q))

endmodule
