// Background solver terms from the plant's inverse slopes: m1, m2, k = 1 / (1/m1 + 1/m2) and D.
module ag_cbs_solver_terms
  import ag_pkg::*;
#(
    localparam int unsigned MW = 26,  // Q10.16 current LSB per tick
    localparam int unsigned KW = 29,  // Q9.20 current LSB per tick
    localparam int unsigned DW = 24   // Q0.24
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  plant_terms_t             terms_i,
    output logic                     valid_o,
    output logic         [InvMW-1:0] inv_m1_o,      // inverse slopes the outputs were made from
    output logic         [InvMW-1:0] inv_m2_o,
    output phase_cnt_t               n_o,           // phase count the inverse slopes were made for
    output logic         [   MW-1:0] m1_o,
    output logic         [   MW-1:0] m2_o,
    output logic signed  [     MW:0] m2_neg_o,      // -m2
    output logic         [   KW-1:0] k_o,
    output logic         [   DW-1:0] duty_o
);

  `include "ag_assert.svh"

  // WIDTHS
  localparam int unsigned SumW = InvMW + 1;  // Q5.20
  localparam int unsigned RecipW = 25;  // Q1.24
  localparam int unsigned ShiftW = $clog2(SumW);
  localparam int unsigned RecipLatency = 8;
  localparam int unsigned MulLatency = 3;
  localparam int unsigned Depth = RecipLatency + 2 + MulLatency;  // terms to outputs
  localparam int unsigned ProdW = SumW + 1 + KW;  // Q13.40
  localparam int unsigned CountW = InvMW + SlopeW + 1;  // Q10.32, 1 / N
  localparam int unsigned WideW = RecipW + 2 ** ShiftW;

  typedef logic [SumW-1:0] sum_t;
  typedef logic [WideW-1:0] wide_t;

  // OPERANDS
  sum_t sum_q;
  sum_t inv_m1_q;
  sum_t inv_m2_q;
  logic ready_q;

  always_ff @(posedge clk_i) begin
    sum_q    <= SumW'(terms_i.inv_m1) + SumW'(terms_i.inv_m2);
    inv_m1_q <= SumW'(terms_i.inv_m1);
    inv_m2_q <= SumW'(terms_i.inv_m2);
  end

  // Saturated inverse slopes are not exact, so they are not used.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= terms_i.valid && (terms_i.inv_m1 != '0) && (terms_i.inv_m2 != '0) &&
          (terms_i.inv_m1 != '1) && (terms_i.inv_m2 != '1) && (terms_i.slope_down != '0);
    end
  end

  // RECIPROCALS
  // Each input is Q5.20, so 1 / value = recip 2^(shift - 4) and the Q.20
  // result is recip 2^(shift - 8), the Q.16 one recip 2^(shift - 12).
  logic [RecipW-1:0] recip       [3];
  logic [ShiftW-1:0] shift       [3];
  /* verilator lint_off UNUSEDSIGNAL */
  logic [       2:0] recip_valid;
  logic [       2:0] recip_zero;
  /* verilator lint_on UNUSEDSIGNAL */
  sum_t              recip_in    [3];

  assign recip_in[0] = sum_q;
  assign recip_in[1] = inv_m1_q;
  assign recip_in[2] = inv_m2_q;

  for (genvar r = 0; r < 3; r++) begin : g_recip
    ag_newton_recip #(
        .InW  (SumW),
        .FracW(RecipW - 1)
    ) u_recip (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(1'b1),
        .x_i    (recip_in[r]),
        .valid_o(recip_valid[r]),
        .recip_o(recip[r]),
        .shift_o(shift[r]),
        .zero_o (recip_zero[r])
    );
  end

  wide_t k_wide;
  wide_t m1_wide;
  wide_t m2_wide;

  assign k_wide  = (wide_t'(recip[0]) << shift[0]) >> 8;
  assign m1_wide = (wide_t'(recip[1]) << shift[1]) >> 12;
  assign m2_wide = (wide_t'(recip[2]) << shift[2]) >> 12;

  logic [KW-1:0] k_q;
  logic [MW-1:0] m1_q;
  logic [MW-1:0] m2_q;

  always_ff @(posedge clk_i) begin
    k_q  <= (k_wide >= wide_t'(1) << KW) ? '1 : KW'(k_wide);
    m1_q <= (m1_wide >= wide_t'(1) << MW) ? '1 : MW'(m1_wide);
    m2_q <= (m2_wide >= wide_t'(1) << MW) ? '1 : MW'(m2_wide);
  end

  // D = k / m1, the duty of the inverse slopes themselves
  sum_t                    inv_m1_k;
  logic signed [ProdW-1:0] duty_prod;
  logic        [   DW-1:0] duty_q;

  ag_cbs_solver_delay #(
      .Width(SumW),
      .Depth(RecipLatency + 1)
  ) u_delay_inv (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(inv_m1_q),
      .data_o(inv_m1_k)
  );

  ag_cbs_solver_mul #(
      .AW     (SumW + 1),
      .BW     (KW),
      .APieces(3),
      .Latency(MulLatency)
  ) u_mul_duty (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, inv_m1_k})),
      .b_i   (k_q),
      .p_o   (duty_prod)
  );

  always_ff @(posedge clk_i) begin
    duty_q <= (duty_prod >= (ProdW'(1) <<< 40)) ? '1 : DW'(duty_prod >>> 16);
  end

  // PHASE COUNT
  // inv_m2 slope_down is 1 / N, within the slope's rounding, so N is the
  // count whose half-way thresholds it falls between.
  logic signed [CountW-1:0] count_prod;
  phase_cnt_t               n_q;

  ag_cbs_solver_mul #(
      .AW(InvMW + 1),
      .BW(SlopeW)
  ) u_mul_count (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, terms_i.inv_m2})),
      .b_i   (terms_i.slope_down),
      .p_o   (count_prod)
  );

  always_comb begin
    n_q = phase_cnt_t'(1);
    for (int n = 1; n < NumPhases; n++) begin
      // 2^32 / (n + 1/2)
      if ($unsigned(count_prod) < CountW'((64'd1 << 33) / (2 * n + 1))) begin
        n_q = phase_cnt_t'(n + 1);
      end
    end
  end

  // ALIGN TO THE OUTPUTS
  logic [Depth:0] ready_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_line_q <= '0;
    end else begin
      ready_line_q <= {ready_line_q[Depth-1:0], ready_q};
    end
  end

  ag_cbs_solver_delay #(
      .Width(2 * InvMW),
      .Depth(Depth + 1)
  ) u_delay_src (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({terms_i.inv_m1, terms_i.inv_m2}),
      .data_o({inv_m1_o, inv_m2_o})
  );

  ag_cbs_solver_delay #(
      .Width(PhaseCntW),
      .Depth(Depth + 1 - MulLatency)
  ) u_delay_n (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(n_q),
      .data_o(n_o)
  );

  ag_cbs_solver_delay #(
      .Width(KW + 3 * MW + 1),
      .Depth(MulLatency + 1)
  ) u_delay_k (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({k_q, m1_q, m2_q, -$signed({1'b0, m2_q})}),
      .data_o({k_o, m1_o, m2_o, m2_neg_o})
  );

  // Only the inverse slopes, the down slope and the valid bit are used here.
  logic unused_terms;

  assign unused_terms = ^{
    terms_i.inv_vin,
    terms_i.duty_ff,
    terms_i.slope_up,
    terms_i.inv_esr,
    terms_i.c_gain,
    terms_i.inv_c,
    terms_i.esr_gain,
    terms_i.inv_tau
  };

  assign valid_o = &ready_line_q;
  assign duty_o = duty_q;

  // ASSERTIONS
  `AG_ASSERT(DutyBelowOne_A, valid_o |-> duty_o != '1)
  `AG_ASSERT_KNOWN(ValidKnown_A, valid_o)

endmodule
