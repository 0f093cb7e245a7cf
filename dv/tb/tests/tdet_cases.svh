localparam real TdetEdgeNs = 100.0;
localparam real TdetTobStep = 60.0;
localparam int TdetEventWaitUs = 300;

task automatic tdet_read_events(output int total);
  int unsigned count;
  ag_reg_read(ag_reg("EVT_COUNT"), count);
  total = count[15:0];
endtask

// LINEAR: a step trips the detector (a capture armed on the trip completes),
// and no event opens or is logged.
task automatic test_tdet_linear();
  tb_op_t op;
  longint pgood_clocks;
  real base;
  int events;
  int unsigned status;
  int unsigned irq;
  bit tripped;
  bit opened;

  tb_watchdog(1_500_000);
  op = tb_op_default();
  tb_start(op, 20_000, pgood_clocks);
  tb_wait_us(40.0);
  base = tb_op_load(op);
  opened = 1'b0;

  for (int direction = 0; direction < 2; direction++) begin
    tdet_capture_arm();
    tb_wait_us(2.0);
    tdet_capture_poll(tripped);
    tb_check(!tripped, "trip before the step");
    tb_load(direction == 0 ? base + 50.0 : base, TdetEdgeNs);
    for (int i = 0; i < 40; i++) begin
      tb_wait_us(0.5);
      ag_reg_read(ag_reg("STATUS"), status);
      opened |= status[7];
    end
    tdet_capture_poll(tripped);
    $display("LINEAR step %s of 50 A: detector trip %0s", direction == 0 ? "up" : "down",
             tripped ? "seen" : "not seen");
    tb_check(tripped, $sformatf("no detector trip on the step %s", direction == 0 ? "up" : "down"));
    tb_wait_us(100.0);
  end

  tdet_read_events(events);
  ag_reg_read(ag_reg("IRQ_STATUS"), irq);
  $display("LINEAR: EVT_COUNT.TOTAL %0d, IRQ_STATUS 0x%02h, EVENT_OPEN seen %b", events, irq,
           opened);
  tb_check(events == 0, "event logged in LINEAR");
  tb_check(!irq[4], "IRQ_STATUS.EVENT set in LINEAR");
  tb_check(!opened, "STATUS.EVENT_OPEN set in LINEAR");
  tb_expect_no_fault("LINEAR steps");
endtask

// LINEAR_SHED: two phases at 10 A step to 60 A, which they carry below the OC
// limit. The trip adds every enabled phase at its next carrier start, long
// before the add dwell of the phase manager would add a single one. A trip
// while the phases shed at light load is an error, since the load is steady.
task automatic test_tdet_shed();
  localparam real StepAmps = 60.0;
  tb_op_t op;
  int adds;
  int sheds;
  int events;
  int unsigned status;
  longint step_at;
  longint all_at;
  bit tripped;

  tb_watchdog(1_500_000);
  op = tb_op_default();
  op.load_share = 2.0 / (RatedPhaseAmps * op.phases);
  adds = 0;
  sheds = 0;
  shed_start(op, 16, 16);
  ag_phases_min(2);
  ag_commit();
  tb_wait_us(20.0);
  ag_reg_write(ag_reg("CAP_CTRL"), 0);
  ag_reg_write(ag_reg("CAP_COUNT"), (8 << 16) | 24);
  ag_reg_write(ag_reg("CAP_CMD"), 1);
  shed_follow(1000.0, 4, 16, 16, adds, sheds, 2);
  tb_load(10.0, 20_000.0);
  shed_follow(80.0, 4, 16, 16, adds, sheds);
  tb_check(watch_count_live() == 2, $sformatf("%0d phases at 10 A, expected 2", watch_count_live()));
  ag_reg_read(ag_reg("CAP_STATUS"), status);
  if (status[1]) begin
    tb_fail("detector trip while shedding at light load");
    tdet_capture_dump(0, 32);
  end

  tdet_capture_arm();
  step_at = watch_now;
  all_at = -1;
  tb_load(StepAmps, TdetEdgeNs);
  for (int i = 0; i < 16 * watch_period && all_at < 0; i++) begin
    @(posedge clk);
    if (watch_count_live() == NumPhases) all_at = watch_now;
  end
  tdet_capture_poll(tripped);
  tb_wait_us(100.0);
  tdet_read_events(events);
  ag_reg_read(ag_reg("STATUS"), status);
  $display("LINEAR_SHED step 10 -> %0.0f A on two phases: trip %0s, all %0d phases after %0d clocks (bound %0d), EVT_COUNT.TOTAL %0d, STATUS.N_ACTIVE %0d",
           StepAmps, tripped ? "seen" : "not seen", NumPhases, all_at < 0 ? -1 : all_at - step_at,
           2 * watch_period + WatchMargin, events, status[11:8]);
  tb_check(tripped, "no detector trip");
  tb_check(all_at >= 0 && all_at - step_at <= 2 * watch_period + WatchMargin,
           "every enabled phase not added within two periods of the step");
  tb_check(events == 0, "event logged in LINEAR_SHED");
  tb_check(!status[7], "event open in LINEAR_SHED");
  tb_expect_no_fault("LINEAR_SHED step");
endtask

// DETECTOR MODEL ON A CAPTURE
int shadow_c_uf = 1000;  // PLANT_C as programmed

import "DPI-C" function void tm_init();
import "DPI-C" function void tm_config(
  input int th_high,
  input int th_low,
  input int slope_min,
  input int band,
  input int count,
  input int window,
  input int plaus_rel,
  input int plaus_abs,
  input int second_step,
  input int second_count
);
import "DPI-C" function void tm_plant(input real c_uf, input real esr_uohm);
import "DPI-C" function void tm_beat(
  input int run,
  input int ok,
  input int code,
  input int ts,
  input int vref,
  input int isum,
  input int isum_ok,
  input int event_open,
  input int i_work,
  output int dev,
  output int slope,
  output int win_ok,
  output int i_load,
  output int trip,
  output int dir_up,
  output int trip_ts,
  output int i_base,
  output int di_cur,
  output int chk,
  output int di_cap,
  output int plaus_fault,
  output int plaus_margin,
  output int plaus_held,
  output int second,
  output int di_second,
  output real slope_exact
);

localparam int TdetCapPre = 64;
localparam int TdetCapPost = 64;
localparam real TdetDiCurTol = 4.0;  // current LSB, as the unit bench derives it
// The replay starts from the first captured beat, so its observer and fit can
// differ from the block's by a few LSB; the capture holds no working load
// current either, so the second-step hold of the fault is not replayed.
localparam real TdetPlausTol = 14.0;

typedef struct {
  bit  tripped;
  int  trip_entry;
  int  trip_ts;
  real di_cur;
  bit  chk;
  bit  plaus_fault;
  real margin;
} tdet_replay_t;

// Runs the captured beats through the detector model with the reset settings
// and the programmed plant, so that the expected plausibility verdict comes
// from the very samples the block saw.
task automatic tdet_replay(input int entries, output tdet_replay_t result);
  int unsigned vref;
  result.tripped = 1'b0;
  result.trip_entry = -1;
  result.chk = 1'b0;
  result.plaus_fault = 1'b0;
  ag_reg_read(ag_reg("VREF_NOW"), vref);
  tm_init();
  tm_config(tm_reset("TDET_THRESH.HIGH"), tm_reset("TDET_THRESH.LOW"), tm_reset("TDET_SLOPE.MIN"),
            tm_reset("TDET_RELEASE.BAND"), tm_reset("TDET_RELEASE.COUNT"),
            tm_reset("TDET_RELEASE.WINDOW"), tm_reset("TDET_PLAUS.REL"), tm_reset("TDET_PLAUS.ABS"),
            tm_reset("TDET_SECOND.STEP"), tm_reset("TDET_SECOND.COUNT"));
  tm_plant(real'(shadow_c_uf), 300.0);
  ag_reg_write(ag_reg("CAP_INDEX"), 0);
  for (int i = 0; i < entries; i++) begin
    int unsigned low;
    int unsigned high;
    int dev, slope, win_ok, i_load, trip, dir_up, trip_ts, i_base, di_cur, chk, di_cap;
    int plaus, margin, held, second, di_second;
    real slope_exact;
    ag_reg_read(ag_reg("CAP_DATA_LO"), low);
    ag_reg_read(ag_reg("CAP_DATA_HI"), high);
    tm_beat(1, int'(low[12]), int'(low[11:0]), int'(high[31:16]), int'(vref[11:0]),
            tb_sext(low[27:13], ISumW), int'(low[28]), 0, 0, dev, slope, win_ok,
            i_load, trip, dir_up, trip_ts, i_base, di_cur, chk, di_cap, plaus, margin, held,
            second, di_second, slope_exact);
    if (i >= TdetCapPre - 8 && i < TdetCapPre + 2)
      $display("  entry %0d: ts %0d code %0d ok %0d dev %0d slope %0d win %0d isum %0d ok %0d i_load %0d%s",
               i, high[31:16], low[11:0], low[12], dev, slope, win_ok, tb_sext(low[27:13], ISumW),
               low[28], i_load, trip ? " trip" : "");
    if (trip && !result.tripped) begin
      result.tripped = 1'b1;
      result.trip_entry = i;
      result.trip_ts = trip_ts;
      result.di_cur = di_cur;
    end
    if (chk && result.tripped && !result.chk) begin
      result.chk = 1'b1;
      result.plaus_fault = plaus[0];
      result.margin = margin;
      $display("  model on the capture: trip at entry %0d, di_cur %0.1f A, chk at entry %0d, di_cap %0.1f A, plaus_fault %0d (margin %0d LSB)",
               result.trip_entry, result.di_cur * AmpsPerLsb, i, di_cap * AmpsPerLsb, plaus,
               margin);
    end
  end
endtask

// TOB with the plant's capacitance at c_uf against 1000 uF programmed. Each
// step is captured around the trip, and the capture is run through the
// detector model, whose verdict decides whether FallbackPlausibility must be
// logged. Far off, at least one of the two steps must show it, and with
// up_faults or down_faults that step itself must.
task automatic test_tdet_tob_plaus(input real c_uf, input real step_a = TdetTobStep,
                                   input bit up_faults = 1'b0, input bit down_faults = 1'b0);
  tb_op_t op;
  longint pgood_clocks;
  real base;
  bit far;
  int plaus_logged;

  tb_watchdog(2_500_000);
  op = tb_op_default();
  far = c_uf > 1500.0 || c_uf < 670.0;
  shadow_c_uf = op.c_uf;
  plaus_logged = 0;
  tb_start(op, tb_soft_slew(op), pgood_clocks);
  tb_plant_output(c_uf, op.esr_uohm / 1000.0);
  tb_wait_us(100.0);
  ag_mode(TOB);
  ag_commit();
  tb_wait_us(20.0);
  base = tb_op_load(op);

  for (int direction = 0; direction < 2; direction++) begin
    int events_before;
    int events_after;
    int unsigned info;
    int unsigned di;
    int unsigned cap;
    int unsigned takeover;
    int fallback;
    real di_amps;
    longint waited;
    tdet_replay_t replay;

    ag_reg_write(ag_reg("CAP_CTRL"), 0);
    ag_reg_write(ag_reg("CAP_COUNT"), (TdetCapPost << 16) | TdetCapPre);
    ag_reg_write(ag_reg("CAP_CMD"), 1);
    tb_wait_us(2.0);
    tdet_read_events(events_before);
    tb_load(direction == 0 ? base + step_a : base, TdetEdgeNs);
    events_after = events_before;
    waited = 0;
    while (events_after == events_before && waited < longint'(TdetEventWaitUs * ClockMhz)) begin
      tb_wait_clocks(256);
      waited += 256;
      tdet_read_events(events_after);
    end
    if (events_after == events_before) begin
      tb_fail($sformatf("no event logged %0d us after the step %s", TdetEventWaitUs,
                        direction == 0 ? "up" : "down"));
      continue;
    end
    ag_reg_write(ag_reg("EVT_INDEX"), 0);
    ag_reg_read(ag_reg("EVT_INFO"), info);
    ag_reg_read(ag_reg("EVT_DI"), di);
    fallback = info[7:4];
    di_amps = real'(tb_sext(di, ISumW)) * AmpsPerLsb;
    if (fallback == FallbackPlausibility) plaus_logged++;
    if (direction == 0 ? up_faults : down_faults)
      tb_check(fallback == FallbackPlausibility,
               $sformatf("step %s of %0.0f A with the plant at %0.0f uF logged fallback %0d, not FallbackPlausibility",
                         direction == 0 ? "up" : "down", step_a, c_uf, fallback));
    $display("TOB step %s of %0.0f A, plant %0.0f uF, programmed %0d uF: %0d event(s), EVT_INFO 0x%08h (valid %b, dir %b, fallback %0d), EVT_DI %0.1f A",
             direction == 0 ? "up" : "down", step_a, c_uf, op.c_uf,
             events_after - events_before, info,
             info[0], info[1], fallback, di_amps);
    tb_check(info[0] && info[1] == (direction == 0),
             "newest entry not valid or in the wrong direction");

    ag_reg_read(ag_reg("CAP_STATUS"), cap);
    for (int i = 0; i < 64 && !cap[2]; i++) begin
      tb_wait_clocks(64);
      ag_reg_read(ag_reg("CAP_STATUS"), cap);
    end
    if (!cap[2]) begin
      tb_fail($sformatf("capture not done, CAP_STATUS 0x%08h", cap));
      continue;
    end
    ag_reg_read(ag_reg("EVT_TAKEOVER"), takeover);
    tdet_replay(int'(cap[14:4]), replay);
    $display("  logged trip_ts %0d, model trip_ts %0d", takeover[31:16], replay.trip_ts);
    tb_check(replay.tripped && replay.trip_ts == int'(takeover[31:16]),
             $sformatf("logged trip_ts %0d, the model trips on the pair from ts %0d",
                       takeover[31:16], replay.trip_ts));
    tb_check(replay.tripped && replay.trip_entry == TdetCapPre - 1,
             $sformatf("model trip at entry %0d, the capture's trigger follows entry %0d",
                       replay.trip_entry, TdetCapPre - 1));
    if (!replay.chk) begin
      tb_fail("no chk in the model on the capture");
    end else if (replay.margin > TdetPlausTol) begin
      tb_check(fallback == FallbackPlausibility,
               $sformatf("fallback %0d logged, the model faults the plausibility", fallback));
      // the capacitor estimate was refused; the sequencer may still take a second step
      $display("  EVT_DI %0.1f A against the model's di_cur %0.1f A", di_amps,
               replay.di_cur * AmpsPerLsb);
    end else if (replay.margin < -TdetPlausTol) begin
      tb_check(fallback != FallbackPlausibility,
               "FallbackPlausibility logged, the model accepts the estimates");
    end else begin
      $display("  plausibility margin within the tolerances, fallback not judged");
    end
    tb_wait_us(150.0);
  end
  if (far) tb_check(plaus_logged > 0, "no FallbackPlausibility with the capacitance far off");
  tb_expect_no_fault("TOB steps");
endtask
