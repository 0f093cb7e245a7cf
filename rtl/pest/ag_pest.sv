// Parameter estimator: effective L and C from each clean event's recovery.
module ag_pest
  import ag_pkg::*;
  import ag_pest_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  cfg_pest_t       cfg_i,
    input  cfg_plant_t      cfg_plant_i,
    input  mode_e           mode_i,
    input  logic            commit_i,
    input  logic            reset_i,
    input  tdet_t           tdet_i,
    input  plant_terms_t    terms_i,
    input  phase_cnt_t      n_active_i,
    input  logic            event_open_i,
    input  override_state_t override_state_i,
    input  evt_rec_t        evt_i,
    output plant_eff_t      eff_o,
    output pest_status_t    status_o
);

  `include "ag_assert.svh"

  localparam int unsigned CountW = 16;

  // MEASUREMENTS
  pest_meas_t meas;

  ag_pest_measure u_measure (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .event_open_i    (event_open_i),
      .override_state_i(override_state_i),
      .tdet_i          (tdet_i),
      .meas_o          (meas)
  );

  // COMMITTED VALUES
  plant_eff_t        committed;
  logic              plant_changed;
  logic       [15:0] l_last_q;
  logic       [15:0] c_last_q;
  logic              reload;

  assign committed.l_nh = eff_t'(cfg_plant_i.l_nh) << EffFracW;
  assign committed.c_uf = eff_t'(cfg_plant_i.c_uf) << EffFracW;

  // The committed values change only at a commit, so a difference to the
  // previous clock is a commit that changed them.
  assign plant_changed = cfg_plant_i.l_nh != l_last_q || cfg_plant_i.c_uf != c_last_q;
  assign reload = reset_i || (commit_i && plant_changed);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l_last_q <= '0;
      c_last_q <= '0;
    end else begin
      l_last_q <= cfg_plant_i.l_nh;
      c_last_q <= cfg_plant_i.c_uf;
    end
  end

  // EVENT SELECTION
  // A reload while an event is open discards that event's update, so the
  // committed values hold after it.
  logic reload_in_event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reload_in_event_q <= 1'b0;
    end else if (!event_open_i) begin
      reload_in_event_q <= 1'b0;
    end else if (reload) begin
      reload_in_event_q <= 1'b1;
    end
  end

  logic clean;
  logic usable;
  logic adaptive;
  logic update_busy;
  logic update_done;
  logic update_used;
  logic start;

  assign adaptive = mode_i == ModeTobAdaptive;

  assign clean = evt_i.fallback == FallbackNone && !evt_i.second && !evt_i.interrupted;
  assign usable = clean && meas.side && meas.first_len >= FirstLenW'(FirstLenMin) &&
      meas.ramp_count >= RampCountW'(2) && meas.ramp_rise > 0;
  assign start = evt_i.valid && adaptive && usable && !update_busy && !reload && !reload_in_event_q;

  // ESTIMATE
  plant_eff_t estimate_q;
  eff_t       l_new;
  eff_t       c_new;

  ag_pest_update u_update (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (start),
      .cancel_i  (reload),
      .meas_i    (meas),
      .n_active_i(n_active_i),
      .terms_i   (terms_i),
      .cfg_i     (cfg_i),
      .l_i       (estimate_q.l_nh),
      .c_i       (estimate_q.c_uf),
      .busy_o    (update_busy),
      .done_o    (update_done),
      .used_o    (update_used),
      .l_o       (l_new),
      .c_o       (c_new)
  );

  // The first clock after reset loads the committed values, which are
  // already the register file's reset values.
  logic loaded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q   <= 1'b0;
      estimate_q <= '0;
    end else begin
      loaded_q <= 1'b1;
      if (reload || !loaded_q) begin
        estimate_q <= committed;
      end else if (update_used) begin
        estimate_q.l_nh <= l_new;
        estimate_q.c_uf <= c_new;
      end
    end
  end

  // COUNTS
  logic [CountW-1:0] used_q;
  logic [CountW-1:0] ignored_q;
  logic              count_used;
  logic              count_ignored;

  assign count_used = update_used && !reload;
  assign count_ignored = (evt_i.valid && adaptive && !start) ||
      (update_done && !update_used) || (reload && update_busy);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q    <= '0;
      ignored_q <= '0;
    end else begin
      if (count_used && used_q != '1) begin
        used_q <= used_q + 1'b1;
      end
      if (count_ignored && ignored_q != '1) begin
        ignored_q <= ignored_q + 1'b1;
      end
    end
  end

  // OUTPUT
  // The value seen by the plant terms is frozen while an event is open, so
  // that the solver's terms never change under an override.
  plant_eff_t live;
  plant_eff_t held_q;

  assign live = adaptive && loaded_q ? estimate_q : committed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else if (!event_open_i) begin
      held_q <= live;
    end
  end

  assign eff_o            = event_open_i ? held_q : live;
  assign status_o.eff     = eff_o;
  assign status_o.used    = used_q;
  assign status_o.ignored = ignored_q;

  // Record fields the estimator does not read
  logic unused_inputs;
  assign unused_inputs = ^{cfg_plant_i.esr_uohm, cfg_plant_i.vin_mv, evt_i.dir_up, evt_i.di_est,
                           evt_i.t_on, evt_i.t_off, evt_i.t_hold, evt_i.trip_ts, evt_i.takeover};

  // CHECKS
  `AG_ASSERT(EffFrozenInEvent, event_open_i |-> $stable(eff_o))
  `AG_ASSERT_NEVER(CountBoth, count_used && count_ignored && !evt_i.valid)
  `AG_ASSERT_KNOWN(EffKnown, eff_o)
  `AG_ASSERT_KNOWN(StatusKnown, status_o)
  `AG_COVER(EventUsed, count_used)
  `AG_COVER(EventIgnored, count_ignored)
  `AG_COVER(ReloadInEvent, reload && event_open_i)

endmodule
