// Event state machine of the sequencer, with the record of each event.
module ag_cbs_seq_fsm
  import ag_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic            [     15:0] settle_timeout_i,
    input  logic            [      7:0] settle_count_i,
    input  logic                        kill_i,
    input  phase_mask_t                 oc_cut_i,
    input  tdet_t                       tdet_i,
    input  ts_t                         now_i,
    input  logic            [DeadW-1:0] dead_lh_i,
    input  override_state_t             override_state_i,
    input  cbs_sol_t                    sol_i,
    input  logic                        accept_i,
    input  logic                        interrupt_i,
    input  logic                        beat_ok_i,
    input  logic                        sample_ok_i,
    input  logic                        in_band_i,
    input  logic                        chk_ok_i,
    input  logic                        chk_bad_i,
    input  logic                        second_beat_i,
    input  logic                        false_beat_i,
    input  logic                        refresh_i,
    input  isum_val_t                   i_trip_i,
    input  logic                        headroom_low_i,
    input  duty_t                       band_duty_i,
    input  duty_t                       pre_duty_i,
    input  logic                        fit_ok_i,
    input  logic                        land_i,
    input  isum_val_t                   land_load_i,
    input  isum_val_t                   est_next_i,
    input  isum_val_t                   i_work_next_i,
    input  logic                        excess_i,
    input  override_t                   removal_i,
    input  logic                        removal_fresh_i,     // removal_i has taken a new beat
    input  logic                        track_cut_end_i,
    input  logic                        load_trigger_i,
    input  logic                        resolve_due_i,
    input  logic                        resolve_fits_i,
    input  logic                        result_i,
    input  logic                        result_fresh_i,
    input  logic                        result_trigger_i,
    input  logic                        result_stale_i,
    input  logic                        result_cuts_high_i,
    input  logic                        result_cut_on_i,
    input  logic                        result_cut_off_i,
    input  logic                        result_cut_hold_i,
    input  tick_t                       load_on_i,
    input  tick_t                       load_off_i,
    input  tick_t                       load_hold_i,
    input  logic                        first_short_i,
    input  logic                        early_load_i,
    input  tick_t                       early_first_i,
    input  tick_t                       early_second_i,
    input  tick_t                       early_hold_i,
    input  duty_t                       hold_duty_i,         // duty of every phase in a hold
    output evt_state_e                  state_o,
    output evt_state_e                  state_d_o,
    output logic                        timeout_o,
    output logic                        dir_up_o,
    output isum_val_t                   i_base_o,
    output isum_val_t                   i_base_d_o,
    output isum_val_t                   i_work_d_o,
    output duty_t                       duty_hold_d_o,
    output logic                        pending_o,
    output logic                        provisional_o,
    output logic                        early_loaded_o,
    output logic signed     [TickW+1:0] trim_o,
    output logic                        cut_on_o,
    output logic                        cut_off_o,
    output logic                        cut_hold_o,
    output logic                        req_valid_o,
    output logic                        req_trigger_o,
    output logic                        req_fresh_o,
    output cbs_seg_e                    req_seg_o,
    output ts_t                         req_takeover_o,
    output ts_t                         req_origin_o,
    output override_t                   override_o,
    output logic                        freeze_o,
    output logic                        preset_o,
    output logic                        event_open_o,
    output isum_val_t                   i_work_o,
    output evt_rec_t                    evt_o
);

  `include "ag_assert.svh"

  // CONSTANTS
  localparam int unsigned ElapsedW = 20;  // clocks since the trip, past the longest timeout
  localparam int unsigned CountW = 8;
  localparam int unsigned TakeoverW = 16;
  localparam ts_t TakeoverLead = ts_t'(CbsLatency + OverrideLead);

  // The provisional interval runs until a result of the first request
  // replaces it. It is long enough for the full result, in case the early one
  // is ignored.
  localparam tick_t ProvisionalLen = tick_t'(CbsLatency + 8);
  localparam int unsigned ProvisionalRun = CbsLatency;

  // After a fault that discredits the observed load, the removal waits until
  // the distance count from the fault's own beat has come through the excess
  // pipeline.
  localparam int unsigned WaitW = 3;
  localparam logic [WaitW-1:0] RemoveWait = WaitW'(6);

  typedef logic [ElapsedW-1:0] elapsed_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic signed [TickW+1:0] trim_t;

  // STATE
  evt_state_e                 state_q;
  evt_state_e                 state_d;
  fallback_e                  fallback_q;
  fallback_e                  fallback_d;
  logic                       dir_up_q;
  logic                       dir_up_d;
  ts_t                        trip_ts_q;
  ts_t                        trip_ts_d;
  isum_val_t                  i_base_q;
  isum_val_t                  i_base_d;
  isum_val_t                  i_work_q;
  isum_val_t                  i_work_d;
  isum_val_t                  di_est_q;
  isum_val_t                  di_est_d;
  logic                       second_q;
  logic                       second_d;
  logic                       interrupted_q;
  logic                       interrupted_d;
  logic                       close_after_q;  // the handback is followed by the close
  logic                       close_after_d;
  logic                       pending_q;  // a re-solve waits for the next usable sample
  logic                       pending_d;
  logic                       pending_second_q;  // the waiting re-solve follows a second step
  logic                       pending_second_d;
  logic                       pending_order_q;  // the waiting re-solve follows a change of order
  logic                       pending_order_d;
  logic                       solve_wait_q;  // a fresh solve waits for the next usable sample
  logic                       solve_wait_d;
  logic                       provisional_q;  // the first result replaces a provisional interval
  logic                       provisional_d;
  logic                       early_loaded_q;  // an early result ended the provisional
  logic                       early_loaded_d;
  trim_t                      trim_q;  // clocks of the first interval that the provisional ran
  trim_t                      trim_d;
  ts_t                        origin_q;  // takeover of the event's first solve
  ts_t                        origin_d;
  duty_t                      duty_hold_q;
  duty_t                      duty_hold_d;
  elapsed_t                   elapsed_q;
  elapsed_t                   elapsed_d;
  count_t                     settle_q;
  count_t                     settle_d;
  tick_t                      t_on_q;
  tick_t                      t_off_q;
  tick_t                      t_hold_q;
  logic                       took_q;  // the override has driven the gates
  logic       [TakeoverW-1:0] takeover_q;
  override_t                  override_q;
  override_t                  override_d;
  logic                       cut_on_q;
  logic                       cut_off_q;
  logic                       cut_hold_q;
  logic                       cut_on_d;
  logic                       cut_off_d;
  logic                       cut_hold_d;
  logic       [    WaitW-1:0] wait_q;  // clocks until the removal is loaded
  logic       [    WaitW-1:0] wait_d;

  // EVENT TERMS
  logic                       timeout;
  logic                       take_over;  // a trip taken while a false trip's event winds up
  evt_state_e                 state_now;
  logic                       reenter_ok;
  logic                       track_busy;
  cbs_seg_e                   track_seg;
  logic                       track_first;
  logic                       load_result;
  logic                       req_valid;
  logic                       req_trigger;
  logic                       req_fresh;
  cbs_seg_e                   req_seg;
  ts_t                        req_takeover;
  ts_t                        req_origin;

  assign timeout     = elapsed_q >= elapsed_t'({settle_timeout_i, 3'b000});
  assign track_busy  = override_state_i.busy;
  assign track_seg   = override_state_i.seg;
  assign track_first = override_state_i.first;

  // The event taken over closes with its record in the trip clock, and the
  // new one opens as from idle.
  assign take_over   = accept_i && state_q != EvtIdle;
  assign state_now   = take_over ? EvtIdle : state_q;

  // A second step opens a new solve only in an event that has not fallen back
  assign reenter_ok  = fallback_q == FallbackNone || fallback_q == FallbackSaturated;

  // NEXT STATE
  always_comb begin
    state_d          = state_q;
    fallback_d       = fallback_q;
    dir_up_d         = dir_up_q;
    trip_ts_d        = trip_ts_q;
    i_base_d         = i_base_q;
    i_work_d         = i_work_q;
    di_est_d         = di_est_q;
    second_d         = second_q;
    interrupted_d    = interrupted_q;
    close_after_d    = close_after_q;
    pending_d        = pending_q;
    pending_second_d = pending_second_q;
    pending_order_d  = pending_order_q;
    solve_wait_d     = solve_wait_q;
    provisional_d    = provisional_q;
    early_loaded_d   = early_loaded_q;
    trim_d           = trim_q;
    origin_d         = origin_q;
    duty_hold_d      = duty_hold_q;
    elapsed_d        = elapsed_q + elapsed_t'(elapsed_q != '1);
    settle_d         = settle_q;
    wait_d           = '0;
    override_d       = '0;
    load_result      = 1'b0;
    cut_on_d         = 1'b0;
    cut_off_d        = 1'b0;
    cut_hold_d       = 1'b0;
    req_valid        = 1'b0;
    req_trigger      = 1'b0;
    req_fresh        = 1'b0;
    req_seg          = (state_now == EvtRun) ? track_seg : CbsSegFree;
    req_takeover     = now_i + TakeoverLead;
    req_origin       = origin_q;

    case (state_now)
      EvtIdle: begin
        elapsed_d = elapsed_t'(accept_i);
        if (accept_i) begin
          fallback_d       = FallbackNone;
          dir_up_d         = tdet_i.dir_up;
          trip_ts_d        = tdet_i.trip_ts;
          i_base_d         = tdet_i.i_base;
          i_work_d         = i_trip_i;
          di_est_d         = '0;
          second_d         = 1'b0;
          interrupted_d    = 1'b0;
          close_after_d    = 1'b0;
          pending_d        = 1'b0;
          pending_second_d = 1'b0;
          pending_order_d  = 1'b0;
          solve_wait_d     = 1'b0;
          provisional_d    = 1'b0;
          early_loaded_d   = 1'b0;
          duty_hold_d      = band_duty_i;
          settle_d         = '0;
          state_d          = EvtHandback;
          if (kill_i) begin
            fallback_d    = FallbackProtection;
            interrupted_d = 1'b1;
            state_d       = EvtClose;
          end else if (oc_cut_i != '0) begin
            fallback_d = FallbackProtection;
          end else if (!tdet_i.win_ok) begin
            fallback_d = FallbackVoltInvalid;
          end else if (!tdet_i.isum_ok) begin
            fallback_d = FallbackSumInvalid;
          end else if (headroom_low_i) begin
            fallback_d = FallbackHeadroom;
          end else begin
            di_est_d              = tdet_i.di_cur;
            req_valid             = 1'b1;
            req_fresh             = 1'b1;
            state_d               = EvtSolve;

            // The trip starts the first interval of its side at once: the
            // high sides for a step up, the low sides for a release. The
            // high sides wait for the dead time, so the solve plans from
            // there.
            provisional_d         = 1'b1;
            override_d.load       = 1'b1;
            override_d.high_first = tdet_i.dir_up;
            override_d.t_on       = tdet_i.dir_up ? ProvisionalLen : '0;
            override_d.t_off      = tdet_i.dir_up ? '0 : ProvisionalLen;
            if (tdet_i.dir_up) begin
              req_takeover = now_i + ts_t'(OverrideLead) + ts_t'(dead_lh_i);
              trim_d       = trim_t'(ProvisionalRun) - trim_t'(dead_lh_i);
            end else begin
              req_takeover = now_i + ts_t'(OverrideLead);
              trim_d       = trim_t'(ProvisionalRun);
            end
            req_origin = req_takeover;
            origin_d   = req_takeover;
          end
        end
      end

      EvtSolve, EvtRun: begin
        if (interrupt_i) begin
          if (fallback_q == FallbackNone) fallback_d = FallbackProtection;
          interrupted_d    = 1'b1;
          override_d.abort = 1'b1;
          state_d          = EvtClose;
        end else if (timeout) begin
          if (fallback_q == FallbackNone) fallback_d = FallbackNotSettled;
          override_d.abort = 1'b1;
          close_after_d    = 1'b1;
          state_d          = EvtHandback;
        end else if (oc_cut_i != '0 || (chk_bad_i && !fit_ok_i)) begin
          if (fallback_q == FallbackNone) begin
            fallback_d = (oc_cut_i != '0) ? FallbackProtection : FallbackPlausibility;
          end
          override_d = removal_i;
          state_d    = excess_i ? EvtRemove : EvtHandback;
        end else if (false_beat_i) begin
          // A false trip saw no load change, so the working load goes back to
          // the load before the event and the event closes after the handback.
          if (fallback_q == FallbackNone) fallback_d = FallbackFalseTrip;
          i_work_d         = i_base_q;
          close_after_d    = 1'b1;
          override_d.abort = 1'b1;
          wait_d           = RemoveWait;
          state_d          = EvtRemove;
        end else begin
          // A plausibility fault with a fit to keep lands the override on the
          // fit's load, because a removal alone would hand back with the
          // charge the override added still on the output.
          if (land_i && fallback_q == FallbackNone) fallback_d = FallbackPlausibility;

          // new estimates
          i_work_d = land_i ? land_load_i : i_work_next_i;
          if (second_beat_i) begin
            di_est_d         = tdet_i.di_second;
            second_d         = 1'b1;
            pending_d        = 1'b1;
            pending_second_d = 1'b1;
          end else if (chk_ok_i || refresh_i || land_i) begin
            di_est_d = est_next_i;
            if (load_trigger_i || land_i) pending_d = 1'b1;
          end

          // an interval cut at its maximum ended
          if (track_cut_end_i) begin
            pending_d = 1'b1;
          end

          // results
          if (state_q == EvtSolve) begin
            if (result_i && result_fresh_i) begin
              if (sol_i.radicand_neg) begin
                if (fallback_q == FallbackNone) fallback_d = FallbackRadicand;
                override_d = removal_i;
                state_d    = excess_i ? EvtRemove : EvtHandback;
              end else begin
                load_result = 1'b1;
                state_d     = EvtRun;

                // A first interval that the provisional has already covered,
                // or one of the other side, is re-solved from the next sample.
                if (provisional_q && (first_short_i || sol_i.high_first != dir_up_q)) begin
                  pending_d = 1'b1;
                end
                if (provisional_q && sol_i.high_first != dir_up_q) pending_order_d = 1'b1;
              end
              provisional_d = 1'b0;
            end else if (early_load_i) begin
              override_d.load       = 1'b1;
              override_d.high_first = dir_up_q;
              override_d.hold_duty  = hold_duty_i;
              override_d.t_hold     = early_hold_i;
              if (dir_up_q) begin
                override_d.t_on  = early_first_i;
                override_d.t_off = early_second_i;
              end else begin
                override_d.t_off = early_first_i;
                override_d.t_on  = early_second_i;
              end
              early_loaded_d = 1'b1;
            end
          end else if (result_i && result_stale_i) begin
            if (result_trigger_i) pending_d = 1'b1;
          end else if (result_i && sol_i.radicand_neg) begin
            if (fallback_q == FallbackNone) fallback_d = FallbackRadicand;
            override_d = removal_i;
            state_d    = excess_i ? EvtRemove : EvtHandback;
          end else if (result_i && !result_cuts_high_i) begin
            load_result = 1'b1;
          end

          if (load_result) begin
            override_d.load       = 1'b1;
            override_d.high_first = sol_i.high_first;
            override_d.t_on       = load_on_i;
            override_d.t_hold     = load_hold_i;
            override_d.hold_duty  = hold_duty_i;
            override_d.t_off      = load_off_i;
            cut_on_d              = result_cut_on_i;
            cut_off_d             = result_cut_off_i;
            cut_hold_d            = result_cut_hold_i;
            if (sol_i.cut && fallback_d == FallbackNone) fallback_d = FallbackSaturated;
          end

          // End of the override. A second step or a change of order that is
          // still waiting for its re-solve opens a fresh solve, any other
          // waiting trigger is dropped.
          if (state_q == EvtRun && state_d == EvtRun && !track_busy && !override_q.load) begin
            if ((pending_second_d || pending_order_d) && reenter_ok) begin
              duty_hold_d  = pre_duty_i;
              solve_wait_d = 1'b1;
              state_d      = EvtSolve;
            end else begin
              state_d = EvtHandback;
            end
            pending_d        = 1'b0;
            pending_second_d = 1'b0;
            pending_order_d  = 1'b0;
          end

          // re-solve from this sample
          if (state_q == EvtRun && state_d == EvtRun && sample_ok_i && resolve_due_i
              && resolve_fits_i) begin
            req_valid        = 1'b1;
            req_trigger      = !track_first || pending_q || load_trigger_i || second_beat_i;
            pending_d        = 1'b0;
            pending_second_d = 1'b0;
            pending_order_d  = 1'b0;
          end

          // fresh solve after a second step
          if (solve_wait_d && state_d == EvtSolve && sample_ok_i) begin
            req_valid    = 1'b1;
            req_fresh    = 1'b1;
            req_seg      = CbsSegFree;
            req_origin   = req_takeover;
            origin_d     = req_takeover;
            solve_wait_d = 1'b0;
          end
        end
      end

      EvtRemove: begin
        if (interrupt_i) begin
          if (fallback_q == FallbackNone) fallback_d = FallbackProtection;
          interrupted_d    = 1'b1;
          override_d.abort = 1'b1;
          state_d          = EvtClose;
        end else if (wait_q != '0) begin
          wait_d           = wait_q - 1'b1;
          override_d.abort = 1'b1;
          if (timeout) begin
            close_after_d = 1'b1;
            wait_d        = '0;
            state_d       = EvtHandback;
          end else if (wait_q == WaitW'(1)) begin
            override_d = removal_i;
            if (!excess_i) state_d = EvtHandback;
          end
        end else begin
          if (second_beat_i) begin
            i_work_d = i_work_next_i;
            second_d = 1'b1;
          end

          // The removal is corrected from the distance of every beat that
          // comes through while it runs, until the timeout. After a
          // plausibility fault the observer is in doubt, and it is not.
          if (!track_busy && !override_q.load) begin
            state_d = EvtHandback;
          end else if (removal_fresh_i && !timeout && fallback_q != FallbackPlausibility) begin
            override_d = removal_i;
            if (!excess_i) state_d = EvtHandback;
          end
        end
      end

      EvtHandback: begin
        if (interrupt_i) begin
          if (fallback_q == FallbackNone) fallback_d = FallbackProtection;
          interrupted_d = 1'b1;
          state_d       = EvtClose;
        end else begin
          state_d = close_after_q ? EvtClose : EvtSettle;
        end
      end

      EvtSettle: begin
        if (beat_ok_i) begin
          settle_d = in_band_i ? settle_q + count_t'(settle_q != '1) : '0;
        end
        if (interrupt_i) begin
          if (fallback_q == FallbackNone) fallback_d = FallbackProtection;
          interrupted_d = 1'b1;
          state_d       = EvtClose;
        end else if (second_beat_i) begin
          i_work_d = i_work_next_i;
          second_d = 1'b1;
          if (reenter_ok) begin
            di_est_d     = tdet_i.di_second;
            duty_hold_d  = pre_duty_i;
            settle_d     = '0;
            solve_wait_d = !sample_ok_i;
            req_valid    = sample_ok_i;
            req_fresh    = 1'b1;
            req_origin   = req_takeover;
            origin_d     = req_takeover;
            state_d      = EvtSolve;
          end
        end
        if (state_d == EvtSettle && !interrupt_i) begin
          if (settle_d >= settle_count_i) begin
            state_d = EvtClose;
          end else if (timeout) begin
            if (fallback_q == FallbackNone) fallback_d = FallbackNotSettled;
            state_d = EvtClose;
          end
        end
      end

      default: begin
        state_d = EvtIdle;
      end
    endcase

    if (state_d != EvtSolve) begin
      provisional_d  = 1'b0;
      early_loaded_d = 1'b0;
    end

    // what the event taken over still runs ends, unless the trip loads
    if (take_over && !override_d.load) begin
      override_d.abort = 1'b1;
    end
  end

  // RECORD COUNTERS
  // The record counts what the DPWM reports, so the figures hold whatever the
  // sequencer asked for. In the clock after a trip beat the DPWM still runs
  // what came before the trip's own command, which after a take-over is the
  // false trip's removal, so the counts start a clock later.
  logic record_open;
  logic override_low;
  logic accepted_q;

  assign record_open  = state_q != EvtIdle && !accepted_q;
  assign override_low = override_state_i.busy && !override_state_i.high && !override_state_i.hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= 1'b0;
    end else begin
      accepted_q <= accept_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t_on_q     <= '0;
      t_off_q    <= '0;
      t_hold_q   <= '0;
      took_q     <= 1'b0;
      takeover_q <= '0;
    end else if (accept_i) begin
      t_on_q     <= '0;
      t_off_q    <= '0;
      t_hold_q   <= '0;
      took_q     <= 1'b0;
      takeover_q <= '0;
    end else if (record_open) begin
      t_on_q <= sat_math#(TickW)::add_unsigned(
          t_on_q, tick_t'(override_state_i.busy && override_state_i.high)
      );
      t_off_q <= sat_math#(TickW)::add_unsigned(t_off_q, tick_t'(override_low));
      t_hold_q <= sat_math#(TickW)::add_unsigned(
          t_hold_q, tick_t'(override_state_i.busy && override_state_i.hold)
      );
      if (override_state_i.busy && !took_q) begin
        took_q     <= 1'b1;
        takeover_q <= TakeoverW'(now_i + ts_t'(1) - trip_ts_q);
      end
    end
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= EvtIdle;
      fallback_q       <= FallbackNone;
      dir_up_q         <= 1'b0;
      trip_ts_q        <= '0;
      i_base_q         <= '0;
      i_work_q         <= '0;
      di_est_q         <= '0;
      second_q         <= 1'b0;
      interrupted_q    <= 1'b0;
      close_after_q    <= 1'b0;
      pending_q        <= 1'b0;
      pending_second_q <= 1'b0;
      pending_order_q  <= 1'b0;
      solve_wait_q     <= 1'b0;
      provisional_q    <= 1'b0;
      early_loaded_q   <= 1'b0;
      trim_q           <= '0;
      origin_q         <= '0;
      duty_hold_q      <= '0;
      elapsed_q        <= '0;
      settle_q         <= '0;
      wait_q           <= '0;
      override_q       <= '0;
      cut_on_q         <= 1'b0;
      cut_off_q        <= 1'b0;
      cut_hold_q       <= 1'b0;
    end else begin
      state_q          <= state_d;
      fallback_q       <= fallback_d;
      dir_up_q         <= dir_up_d;
      trip_ts_q        <= trip_ts_d;
      i_base_q         <= i_base_d;
      i_work_q         <= i_work_d;
      di_est_q         <= di_est_d;
      second_q         <= second_d;
      interrupted_q    <= interrupted_d;
      close_after_q    <= close_after_d;
      pending_q        <= pending_d;
      pending_second_q <= pending_second_d;
      pending_order_q  <= pending_order_d;
      solve_wait_q     <= solve_wait_d;
      provisional_q    <= provisional_d;
      early_loaded_q   <= early_loaded_d;
      trim_q           <= trim_d;
      origin_q         <= origin_d;
      duty_hold_q      <= duty_hold_d;
      elapsed_q        <= elapsed_d;
      settle_q         <= settle_d;
      wait_q           <= wait_d;
      override_q       <= override_d;
      cut_on_q         <= cut_on_d;
      cut_off_q        <= cut_off_d;
      cut_hold_q       <= cut_hold_d;
    end
  end

  // OUTPUTS
  assign state_o = state_q;
  assign state_d_o = state_d;
  assign timeout_o = timeout;
  assign dir_up_o = dir_up_q;
  assign i_base_o = i_base_q;
  assign i_base_d_o = i_base_d;
  assign i_work_d_o = i_work_d;
  assign duty_hold_d_o = duty_hold_d;
  assign pending_o = pending_q;
  assign provisional_o = provisional_q;
  assign early_loaded_o = early_loaded_q;
  assign trim_o = trim_q;
  assign cut_on_o = cut_on_q;
  assign cut_off_o = cut_off_q;
  assign cut_hold_o = cut_hold_q;
  assign req_valid_o = req_valid;
  assign req_trigger_o = req_trigger;
  assign req_fresh_o = req_fresh;
  assign req_seg_o = req_seg;
  assign req_takeover_o = req_takeover;
  assign req_origin_o = req_origin;

  assign override_o = override_q;
  assign freeze_o = accept_i || state_q == EvtSolve || state_q == EvtRun || state_q == EvtRemove;
  assign preset_o = state_q == EvtHandback && !take_over;
  assign event_open_o = state_q != EvtIdle;
  assign i_work_o = i_work_q;

  always_comb begin
    evt_o             = '0;
    evt_o.valid       = state_q == EvtClose || take_over;
    evt_o.dir_up      = dir_up_q;
    evt_o.fallback    = fallback_q;
    evt_o.di_est      = di_est_q;
    evt_o.t_on        = t_on_q;
    evt_o.t_off       = t_off_q;
    evt_o.t_hold      = t_hold_q;
    evt_o.trip_ts     = trip_ts_q;
    evt_o.takeover    = takeover_q;
    evt_o.second      = second_q;
    evt_o.interrupted = interrupted_q;
  end

  // Detector and result fields that other parts of the sequencer read
  logic unused_fields;
  assign unused_fields = ^{tdet_i.beat, tdet_i.ok, tdet_i.ts, tdet_i.dev, tdet_i.slope,
                           tdet_i.isum, tdet_i.i_load, tdet_i.trip, tdet_i.chk, tdet_i.di_cap,
                           tdet_i.plaus_fault, tdet_i.second, tdet_i.false_trip, tdet_i.code,
                           sol_i.valid, sol_i.t_on, sol_i.t_hold, sol_i.t_off, sol_i.hold_duty, sol_i.limited,
                           sol_i.headroom_low, sol_i.takeover, override_state_i.release_edge,
                           override_state_i.last, override_state_i.remain};

  // CHECKS
  `AG_ASSERT(OpenMatchesState, event_open_o == (state_q != EvtIdle))
  `AG_ASSERT(RecordInsideEvent, evt_o.valid |-> event_open_o)
  `AG_ASSERT(RecordClosesEvent, evt_o.valid && !accept_i |=> !event_open_o)
  `AG_ASSERT(TakeOverOpens, take_over |=> event_open_o && elapsed_q == elapsed_t'(1))
  `AG_ASSERT(CloseHasRecord, $fell(event_open_o) |-> $past(evt_o.valid))
  `AG_ASSERT(OpenFromTrip, $rose(event_open_o) |-> $past(accept_i))
  `AG_ASSERT(LoadInsideEvent,
             override_o.load |-> state_q == EvtSolve || state_q == EvtRun || state_q == EvtRemove)
  `AG_ASSERT_NEVER(LoadAndAbort, override_o.load && override_o.abort)
  `AG_ASSERT(PresetAtHandback, preset_o |-> state_q == EvtHandback && !freeze_o)
  `AG_ASSERT(TakeoverAsPlanned,
             load_result && !provisional_q |-> sol_i.takeover == now_i + ts_t'(OverrideLead))
  `AG_ASSERT(
      ProvisionalTakeover,
      load_result && provisional_q |-> sol_i.takeover - (now_i - ts_t'(CbsLatency)) == ts_t'(OverrideLead + ProvisionalRun) - ts_t'(trim_q))
  `AG_ASSERT(ProvisionalFollowsTrip,
             override_d.load && accept_i |-> override_d.high_first == tdet_i.dir_up)
  `AG_ASSERT(
      RemovalAfterFallback,
      state_q != EvtRemove && state_d == EvtRemove |-> (override_d.load || override_d.abort) && fallback_d != FallbackNone)
  `AG_ASSERT(
      FalseTripWorksNoLoad,
      state_q != EvtRemove && state_d == EvtRemove && fallback_q == FallbackNone && fallback_d == FallbackFalseTrip |-> i_work_d == i_base_q)
  `AG_ASSERT_NEVER(LoadWhileWaiting,
                   state_q == EvtRemove && wait_q > WaitW'(1) && override_d.load && !take_over)
  `AG_ASSERT(
      RemovalOneSide,
      override_d.load && state_d == EvtRemove |-> (override_d.t_on == '0) == dir_up_q && override_d.t_hold == '0 && override_d.high_first != dir_up_q)
  `AG_ASSERT(NoOverrideOutsideEvent, override_state_i.busy |-> event_open_o)
  `AG_ASSERT(IdleBeforeOwnCommand, accepted_q && !$past(take_over) |-> !override_state_i.busy)
  `AG_ASSERT(FallbackStays, event_open_o && $past(event_open_o && !accept_i) && $past(fallback_q)
                            != FallbackNone |-> fallback_q == $past(fallback_q))
  `AG_ASSERT_KNOWN(StateKnown, state_q)
  `AG_ASSERT_KNOWN(OutputsKnown, {override_o, freeze_o, preset_o, event_open_o, evt_o.valid})
  `AG_COVER(CoverTimeout, state_q == EvtSettle && timeout)
  `AG_COVER(CoverProvisionalUp, override_d.load && accept_i && tdet_i.dir_up)
  `AG_COVER(CoverProvisionalDown, override_d.load && accept_i && !tdet_i.dir_up)
  `AG_COVER(CoverProvisionalCovered, load_result && provisional_q && first_short_i)
  `AG_COVER(CoverRemoval, state_q != EvtRemove && state_d == EvtRemove)
  `AG_COVER(CoverFalseTrip, state_q != EvtRemove && state_d == EvtRemove && false_beat_i)
  `AG_COVER(CoverRemovalCorrected, state_q == EvtRemove && wait_q == '0 && override_d.load)
  `AG_COVER(CoverReenterAfterOrder, state_q == EvtRun && state_d == EvtSolve && pending_order_q)
  `AG_COVER(CoverWaitedRemoval, state_q == EvtRemove && wait_q == WaitW'(1) && override_d.load)
  `AG_COVER(CoverReenterFromSettle, state_q == EvtSettle && state_d == EvtSolve)
  `AG_COVER(CoverReenterFromRun, state_q == EvtRun && state_d == EvtSolve)
  `AG_COVER(CoverTakeOverWait, take_over && state_q == EvtRemove && wait_q != '0)
  `AG_COVER(CoverTakeOverBusy, accepted_q && override_state_i.busy)

endmodule
