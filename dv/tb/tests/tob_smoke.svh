// TOB bring-up: a 100 A step up and its release with the linear loop, then in TOB.

// EVENT RECORDS
// The sequencer's records as they leave it, for the figures the log does not hold.
evt_rec_t smoke_records[$];

always @(posedge clk) begin
  if (u_dut.evt_rec.valid) smoke_records.push_back(u_dut.evt_rec);
end

localparam int SmokeEvtIndex = 'h200;
localparam int SmokeEvtInfo = 'h204;
localparam int SmokeEvtPeak = 'h208;
localparam int SmokeEvtSettle = 'h218;

task automatic smoke_step(input real amps, input string name, output real peak,
                          output real settle_us);
  localparam real EdgeNs = 100.0;
  localparam real SettleLimitUs = 200.0;
  tb_op_t op;
  op = tb_op_default();
  tb_track_start(op.vout_mv / 1000.0, 0.01 * op.vout_mv / 1000.0);
  tb_load(amps, EdgeNs);
  tb_wait_step(SettleLimitUs);
  peak = tb_track_peak();
  settle_us = tb_track_settle() / ClockMhz;
  $display("%s: peak %0.1f mV, settled to 1%% in %0.1f us", name, 1000.0 * peak, settle_us);
  tb_check(settle_us < SettleLimitUs - 20.0, $sformatf("%s: no settling to 1%%", name));
endtask

// The linear loop is measured on the step up only. Its release of the same
// 100 A runs into overvoltage on the default plant, so the TOB release is held
// to the corner-step limit instead.
task automatic test_tob_smoke();
  localparam real StepAmps = 100.0;
  localparam real PeakLimit = 0.1;
  localparam int LatencyMax = 48;  // three voltage samples plus 24 clocks
  tb_op_t op;
  longint pgood_clocks;
  real base;
  real linear_peak;
  real linear_settle;

  tb_watchdog(1_500_000);
  op = tb_op_default();
  tb_start(op, 20_000, pgood_clocks);
  tb_wait_us(30.0);
  base = tb_op_load(op);

  smoke_step(base + StepAmps, "linear up", linear_peak, linear_settle);
  ag_mode(TOB);
  ag_commit();
  tb_wait_us(30.0);

  for (int round = 0; round < 2; round++) begin
    real peak;
    real settle_us;
    real limit;
    int records;
    evt_rec_t smoke_record;
    int unsigned info;
    int unsigned log_peak;
    int unsigned log_settle;
    bit up;
    string name;
    up = round == 1;
    name = up ? "tob up" : "tob down";
    limit = up ? (linear_peak < 0.0 ? -linear_peak : linear_peak) : PeakLimit;
    // A small event can follow in the recovery, so the first record is the step's.
    records = smoke_records.size();
    smoke_step(up ? base + StepAmps : base, name, peak, settle_us);
    for (int i = records; i < smoke_records.size(); i++)
      $display("%s: record %0d: dir %0d, fallback %0d, trip_ts %0d, takeover %0d", name,
               i - records, smoke_records[i].dir_up, smoke_records[i].fallback,
               smoke_records[i].trip_ts, smoke_records[i].takeover);
    tb_check(smoke_records.size() > records, $sformatf("%s: no event record", name));
    if (smoke_records.size() <= records) continue;
    smoke_record = smoke_records[records];

    $display("%s record: dir %0d, fallback %0d, di %0.1f A, t_on %0d, t_off %0d, t_hold %0d, takeover %0d clocks, second %0d, interrupted %0d",
             name, smoke_record.dir_up, smoke_record.fallback,
             AmpsPerLsb * real'(smoke_record.di_est), smoke_record.t_on, smoke_record.t_off,
             smoke_record.t_hold, smoke_record.takeover, smoke_record.second,
             smoke_record.interrupted);
    ag_reg_write(SmokeEvtIndex, smoke_records.size() - 1 - records);
    ag_reg_read(SmokeEvtInfo, info);
    ag_reg_read(SmokeEvtPeak, log_peak);
    ag_reg_read(SmokeEvtSettle, log_settle);
    $display("%s log entry: valid %0d, fallback %0d, peak %0.1f mV, settle %0.1f us", name,
             info[0], info[7:4], 0.5 * real'(int'(log_peak)), real'(log_settle) / ClockMhz);

    tb_check(smoke_record.dir_up == up, $sformatf("%s: wrong direction", name));
    tb_check(smoke_record.fallback == FallbackNone,
             $sformatf("%s: fallback %0d", name, smoke_record.fallback));
    tb_check(!smoke_record.interrupted, $sformatf("%s: event interrupted", name));
    tb_check(smoke_record.takeover != 0 && smoke_record.takeover <= LatencyMax,
             $sformatf("%s: takeover %0d clocks after the first sample", name,
                       smoke_record.takeover));
    tb_check((peak < 0.0 ? -peak : peak) < limit,
             $sformatf("%s: peak %0.1f mV, limit %0.1f mV", name, 1000.0 * peak,
                       1000.0 * limit));
  end
  tb_expect_no_fault("TOB steps");
endtask
