// Sum of the phase currents, each advanced to the voltage sample's strobe time.
module ag_sense_isum
  import ag_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic        [          7:0] age_max_i,
    input  isample_t    [NumPhases-1:0] iph_i,
    input  phase_mask_t                 carry_i,
    input  gate_t       [NumPhases-1:0] gate_i,
    input  slope_t                      slope_up_i,
    input  slope_t                      slope_down_i,
    input  ts_t                         target_ts_i,
    input  logic                        verdict_i,
    output isum_t                       isum_o
);

  `include "ag_assert.svh"

  localparam int unsigned AgeW = 10;  // clamped to -512..511 clocks
  localparam int unsigned SinceW = 9;
  localparam int unsigned SlopeSW = SlopeW + 1;
  localparam int unsigned ProdW = AgeW + SlopeSW;
  localparam int unsigned ShiftW = ProdW - SlopeFracW;
  localparam int unsigned AdvW = ShiftW + 1;
  localparam int unsigned PhaseValW = 12;
  localparam int unsigned HalfSumW = PhaseValW + 2;

  localparam logic signed [TsW-1:0] AgeHi = TsW'((1 << (AgeW - 1)) - 1);
  localparam logic signed [TsW-1:0] AgeLo = -AgeHi - 1;
  localparam logic signed [ProdW-1:0] RoundHalf = ProdW'(1 << (SlopeFracW - 1));
  localparam logic signed [AdvW-1:0] PhaseHi = AdvW'((1 << (PhaseValW - 1)) - 1);
  localparam logic signed [AdvW-1:0] PhaseLo = -PhaseHi - 1;

  typedef logic signed [AgeW-1:0] age_t;
  typedef logic signed [SlopeSW-1:0] signed_slope_t;
  typedef logic signed [ProdW-1:0] prod_t;
  typedef logic signed [PhaseValW-1:0] phase_val_t;

  // LATEST VALID SAMPLE
  // The since counter marks a sample too old for the timestamp difference,
  // which wraps after 2^16 clocks.
  ival_t [NumPhases-1:0]             last_amps_q;
  ts_t   [NumPhases-1:0]             last_ts_q;
  logic  [NumPhases-1:0]             last_seen_q;
  logic  [NumPhases-1:0][SinceW-1:0] since_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_amps_q <= '0;
      last_ts_q   <= '0;
      last_seen_q <= '0;
      since_q     <= '0;
    end else begin
      for (int p = 0; p < NumPhases; p++) begin
        if (iph_i[p].beat && iph_i[p].ok) begin
          last_amps_q[p] <= iph_i[p].amps;
          last_ts_q[p]   <= iph_i[p].ts;
          last_seen_q[p] <= 1'b1;
          since_q[p]     <= '0;
        end else if (since_q[p] != '1) begin
          since_q[p] <= since_q[p] + 1'b1;
        end
      end
    end
  end

  // AGE AND SLOPE
  age_t          [NumPhases-1:0] age_q;
  signed_slope_t [NumPhases-1:0] slope_q;
  ival_t         [NumPhases-1:0] age_amps_q;
  phase_mask_t                   age_stale_q;
  phase_mask_t                   age_carry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q       <= '0;
      slope_q     <= '0;
      age_amps_q  <= '0;
      age_stale_q <= '0;
      age_carry_q <= '0;
    end else begin
      for (int p = 0; p < NumPhases; p++) begin
        logic signed [TsW-1:0] age_full;
        age_full = target_ts_i - last_ts_q[p];

        if (age_full > AgeHi) begin
          age_q[p] <= AgeW'(AgeHi);
        end else if (age_full < AgeLo) begin
          age_q[p] <= AgeW'(AgeLo);
        end else begin
          age_q[p] <= AgeW'(age_full);
        end

        if (gate_i[p].high) begin
          slope_q[p] <= $signed({1'b0, slope_up_i});
        end else begin
          slope_q[p] <= -$signed({1'b0, slope_down_i});
        end

        age_amps_q[p] <= last_amps_q[p];
        age_stale_q[p] <= !last_seen_q[p] || (since_q[p] == '1) || (age_full > $signed(
            {{(TsW - 8) {1'b0}}, age_max_i}
        ));
        age_carry_q[p] <= carry_i[p];
      end
    end
  end

  // ADVANCE
  prod_t       [NumPhases-1:0] prod_q;
  ival_t       [NumPhases-1:0] prod_amps_q;
  phase_mask_t                 prod_bad_q;
  phase_mask_t                 prod_carry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_q       <= '0;
      prod_amps_q  <= '0;
      prod_bad_q   <= '0;
      prod_carry_q <= '0;
    end else begin
      for (int p = 0; p < NumPhases; p++) begin
        prod_q[p] <= ProdW'(age_q[p]) * ProdW'(slope_q[p]);
      end
      prod_amps_q  <= age_amps_q;
      prod_bad_q   <= age_stale_q & age_carry_q;
      prod_carry_q <= age_carry_q;
    end
  end

  // ROUND AND CLAMP
  phase_val_t  [NumPhases-1:0] phase_q;
  phase_mask_t                 phase_bad_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q     <= '0;
      phase_bad_q <= '0;
    end else begin
      for (int p = 0; p < NumPhases; p++) begin
        logic signed [ShiftW-1:0] rounded;
        logic signed [  AdvW-1:0] advanced;
        rounded  = ShiftW'((prod_q[p] + RoundHalf) >>> SlopeFracW);
        advanced = AdvW'(prod_amps_q[p]) + AdvW'(rounded);

        if (!prod_carry_q[p]) begin
          phase_q[p] <= '0;
        end else if (advanced > PhaseHi) begin
          phase_q[p] <= PhaseValW'(PhaseHi);
        end else if (advanced < PhaseLo) begin
          phase_q[p] <= PhaseValW'(PhaseLo);
        end else begin
          phase_q[p] <= PhaseValW'(advanced);
        end
      end
      phase_bad_q <= prod_bad_q;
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

endmodule
