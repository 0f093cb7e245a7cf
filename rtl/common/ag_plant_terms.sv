// Background terms of the power stage from Vin, the reference and the plant values.
module ag_plant_terms
  import ag_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  cfg_plant_t   cfg_plant_i,
    input  plant_eff_t   eff_i,
    input  vinsample_t   vin_i,
    input  vcode_t       vref_i,
    input  phase_cnt_t   n_active_i,
    output plant_terms_t terms_o
);

  `include "ag_assert.svh"

  // WIDTHS
  localparam int unsigned MvW = 16;
  localparam int unsigned HalfMvW = MvW + 2;  // signed half-mV difference
  localparam int unsigned NumW = 44;
  localparam int unsigned DenW = 24;
  localparam int unsigned RecipFracW = 24;
  localparam int unsigned RecipW = RecipFracW + 1;
  localparam int unsigned DenShiftW = $clog2(DenW);
  localparam int unsigned MantW = 26;  // numerator bits kept for the estimate
  localparam int unsigned NumShiftW = 5;
  localparam int unsigned MulW = 26;
  localparam int unsigned ProdW = 2 * MulW;
  localparam int unsigned QuotW = ProdW;
  localparam int unsigned WideRemW = ProdW + 2;
  localparam int unsigned RemW = DenW + 5;  // signed, holds 16 denominators
  localparam int unsigned OutMaxW = 24;
  localparam int unsigned FixW = OutMaxW + 2;  // quotient bits that a fix step can change
  localparam int unsigned CountW = 4;
  localparam int unsigned RecipLatency = 8;
  localparam int unsigned MulLatency = 3;
  localparam int unsigned MaxFixes = 8;
  localparam int unsigned SatMargin = 16;  // estimate slack before a quotient is called saturated
  localparam int unsigned EstShiftBase = RecipFracW + DenW - 1;

  // Scale factors of the terms
  localparam int unsigned InvVinShift = 32;
  localparam int unsigned DutyShift = 15;  // vref is in half mV
  localparam int unsigned SlopeShift = 13;  // 8192 / (125 L)
  localparam int unsigned InvMShift = 16;  // 65536000 L = 2^16 * 1000 L
  localparam longint unsigned InvEsrNum = 64'd65536000;  // over 3 ESR
  localparam int unsigned CGainShift = 8;  // 256 C / 9 with C in 1/16 uF
  localparam int unsigned CGainDen = 9;
  localparam longint unsigned InvCNum = 64'd9 << 28;
  localparam int unsigned EsrGainMul = 24576;  // ESR 2^20 / 5333.3 = 24576 ESR / 125
  localparam int unsigned EsrGainDen = 125;
  localparam int unsigned InvTauMul = 375;  // 2^28 3000 16 / (ESR C) = 375 2^35 / (ESR C)
  localparam int unsigned InvTauShift = 35;
  localparam int unsigned TauW = MvW + EffW;  // ESR times C in 1/16 uF
  localparam int unsigned TauShiftW = 4;
  localparam int unsigned TauSplit = EffW / 2;  // C bits in the low partial product
  localparam int unsigned TauLowW = MvW + TauSplit;
  localparam int unsigned TauHighW = TauW - TauSplit;

  typedef logic [NumW-1:0] num_t;
  typedef logic [DenW-1:0] den_t;
  typedef logic [MulW-1:0] mul_t;
  typedef logic [ProdW-1:0] prod_t;
  typedef logic [QuotW-1:0] quot_t;
  typedef logic [FixW-1:0] fix_t;
  typedef logic signed [RemW-1:0] rem_t;
  typedef logic signed [WideRemW-1:0] wide_rem_t;
  typedef logic signed [HalfMvW-1:0] half_mv_t;
  typedef logic [CountW-1:0] count_t;

  typedef enum logic [3:0] {
    TermInvVin    = 4'd0,
    TermDutyFf    = 4'd1,
    TermSlopeUp   = 4'd2,
    TermSlopeDown = 4'd3,
    TermInvM1     = 4'd4,
    TermInvM2     = 4'd5,
    TermInvEsr    = 4'd6,
    TermCGain     = 4'd7,
    TermInvC      = 4'd8,
    TermEsrGain   = 4'd9,
    TermInvTau    = 4'd10
  } term_e;

  typedef enum logic [3:0] {
    StSnap,
    StDerive,
    StLoad,
    StRecip,
    StEstimate,
    StScale,
    StCheck,
    StRemainder,
    StFix,
    StStore
  } state_e;

  function automatic logic [5:0] msb_index(num_t value);
    logic [5:0] index = '0;
    for (int i = 0; i < NumW; i++) begin
      if (value[i]) begin
        index = 6'(i);
      end
    end
    return index;
  endfunction

  // LATEST VIN
  vincode_t vin_code_q;
  logic     vin_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vin_code_q <= '0;
      vin_seen_q <= 1'b0;
    end else if (vin_i.beat && vin_i.ok) begin
      vin_code_q <= vin_i.code;
      vin_seen_q <= 1'b1;
    end
  end

  // EFFECTIVE L
  // The effective L is rounded to whole nH.
  logic [EffW-EffFracW:0] l_round;
  logic [        MvW-1:0] l_nh;

  assign l_round = (EffW - EffFracW + 1)'(((EffW + 1)'(eff_i.l_nh) + (EffW + 1)'(1 << (EffFracW - 1))) >>
                                          EffFracW);
  assign l_nh = (l_round > (EffW - EffFracW + 1)'({MvW{1'b1}})) ? '1 : MvW'(l_round);

  // SEQUENCER
  state_e state_q;
  term_e  term_q;
  count_t count_q;
  logic   last_term;

  assign last_term = (term_q == TermInvTau);

  // SNAPSHOT
  // Every refresh works on one consistent set of inputs.
  logic       [     MvW-1:0] vin_mv_q;
  vcode_t                    vref_q;
  logic       [     MvW-1:0] l_nh_q;
  eff_t                      c_eff_q;  // 1/16 uF
  logic       [     MvW-1:0] esr_q;
  logic       [    TauW-1:0] tau_q;  // ESR C
  logic       [ TauLowW-1:0] tau_low_q;
  logic       [TauHighW-1:0] tau_high_q;
  logic                      tau_sum_q;
  phase_cnt_t                phases_q;
  half_mv_t                  dv_half_q;
  logic       [    NumW-1:0] l_scaled_q;  // 1000 L
  den_t                      l_den_q;  // 125 L
  den_t                      esr_den_q;  // 3 ESR
  den_t                      up_den_q;  // N (2 Vin - vref)
  den_t                      down_den_q;  // N vref

  always_ff @(posedge clk_i) begin
    if (state_q == StSnap) begin
      vin_mv_q <= vin_seen_q ? MvW'(vin_code_q) * MvW'(VinMvPerLsb) : cfg_plant_i.vin_mv;
      vref_q   <= vref_i;
      l_nh_q   <= l_nh;
      c_eff_q  <= eff_i.c_uf;
      esr_q    <= cfg_plant_i.esr_uohm;
      phases_q <= n_active_i;
    end
    if (state_q == StDerive) begin
      dv_half_q  <= half_mv_t'({vin_mv_q, 1'b0}) - half_mv_t'(vref_q);
      l_scaled_q <= (num_t'(l_nh_q) << 10) - (num_t'(l_nh_q) << 4) - (num_t'(l_nh_q) << 3);
      l_den_q    <= (den_t'(l_nh_q) << 7) - (den_t'(l_nh_q) << 1) - den_t'(l_nh_q);
      esr_den_q  <= (den_t'(esr_q) << 1) + den_t'(esr_q);
      down_den_q <= den_t'(phases_q) * den_t'(vref_q);
      tau_low_q  <= TauLowW'(esr_q) * TauLowW'(c_eff_q[TauSplit-1:0]);
      tau_high_q <= TauHighW'(esr_q) * TauHighW'(c_eff_q[EffW-1:TauSplit]);
    end
  end

  // ESR C is summed in the first load, well before the last term reads it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tau_sum_q <= 1'b0;
    end else begin
      tau_sum_q <= (state_q == StDerive);
    end
  end

  always_ff @(posedge clk_i) begin
    if (tau_sum_q) begin
      tau_q <= TauW'(tau_low_q) + (TauW'(tau_high_q) << TauSplit);
    end
  end

  // The up-slope denominator needs the difference registered first.
  logic dv_positive;

  assign dv_positive = (dv_half_q > 0);

  always_ff @(posedge clk_i) begin
    if (state_q == StLoad) begin
      up_den_q <= dv_positive ? den_t'(phases_q) * den_t'(dv_half_q) : '0;
    end
  end

  // OPERANDS OF THE TERM
  // ESR C does not fit the divider, so it is cut to its top 24 bits and the
  // numerator is shifted alike.
  logic [TauShiftW-1:0] tau_shift;

  always_comb begin
    tau_shift = '0;
    for (int i = DenW; i < TauW; i++) begin
      if (tau_q[i]) begin
        tau_shift = TauShiftW'(i - DenW + 1);
      end
    end
  end

  num_t numer;
  den_t denom;
  logic force_zero;
  num_t numer_q;
  den_t denom_q;
  logic zero_q;
  logic [OutMaxW-1:0] out_max;

  always_comb begin
    numer      = '0;
    denom      = '0;
    force_zero = 1'b0;
    out_max    = '1;
    case (term_q)
      TermInvVin: begin
        numer = num_t'(1) << InvVinShift;
        denom = den_t'(vin_mv_q);
      end
      TermDutyFf: begin
        numer   = num_t'(vref_q) << DutyShift;
        denom   = den_t'(vin_mv_q);
        out_max = OutMaxW'({DutyW{1'b1}});
      end
      TermSlopeUp: begin
        numer      = num_t'(dv_half_q[HalfMvW-2:0]) << SlopeShift;
        denom      = l_den_q;
        force_zero = !dv_positive;
        out_max    = OutMaxW'({SlopeW{1'b1}});
      end
      TermSlopeDown: begin
        numer   = num_t'(vref_q) << SlopeShift;
        denom   = l_den_q;
        out_max = OutMaxW'({SlopeW{1'b1}});
      end
      TermInvM1: begin
        numer = l_scaled_q << InvMShift;
        denom = up_den_q;
      end
      TermInvM2: begin
        numer = l_scaled_q << InvMShift;
        denom = down_den_q;
      end
      TermInvEsr: begin
        numer   = num_t'(InvEsrNum);
        denom   = esr_den_q;
        out_max = OutMaxW'({InvEsrW{1'b1}});
      end
      TermCGain: begin
        numer = num_t'(c_eff_q) << CGainShift;
        denom = den_t'(CGainDen);
      end
      TermInvC: begin
        numer = num_t'(InvCNum);
        denom = den_t'(c_eff_q);
      end
      TermEsrGain: begin
        numer   = num_t'(esr_q) * num_t'(EsrGainMul);
        denom   = den_t'(EsrGainDen);
        out_max = OutMaxW'({EsrGainW{1'b1}});
      end
      TermInvTau: begin
        numer = num_t'(InvTauMul) << (InvTauShift - int'(tau_shift));
        denom = den_t'(tau_q >> tau_shift);
      end
      default: begin
      end
    endcase
  end

  logic [OutMaxW-1:0] out_max_q;

  always_ff @(posedge clk_i) begin
    if (state_q == StLoad) begin
      numer_q <= numer;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_max_q <= '1;
      zero_q    <= 1'b0;
    end else if (state_q == StLoad) begin
      out_max_q <= out_max;
      zero_q    <= force_zero;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StLoad) begin
      denom_q <= denom;
    end
  end

  // RECIPROCAL OF THE DENOMINATOR
  logic                 recip_valid;
  logic [   RecipW-1:0] recip;
  logic [DenShiftW-1:0] recip_shift;
  logic                 recip_zero;
  logic [   RecipW-1:0] recip_q;
  logic [DenShiftW-1:0] recip_shift_q;
  logic                 den_zero_q;

  ag_newton_recip #(
      .InW  (DenW),
      .FracW(RecipFracW)
  ) u_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i((state_q == StRecip) && (count_q == '0)),
      .x_i    (denom_q),
      .valid_o(recip_valid),
      .recip_o(recip),
      .shift_o(recip_shift),
      .zero_o (recip_zero)
  );

  always_ff @(posedge clk_i) begin
    if (recip_valid) begin
      recip_q       <= recip;
      recip_shift_q <= recip_shift;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      den_zero_q <= 1'b0;
    end else if (recip_valid) begin
      den_zero_q <= recip_zero;
    end
  end

  // ESTIMATE
  // q = (n R) >> (47 - s - k) with the numerator cut to n = Num >> k.
  logic   [          5:0] numer_msb;
  logic   [NumShiftW-1:0] numer_shift;
  logic   [NumShiftW-1:0] numer_shift_q;
  mul_t                   mant_q;
  logic   [          5:0] est_shift;
  quot_t                  quot_q;
  rem_t                   rem_q;
  count_t                 fixes_q;
  fix_t                   quot_up;
  fix_t                   quot_down;

  assign numer_msb   = msb_index(numer_q);
  assign numer_shift = (numer_msb >= 6'(MantW)) ? NumShiftW'(numer_msb - 6'(MantW - 1)) : '0;
  assign est_shift   = 6'(EstShiftBase) - 6'(recip_shift_q) - 6'(numer_shift_q);

  // A quotient that reaches the fix steps is below 2^25, so they work on
  // its low FixW bits only.
  assign quot_up     = fix_t'(quot_q) + 1'b1;
  assign quot_down   = fix_t'(quot_q) - 1'b1;

  always_ff @(posedge clk_i) begin
    if (state_q == StRecip) begin
      numer_shift_q <= numer_shift;
      mant_q        <= mul_t'(numer_q >> numer_shift);
    end
  end

  // SHARED MULTIPLIER
  // The operands are registered after their select, then the four part
  // products of the operand halves, then the low half of their sum with its
  // carry, and last the high half. The remainder operands are selected
  // from StCheck on, when the estimate is already in quot_q.
  localparam int unsigned HalfW = MulW / 2;
  localparam int unsigned PartW = 2 * HalfW;

  typedef logic [PartW-1:0] part_t;
  typedef logic [PartW+1:0] low_t;  // two carry bits
  typedef logic [ProdW-1:PartW] high_t;

  logic                  mul_remainder;
  mul_t                  mul_a_q;
  mul_t                  mul_b_q;
  part_t                 part_q        [4];
  low_t                  low_sum;
  low_t                  low_q;
  logic  [PartW-1:HalfW] cross_a_q;
  logic  [PartW-1:HalfW] cross_b_q;
  part_t                 top_q;
  prod_t                 prod_q;

  assign mul_remainder = (state_q == StCheck) || (state_q == StRemainder);
  assign low_sum = low_t'(part_q[0]) + (low_t'(part_q[1][HalfW-1:0]) << HalfW) +
      (low_t'(part_q[2][HalfW-1:0]) << HalfW);

  // Part 2 i + j is the half i of mul_a times the half j of mul_b.
  always_ff @(posedge clk_i) begin
    mul_a_q <= mul_remainder ? mul_t'(quot_q) : mant_q;
    mul_b_q <= mul_remainder ? mul_t'(denom_q) : mul_t'(recip_q);
    part_q[0] <= part_t'(mul_a_q[HalfW-1:0]) * part_t'(mul_b_q[HalfW-1:0]);
    part_q[1] <= part_t'(mul_a_q[HalfW-1:0]) * part_t'(mul_b_q[MulW-1:HalfW]);
    part_q[2] <= part_t'(mul_a_q[MulW-1:HalfW]) * part_t'(mul_b_q[HalfW-1:0]);
    part_q[3] <= part_t'(mul_a_q[MulW-1:HalfW]) * part_t'(mul_b_q[MulW-1:HalfW]);
    low_q <= low_sum;
    cross_a_q <= part_q[1][PartW-1:HalfW];
    cross_b_q <= part_q[2][PartW-1:HalfW];
    top_q <= part_q[3];
    prod_q <= {
      high_t'(top_q) + high_t'(cross_a_q) + high_t'(cross_b_q) + high_t'(low_q[PartW+1:PartW]),
      low_q[PartW-1:0]
    };
  end

  // REMAINDER
  // The estimate is within a few denominators of the quotient, so the
  // remainder is kept at RemW bits. The full difference is only checked.
  wide_rem_t rem_wide;

  assign rem_wide = wide_rem_t'(numer_q) - wide_rem_t'(prod_q);

  // RESULTS
  logic   [ InvVinW-1:0] inv_vin_q;
  duty_t                 duty_ff_q;
  slope_t                slope_up_q;
  slope_t                slope_down_q;
  logic   [   InvMW-1:0] inv_m1_q;
  logic   [   InvMW-1:0] inv_m2_q;
  logic   [ InvEsrW-1:0] inv_esr_q;
  logic   [  CGainW-1:0] c_gain_q;
  logic   [   InvCW-1:0] inv_c_q;
  logic   [EsrGainW-1:0] esr_gain_q;
  logic                  sat_q;
  logic   [ OutMaxW-1:0] result;

  assign result = (sat_q || quot_q > QuotW'(out_max_q)) ? out_max_q : OutMaxW'(quot_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StSnap;
      term_q  <= TermInvVin;
      count_q <= '0;
      fixes_q <= '0;
      sat_q   <= 1'b0;
      quot_q  <= '0;
      rem_q   <= '0;
    end else begin
      case (state_q)
        StSnap: begin
          state_q <= StDerive;
        end
        StDerive: begin
          term_q  <= TermInvVin;
          state_q <= StLoad;
        end
        StLoad: begin
          count_q <= '0;
          state_q <= StRecip;
        end
        StRecip: begin
          count_q <= count_q + 1'b1;
          if (recip_valid) begin
            count_q <= '0;
            state_q <= StEstimate;
          end
        end
        StEstimate: begin
          count_q <= count_q + 1'b1;
          if (count_q == count_t'(MulLatency)) begin
            state_q <= StScale;
          end
        end
        StScale: begin
          quot_q  <= prod_q >> est_shift;
          sat_q   <= den_zero_q;
          state_q <= StCheck;
        end
        StCheck: begin
          count_q <= '0;
          fixes_q <= '0;
          if (zero_q) begin
            quot_q  <= '0;
            sat_q   <= 1'b0;
            state_q <= StStore;
          end else if (sat_q || quot_q >= QuotW'(out_max_q) + QuotW'(SatMargin)) begin
            sat_q   <= 1'b1;
            state_q <= StStore;
          end else begin
            state_q <= StRemainder;
          end
        end
        StRemainder: begin
          count_q <= count_q + 1'b1;
          if (count_q == count_t'(MulLatency)) begin
            rem_q   <= rem_t'(numer_q[RemW-1:0]) - rem_t'(prod_q[RemW-1:0]);
            state_q <= StFix;
          end
        end
        StFix: begin
          // Step the estimate by one until 0 <= rem < Den.
          fixes_q <= fixes_q + 1'b1;
          if (rem_q < 0) begin
            quot_q <= quot_t'(quot_down);
            rem_q  <= rem_q + rem_t'(denom_q);
          end else if (rem_q >= rem_t'(denom_q)) begin
            quot_q <= quot_t'(quot_up);
            rem_q  <= rem_q - rem_t'(denom_q);
          end else begin
            state_q <= StStore;
          end
        end
        StStore: begin
          term_q  <= term_e'(term_q + 1'b1);
          state_q <= last_term ? StSnap : StLoad;
        end
        // verilator coverage_off
        // Only an unused encoding of the ten states leads here.
        default: begin
          state_q <= StSnap;
        end
        // verilator coverage_on
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_vin_q    <= '0;
      duty_ff_q    <= '0;
      slope_up_q   <= '0;
      slope_down_q <= '0;
      inv_m1_q     <= '0;
      inv_m2_q     <= '0;
      inv_esr_q    <= '0;
      c_gain_q     <= '0;
      inv_c_q      <= '0;
      esr_gain_q   <= '0;
    end else if (state_q == StStore) begin
      case (term_q)
        TermInvVin:    inv_vin_q <= result;
        TermDutyFf:    duty_ff_q <= DutyW'(result);
        TermSlopeUp:   slope_up_q <= SlopeW'(result);
        TermSlopeDown: slope_down_q <= SlopeW'(result);
        TermInvM1:     inv_m1_q <= result;
        TermInvM2:     inv_m2_q <= result;
        TermInvEsr:    inv_esr_q <= InvEsrW'(result);
        TermCGain:     c_gain_q <= result;
        TermInvC:      inv_c_q <= result;
        TermEsrGain:   esr_gain_q <= EsrGainW'(result);
        default: begin
        end
      endcase
    end
  end

  // PUBLISH
  // Terms change together once a whole set is done.
  plant_terms_t terms_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      terms_q <= '0;
    end else if (state_q == StStore && last_term) begin
      terms_q.valid      <= 1'b1;
      terms_q.inv_vin    <= inv_vin_q;
      terms_q.duty_ff    <= duty_ff_q;
      terms_q.slope_up   <= slope_up_q;
      terms_q.slope_down <= slope_down_q;
      terms_q.inv_m1     <= inv_m1_q;
      terms_q.inv_m2     <= inv_m2_q;
      terms_q.inv_esr    <= inv_esr_q;
      terms_q.c_gain     <= c_gain_q;
      terms_q.inv_c      <= inv_c_q;
      terms_q.esr_gain   <= esr_gain_q;
      terms_q.inv_tau    <= result;
    end
  end

  assign terms_o = terms_q;

  // Only the verdict and the code of a Vin sample matter here.
  logic unused_inputs;
  assign unused_inputs = ^{vin_i.why, vin_i.ts, cfg_plant_i.l_nh, cfg_plant_i.c_uf};

  // ASSERTIONS
  `AG_ASSERT_NEVER(FixRunaway_A, state_q == StFix && fixes_q == count_t'(MaxFixes))
  `AG_ASSERT_NEVER(
      RemRange_A,
      state_q == StRemainder && count_q == count_t'(MulLatency) && rem_wide != wide_rem_t'(rem_t'(rem_wide)))
  `AG_ASSERT_NEVER(FixWide_A, state_q == StFix && quot_q[QuotW-1:FixW-1] != '0)
  `AG_ASSERT_NEVER(RecipTimeout_A, state_q == StRecip && count_q > count_t'(RecipLatency))
  `AG_ASSERT_NEVER(TauCut_A, term_q == TermInvTau && (tau_q >> tau_shift) > TauW'({DenW{1'b1}}))
  `AG_ASSERT_KNOWN(TermsKnown_A, terms_o)

endmodule
