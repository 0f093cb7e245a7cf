// Type-III 3p3z compensator with anti-windup and two coefficient banks.
module ag_comp
  import ag_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  cfg_comp_t   cfg_i,
    input  coef_banks_t coef_i,
    input  logic        run_i,
    input  vsample_t    vout_i,
    input  vcode_t      vref_i,
    input  logic        freeze_i,
    input  logic        preset_i,
    input  duty_t       preset_duty_i,
    output duty_t       duty_o,
    output logic        update_o,
    output logic        bank_o,
    output logic        sat_o
);

  `include "ag_assert.svh"

  // WIDTHS
  localparam int unsigned RateW = 3;
  localparam int unsigned RateMax = 4;  // R = 16
  localparam int unsigned SumW = VCodeW + RateMax;
  localparam int unsigned CountW = RateMax + 1;
  localparam int unsigned CoefFracW = 20;  // a_i are Q3.20
  localparam int unsigned DutyShift = CompHistW - 2 - DutyW;
  localparam int unsigned ErrProdW = CoefW + CompErrW;
  localparam int unsigned AccW = ErrProdW + CoefFracW + 2;  // holds the worst-case sum of all seven terms
  localparam int unsigned OutW = AccW - CoefFracW;
  localparam int unsigned StepW = 3;
  localparam int unsigned NumErr = 4;  // e[n] .. e[n-3]
  localparam int unsigned NumOut = 3;  // u[n-1] .. u[n-3]
  localparam int unsigned CoefSumW = CoefW + 2;  // b0 + b1 + b2 + b3
  localparam int unsigned SumSliceW = CoefSumW / 2;
  localparam int unsigned IntegralW = CoefSumW + CompErrW;

  // STEP ORDER
  // The u[n-1] product is issued last, so that back-to-back updates at
  // R = 1 never read a history entry before the previous update writes it.
  localparam logic [StepW-1:0] StepB0 = 3'd0;
  localparam logic [StepW-1:0] StepB1 = 3'd1;
  localparam logic [StepW-1:0] StepB2 = 3'd2;
  localparam logic [StepW-1:0] StepB3 = 3'd3;
  localparam logic [StepW-1:0] StepA3 = 3'd4;
  localparam logic [StepW-1:0] StepA2 = 3'd5;
  localparam logic [StepW-1:0] StepA1 = 3'd6;
  localparam logic [StepW-1:0] StepLast = StepA1;

  localparam int unsigned CoefB0 = 0;
  localparam int unsigned CoefB1 = 1;
  localparam int unsigned CoefB2 = 2;
  localparam int unsigned CoefB3 = 3;
  localparam int unsigned CoefA1 = 4;
  localparam int unsigned CoefA2 = 5;
  localparam int unsigned CoefA3 = 6;

  typedef logic [RateW-1:0] rate_t;
  typedef logic [SumW-1:0] sum_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic signed [CompErrW-1:0] err_t;
  typedef logic signed [CompHistW-1:0] hist_t;
  typedef logic signed [AccW-1:0] acc_t;
  typedef logic signed [OutW-1:0] out_t;
  typedef logic signed [CoefSumW-1:0] coef_sum_t;
  typedef logic signed [IntegralW-1:0] integral_t;

  // ERROR STEP LIMIT
  // The bounds are formed from the next limited code in the clock before it
  // is needed, so the beat's own clock only compares and selects.
  localparam int unsigned BoundW = VCodeW + 2;

  typedef logic signed [BoundW-1:0] bound_t;

  logic   valid_beat;
  logic   limit_free;
  logic   above;
  logic   below;
  logic   seeded_q;
  logic   limit_on_q;
  vcode_t limited;
  vcode_t limited_q;
  vcode_t limited_next;
  bound_t bound_hi_q;
  bound_t bound_lo_q;
  bound_t code_wide;

  assign valid_beat = vout_i.beat & vout_i.ok;
  assign limit_free = ~seeded_q | ~limit_on_q | ~run_i;
  assign code_wide = bound_t'({1'b0, vout_i.code});
  assign above = (code_wide > bound_hi_q);
  assign below = (code_wide < bound_lo_q);

  always_comb begin
    if (limit_free) begin
      limited = vout_i.code;
    end else if (above) begin
      limited = vcode_t'(bound_hi_q);
    end else if (below) begin
      limited = vcode_t'(bound_lo_q);
    end else begin
      limited = vout_i.code;
    end
  end

  assign limited_next = valid_beat ? limited : limited_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seeded_q   <= 1'b0;
      limit_on_q <= 1'b0;
      limited_q  <= '0;
      bound_hi_q <= '0;
      bound_lo_q <= '0;
    end else begin
      seeded_q   <= seeded_q | valid_beat;
      limit_on_q <= (cfg_i.err_step != '0);
      limited_q  <= limited_next;
      bound_hi_q <= bound_t'({1'b0, limited_next}) + bound_t'({1'b0, cfg_i.err_step});
      bound_lo_q <= bound_t'({1'b0, limited_next}) - bound_t'({1'b0, cfg_i.err_step});
    end
  end

  // SAMPLE AVERAGE
  rate_t  rate;
  rate_t  rate_q;
  sum_t   sum_q;
  sum_t   sum_next;
  count_t count_q;
  count_t count_next;
  vcode_t average;
  logic   take;
  logic   restart;
  logic   last;

  assign rate = (cfg_i.rate_log2 > rate_t'(RateMax)) ? rate_t'(RateMax) : cfg_i.rate_log2;
  assign take = valid_beat & run_i & ~freeze_i & ~preset_i;
  assign restart = (count_q == '0) | (rate != rate_q);
  assign sum_next = restart ? sum_t'(limited) : sum_q + sum_t'(limited);
  assign count_next = restart ? count_t'(1) : count_q + count_t'(1);
  assign last = (count_next == (count_t'(1) << rate));
  assign average = vcode_t'(sum_next >> rate);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_q  <= '0;
      sum_q   <= '0;
      count_q <= '0;
    end else if (preset_i || !run_i) begin
      count_q <= '0;
    end else if (take) begin
      rate_q  <= rate;
      sum_q   <= sum_next;
      count_q <= last ? '0 : count_next;
    end
  end

  // PENDING UPDATES
  // Two entries, because a freeze stalls a running update while the next
  // one may already wait, and the first beats after the freeze can add a
  // third before the backlog drains. An entry keeps the average and the
  // reference, and the error is formed as the update starts, to keep the
  // subtract off the beat's path through the step limit and the sum.
  localparam int unsigned PendDepth = 2;

  typedef struct packed {
    vcode_t average;
    vcode_t vref;
    logic   bank;
    duty_t  duty_min;
    duty_t  duty_max;
  } pend_t;

  pend_t       pend_q       [PendDepth];
  pend_t       pend_new;
  pend_t       pend_head;
  err_t        head_err;
  logic  [1:0] pend_count_q;
  logic        push;
  logic        start;
  logic        busy_q;

  assign push = take & last;
  assign head_err = err_t'({1'b0, pend_head.vref}) - err_t'({1'b0, pend_head.average});
  assign start = (pend_count_q != '0) & ~busy_q & ~freeze_i & ~preset_i;
  assign pend_head = pend_q[0];

  always_comb begin
    pend_new.average  = average;
    pend_new.vref     = vref_i;
    pend_new.bank     = cfg_i.bank;
    pend_new.duty_min = cfg_i.duty_min;
    pend_new.duty_max = cfg_i.duty_max;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_count_q <= '0;
    end else if (preset_i) begin
      pend_count_q <= '0;
    end else if (push && !start) begin
      pend_count_q <= pend_count_q + 1'b1;
    end else if (start && !push) begin
      pend_count_q <= pend_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      pend_q[0] <= pend_q[1];
    end
    if (push) begin
      if (start) begin
        pend_q[pend_count_q[1]] <= pend_new;
      end else begin
        pend_q[pend_count_q[0]] <= pend_new;
      end
    end
  end

  // STEP SEQUENCER
  logic  [StepW-1:0] step_q;
  logic  [StepW-1:0] step;
  logic              issue;
  logic              advance;
  logic              run_bank_q;
  duty_t             run_min_q;
  duty_t             run_max_q;
  err_t              run_err_q;

  assign advance = ~freeze_i;
  assign issue = start | (busy_q & advance);
  assign step = start ? StepB0 : step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      step_q <= StepB0;
    end else if (preset_i) begin
      busy_q <= 1'b0;
      step_q <= StepB0;
    end else if (issue) begin
      busy_q <= (step != StepLast);
      step_q <= step + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      run_min_q <= pend_head.duty_min;
      run_max_q <= pend_head.duty_max;
      run_err_q <= head_err;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_bank_q <= 1'b0;
    end else if (start) begin
      run_bank_q <= pend_head.bank;
    end
  end

  // HISTORY
  err_t err_hist_q[NumErr];
  hist_t out_hist_q[NumOut];
  hist_t preset_value;
  hist_t hist_next;
  logic fire;
  logic shift;

  // The output history moves down when u[n-1] is read for the last time and
  // takes the new u[n] at the clamp. The next update can then read u[n-2]
  // and u[n-3] while the result of this one is still in the pipeline.
  assign preset_value = hist_t'(preset_duty_i) <<< DutyShift;
  assign shift = issue & (step == StepLast);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NumErr; i++) begin
        err_hist_q[i] <= '0;
      end
    end else if (preset_i) begin
      for (int i = 0; i < NumErr; i++) begin
        err_hist_q[i] <= '0;
      end
    end else if (start) begin
      err_hist_q[0] <= head_err;
      for (int i = 1; i < NumErr; i++) begin
        err_hist_q[i] <= err_hist_q[i-1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NumOut; i++) begin
        out_hist_q[i] <= '0;
      end
    end else if (preset_i) begin
      for (int i = 0; i < NumOut; i++) begin
        out_hist_q[i] <= preset_value;
      end
    end else begin
      if (fire) begin
        out_hist_q[0] <= hist_next;
      end
      if (shift) begin
        for (int i = 1; i < NumOut; i++) begin
          out_hist_q[i] <= out_hist_q[i-1];
        end
      end
    end
  end

  // OPERAND SELECT
  logic  bank_sel;
  coef_t coef_sel;
  hist_t data_sel;

  assign bank_sel = start ? pend_head.bank : run_bank_q;

  always_comb begin
    case (step)
      StepB0:  coef_sel = coef_i[bank_sel][CoefB0];
      StepB1:  coef_sel = coef_i[bank_sel][CoefB1];
      StepB2:  coef_sel = coef_i[bank_sel][CoefB2];
      StepB3:  coef_sel = coef_i[bank_sel][CoefB3];
      StepA3:  coef_sel = coef_i[bank_sel][CoefA3];
      StepA2:  coef_sel = coef_i[bank_sel][CoefA2];
      StepA1:  coef_sel = coef_i[bank_sel][CoefA1];
      default: coef_sel = '0;
    endcase
  end

  always_comb begin
    case (step)
      StepB0:  data_sel = hist_t'(head_err);
      StepA3:  data_sel = out_hist_q[2];
      StepA2:  data_sel = out_hist_q[1];
      StepA1:  data_sel = out_hist_q[0];
      StepB1:  data_sel = hist_t'(err_hist_q[1]);
      StepB2:  data_sel = hist_t'(err_hist_q[2]);
      StepB3:  data_sel = hist_t'(err_hist_q[3]);
      default: data_sel = '0;
    endcase
  end

  // OPERAND REGISTERS
  logic  op_valid_q;
  logic  op_error_q;
  logic  op_first_q;
  logic  op_last_q;
  coef_t op_coef_q;
  hist_t op_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
      op_error_q <= 1'b0;
      op_first_q <= 1'b0;
      op_last_q  <= 1'b0;
    end else if (preset_i) begin
      op_valid_q <= 1'b0;
    end else if (advance) begin
      op_valid_q <= issue;
      op_error_q <= (step <= StepB3);
      op_first_q <= (step == StepB0);
      op_last_q  <= (step == StepLast);
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      op_coef_q <= coef_sel;
      op_data_q <= data_sel;
    end
  end

  // INTEGRATOR STEP
  // g = (b0 + b1 + b2 + b3) e[n] has a multiplier of its own, as two
  // registered part products of the sum's halves. It runs free on the
  // settings of the running update and is ready three clocks after the
  // start, well before the last MAC step takes it.
  typedef logic signed [SumSliceW+CompErrW:0] integral_part_t;

  coef_sum_t      coef_sum_q;
  integral_part_t sum_low;
  integral_part_t sum_high;
  integral_part_t err_wide;
  integral_part_t integral_low_q;
  integral_part_t integral_high_q;
  integral_t      integral_q;

  assign sum_low  = integral_part_t'($signed({1'b0, coef_sum_q[SumSliceW-1:0]}));
  assign sum_high = integral_part_t'($signed(coef_sum_q[CoefSumW-1:SumSliceW]));
  assign err_wide = integral_part_t'(run_err_q);

  always_ff @(posedge clk_i) begin
    coef_sum_q <= coef_sum_t'(coef_i[run_bank_q][CoefB0]) + coef_sum_t'(coef_i[run_bank_q][CoefB1])
        + coef_sum_t'(coef_i[run_bank_q][CoefB2]) + coef_sum_t'(coef_i[run_bank_q][CoefB3]);
    integral_low_q <= sum_low * err_wide;
    integral_high_q <= sum_high * err_wide;
    integral_q <= (integral_t'(integral_high_q) <<< SumSliceW) + integral_t'(integral_low_q);
  end

  // CLAMP SETTINGS
  logic      clamp_bank_q;
  duty_t     clamp_min_q;
  duty_t     clamp_max_q;
  integral_t clamp_integral_q;

  always_ff @(posedge clk_i) begin
    if (issue && (step == StepLast)) begin
      clamp_min_q      <= run_min_q;
      clamp_max_q      <= run_max_q;
      clamp_integral_q <= integral_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clamp_bank_q <= 1'b0;
    end else if (issue && (step == StepLast)) begin
      clamp_bank_q <= run_bank_q;
    end
  end

  // PARTIAL PRODUCTS
  // Both operands are cut into halves of 12 bits, and the four half
  // products are registered without being added up. Low halves are
  // unsigned and high halves signed.
  localparam int unsigned SliceW = CompHistW / 2;
  localparam int unsigned NumParts = 4;
  localparam int unsigned PartW = 2 * SliceW + 1;

  typedef logic signed [SliceW:0] slice_t;
  typedef logic signed [PartW-1:0] part_t;

  function automatic slice_t slice(logic [2*SliceW-1:0] value, logic high);
    // The arm only returns, and Verilator counts no hit on it, though the high
    // slice feeds every part product
    // verilator coverage_off
    if (high) begin
      return slice_t'($signed(value[2*SliceW-1:SliceW]));
    end
    // verilator coverage_on
    return slice_t'({1'b0, value[SliceW-1:0]});
  endfunction

  logic  part_valid_q;
  logic  part_error_q;
  logic  part_first_q;
  logic  part_last_q;
  part_t part_q       [NumParts];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_valid_q <= 1'b0;
      part_error_q <= 1'b0;
      part_first_q <= 1'b0;
      part_last_q  <= 1'b0;
    end else if (preset_i) begin
      part_valid_q <= 1'b0;
    end else if (advance) begin
      part_valid_q <= op_valid_q;
      part_error_q <= op_error_q;
      part_first_q <= op_first_q;
      part_last_q  <= op_last_q;
    end
  end

  // Part 2 i + j is the coefficient half i times the data half j.
  always_ff @(posedge clk_i) begin
    if (advance && op_valid_q) begin
      for (int i = 0; i < 2; i++) begin
        for (int j = 0; j < 2; j++) begin
          part_q[2*i+j] <= part_t'(slice(op_coef_q, i[0])) * part_t'(slice(op_data_q, j[0]));
        end
      end
    end
  end

  // ACCUMULATE
  // The sum is held as a sum word and a carry word, so that no carry runs
  // along the 60 bits within the loop. An output product is subtracted as
  // its inverted parts, and the four missing ones enter at the free low
  // bits of the carry words.
  typedef struct packed {
    acc_t sum;
    acc_t carry;
  } csa_t;

  function automatic csa_t compress(acc_t a, acc_t b, acc_t c, logic carry_in);
    csa_t result;
    result.sum   = a ^ b ^ c;
    result.carry = (((a & b) | (a & c) | (b & c)) <<< 1) | acc_t'(carry_in);
    return result;
  endfunction

  acc_t term        [NumParts];
  acc_t base_sum;
  acc_t base_carry;
  csa_t level_low;
  csa_t level_parts;
  csa_t level_sum;
  csa_t level_out;
  logic subtract;
  logic acc_valid_q;
  logic acc_last_q;
  acc_t acc_sum_q;
  acc_t acc_carry_q;

  // Error products carry at most ErrProdW significant bits, so their
  // parts can be shifted by 2^20 without a cut.
  always_comb begin
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) begin
        if (part_error_q) begin
          term[2*i+j] = acc_t'(part_q[2*i+j]) <<< (CoefFracW + (i + j) * SliceW);
        end else begin
          term[2*i+j] = ~(acc_t'(part_q[2*i+j]) <<< ((i + j) * SliceW));
        end
      end
    end
  end

  assign subtract    = ~part_error_q;
  assign base_sum    = part_first_q ? '0 : acc_sum_q;
  assign base_carry  = part_first_q ? '0 : acc_carry_q;
  assign level_low   = compress(term[0], term[1], term[2], subtract);
  assign level_parts = compress(level_low.sum, level_low.carry, term[3], subtract);
  assign level_sum   = compress(level_parts.sum, level_parts.carry, base_sum, subtract);
  assign level_out   = compress(level_sum.sum, level_sum.carry, base_carry, subtract);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_valid_q <= 1'b0;
      acc_last_q  <= 1'b0;
    end else if (preset_i) begin
      acc_valid_q <= 1'b0;
    end else if (advance) begin
      acc_valid_q <= part_valid_q;
      acc_last_q  <= part_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && part_valid_q) begin
      acc_sum_q   <= level_out.sum;
      acc_carry_q <= level_out.carry;
    end
  end

  // RESOLVE
  // The two words are added in two clocks, the low half first. Below bit 20
  // only the carry is needed. A second pair of words, less g 2^20, is added
  // alongside, so that the clamp has x and x - g in the same clock.
  localparam int unsigned LowW = AccW / 2;

  typedef logic [AccW-1:LowW] high_t;

  logic  [          LowW:0] low_sum;
  logic                     acc_done;
  logic                     low_done_q;
  logic                     low_carry_q;
  logic  [LowW-1:CoefFracW] low_q;
  high_t                    high_sum_q;
  high_t                    high_carry_q;
  logic                     out_done_q;
  out_t                     out_raw_q;
  csa_t                     level_free;
  acc_t                     free_sum;
  acc_t                     free_carry;
  logic  [          LowW:0] free_low_sum;
  logic                     free_low_carry_q;
  logic  [LowW-1:CoefFracW] free_low_q;
  high_t                    free_high_sum_q;
  high_t                    free_high_carry_q;
  out_t                     out_free_q;

  assign low_sum = {1'b0, acc_sum_q[LowW-1:0]} + {1'b0, acc_carry_q[LowW-1:0]};
  assign acc_done = acc_valid_q & acc_last_q;
  assign level_free = compress(
      acc_sum_q, acc_carry_q, ~(acc_t'(clamp_integral_q) <<< CoefFracW), 1'b1
  );
  assign free_sum = level_free.sum;
  assign free_carry = level_free.carry;
  assign free_low_sum = {1'b0, free_sum[LowW-1:0]} + {1'b0, free_carry[LowW-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_done_q <= 1'b0;
      out_done_q <= 1'b0;
    end else if (preset_i) begin
      low_done_q <= 1'b0;
      out_done_q <= 1'b0;
    end else if (advance) begin
      low_done_q <= acc_done;
      out_done_q <= low_done_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && acc_done) begin
      low_carry_q  <= low_sum[LowW];
      low_q        <= low_sum[LowW-1:CoefFracW];
      high_sum_q   <= acc_sum_q[AccW-1:LowW];
      high_carry_q <= acc_carry_q[AccW-1:LowW];
    end
    if (advance && low_done_q) begin
      out_raw_q <= {high_sum_q + high_carry_q + high_t'(low_carry_q), low_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && acc_done) begin
      free_low_carry_q  <= free_low_sum[LowW];
      free_low_q        <= free_low_sum[LowW-1:CoefFracW];
      free_high_sum_q   <= free_sum[AccW-1:LowW];
      free_high_carry_q <= free_carry[AccW-1:LowW];
    end
    if (advance && low_done_q) begin
      out_free_q <= {free_high_sum_q + free_high_carry_q + high_t'(free_low_carry_q), free_low_q};
    end
  end

  // CLAMP
  // DUTY_MAX wins when the limits cross.
  localparam out_t HistMax = out_t'({1'b0, {(CompHistW - 1) {1'b1}}});
  localparam out_t HistMin = -HistMax - out_t'(1);

  out_t  out_raw;
  out_t  out_min;
  out_t  out_max;
  hist_t out_clamped;
  logic  over_max;
  logic  under_min;
  logic  limits_crossed;
  logic  integral_down;
  logic  free_over_max;
  logic  free_under_min;
  duty_t duty_q;
  logic  update_q;
  logic  bank_q;
  logic  sat_q;

  assign out_raw = out_raw_q;
  assign out_min = out_t'(clamp_min_q) <<< DutyShift;
  assign out_max = out_t'(clamp_max_q) <<< DutyShift;
  assign over_max = (out_raw > out_max);
  assign under_min = (out_raw < out_min);
  assign limits_crossed = (clamp_min_q > clamp_max_q);
  assign fire = out_done_q & advance & ~preset_i;

  always_comb begin
    if (over_max || limits_crossed) begin
      out_clamped = hist_t'(out_max);
    end else if (under_min) begin
      out_clamped = hist_t'(out_min);
    end else begin
      out_clamped = hist_t'(out_raw);
    end
  end

  // HISTORY ENTRY
  // The history keeps x, so that the zeros and poles keep their own state
  // through a clamp. Past a limit in the direction of g, it keeps x - g
  // instead, or the limit where x - g lies inside, so the integrator goes
  // no further than the limit.
  function automatic hist_t saturate(out_t value);
    if (value > HistMax) begin
      return hist_t'(HistMax);
    end
    if (value < HistMin) begin
      return hist_t'(HistMin);
    end
    return hist_t'(value);
  endfunction

  assign integral_down  = clamp_integral_q[IntegralW-1];
  assign free_over_max  = (out_free_q > out_max);
  assign free_under_min = (out_free_q < out_min);

  always_comb begin
    if (over_max && !integral_down) begin
      hist_next = free_over_max ? saturate(out_free_q) : hist_t'(out_max);
    end else if (under_min && integral_down) begin
      hist_next = free_under_min ? saturate(out_free_q) : hist_t'(out_min);
    end else begin
      hist_next = saturate(out_raw);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      duty_q   <= '0;
      update_q <= 1'b0;
      bank_q   <= 1'b0;
      sat_q    <= 1'b0;
    end else begin
      update_q <= fire;
      if (preset_i) begin
        duty_q <= preset_duty_i;
        sat_q  <= 1'b0;
      end else if (fire) begin
        duty_q <= duty_t'(out_clamped >>> DutyShift);
        bank_q <= clamp_bank_q;
        sat_q  <= over_max | under_min;
      end
    end
  end

  // Strobe time and suspect reasons are of no use here.
  logic unused_sample;
  assign unused_sample = ^{vout_i.why, vout_i.ts};

  assign duty_o   = duty_q;
  assign update_o = update_q;
  assign bank_o   = bank_q;
  assign sat_o    = sat_q;

  // ASSERTIONS
  // The u[n-1] read, which also moves the history down, must follow the
  // clamp of the previous update.
  logic   result_in_flight;
  bound_t limited_wide;

  assign result_in_flight = (op_valid_q & op_last_q) | (part_valid_q & part_last_q) | acc_done |
      low_done_q | out_done_q;
  assign limited_wide = bound_t'({1'b0, limited});

  `AG_ASSERT_NEVER(PendOverrun_A, push && (pend_count_q == 2'(PendDepth)) && !start)
  `AG_ASSERT_NEVER(StartWhileBusy_A, start && busy_q)
  `AG_ASSERT_NEVER(HistoryHazard_A, shift && result_in_flight)
  `AG_ASSERT_NEVER(ShiftAtFire_A, shift && fire)
  `AG_ASSERT(ClampedInRange_A, fire |-> (out_clamped >= 0))
  `AG_ASSERT_KNOWN(DutyKnown_A, duty_o)
  `AG_ASSERT_KNOWN(UpdateKnown_A, update_o)
  `AG_ASSERT(
      StepHeld_A,
      valid_beat && !limit_free |-> (limited_wide <= bound_hi_q) && (limited_wide >= bound_lo_q))
  `AG_COVER(BackToBack_C, start && result_in_flight)
  `AG_COVER(StepLimited_C, valid_beat && !limit_free && (above || below))
  `AG_COVER(SatHigh_C, fire && over_max)
  `AG_COVER(SatLow_C, fire && under_min)
  `AG_COVER(IntegralHeldHigh_C, fire && over_max && !integral_down && free_over_max)
  `AG_COVER(IntegralHeldLow_C, fire && under_min && integral_down && free_under_min)

endmodule
