// Reference sequencer: soft start into pre-bias and slewed reference ramps.
module ag_ref_seq
  import ag_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  cfg_seq_t            cfg_i,
    input  logic                enable_i,
    input  logic                kill_i,
    input  logic                restart_i,
    input  logic         [10:0] target_mv_i,
    input  logic         [15:0] slew_i,
    input  logic                go_i,
    input  vsample_t            vout_i,
    input  plant_terms_t        terms_i,
    input  logic                event_open_i,
    output vcode_t              vref_o,
    output vref_fine_t          vref_fine_o,
    output logic                run_o,
    output logic                pgood_o,
    output logic                ss_active_o,
    output logic                ramp_busy_o,
    output logic                ramp_done_o,
    output logic                low_disable_o,
    output logic                preset_o,
    output duty_t               preset_duty_o
);

  `include "ag_assert.svh"

  // CONSTANTS
  localparam int unsigned PreBiasLog2 = 4;  // 16 valid samples averaged
  localparam int unsigned SumW = VCodeW + PreBiasLog2;
  localparam int unsigned CountW = PreBiasLog2;
  localparam int unsigned SlewW = 16;  // uV per us
  localparam int unsigned SlewScaleW = 15;
  localparam int unsigned SlewShift = 8;
  localparam int unsigned SlewProductW = SlewW + SlewScaleW;
  localparam int unsigned IncW = SlewProductW - SlewShift;
  localparam int unsigned ProductW = VCodeW + InvVinW;
  localparam int unsigned InvHalfW = InvVinW / 2;
  localparam int unsigned PresetShift = DutyW + VoutMvPerLsbShift;
  localparam int unsigned PointW = VCodeW + 1;
  localparam int unsigned MarginW = VrefFineW + 2;  // carry and sign of the target test

  // 1 uV/us moves the reference by 3 nV a clock, which is 100.663 LSB of the
  // Q.24 fraction. 25770 / 256 = 100.664 keeps the error below 8 ppm.
  localparam logic [SlewScaleW-1:0] SlewScale = SlewScaleW'(25770);

  // The low sides stay off until the reference is 10 mV above the pre-bias.
  localparam logic [PointW-1:0] LowSideMargin = PointW'(20);

  // Power good needs the output average within target / 32 + 4 mV.
  localparam int unsigned GoodShift = 5;
  localparam logic [PointW-1:0] GoodFloor = PointW'(8);

  typedef enum logic [2:0] {
    SeqIdle     = 3'd0,
    SeqPrebias  = 3'd1,
    SeqMultiply = 3'd2,
    SeqLaunch   = 3'd3,
    SeqSoft     = 3'd4,
    SeqRegulate = 3'd5,
    SeqHalt     = 3'd6,
    SeqSettle   = 3'd7
  } seq_state_e;

  // STATE
  seq_state_e                    state_q;
  seq_state_e                    state_d;
  logic                          enable_q;
  logic       [      CountW-1:0] count_q;
  logic       [      CountW-1:0] count_d;
  logic       [        SumW-1:0] sum_q;
  logic       [        SumW-1:0] sum_d;
  vcode_t                        v_pre_q;
  vcode_t                        v_pre_d;
  logic       [      PointW-1:0] point_q;
  logic       [    ProductW-1:0] product_low_q;  // v_pre by the two halves of 1/Vin
  logic       [    ProductW-1:0] product_low_d;
  logic       [    ProductW-1:0] product_high_q;
  logic       [    ProductW-1:0] product_high_d;
  vref_fine_t                    vref_q;
  vref_fine_t                    vref_d;
  vcode_t                        target_q;
  vcode_t                        target_d;
  logic                          up_q;
  logic                          up_d;
  logic       [        IncW-1:0] inc_q;
  vref_fine_t                    step_q;  // inc_q, negated for a ramp down
  logic       [        IncW-1:0] inc_d;
  logic                          run_q;
  logic                          run_d;
  logic                          pgood_q;
  logic                          pgood_d;
  logic                          ramp_busy_q;
  logic                          ramp_busy_d;
  logic                          ramp_done_q;
  logic                          ramp_done_d;
  logic                          low_disable_q;
  logic                          low_disable_d;
  logic                          preset_q;
  logic                          preset_d;
  duty_t                         preset_duty_q;
  duty_t                         preset_duty_d;

  // INPUT TERMS
  logic                          vout_valid;
  logic                          start;
  vcode_t                        target_code;
  logic       [        SumW-1:0] sum_next;
  logic       [       SlewW-1:0] slew_pick;
  logic       [SlewProductW-1:0] slew_product;
  logic       [        IncW-1:0] inc_pick;

  assign vout_valid   = vout_i.beat && vout_i.ok;
  assign start        = enable_i && !kill_i && (restart_i || !enable_q);
  assign target_code  = {target_mv_i, 1'b0};
  assign sum_next     = sum_q + SumW'(vout_i.code);

  // Soft start takes its slew at launch, later ramps at go
  assign slew_pick    = (state_q == SeqLaunch) ? cfg_i.ss_slew : slew_i;
  assign slew_product = slew_pick * SlewScale;
  assign inc_pick     = IncW'(slew_product >> SlewShift);

  // RAMP STEP
  vref_fine_t               target_fine;
  vref_fine_t               step_next;
  logic       [MarginW-1:0] up_margin;
  logic       [MarginW-1:0] down_margin;
  logic                     reached;
  vref_fine_t               vref_next;

  assign target_fine = {target_q, VrefFracW'(0)};
  assign step_next   = vref_q + step_q;

  // The increment is kept signed in step_q, loaded with inc_q and up_q, so the
  // step's add has no direction select ahead of its carry chain. The test
  // against the target takes the sign of one three-term sum beside it rather
  // than comparing the step after its add. A step down past zero also ends at
  // or below the target.
  assign up_margin   = {2'b0, vref_q} + MarginW'(inc_q) - {2'b0, target_fine};
  assign down_margin = {2'b0, target_fine} + MarginW'(inc_q) - {2'b0, vref_q};

  // A zero increment is a step straight to the target
  always_comb begin
    if (inc_q == '0) begin
      reached = 1'b1;
    end else if (up_q) begin
      reached = !up_margin[MarginW-1];
    end else begin
      reached = !down_margin[MarginW-1];
    end
    vref_next = reached ? target_fine : step_next;
  end

  // OUTPUT WINDOW
  logic [PointW-1:0] settle_average;
  logic [PointW-1:0] settle_error;
  logic [PointW-1:0] good_window;
  logic              settled;

  assign settle_average = PointW'(sum_next[SumW-1:PreBiasLog2]);
  assign settle_error   = (settle_average > PointW'(target_q)) ?
      settle_average - PointW'(target_q) : PointW'(target_q) - settle_average;
  assign good_window = PointW'(target_q >> GoodShift) + GoodFloor;
  assign settled = settle_error <= good_window;

  // PRESET DUTY
  // The product is formed in two halves at the multiply step and added at
  // launch, to keep one full multiply out of a single clock.
  logic  [ProductW-PresetShift-1:0] preset_wide;
  duty_t                            preset_sat;

  assign preset_wide = (ProductW-PresetShift)'(((product_high_q << InvHalfW) + product_low_q)
                                               >> PresetShift);
  assign preset_sat = (|preset_wide[ProductW-PresetShift-1:DutyW]) ? '1 : preset_wide[DutyW-1:0];

  // SEQUENCE
  always_comb begin
    state_d        = state_q;
    count_d        = count_q;
    sum_d          = sum_q;
    v_pre_d        = v_pre_q;
    product_low_d  = product_low_q;
    product_high_d = product_high_q;
    vref_d         = vref_q;
    target_d       = target_q;
    up_d           = up_q;
    inc_d          = inc_q;
    run_d          = run_q;
    pgood_d        = pgood_q;
    ramp_busy_d    = ramp_busy_q;
    ramp_done_d    = 1'b0;
    low_disable_d  = low_disable_q;
    preset_d       = 1'b0;
    preset_duty_d  = preset_duty_q;

    if (!enable_i) begin
      state_d       = SeqIdle;
      vref_d        = '0;
      run_d         = 1'b0;
      pgood_d       = 1'b0;
      ramp_busy_d   = 1'b0;
      low_disable_d = 1'b1;
    end else if (kill_i) begin
      state_d       = SeqHalt;
      run_d         = 1'b0;
      pgood_d       = 1'b0;
      ramp_busy_d   = 1'b0;
      low_disable_d = 1'b1;
    end else if (start) begin
      state_d       = SeqPrebias;
      count_d       = '0;
      sum_d         = '0;
      run_d         = 1'b0;
      pgood_d       = 1'b0;
      ramp_busy_d   = 1'b0;
      low_disable_d = 1'b1;
    end else begin
      case (state_q)
        // Pre-bias average
        SeqPrebias: begin
          if (vout_valid) begin
            sum_d   = sum_next;
            count_d = count_q + CountW'(1);
            if (count_q == '1) begin
              v_pre_d = sum_next[SumW-1:PreBiasLog2];
              state_d = SeqMultiply;
            end
          end
        end

        SeqMultiply: begin
          if (terms_i.valid) begin
            product_low_d = ProductW'(v_pre_q) * ProductW'(terms_i.inv_vin[InvHalfW-1:0]);
            product_high_d = ProductW'(v_pre_q) * ProductW'(terms_i.inv_vin[InvVinW-1:InvHalfW]);
            state_d = SeqLaunch;
          end
        end

        // Preset and start switching
        SeqLaunch: begin
          preset_d = 1'b1;
          preset_duty_d = preset_sat;
          run_d = 1'b1;
          vref_d = {v_pre_q, VrefFracW'(0)};
          target_d = target_code;
          up_d = target_code > v_pre_q;
          inc_d = inc_pick;
          state_d = SeqSoft;
        end

        // Soft-start ramp
        SeqSoft: begin
          count_d = '0;
          sum_d   = '0;
          if (PointW'(vref_o) >= point_q) begin
            low_disable_d = 1'b0;
          end
          if (go_i) begin
            target_d = target_code;
            up_d     = {target_code, VrefFracW'(0)} > vref_q;
          end else if (!event_open_i) begin
            vref_d = vref_next;
            if (reached) begin
              low_disable_d = 1'b0;
              state_d       = SeqSettle;
            end
          end
        end

        // A slow loop lags a fast soft start by the slew over its velocity gain, so
        // power good waits for the output to reach the target. Without the wait the
        // UV check would arm while the output is still below its threshold.
        SeqSettle: begin
          if (go_i) begin
            target_d = target_code;
            up_d     = target_code > target_q;  // the reference stands on target_q
            state_d  = SeqSoft;
          end else if (vout_valid) begin
            sum_d   = sum_next;
            count_d = count_q + CountW'(1);
            if (&count_q) begin
              sum_d = '0;
              if (settled) begin
                pgood_d = 1'b1;
                state_d = SeqRegulate;
              end
            end
          end
        end

        // Regulation and later ramps
        SeqRegulate: begin
          if (go_i) begin
            target_d    = target_code;
            up_d        = {target_code, VrefFracW'(0)} > vref_q;
            inc_d       = inc_pick;
            ramp_busy_d = 1'b1;
          end else if (ramp_busy_q && !event_open_i) begin
            vref_d = vref_next;
            if (reached) begin
              ramp_busy_d = 1'b0;
              ramp_done_d = 1'b1;
            end
          end
        end

        default: ;
      endcase
    end
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= SeqIdle;
      enable_q       <= 1'b0;
      count_q        <= '0;
      sum_q          <= '0;
      v_pre_q        <= '0;
      point_q        <= '0;
      product_low_q  <= '0;
      product_high_q <= '0;
      vref_q         <= '0;
      target_q       <= '0;
      up_q           <= 1'b0;
      inc_q          <= '0;
      step_q         <= '0;
      run_q          <= 1'b0;
      pgood_q        <= 1'b0;
      ramp_busy_q    <= 1'b0;
      ramp_done_q    <= 1'b0;
      low_disable_q  <= 1'b1;
      preset_q       <= 1'b0;
      preset_duty_q  <= '0;
    end else begin
      state_q        <= state_d;
      enable_q       <= enable_i;
      count_q        <= count_d;
      sum_q          <= sum_d;
      v_pre_q        <= v_pre_d;
      point_q        <= PointW'(v_pre_d) + LowSideMargin;
      product_low_q  <= product_low_d;
      product_high_q <= product_high_d;
      vref_q         <= vref_d;
      target_q       <= target_d;
      up_q           <= up_d;
      inc_q          <= inc_d;
      step_q         <= up_d ? VrefFineW'(inc_d) : -VrefFineW'(inc_d);
      run_q          <= run_d;
      pgood_q        <= pgood_d;
      ramp_busy_q    <= ramp_busy_d;
      ramp_done_q    <= ramp_done_d;
      low_disable_q  <= low_disable_d;
      preset_q       <= preset_d;
      preset_duty_q  <= preset_duty_d;
    end
  end

  // Only the reciprocal of Vin is needed here
  logic unused_inputs;
  assign unused_inputs = ^{vout_i.why, vout_i.ts, terms_i.duty_ff, terms_i.slope_up,
                           terms_i.slope_down, terms_i.inv_m1, terms_i.inv_m2, terms_i.inv_esr,
                           terms_i.c_gain, terms_i.inv_c, terms_i.esr_gain, terms_i.inv_tau};

  // OUTPUTS
  assign vref_fine_o = vref_q;
  assign vref_o = vref_q[VrefFineW-1-:VCodeW];
  assign run_o = run_q;
  assign pgood_o = pgood_q;
  assign ramp_busy_o = ramp_busy_q;
  assign ramp_done_o = ramp_done_q;
  assign low_disable_o = low_disable_q;
  assign preset_o = preset_q;
  assign preset_duty_o = preset_duty_q;
  assign ss_active_o = state_q inside {SeqPrebias, SeqMultiply, SeqLaunch, SeqSoft, SeqSettle};

  // ASSERTIONS
  `AG_ASSERT_KNOWN(StateKnown, state_q)
  `AG_ASSERT_KNOWN(VrefKnown, vref_fine_o)
  `AG_ASSERT_KNOWN(RunKnown, run_o)
  `AG_ASSERT(DisableStopsRun, !enable_i |=> !run_o)
  `AG_ASSERT(KillStopsRun, kill_i |=> !run_o)
  `AG_ASSERT_NEVER(PgoodWithoutRun, pgood_o && !run_o)
  `AG_ASSERT_NEVER(PresetWithoutRun, preset_o && !run_o)
  `AG_ASSERT_NEVER(RampWithoutPgood, ramp_busy_o && !pgood_o)
  `AG_ASSERT_NEVER(LowSidesWithoutRun, !low_disable_o && !run_o)
  `AG_ASSERT_NEVER(SoftStartWithPgood, ss_active_o && pgood_o)
  `AG_ASSERT(DoneEndsRamp, ramp_done_o |-> !ramp_busy_o)
  `AG_ASSERT(
      EventHoldsRamp,
      (event_open_i && enable_i && !kill_i && !start && !go_i && (ramp_busy_o || state_q == SeqSoft)) |=> $stable
      (vref_fine_o))
  `AG_COVER(PreBiasStart, preset_o && (v_pre_q != '0))
  `AG_COVER(ColdStart, preset_o && (v_pre_q == '0))
  `AG_COVER(RampRetarget, go_i && ramp_busy_o)
  `AG_COVER(RampPaused, event_open_i && ramp_busy_o)
  `AG_COVER(SettleMissed, state_q == SeqSettle && vout_valid && count_q == '1 && !settled)

endmodule
