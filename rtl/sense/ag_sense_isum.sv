// Sum of the phase currents, each advanced to the voltage sample's strobe time.
module ag_sense_isum
  import ag_pkg::*;
#(
    parameter int unsigned IntegralW = 26  // slope integral, Q.12 current LSB, wraps
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  ts_t                                        now_i,
    input  logic        [          7:0]                age_max_i,
    input  logic        [NumPhases-1:0][IntegralW-1:0] integral_i,
    input  phase_mask_t                                iph_stb_i,      // ADC strobe
    input  phase_mask_t                                iph_taken_i,    // sample enters the check
    input  phase_mask_t                                iph_verdict_i,  // beat in the next clock
    input  isample_t    [NumPhases-1:0]                iph_i,
    input  phase_mask_t                                carry_i,
    input  logic                                       vout_stb_i,
    input  ts_t                                        target_ts_i,
    input  logic                                       verdict_i,
    output isum_t                                      isum_o
);

  `include "ag_assert.svh"

  localparam int unsigned SinceW = 9;
  localparam int unsigned RoundW = IntegralW + 1;
  localparam int unsigned AdvanceW = RoundW - SlopeFracW;
  localparam int unsigned SumW = AdvanceW + 1;
  localparam int unsigned PhaseValW = 12;
  localparam int unsigned HalfSumW = PhaseValW + 2;

  localparam logic signed [RoundW-1:0] RoundHalf = RoundW'(1 << (SlopeFracW - 1));
  localparam logic signed [SumW-1:0] PhaseHi = SumW'((1 << (PhaseValW - 1)) - 1);
  localparam logic signed [SumW-1:0] PhaseLo = -PhaseHi - 1;

  typedef logic [IntegralW-1:0] integral_t;
  typedef logic signed [IntegralW-1:0] movement_t;
  typedef logic signed [RoundW-1:0] round_t;
  typedef logic signed [AdvanceW-1:0] advance_t;
  typedef logic signed [PhaseValW-1:0] phase_val_t;

  // INTEGRAL AT THE PHASE STROBES
  // The integral follows each sample through the channel's own stages (strobe,
  // pending, verdict), so that it leaves together with the sample's beat.
  integral_t [NumPhases-1:0] strobe_integral_q;
  integral_t [NumPhases-1:0] pend_integral_q;
  integral_t [NumPhases-1:0] beat_integral_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_integral_q <= '0;
      pend_integral_q   <= '0;
      beat_integral_q   <= '0;
    end else begin
      for (int p = 0; p < NumPhases; p++) begin
        if (iph_stb_i[p]) begin
          strobe_integral_q[p] <= integral_i[p];
        end
        if (iph_taken_i[p]) begin
          pend_integral_q[p] <= strobe_integral_q[p];
        end
        if (iph_verdict_i[p]) begin
          beat_integral_q[p] <= pend_integral_q[p];
        end
      end
    end
  end

  // INTEGRAL AT THE VOLTAGE STROBE
  // One latch is enough, because the sum of a voltage sample is formed
  // before the next voltage strobe can land.
  integral_t [NumPhases-1:0] vout_integral_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vout_integral_q <= '0;
    end else if (vout_stb_i) begin
      vout_integral_q <= integral_i;
    end
  end

  // LATEST VALID SAMPLE
  // The since counter marks a sample too old for the timestamp difference,
  // which wraps after 2^16 clocks.
  ival_t     [NumPhases-1:0]             last_amps_q;
  ts_t       [NumPhases-1:0]             last_ts_q;
  integral_t [NumPhases-1:0]             last_integral_q;
  logic      [NumPhases-1:0]             last_seen_q;
  logic      [NumPhases-1:0][SinceW-1:0] since_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_amps_q     <= '0;
      last_ts_q       <= '0;
      last_integral_q <= '0;
      last_seen_q     <= '0;
      since_q         <= '0;
    end else begin
      for (int p = 0; p < NumPhases; p++) begin
        if (iph_i[p].beat && iph_i[p].ok) begin
          last_amps_q[p]     <= iph_i[p].amps;
          last_ts_q[p]       <= iph_i[p].ts;
          last_integral_q[p] <= beat_integral_q[p];
          last_seen_q[p]     <= 1'b1;
          since_q[p]         <= '0;
        end else if (since_q[p] != '1) begin
          since_q[p] <= since_q[p] + 1'b1;
        end
      end
    end
  end

  // MOVEMENT SINCE THE PHASE STROBE
  movement_t   [NumPhases-1:0] move_q;
  ival_t       [NumPhases-1:0] move_amps_q;
  phase_mask_t                 move_bad_q;
  phase_mask_t                 move_use_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      move_q      <= '0;
      move_amps_q <= '0;
      move_bad_q  <= '0;
      move_use_q  <= '0;
    end else begin
      for (int p = 0; p < NumPhases; p++) begin
        logic signed [TsW-1:0] age;
        age = target_ts_i - last_ts_q[p];

        move_q[p] <= vout_integral_q[p] - last_integral_q[p];
        move_amps_q[p] <= last_amps_q[p];
        move_bad_q[p] <= carry_i[p] && (!last_seen_q[p] || (since_q[p] == '1) || (age > $signed(
            {{(TsW - 8) {1'b0}}, age_max_i}
        )));
        move_use_q[p] <= carry_i[p] && last_seen_q[p];
      end
    end
  end

  // ROUND
  advance_t    [NumPhases-1:0] advance_q;
  ival_t       [NumPhases-1:0] advance_amps_q;
  phase_mask_t                 advance_bad_q;
  phase_mask_t                 advance_use_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      advance_q      <= '0;
      advance_amps_q <= '0;
      advance_bad_q  <= '0;
      advance_use_q  <= '0;
    end else begin
      for (int p = 0; p < NumPhases; p++) begin
        advance_q[p] <= AdvanceW'((round_t'(move_q[p]) + RoundHalf) >>> SlopeFracW);
      end
      advance_amps_q <= move_amps_q;
      advance_bad_q  <= move_bad_q;
      advance_use_q  <= move_use_q;
    end
  end

  // ADVANCE AND CLAMP
  phase_val_t  [NumPhases-1:0] phase_q;
  phase_mask_t                 phase_bad_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q     <= '0;
      phase_bad_q <= '0;
    end else begin
      for (int p = 0; p < NumPhases; p++) begin
        logic signed [SumW-1:0] advanced;
        advanced = SumW'(advance_amps_q[p]) + SumW'(advance_q[p]);

        if (!advance_use_q[p]) begin
          phase_q[p] <= '0;
        end else if (advanced > PhaseHi) begin
          phase_q[p] <= PhaseValW'(PhaseHi);
        end else if (advanced < PhaseLo) begin
          phase_q[p] <= PhaseValW'(PhaseLo);
        end else begin
          phase_q[p] <= PhaseValW'(advanced);
        end
      end
      phase_bad_q <= advance_bad_q;
    end
  end

  // PARTIAL SUMS
  logic signed [HalfSumW-1:0] half_lo_q;
  logic signed [HalfSumW-1:0] half_hi_q;
  logic                       half_bad_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_lo_q  <= '0;
      half_hi_q  <= '0;
      half_bad_q <= 1'b0;
    end else begin
      half_lo_q  <= (HalfSumW'(phase_q[0]) + HalfSumW'(phase_q[1])) +
                    (HalfSumW'(phase_q[2]) + HalfSumW'(phase_q[3]));
      half_hi_q  <= (HalfSumW'(phase_q[4]) + HalfSumW'(phase_q[5])) +
                    (HalfSumW'(phase_q[6]) + HalfSumW'(phase_q[7]));
      half_bad_q <= |phase_bad_q;
    end
  end

  // OUTPUT BEAT
  isum_t isum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      isum_q <= '0;
    end else begin
      isum_q.beat <= verdict_i;
      if (verdict_i) begin
        isum_q.ok   <= !half_bad_q;
        isum_q.amps <= ISumW'(half_lo_q) + ISumW'(half_hi_q);
        isum_q.ts   <= target_ts_i;
      end
    end
  end

  assign isum_o = isum_q;

  // ASSERTIONS
  `AG_ASSERT_KNOWN(isum_beat_known, isum_o.beat)
  `AG_ASSERT(isum_fields_known, isum_o.beat |-> !$isunknown({isum_o.ok, isum_o.amps, isum_o.ts}))

`ifndef SYNTHESIS
  // Timestamps follow the same stages as the integrals, and must match the
  // ones the channels deliver.
  ts_t [NumPhases-1:0] strobe_ts;
  ts_t [NumPhases-1:0] pend_ts;
  ts_t [NumPhases-1:0] beat_ts;
  ts_t                 vout_ts;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_ts <= '0;
      pend_ts   <= '0;
      beat_ts   <= '0;
      vout_ts   <= '0;
    end else begin
      for (int p = 0; p < NumPhases; p++) begin
        if (iph_stb_i[p]) begin
          strobe_ts[p] <= now_i;
        end
        if (iph_taken_i[p]) begin
          pend_ts[p] <= strobe_ts[p];
        end
        if (iph_verdict_i[p]) begin
          beat_ts[p] <= pend_ts[p];
        end
      end
      if (vout_stb_i) begin
        vout_ts <= now_i;
      end
    end
  end

  // The difference is taken four clocks ahead of the verdict.
  `AG_ASSERT(isum_vout_integral_aligned, verdict_i |-> ($past(vout_ts, 4) == target_ts_i))

  for (genvar p = 0; p < NumPhases; p++) begin : gen_assert
    `AG_ASSERT(isum_phase_integral_aligned, iph_i[p].beat |-> (beat_ts[p] == iph_i[p].ts))
    `AG_ASSERT_NEVER(isum_strobe_while_taken, iph_stb_i[p] && iph_taken_i[p])
  end
`else
  /* verilator lint_off UNUSEDSIGNAL */
  // The clock count only feeds the alignment checks.
  ts_t unused_now;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_now = now_i;
`endif

endmodule
