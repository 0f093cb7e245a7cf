// Capacitor estimate of the step from the post-step samples, and its plausibility.
module ag_tdet_capfit
  import ag_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  plant_terms_t       terms_i,
    input  win_t               size_i,        // W, already limited to 4..8, taken at start_i
    input  logic         [7:0] plaus_rel_i,
    input  isum_val_t          plaus_abs_i,
    input  logic               valid_i,       // valid sample, in the detector's last stage
    input  ts_t                ts_i,
    input  vcode_t             code_i,
    input  isum_val_t          isum_i,
    input  logic               isum_ok_i,
    input  isum_val_t          i_load_i,
    input  logic               start_i,       // trip on this sample that starts a fit
    input  ts_t                trip_ts_i,     // of the fit's own trip, from the clock after it
    input  isum_val_t          i_base_i,      // of the fit's own trip, from the clock after it
    input  logic               drop_i,        // second step on this sample
    output logic               join_o,        // this sample joins the fit
    output logic               open_o,        // fit taking samples
    output logic               pair_o,        // fit holds its first two samples, di_fit valid
    output isum_val_t          di_fit_o,
    output logic               half_o,        // clock after the fit's W-th sample
    output isum_val_t          di_half_o,     // observer at the fit's W-th sample
    output logic               due_o,         // fit closed and its chk still to come
    output logic               chk_o,         // with valid_i, the third after the fit closed
    output isum_val_t          di_cap_o,
    output logic               plaus_fault_o
);

  `include "ag_assert.svh"

  // WIDTHS
  localparam int unsigned OffW = 8;
  localparam int unsigned FitNW = TdetWinW + 1;  // samples in a fit, 2 W
  localparam int unsigned DvW = VCodeW + 1;
  localparam int unsigned SiW = ISumW + 1;
  localparam int unsigned TauEW = CGainW;  // ESR C_eff in ticks, Q16.8
  localparam int unsigned TeW = TauEW + ISumW + 1;
  localparam int unsigned TauLowW = TauEW / 2;
  localparam int unsigned PsW = SiW + OffW + 1;
  localparam int unsigned SW = PsW + 4;  // charge in current LSB tick, Q.1
  localparam int unsigned ZFracW = CGainFracW;
  localparam int unsigned ZW = TeW + 2;  // C_eff y, current LSB tick, Q.8
  localparam int unsigned TzW = ZW + OffW;
  localparam int unsigned ZParts = 4;  // z by the offset in four chunks
  localparam int unsigned ZPartW = (ZW + ZParts - 1) / ZParts;
  localparam int unsigned ZPartTopW = ZW - (ZParts - 1) * ZPartW;
  localparam int unsigned SumTzW = TzW + 4;
  localparam int unsigned TzLowW = 28;  // low part of sum_tz, summed apart from the top
  localparam int unsigned SumTW = OffW + 4;
  localparam int unsigned SumTtW = 2 * OffW + 4;
  localparam int unsigned NzW = SumTzW + 5;
  localparam int unsigned DzW = 2 * SumTW;
  // z is summed in three chunks. The low chunk's product with sum_t then
  // fills exactly 2 ZChunkW bits, below the top chunk's.
  localparam int unsigned ZChunkW = SumTW + 4;
  localparam int unsigned ZTopW = ZW - 2 * ZChunkW;
  localparam int unsigned ChunkSumW = ZChunkW + 4;
  localparam int unsigned TopSumW = ZTopW + 4;
  localparam int unsigned RelW = 8 + ISumW;
  localparam int unsigned CmpW = RelW + 2;
  localparam int unsigned EsrLowW = EsrGainW / 2;

  typedef logic [OffW-1:0] off_t;
  typedef logic [FitNW-1:0] fit_n_t;
  typedef logic signed [ZW-1:0] z_t;
  typedef logic signed [SW-1:0] s_t;
  typedef logic signed [CmpW-1:0] cmp_t;

  localparam isum_val_t LoadMax = {1'b0, {(ISumW - 1) {1'b1}}};
  localparam isum_val_t LoadMin = {1'b1, {(ISumW - 1) {1'b0}}};

  // FIT WINDOW
  // A fit keeps the W of the trip that starts it. A W written during the fit
  // applies from the next fit, so the count, the end rule and the sums all
  // see the same 2 W samples.
  win_t   fit_w_q;
  fit_n_t fit_n;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fit_w_q <= win_t'(WinMax);
    end else if (start_i) begin
      fit_w_q <= size_i;
    end
  end

  assign fit_n = {fit_w_q, 1'b0};

  // LOCAL PLANT TERMS
  // A local copy takes the wide fanout of the terms off the multipliers. The
  // terms change a few times a millisecond, and one clock of delay is harmless.
  logic   [  CGainW-1:0] c_gain_q;
  logic   [EsrGainW-1:0] esr_gain_q;
  fit_n_t                size_q;

  always_ff @(posedge clk_i) begin
    c_gain_q   <= terms_i.c_gain;
    esr_gain_q <= terms_i.esr_gain;
    size_q     <= fit_n;
  end

  // ESR C_EFF IN TICKS
  // Four part products, which the terms' fanout leaves room for.
  localparam int unsigned GainLowW = CGainW / 2;
  localparam int unsigned TauPartW = GainLowW + EsrLowW;

  logic [       TauPartW-1:0] tau_part_q[4];
  logic [CGainW+EsrGainW-1:0] tau_full;
  logic [          TauEW-1:0] tau_esr_q;

  assign tau_full = (CGainW + EsrGainW)'(tau_part_q[0]) +
      ((CGainW + EsrGainW)'(tau_part_q[1]) << GainLowW) +
      ((CGainW + EsrGainW)'(tau_part_q[2]) << EsrLowW) +
      ((CGainW + EsrGainW)'(tau_part_q[3]) << (GainLowW + EsrLowW));

  always_ff @(posedge clk_i) begin
    tau_part_q[0] <= TauPartW'(c_gain_q[GainLowW-1:0]) * TauPartW'(esr_gain_q[EsrLowW-1:0]);
    tau_part_q[1] <= TauPartW'(c_gain_q[CGainW-1:GainLowW]) * TauPartW'(esr_gain_q[EsrLowW-1:0]);
    tau_part_q[2] <= TauPartW'(c_gain_q[GainLowW-1:0]) * TauPartW'(esr_gain_q[EsrGainW-1:EsrLowW]);
    tau_part_q[3] <= TauPartW'(c_gain_q[CGainW-1:GainLowW]) *
        TauPartW'(esr_gain_q[EsrGainW-1:EsrLowW]);
    tau_esr_q <= TauEW'(tau_full >> EsrGainFracW);
  end

  // ENTRY
  logic            collect_q;
  logic            enter;
  logic            fresh;  // first usable sample of this fit
  logic            too_late;
  logic            take;
  logic            closes;
  fit_n_t          count_q;
  ts_t             first_ts_q;
  vcode_t          first_code_q;
  ts_t             prev_ts_q;
  isum_val_t       prev_isum_q;
  logic      [1:0] due_q;

  // The trip stays off the entry, because it arrives late in the clock. A fit
  // still open at a new trip may take the trip sample, which the restart then
  // discards with the rest of that fit.
  assign enter    = valid_i && isum_ok_i && collect_q;
  assign fresh    = (count_q == '0);
  assign too_late = (ts_i - trip_ts_i) > ts_t'({fit_w_q, 5'b00000});
  assign take     = enter && !too_late;
  assign closes   = take && (count_q + 1'b1 == fit_n);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      collect_q <= 1'b0;
      count_q   <= '0;
      due_q     <= '0;
    end else begin
      if (start_i) begin
        collect_q <= 1'b1;
        count_q   <= '0;
        due_q     <= '0;
      end else if (drop_i) begin
        collect_q <= 1'b0;
        due_q     <= '0;
      end else begin
        if (enter && !take) begin
          collect_q <= 1'b0;
        end else if (closes) begin
          collect_q <= 1'b0;
        end
        if (take) begin
          count_q <= count_q + 1'b1;
        end
        if (closes) begin
          due_q <= 2'd3;
        end else if (valid_i && due_q != '0) begin
          due_q <= due_q - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      if (fresh) begin
        first_ts_q   <= ts_i;
        first_code_q <= code_i;
      end
      prev_ts_q   <= ts_i;
      prev_isum_q <= isum_i;
    end
  end

  // OBSERVER OVER THE FIRST TWO SAMPLES AND AT HALF THE FIT
  logic signed [ISumW+1:0] fit_load_sum;
  logic signed [ISumW+1:0] di_fit_raw;
  logic signed [ISumW+1:0] di_half_raw;
  isum_val_t               fit_load_q;
  isum_val_t               di_fit_q;
  isum_val_t               di_half_q;
  logic                    pair_q;
  logic                    half_q;
  logic                    at_half;

  assign at_half = take && (count_q + 1'b1 == fit_n_t'(fit_w_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q <= 1'b0;
      half_q <= 1'b0;
    end else begin
      half_q <= at_half && !start_i;
      if (start_i) begin
        pair_q <= 1'b0;
      end else if (take && count_q == fit_n_t'(1)) begin
        pair_q <= 1'b1;
      end
    end
  end

  assign fit_load_sum = (ISumW + 2)'(fit_load_q) + (ISumW + 2)'(i_load_i);
  assign di_fit_raw   = (fit_load_sum >>> 1) - (ISumW + 2)'(i_base_i);
  assign di_half_raw  = (ISumW + 2)'(i_load_i) - (ISumW + 2)'(i_base_i);

  always_ff @(posedge clk_i) begin
    if (take && fresh) begin
      fit_load_q <= i_load_i;
    end
    if (take && count_q == fit_n_t'(1)) begin
      di_fit_q <= (di_fit_raw > (ISumW + 2)'(LoadMax)) ? LoadMax :
          (di_fit_raw < (ISumW + 2)'(LoadMin)) ? LoadMin : isum_val_t'(di_fit_raw);
    end
    if (at_half) begin
      di_half_q <= (di_half_raw > (ISumW + 2)'(LoadMax)) ? LoadMax :
          (di_half_raw < (ISumW + 2)'(LoadMin)) ? LoadMin : isum_val_t'(di_half_raw);
    end
  end

  // TERMS OF ONE SAMPLE
  // z = C_eff (v - v_first) - ESR C_eff isum - S, with S the trapezoid
  // integral of isum since the first sample.
  logic                  take_b_q;
  logic                  fresh_b_q;
  logic                  closes_b_q;
  off_t                  tau_b_q;
  logic signed [DvW-1:0] dv_b_q;
  off_t                  dt_b_q;
  logic signed [SiW-1:0] si_b_q;
  isum_val_t             isum_b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_b_q <= 1'b0;
    end else begin
      take_b_q <= take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      fresh_b_q  <= fresh;
      closes_b_q <= closes;
      tau_b_q    <= fresh ? '0 : off_t'(ts_i - first_ts_q);
      dv_b_q     <= fresh ? '0 : $signed({1'b0, code_i}) - $signed({1'b0, first_code_q});
      dt_b_q     <= fresh ? '0 : off_t'(ts_i - prev_ts_q);
      si_b_q     <= SiW'(isum_i) + SiW'(prev_isum_q);
      isum_b_q   <= isum_i;
    end
  end

  logic                                take_c_q;
  logic                                fresh_c_q;
  logic                                closes_c_q;
  off_t                                tau_c_q;
  logic signed [       GainLowW+DvW:0] cv_low_c_q;
  logic signed [CGainW-GainLowW+DvW:0] cv_high_c_q;
  logic signed [      TauLowW+ISumW:0] te_low_c_q;
  logic signed [TauEW-TauLowW+ISumW:0] te_high_c_q;
  logic signed [              PsW-1:0] ps_c_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_c_q <= 1'b0;
    end else begin
      take_c_q <= take_b_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_b_q) begin
      fresh_c_q <= fresh_b_q;
      closes_c_q <= closes_b_q;
      tau_c_q <= tau_b_q;
      cv_low_c_q <= $signed({1'b0, c_gain_q[GainLowW-1:0]}) * (GainLowW + DvW + 1)'(dv_b_q);
      cv_high_c_q <= $signed(
          {1'b0, c_gain_q[CGainW-1:GainLowW]}
      ) * (CGainW - GainLowW + DvW + 1)'(dv_b_q);
      te_low_c_q <= $signed({1'b0, tau_esr_q[TauLowW-1:0]}) * (TauLowW + ISumW + 1)'(isum_b_q);
      te_high_c_q <= $signed(
          {1'b0, tau_esr_q[TauEW-1:TauLowW]}
      ) * (TauEW - TauLowW + ISumW + 1)'(isum_b_q);
      ps_c_q <= PsW'(si_b_q) * $signed({1'b0, dt_b_q});
    end
  end

  s_t s_q;
  s_t s_next;
  logic take_d_q;
  logic fresh_d_q;
  logic closes_d_q;
  off_t tau_d_q;
  z_t zpart_d_q;
  logic signed [TauEW-TauLowW+ISumW:0] te_high_d_q;

  assign s_next = fresh_c_q ? '0 : s_q + s_t'(ps_c_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_d_q <= 1'b0;
    end else begin
      take_d_q <= take_c_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_c_q) begin
      s_q         <= s_next;
      fresh_d_q   <= fresh_c_q;
      closes_d_q  <= closes_c_q;
      tau_d_q     <= tau_c_q;
      zpart_d_q   <= z_t'(cv_low_c_q) + (z_t'(cv_high_c_q) <<< GainLowW) - z_t'(te_low_c_q);
      te_high_d_q <= te_high_c_q;
    end
  end

  logic take_e_q;
  logic fresh_e_q;
  logic closes_e_q;
  off_t tau_e_q;
  z_t   z_e_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_e_q <= 1'b0;
    end else begin
      take_e_q <= take_d_q;
    end
  end

  // S is in half units, z in 2^-8 units
  always_ff @(posedge clk_i) begin
    if (take_d_q) begin
      fresh_e_q  <= fresh_d_q;
      closes_e_q <= closes_d_q;
      tau_e_q    <= tau_d_q;
      z_e_q      <= zpart_d_q - (z_t'(te_high_d_q) <<< TauLowW) - (z_t'(s_q) <<< (ZFracW - 1));
    end
  end

  logic                           take_f_q;
  logic                           fresh_f_q;
  logic                           closes_f_q;
  off_t                           tau_f_q;
  z_t                             z_f_q;
  logic        [ OffW+ZPartW-1:0] tz_part_f_q[ZParts-1];
  logic signed [OffW+ZPartTopW:0] tz_top_f_q;
  logic        [      2*OffW-1:0] tt_f_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_f_q <= 1'b0;
    end else begin
      take_f_q <= take_e_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_e_q) begin
      fresh_f_q  <= fresh_e_q;
      closes_f_q <= closes_e_q;
      tau_f_q    <= tau_e_q;
      z_f_q      <= z_e_q;
      for (int i = 0; i < ZParts - 1; i++) begin
        tz_part_f_q[i] <= (OffW + ZPartW)'(tau_e_q) * (OffW + ZPartW)'(z_e_q[i*ZPartW+:ZPartW]);
      end
      tz_top_f_q <= $signed({1'b0, tau_e_q}) * $signed(z_e_q[ZW-1-:ZPartTopW]);
      tt_f_q     <= (2 * OffW)'(tau_e_q) * (2 * OffW)'(tau_e_q);
    end
  end

  // The product of z and its offset joins its sum one clock after the other
  // terms, because the full product misses the clock.
  logic                  take_g_q;
  logic signed [TzW-1:0] tz_g_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_g_q <= 1'b0;
    end else begin
      take_g_q <= take_f_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_f_q) begin
      tz_g_q <= TzW'({1'b0, tz_part_f_q[0]}) + (TzW'({1'b0, tz_part_f_q[1]}) <<< ZPartW) +
          (TzW'({1'b0, tz_part_f_q[2]}) <<< (2 * ZPartW)) + (TzW'(tz_top_f_q) <<< (3 * ZPartW));
    end
  end

  // SUMS
  // A fresh sample clears the sums one clock before it adds to them, which
  // keeps the wide flag off the adders. The sum of z is kept as three chunk
  // sums without carries between them, which the products below take apart.
  logic        [    ChunkSumW-1:0] sum_z_low_q;
  logic        [    ChunkSumW-1:0] sum_z_mid_q;
  logic signed [      TopSumW-1:0] sum_z_top_q;
  logic        [       TzLowW+3:0] sum_tz_low_q;  // no carry into the top part
  logic signed [SumTzW-TzLowW-1:0] sum_tz_top_q;
  logic        [        SumTW-1:0] sum_t_q;
  logic        [       SumTtW-1:0] sum_tt_q;
  logic                            fire_g_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fire_g_q <= 1'b0;
    end else begin
      fire_g_q <= take_f_q && closes_f_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_f_q) begin
      sum_z_low_q <= sum_z_low_q + ChunkSumW'(z_f_q[ZChunkW-1:0]);
      sum_z_mid_q <= sum_z_mid_q + ChunkSumW'(z_f_q[ZChunkW+:ZChunkW]);
      sum_z_top_q <= sum_z_top_q + TopSumW'($signed(z_f_q[ZW-1-:ZTopW]));
      sum_t_q <= sum_t_q + SumTW'(tau_f_q);
      sum_tt_q <= sum_tt_q + SumTtW'(tt_f_q);
    end else if (take_e_q && fresh_e_q) begin
      sum_z_low_q <= '0;
      sum_z_mid_q <= '0;
      sum_z_top_q <= '0;
      sum_t_q <= '0;
      sum_tt_q <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_g_q) begin
      sum_tz_low_q <= sum_tz_low_q + (TzLowW + 4)'(tz_g_q[TzLowW-1:0]);
      sum_tz_top_q <= sum_tz_top_q + (SumTzW - TzLowW)'($signed(tz_g_q[TzW-1:TzLowW]));
    end else if (take_f_q && fresh_f_q) begin
      sum_tz_low_q <= '0;
      sum_tz_top_q <= '0;
    end
  end

  // NUMERATOR AND DENOMINATOR
  // The slope of z is -i_load, so the numerator is taken negated. It takes two
  // clocks more than the denominator, which the divider allows for. The low and
  // top products of sum_t sum_z do not overlap and join without an adder.
  // The low product of 2 W sum_tz is 8 x plus at most two shifted copies of x,
  // selected by flags of 2 W registered beside it, because a general product
  // by 2 W missed the clock.
  localparam int unsigned WtzLowW = TzLowW + 4 + FitNW;
  localparam int unsigned WtzHighW = SumTzW - TzLowW + FitNW + 1;

  localparam int unsigned TParts = 3;  // sum_t split for sum_t sum_z
  localparam int unsigned TPartW = SumTW / TParts;

  logic        [TPartW+ChunkSumW-1:0] tz_low_part_h_q[TParts];
  logic        [TPartW+ChunkSumW-1:0] tz_mid_part_h_q[TParts];
  logic signed [    TPartW+TopSumW:0] tz_top_part_h_q[TParts];
  logic        [ SumTW+ChunkSumW-1:0] tz_low_h_q;
  logic        [ SumTW+ChunkSumW-1:0] tz_mid_h_q;
  logic signed [     SumTW+TopSumW:0] tz_top_h_q;
  logic        [         WtzLowW-1:0] wtz_low_h_q;
  logic signed [        WtzHighW-1:0] wtz_high_h_q;
  logic        [             DzW-1:0] wtt_h_q;
  logic        [             DzW-1:0] t2_h_q;
  logic                               fire_h_q;
  logic        [             DzW-1:0] den_q;
  logic                               fire_q;
  logic                               fire_j_q;
  fit_n_t                             size_h_q;
  logic                               size_eight_h_q;
  logic                               size_four_h_q;
  logic                               size_two_h_q;
  logic signed [             NzW-1:0] num_q;

  // The three shifted copies of sum_tz for 2 W are reduced to a sum and a
  // carry, and the upper half of their add is chosen by the lower half's carry,
  // because one ripple chain over the whole width missed the clock.
  localparam int unsigned WtzSplitW = WtzLowW / 2;

  logic [WtzLowW-1:0] wtz_terms[3];
  logic [WtzLowW-1:0] wtz_sum;
  logic [WtzLowW-1:0] wtz_carry;
  logic [WtzSplitW:0] wtz_carry_low;
  logic [WtzLowW-WtzSplitW-1:0] wtz_high_zero;
  logic [WtzLowW-WtzSplitW-1:0] wtz_high_one;

  assign wtz_terms[0] = WtzLowW'(sum_tz_low_q) << 3;
  assign wtz_terms[1] = size_eight_h_q ? WtzLowW'(sum_tz_low_q) << 3 :
      size_four_h_q ? WtzLowW'(sum_tz_low_q) << 2 : '0;
  assign wtz_terms[2] = size_two_h_q ? WtzLowW'(sum_tz_low_q) << 1 : '0;
  assign wtz_sum = wtz_terms[0] ^ wtz_terms[1] ^ wtz_terms[2];
  assign wtz_carry = ((wtz_terms[0] & wtz_terms[1]) | (wtz_terms[0] & wtz_terms[2]) |
      (wtz_terms[1] & wtz_terms[2])) << 1;
  assign wtz_carry_low = (WtzSplitW + 1)'(wtz_sum[WtzSplitW-1:0]) +
      (WtzSplitW + 1)'(wtz_carry[WtzSplitW-1:0]);
  assign wtz_high_zero = wtz_sum[WtzLowW-1:WtzSplitW] + wtz_carry[WtzLowW-1:WtzSplitW];
  assign wtz_high_one = wtz_sum[WtzLowW-1:WtzSplitW] + wtz_carry[WtzLowW-1:WtzSplitW] + 1'b1;

  // The numerator's four terms are reduced to a sum and a carry. Their low
  // half is added in the same clock and their upper half in the next, with
  // the low half's carry, because a subtraction over the whole width missed
  // the clock even when split. The two subtrahends enter inverted, and the
  // ones that complete their negation fill the free low bits of the carries.
  localparam int unsigned NumSplitW = NzW / 2;

  logic [          NzW-1:0] num_terms        [4];
  logic [          NzW-1:0] num_sum_half;
  logic [          NzW-1:0] num_carry_half;
  logic [          NzW-1:0] num_sum;
  logic [          NzW-1:0] num_carry;
  logic [      NumSplitW:0] num_low_q;
  logic [NzW-NumSplitW-1:0] num_sum_high_q;
  logic [NzW-NumSplitW-1:0] num_carry_high_q;

  assign num_terms[0] = {tz_top_h_q, tz_low_h_q};
  assign num_terms[1] = ~NzW'(wtz_low_h_q);
  assign num_terms[2] = NzW'(tz_mid_h_q) << ZChunkW;
  assign num_terms[3] = ~(NzW'(wtz_high_h_q) <<< TzLowW);
  assign num_sum_half = num_terms[0] ^ num_terms[1] ^ num_terms[2];
  assign num_carry_half = (((num_terms[0] & num_terms[1]) | (num_terms[0] & num_terms[2]) |
      (num_terms[1] & num_terms[2])) << 1) | NzW'(1);
  assign num_sum = num_sum_half ^ num_carry_half ^ num_terms[3];
  assign num_carry = (((num_sum_half & num_carry_half) | (num_sum_half & num_terms[3]) |
      (num_carry_half & num_terms[3])) << 1) | NzW'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fire_h_q <= 1'b0;
      fire_q   <= 1'b0;
      fire_j_q <= 1'b0;
    end else begin
      fire_h_q <= fire_g_q;
      fire_q   <= fire_h_q;
      fire_j_q <= fire_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire_g_q) begin
      for (int i = 0; i < TParts; i++) begin
        tz_low_part_h_q[i] <= (TPartW + ChunkSumW)'(sum_t_q[i*TPartW+:TPartW]) *
            (TPartW + ChunkSumW)'(sum_z_low_q);
        tz_mid_part_h_q[i] <= (TPartW + ChunkSumW)'(sum_t_q[i*TPartW+:TPartW]) *
            (TPartW + ChunkSumW)'(sum_z_mid_q);
        tz_top_part_h_q[i] <= $signed({1'b0, sum_t_q[i*TPartW+:TPartW]}) * sum_z_top_q;
      end
      wtt_h_q <= DzW'(size_q) * DzW'(sum_tt_q);
      t2_h_q  <= DzW'(sum_t_q) * DzW'(sum_t_q);
    end
    if (fire_g_q) begin
      size_h_q       <= size_q;
      size_eight_h_q <= size_q == fit_n_t'(16);
      size_four_h_q  <= size_q == fit_n_t'(12) || size_q == fit_n_t'(14);
      size_two_h_q   <= size_q == fit_n_t'(10) || size_q == fit_n_t'(14);
    end
    if (fire_h_q) begin
      tz_low_h_q <= (SumTW + ChunkSumW)'(tz_low_part_h_q[0]) +
          ((SumTW + ChunkSumW)'(tz_low_part_h_q[1]) << TPartW) +
          ((SumTW + ChunkSumW)'(tz_low_part_h_q[2]) << (2 * TPartW));
      tz_mid_h_q <= (SumTW + ChunkSumW)'(tz_mid_part_h_q[0]) +
          ((SumTW + ChunkSumW)'(tz_mid_part_h_q[1]) << TPartW) +
          ((SumTW + ChunkSumW)'(tz_mid_part_h_q[2]) << (2 * TPartW));
      tz_top_h_q <= (SumTW + TopSumW + 1)'(tz_top_part_h_q[0]) +
          ((SumTW + TopSumW + 1)'(tz_top_part_h_q[1]) <<< TPartW) +
          ((SumTW + TopSumW + 1)'(tz_top_part_h_q[2]) <<< (2 * TPartW));
      wtz_low_h_q <= {
        wtz_carry_low[WtzSplitW] ? wtz_high_one : wtz_high_zero, wtz_carry_low[WtzSplitW-1:0]
      };
      wtz_high_h_q <= $signed({1'b0, size_h_q}) * sum_tz_top_q;
      den_q <= wtt_h_q - t2_h_q;
    end
    if (fire_q) begin
      num_low_q <= (NumSplitW + 1)'(num_sum[NumSplitW-1:0]) +
          (NumSplitW + 1)'(num_carry[NumSplitW-1:0]);
      num_sum_high_q <= num_sum[NzW-1:NumSplitW];
      num_carry_high_q <= num_carry[NzW-1:NumSplitW];
    end
    if (fire_j_q) begin
      num_q <= {
        num_sum_high_q + num_carry_high_q + (NzW - NumSplitW)'(num_low_q[NumSplitW]),
        num_low_q[NumSplitW-1:0]
      };
    end
  end

  // LOAD CURRENT FROM THE FIT
  logic                  quot_valid;
  logic signed [ISumW:0] quot;
  logic                  quot_tag;

  ag_tdet_divide #(
      .NumW    (NzW),
      .DenW    (DzW),
      .NumShift(0),
      .DenShift(ZFracW),
      .OutW    (ISumW + 1),
      .TagW    (1),
      .NumLag  (2)
  ) u_divide (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(fire_q),
      .num_i  (num_q),
      .den_i  (den_q),
      .tag_i  (1'b0),
      .valid_o(quot_valid),
      .quot_o (quot),
      .tag_o  (quot_tag)
  );

  // PLAUSIBILITY
  logic        [ RelW-1:0] rel_fit_q;
  logic signed [ISumW+1:0] di_raw;
  isum_val_t               di_cap_i_q;
  logic                    stage_i_q;
  logic                    stage_j_q;
  logic        [  ISumW:0] diff_abs_j_q;
  logic        [ RelW-1:0] rel_cap_j_q;
  isum_val_t               di_cap_j_q;
  isum_val_t               di_cap_q;
  logic                    fault_q;
  logic                    ready_q;
  logic signed [  ISumW:0] diff;
  logic        [ISumW-1:0] cap_abs;
  logic        [ISumW-1:0] fit_abs;
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [ RelW-1:0] rel_max;  // the bits below 1/256 are dropped
  /* verilator lint_on UNUSEDSIGNAL */
  cmp_t                    allowed;

  assign di_raw  = (ISumW + 2)'(quot) - (ISumW + 2)'(i_base_i);
  assign diff    = (ISumW + 1)'(di_cap_i_q) - (ISumW + 1)'(di_fit_q);
  assign cap_abs = di_cap_i_q[ISumW-1] ? ISumW'(-di_cap_i_q) : ISumW'(di_cap_i_q);
  assign fit_abs = di_fit_q[ISumW-1] ? ISumW'(-di_fit_q) : ISumW'(di_fit_q);
  assign rel_max = (rel_cap_j_q > rel_fit_q) ? rel_cap_j_q : rel_fit_q;
  assign allowed = cmp_t'(plaus_abs_i) + cmp_t'({1'b0, rel_max[RelW-1:8]});

  always_ff @(posedge clk_i) begin
    if (quot_valid) begin
      di_cap_i_q <= (di_raw > (ISumW + 2)'(LoadMax)) ? LoadMax :
          (di_raw < (ISumW + 2)'(LoadMin)) ? LoadMin : isum_val_t'(di_raw);
    end
    rel_fit_q <= RelW'(plaus_rel_i) * RelW'(fit_abs);
    if (stage_i_q) begin
      diff_abs_j_q <= diff[ISumW] ? -diff : diff;
      rel_cap_j_q  <= RelW'(plaus_rel_i) * RelW'(cap_abs);
      di_cap_j_q   <= di_cap_i_q;
    end
    if (stage_j_q) begin
      di_cap_q <= di_cap_j_q;
      fault_q  <= cmp_t'({1'b0, diff_abs_j_q}) > allowed;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_i_q <= 1'b0;
      stage_j_q <= 1'b0;
      ready_q   <= 1'b0;
    end else begin
      stage_i_q <= quot_valid;
      stage_j_q <= stage_i_q;
      if (start_i) begin
        ready_q <= 1'b0;
      end else if (stage_j_q) begin
        ready_q <= 1'b1;
      end
    end
  end

  // A trip that starts a fit or a second step on the due sample drops the old
  // fit's chk.
  assign join_o        = take;
  assign open_o        = collect_q;
  assign pair_o        = pair_q;
  assign di_fit_o      = di_fit_q;
  assign half_o        = half_q;
  assign di_half_o     = di_half_q;
  assign due_o         = due_q != '0;
  assign chk_o         = valid_i && !start_i && !drop_i && (due_q == 2'd1);
  assign di_cap_o      = di_cap_q;
  assign plaus_fault_o = fault_q;

  logic unused_inputs;
  assign unused_inputs = ^{
    quot_tag,
    terms_i.valid,
    terms_i.inv_vin,
    terms_i.duty_ff,
    terms_i.slope_up,
    terms_i.slope_down,
    terms_i.inv_m1,
    terms_i.inv_m2,
    terms_i.inv_esr,
    terms_i.inv_c,
    terms_i.inv_tau
  };

  // ASSERTIONS
  `AG_ASSERT(ResultReady_A, chk_o |-> ready_q)
  `AG_ASSERT_NEVER(TwoFits_A, fire_q && (stage_i_q || stage_j_q))
  `AG_ASSERT_NEVER(CountRange_A, count_q > fit_n)
  `AG_ASSERT_NEVER(SizeRange_A,
                   fire_g_q && (size_q < fit_n_t'(2 * WinMin) || size_q > fit_n_t'(2 * WinMax)))
  // Offsets inside a fit are differences modulo 2^16 below 32 W less a sample,
  // so the 8-bit offsets lose nothing and a fit across the timestamp wrap sums
  // as any other.
  `AG_ASSERT_NEVER(FitOffset_A, take && !fresh && ((ts_i - first_ts_q) > ts_t'((1 << OffW) - 1)))
  `AG_ASSERT_KNOWN(ChkKnown_A, chk_o)

endmodule
