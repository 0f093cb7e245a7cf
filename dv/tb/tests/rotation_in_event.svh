// ROTATION UNDER AN EVENT
// Four phases rotate every 8 cycles with a handover of no ramp-down cycles
// in TOB at 30 A. While an event is open the phase window may not change
// (transient, Handback and settle), so STATUS.ACTIVE must read the same from
// the poll that sees the event open to the one that sees it closed.
//
// The leaving phase is dropped at the wrap after its handover ends, which
// comes at an instant the pins do not show. The 50 A step is therefore timed
// from the plant: once the leaving phase's cycle mean is below 1.6 A, close
// to the handover's zero band of 16 LSB, the step follows after a delay that
// each try moves on.
localparam real RoBaseAmps = 30.0;
localparam real RoStepAmps = 50.0;
localparam real RoDrainAmps = 1.6;
localparam int RoTries = 10;

task automatic ro_wait_rotation(output int leaving, output bit seen);
  int unsigned status;
  int unsigned window_before;
  longint start;
  start = tb_clock();
  seen = 1'b0;
  leaving = -1;
  tob_status(status);
  while (status[11:8] != 4'd4 && tb_clock() - start < 20_000) tob_status(status);
  window_before = status;
  while (status[11:8] == 4'd4 && tb_clock() - start < 20_000) begin
    window_before = status;
    tob_status(status);
  end
  seen = status[11:8] == 4'd5;
  // the leaving phase opens the circular window of the four
  for (int k = 0; k < NumPhases; k++)
    if (window_before[16 + k] && !window_before[16 + (k + NumPhases - 1) % NumPhases]) leaving = k;
endtask

task automatic ro_case(input int try_index, input int delay, output bit killed);
  int unsigned status;
  int unsigned active_open;
  int leaving;
  int changes;
  bit seen;
  bit opened;
  longint start;
  longint drained;
  longint last_rise;
  longint closed;
  longint changed;
  string trail;
  tob_load_slow(RoBaseAmps, 10.0);
  ro_wait_rotation(leaving, seen);
  tb_check(seen && leaving >= 0,
           $sformatf("try %0d: no rotation with five phases active within 20,000 clocks", try_index));
  if (!seen || leaving < 0) return;

  // the leaving phase's cycle mean is refreshed at each of its rises
  start = tb_clock();
  drained = -1;
  last_rise = watch_rise[leaving];
  while (drained < 0 && tb_clock() - start < 20_000) begin
    @(posedge clk);
    if (watch_rise[leaving] != last_rise) begin
      last_rise = watch_rise[leaving];
      if (watch_cycle_amps[leaving] < RoDrainAmps) drained = tb_clock();
    end
  end
  if (drained < 0) begin
    $display("rotation_in_event: try %0d: phase %0d never drained below %0.1f A", try_index,
             leaving, RoDrainAmps);
    return;
  end
  while (tb_clock() - drained < delay) @(posedge clk);
  tb_load(RoBaseAmps + RoStepAmps, 0.0);
  start = tb_clock();

  opened = 1'b0;
  changes = 0;
  trail = "";
  active_open = 0;
  tob_status(status);
  while (!status[StatusEventOpen] && tb_clock() - start < 4000) tob_status(status);
  if (status[StatusEventOpen]) begin
    opened = 1'b1;
    active_open = status[23:16];
    trail = $sformatf(" %02h", active_open);
    while (status[StatusEventOpen] && tb_clock() - start < 300_000) begin
      tob_status(status);
      if (status[StatusEventOpen] && status[23:16] != active_open) begin
        changes++;
        trail = {trail, $sformatf(" %02h at %0d", status[23:16], tb_clock() - start)};
        active_open = status[23:16];
      end
    end
  end
  closed = tb_clock() - start;
  changed = -1;
  while (changed < 0 && tb_clock() - start < closed + 8000) begin
    tob_status(status);
    if (status[23:16] != active_open) changed = tb_clock() - start;
  end
  $display("rotation_in_event: try %0d: leaving phase %0d, step %0d clocks after its cycle mean fell below %0.1f A: ACTIVE while open:%s, closed %0d clocks after the step, ACTIVE %02h %0d clocks after it",
           try_index, leaving, delay, RoDrainAmps, trail, closed, status[23:16], changed);
  tb_check(opened, $sformatf("try %0d: no event opened on the 50 A step", try_index));
  tb_check(changes == 0, $sformatf("try %0d: ACTIVE changed %0d times while the event was open",
                                   try_index, changes));
  tob_killed(1.0, $sformatf("try %0d", try_index), killed);
endtask

task automatic test_rotation_in_event();
  tb_op_t op;
  bit killed;
  tb_watchdog(3_000_000);
  op = tb_op(4, 1000, 12000, 1000, RoBaseAmps / (RatedPhaseAmps * 4));
  tob_start(op, TOB);
  ag_reg_write(ag_reg("PM_ROTATE"), 8);
  ag_reg_write(ag_reg("PM_HANDOVER"), 32'h0010_0000);
  ag_commit();
  tb_wait_us(20.0);
  killed = 1'b0;
  for (int i = 0; i < RoTries && !killed; i++) ro_case(i, (i * 37) % 300, killed);
  if (!killed) begin
    tob_load_slow(RoBaseAmps, 10.0);
    tob_expect_recovered(1.0, "rotation_in_event");
  end
endtask
