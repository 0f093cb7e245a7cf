// Load-current observer through the filtered capacitor voltage, and its history.
module ag_tdet_observer
  import ag_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  plant_terms_t terms_i,
    input  logic         restart_i,  // the next valid sample sets v_c to v
    input  logic         push_i,     // valid sample, beat clock
    input  vcode_t       code_i,
    input  ts_t          ts_i,
    input  isum_val_t    isum_i,
    input  logic         isum_ok_i,
    output isum_val_t    i_load_o,   // two clocks after the push
    output isum_val_t    prev_o,     // i_load of the valid sample before
    output isum_val_t    base_o      // mean of the four valid samples before that
);

  `include "ag_assert.svh"

  // WIDTHS
  localparam int unsigned VcFracW = 8;
  localparam int unsigned VcW = VCodeW + VcFracW + 2;  // signed Q13.8
  localparam int unsigned InvEsrFracW = 12;
  localparam int unsigned LoadFracW = InvEsrFracW + VcFracW;
  localparam int unsigned ViW = VCodeW + InvEsrW;
  localparam int unsigned CodeLowW = VCodeW / 2;  // code bits in the low partial product
  localparam int unsigned ViLowW = CodeLowW + InvEsrW;
  localparam int unsigned ViHighW = ViW - CodeLowW;
  localparam int unsigned VciW = VcW + InvEsrW;
  localparam int unsigned GW = VciW + 2;
  localparam int unsigned AlphaW = InvTauFracW + 1;  // Q1.28, at most one
  localparam int unsigned DtW = TsW;
  localparam int unsigned RateW = DtW + InvTauW;
  localparam int unsigned EW = VcW;
  localparam int unsigned UpdW = EW + AlphaW + 1;
  localparam int unsigned HistDepth = 5;
  localparam int unsigned RawW = GW - LoadFracW;

  typedef logic signed [VcW-1:0] vc_t;
  typedef logic signed [GW-1:0] g_t;
  typedef logic [AlphaW-1:0] alpha_t;
  typedef logic signed [UpdW-1:0] upd_t;
  typedef logic signed [RawW-1:0] raw_t;

  localparam alpha_t AlphaOne = alpha_t'(1) << InvTauFracW;
  localparam isum_val_t LoadMax = {1'b0, {(ISumW - 1) {1'b1}}};
  localparam isum_val_t LoadMin = {1'b1, {(ISumW - 1) {1'b0}}};

  // CAPACITOR VOLTAGE STATE
  vc_t                       vc_q;
  logic signed [   VciW-1:0] vci_q;
  logic                      init_q;  // v_c not set since reset or the last restart
  ts_t                       last_ts_q;

  // BEAT
  logic                      push_s1_q;
  logic        [ ViLowW-1:0] vi_low_s1_q;
  logic        [ViHighW-1:0] vi_high_s1_q;
  logic        [    ViW-1:0] vi;
  isum_val_t                 isum_s1_q;
  logic                      isum_ok_s1_q;
  logic                      init_s1_q;
  vcode_t                    code_s1_q;
  logic        [    DtW-1:0] dt_s1_q;
  ts_t                       dt_full;
  logic                      unused_terms;

  assign dt_full = ts_i - last_ts_q;

  // LOCAL PLANT TERMS
  // The terms change a few times a millisecond. A local copy takes their wide
  // fanout off the beat multipliers, at the cost of one clock of delay.
  logic [InvEsrW-1:0] inv_esr_q;
  logic [InvTauW-1:0] inv_tau_q;
  logic [InvTauW-1:0] inv_tau_s1_q;  // the rate of this sample's own clock

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_esr_q <= '0;
      inv_tau_q <= '0;
    end else begin
      inv_esr_q <= terms_i.inv_esr;
      inv_tau_q <= terms_i.inv_tau;
    end
  end

  // 1 / ESR OF THE NEXT SAMPLE
  // v / ESR is formed at the push and v_c / ESR in the background, so both
  // take 1 / ESR as it stood at the previous push. A refresh between the two
  // products would leave a drop of v times the change, which saturates i_load.
  logic [InvEsrW-1:0] inv_esr_use_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_esr_use_q <= '0;
    end else if (push_i) begin
      inv_esr_use_q <= inv_esr_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_s1_q <= 1'b0;
      init_q    <= 1'b1;
      last_ts_q <= '0;
    end else begin
      push_s1_q <= push_i;
      if (push_i) begin
        init_q    <= 1'b0;
        last_ts_q <= ts_i;
      end else if (restart_i) begin
        init_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      vi_low_s1_q  <= ViLowW'(code_i[CodeLowW-1:0]) * ViLowW'(inv_esr_use_q);
      vi_high_s1_q <= ViHighW'(code_i[VCodeW-1:CodeLowW]) * ViHighW'(inv_esr_use_q);
      inv_tau_s1_q <= inv_tau_q;
      isum_s1_q    <= isum_i;
      isum_ok_s1_q <= isum_ok_i;
      init_s1_q    <= init_q || restart_i;
      code_s1_q    <= code_i;
      dt_s1_q      <= dt_full;
    end
  end

  // LOAD CURRENT
  // i_load = isum - round((v - v_c) / ESR), rounded half up, as the floor of
  // G / 2^LoadFracW.
  g_t   g_s2_q;
  logic push_s2_q;
  logic isum_ok_s2_q;
  g_t   drop;

  // The sample arrives late from the sense front end, so v / ESR is kept as two
  // partial products and summed in the load stage, which has the time.
  assign vi   = ViW'(vi_low_s1_q) + (ViW'(vi_high_s1_q) << CodeLowW);
  assign drop = init_s1_q ? '0 : (g_t'(vi) <<< VcFracW) - g_t'(vci_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_s2_q <= 1'b0;
    end else begin
      push_s2_q <= push_s1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_s1_q) begin
      g_s2_q       <= (g_t'(isum_s1_q) <<< LoadFracW) - drop + g_t'((1 << (LoadFracW - 1)) - 1);
      isum_ok_s2_q <= isum_ok_s1_q;
    end
  end

  raw_t      load_raw;
  isum_val_t load_sat;
  isum_val_t load_q;
  isum_val_t i_load;

  assign load_raw = raw_t'(g_s2_q >>> LoadFracW);
  assign load_sat = (load_raw > raw_t'(LoadMax)) ? LoadMax :
      (load_raw < raw_t'(LoadMin)) ? LoadMin : isum_val_t'(load_raw);
  assign i_load = isum_ok_s2_q ? load_sat : load_q;

  // HISTORY
  isum_val_t hist_q[HistDepth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q <= '0;
      for (int i = 0; i < HistDepth; i++) begin
        hist_q[i] <= '0;
      end
    end else if (push_s2_q) begin
      load_q    <= i_load;
      hist_q[0] <= i_load;
      for (int i = 1; i < HistDepth; i++) begin
        hist_q[i] <= hist_q[i-1];
      end
    end
  end

  logic signed [ISumW+1:0] base_sum;
  isum_val_t               base_q;

  assign base_sum = (ISumW + 2)'(hist_q[1]) + (ISumW + 2)'(hist_q[2]) + (ISumW + 2)'(hist_q[3]) +
      (ISumW + 2)'(hist_q[4]);

  always_ff @(posedge clk_i) begin
    base_q <= isum_val_t'(base_sum >>> 2);
  end

  assign i_load_o = i_load;
  assign prev_o   = hist_q[0];
  assign base_o   = base_q;

  // FILTER UPDATE
  // v_c += round((v - v_c) min(1, dt / (ESR C))), rounded half up. The new
  // value and its product with 1 / ESR settle in the eighth clock after the
  // push, before the next sample's drop reads them.
  localparam int unsigned RateLowW = InvTauW / 2;
  localparam int unsigned RateHighW = InvTauW - RateLowW;
  localparam int unsigned AlphaParts = 6;
  localparam int unsigned AlphaPartW = (AlphaW + AlphaParts - 1) / AlphaParts;
  localparam int unsigned AlphaTopW = AlphaW - (AlphaParts - 1) * AlphaPartW;

  localparam int unsigned ELowW = EW / 2;
  localparam int unsigned EHighW = EW - ELowW;

  typedef logic [ELowW+AlphaPartW-1:0] part_low_t;
  typedef logic signed [EHighW+AlphaPartW:0] part_high_t;

  logic   [ DtW+RateLowW-1:0] rate_low_s2_q;
  logic   [DtW+RateHighW-1:0] rate_high_s2_q;
  vc_t                        e_s2_q;
  logic                       init_s2_q;
  vcode_t                     code_s2_q;
  logic   [        RateW-1:0] rate;
  alpha_t                     alpha_s3_q;
  vc_t                        e_s3_q;
  logic                       init_s3_q;
  logic                       push_s3_q;
  vcode_t                     code_s3_q;
  part_low_t                  part_low_s4_q                                  [AlphaParts];
  part_high_t                 part_high_s4_q                                 [AlphaParts];
  logic                       init_s4_q;
  logic                       push_s4_q;
  vcode_t                     code_s4_q;
  /* verilator lint_off UNUSEDSIGNAL */
  upd_t                       update;  // at most one step of v - v_c is kept
  /* verilator lint_on UNUSEDSIGNAL */
  vc_t                        update_s5_q;
  logic                       init_s5_q;
  logic                       push_s5_q;
  vcode_t                     code_s5_q;

  assign rate = RateW'(rate_low_s2_q) + (RateW'(rate_high_s2_q) << RateLowW);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_s3_q <= 1'b0;
      push_s4_q <= 1'b0;
      push_s5_q <= 1'b0;
    end else begin
      push_s3_q <= push_s2_q;
      push_s4_q <= push_s3_q;
      push_s5_q <= push_s4_q;
    end
  end

  // Part i is e times the i-th piece of the gain, taken in two halves of e.
  logic       [ ELowW-1:0] e_low_s3;
  logic signed [EHighW-1:0] e_high_s3;

  assign e_low_s3  = e_s3_q[ELowW-1:0];
  assign e_high_s3 = e_s3_q[EW-1:ELowW];

  always_ff @(posedge clk_i) begin
    if (push_s1_q) begin
      rate_low_s2_q <= (DtW + RateLowW)'(dt_s1_q) * (DtW + RateLowW)'(inv_tau_s1_q[RateLowW-1:0]);
      rate_high_s2_q <= (DtW + RateHighW)'(dt_s1_q) *
          (DtW + RateHighW)'(inv_tau_s1_q[InvTauW-1:RateLowW]);
      e_s2_q <= (vc_t'(code_s1_q) <<< VcFracW) - vc_q;
      init_s2_q <= init_s1_q;
      code_s2_q <= code_s1_q;
    end
    if (push_s2_q) begin
      alpha_s3_q <= (rate >= RateW'(AlphaOne)) ? AlphaOne : alpha_t'(rate);
      e_s3_q     <= e_s2_q;
      init_s3_q  <= init_s2_q;
      code_s3_q  <= code_s2_q;
    end
    if (push_s3_q) begin
      for (int i = 0; i < AlphaParts - 1; i++) begin
        part_low_s4_q[i] <= part_low_t'(e_low_s3) *
            part_low_t'(alpha_s3_q[i*AlphaPartW+:AlphaPartW]);
        part_high_s4_q[i] <= e_high_s3 * $signed({1'b0, alpha_s3_q[i*AlphaPartW+:AlphaPartW]});
      end
      part_low_s4_q[AlphaParts-1] <= part_low_t'(e_low_s3) *
          part_low_t'(alpha_s3_q[AlphaW-1-:AlphaTopW]);
      part_high_s4_q[AlphaParts-1] <= e_high_s3 * $signed(
          {1'b0, AlphaPartW'(alpha_s3_q[AlphaW-1-:AlphaTopW])}
      );
      init_s4_q <= init_s3_q;
      code_s4_q <= code_s3_q;
    end
    if (push_s4_q) begin
      update_s5_q <= vc_t'(update);
      init_s5_q   <= init_s4_q;
      code_s5_q   <= code_s4_q;
    end
  end

  always_comb begin
    update = upd_t'(1 << (InvTauFracW - 1));
    for (int i = 0; i < AlphaParts; i++) begin
      update = update + (upd_t'(part_low_s4_q[i]) <<< (i * AlphaPartW));
      update = update + (upd_t'(part_high_s4_q[i]) <<< (i * AlphaPartW + ELowW));
    end
    update = update >>> InvTauFracW;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vc_q <= '0;
    end else if (push_s5_q) begin
      vc_q <= init_s5_q ? (vc_t'(code_s5_q) <<< VcFracW) : vc_q + update_s5_q;
    end
  end

  // v_c / ESR in four part products
  localparam int unsigned GainParts = 4;
  localparam int unsigned GainPartW = InvEsrW / GainParts;

  logic signed [VcW+GainPartW:0] vci_part_q[GainParts];

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < GainParts; i++) begin
      vci_part_q[i] <= vc_q * $signed({1'b0, inv_esr_use_q[i*GainPartW+:GainPartW]});
    end
    vci_q <= VciW'(vci_part_q[0]) + (VciW'(vci_part_q[1]) <<< GainPartW) +
        (VciW'(vci_part_q[2]) <<< (2 * GainPartW)) + (VciW'(vci_part_q[3]) <<< (3 * GainPartW));
  end

  assign unused_terms = ^{
    terms_i.valid,
    terms_i.inv_vin,
    terms_i.duty_ff,
    terms_i.slope_up,
    terms_i.slope_down,
    terms_i.inv_m1,
    terms_i.inv_m2,
    terms_i.c_gain,
    terms_i.inv_c,
    terms_i.esr_gain
  };

  // ASSERTIONS
  `AG_ASSERT_NEVER(VcRange_A, vc_q < 0 || vc_q > (vc_t'({VCodeW{1'b1}}) <<< VcFracW))
  `AG_ASSERT_NEVER(UpdateOverlap_A,
                   push_i && (push_s1_q || push_s2_q || push_s3_q || push_s4_q || push_s5_q))
  `AG_ASSERT_KNOWN(LoadKnown_A, push_s2_q ? i_load_o : '0)
  `AG_ASSERT(GainHeld_A, push_i |-> $stable(inv_esr_use_q) && $past($stable(inv_esr_use_q)))
  `AG_ASSERT(VciSettled_A, push_s1_q && !init_s1_q |-> !$isunknown(vci_q))

endmodule
