localparam real FalseTripLimit = 1e-6;  // per voltage sample
localparam int FalsePollClocks = 64;
// Outlier sizes are drawn on a log scale from a few LSB to full scale, and a
// pair repeats the size of its first outlier.
localparam int FalseOutlierMinLsb = 3;
localparam int FalseOutlierMaxLsb = 4095;

// Prints the capture around a trip: code, deviation from the reference read
// at the dump, summed current and high-side gates, one line per beat.
task automatic tdet_capture_dump(input int from, input int to);
  int unsigned status;
  int unsigned vref;
  ag_reg_read(ag_reg("CAP_STATUS"), status);
  ag_reg_read(ag_reg("VREF_NOW"), vref);
  if (!status[2]) begin
    $display("  capture not done, CAP_STATUS 0x%08h", status);
    return;
  end
  ag_reg_write(ag_reg("CAP_INDEX"), from);
  for (int i = from; i < to && i < int'(status[14:4]); i++) begin
    int unsigned low;
    int unsigned high;
    ag_reg_read(ag_reg("CAP_DATA_LO"), low);
    ag_reg_read(ag_reg("CAP_DATA_HI"), high);
    $display("  entry %0d: ts %0d code %0d ok %b dev %0d, isum %0d ok %b, high 0x%02h, event %b",
             i, high[31:16], low[11:0], low[12], int'(vref[11:0]) - int'(low[11:0]),
             tb_sext(low[27:13], ISumW), low[28], {high[4:0], low[31:29]}, high[5]);
  end
endtask

localparam int FalseHiccup = 1;  // PROT_HICCUP, units of 1024 clocks

// Puts a resistor in place of the current-source load while the gates are
// off, clears a latch, waits for the soft start and hands the load back.
task automatic ft_recover(input real load_amps);
  longint pgood_clocks;
  int unsigned faults;
  bit ok;
  if (load_amps < 1.0) load_amps = 1.0;
  tb_vadc_config(2.0, 0.0, FalseOutlierMinLsb, 0.5, 0.0);
  tb_load_resistor(1.0 / load_amps);
  tb_load(0.0, 0.0);
  ok = 1'b0;
  for (int i = 0; i < 4 && !ok; i++) begin
    tb_wait_clocks(4096);
    ag_reg_read(ag_reg("FAULT_STATUS"), faults);
    if (faults[24]) ag_reg_write(ag_reg("FAULT_CLEAR"), 1);
    tb_wait_pgood(200_000, pgood_clocks, ok);
  end
  if (!ok) tb_fail("no power good after a kill in the false-trigger run");
  ag_reg_write(ag_reg("FAULT_CLEAR"), 1);
  tb_load(load_amps, 0.0);
  tb_load_resistor(0.0);
  tb_wait_us(60.0);
endtask

// The last codes the converter sent, oldest first.
function automatic void ft_print_codes(input int count);
  string codes;
  codes = "";
  for (longint i = vlog_count - count; i < vlog_count; i++)
    if (i >= 0) codes = {codes, $sformatf(" %0d", vlog_code[i % VlogDepth])};
  $display("  last %0d voltage codes:%s", count, codes);
endfunction

// A capture armed on the detector trip keeps 16 beats before it and 8 after,
// and is re-armed once it is done, so TRIGGERED counts one trip per poll.
localparam int FalseCapPre = 16;
localparam int FalseCapPost = 8;

task automatic tdet_capture_arm();
  ag_reg_write(ag_reg("CAP_CTRL"), 0);
  ag_reg_write(ag_reg("CAP_COUNT"), (FalseCapPost << 16) | FalseCapPre);
  ag_reg_write(ag_reg("CAP_CMD"), 1);
endtask

// Prints the beats around the trip for the first few trips, then re-arms.
task automatic tdet_capture_poll(output bit tripped, input int dump = 0);
  int unsigned status;
  ag_reg_read(ag_reg("CAP_STATUS"), status);
  tripped = status[1];
  if (!tripped) return;
  for (int i = 0; i < 16 && !status[2]; i++) begin
    tb_wait_clocks(16);
    ag_reg_read(ag_reg("CAP_STATUS"), status);
  end
  if (dump) tdet_capture_dump(0, FalseCapPre + FalseCapPost);
  ag_reg_write(ag_reg("CAP_CMD"), 1);
endtask

// Runs the given number of voltage samples in the mode, with 2 LSB rms noise,
// one outlier per 1,000 samples of any size and sign (the given fraction of
// them in equal pairs), one missing strobe per 2,000 and a held code of a few
// samples about once per 5,000. With no pairs every sample draws its own
// outlier, so two fall together only by chance.
// A shard of the long run reports its count and leaves the verdict on the
// trips to the total over all shards; the short run judges its own count.
task automatic test_false_triggers(input int mode, input longint samples, input bit judge = 1'b1,
                                   input real pairs = 0.5);
  tb_op_t op;
  longint pgood_clocks;
  longint start;
  longint trips;
  longint events_before;
  longint events;
  longint strobes;
  longint outliers;
  longint next_stuck;
  int unsigned count;
  int unsigned status;
  longint ran;
  longint excluded;
  int kills;
  int kill_class[5];  // by the first fault's class
  real rate;
  bit tripped;

  // +FT_SAMPLES=<n> shortens or lengthens the run
  void'($value$plusargs("FT_SAMPLES=%d", samples));
  tb_watchdog(samples * 24 + 2_000_000);
  op = tb_op_default();
  tb_start(op, tb_soft_slew(op), pgood_clocks);
  if (mode != LINEAR) begin
    ag_mode(mode);
    ag_commit();
  end
  // a short hiccup keeps the recovery from a kill brief
  ag_reg_write(ag_reg("PROT_HICCUP"), FalseHiccup);
  ag_commit();
  tb_wait_us(60.0);
  tb_expect_no_fault("before the run");

  ag_reg_read(ag_reg("EVT_COUNT"), count);
  events_before = count[15:0];
  tdet_capture_arm();
  tb_vadc_outlier_sizes(FalseOutlierMinLsb, FalseOutlierMaxLsb);
  tb_vadc_config(2.0, 1e-3, FalseOutlierMinLsb, pairs, 5e-4);
  outliers = tb_adc_outliers();
  trips = 0;
  kills = 0;
  kill_class = '{default: 0};
  excluded = 0;
  strobes = 0;
  next_stuck = 2000 + $urandom_range(6000);
  start = tb_clock();

  while (tb_clock() - start - excluded < samples * 8) begin
    tb_wait_clocks(FalsePollClocks);
    strobes += FalsePollClocks / 8;
    // The converter is held on a clean code: outliers pause for four samples
    // first, because a code held on an outlier is a lasting false reading that
    // no detector can tell from a real deviation.
    if (strobes >= next_stuck) begin
      int held;
      held = 2 + $urandom_range(4);
      tb_vadc_config(2.0, 0.0, FalseOutlierMinLsb, pairs, 5e-4);
      tb_wait_clocks(4 * 8);
      tb_vadc_stuck(held);
      tb_wait_clocks(held * 8);
      tb_vadc_config(2.0, 1e-3, FalseOutlierMinLsb, pairs, 5e-4);
      strobes += 4 + held;
      next_stuck = strobes + 2000 + $urandom_range(6000);
    end

    // A kill is a failure of the run. The bench then restores regulation and
    // goes on, and the clocks of the recovery count as no samples. A trip
    // seen with the kill comes from the collapse and is not counted.
    ag_reg_read(ag_reg("FAULT_STATUS"), status);
    if (status[4:0] != 0) begin
      int unsigned first;
      longint recovery;
      ag_reg_read(ag_reg("FAULT_FIRST"), first);
      kills++;
      if (first[0] && first[6:4] < 5) kill_class[first[6:4]]++;
      if (kills <= 5) begin
        $display("  kill %0d at %0.1f us, FAULT_STATUS 0x%08h FAULT_FIRST 0x%08h, output %0.4f V",
                 kills, tb_us(), status, first, tb_vout());
        tb_vadc_print_outliers(48);
        ft_print_codes(12);
      end
      recovery = tb_clock();
      ag_reg_read(ag_reg("EVT_COUNT"), count);
      events_before -= count[15:0];
      ft_recover(tb_iload());
      ag_reg_read(ag_reg("EVT_COUNT"), count);
      events_before += count[15:0];
      tdet_capture_arm();
      tb_vadc_config(2.0, 1e-3, FalseOutlierMinLsb, pairs, 5e-4);
      excluded += tb_clock() - recovery;
      continue;
    end

    tdet_capture_poll(tripped, trips < 3);
    if (tripped) begin
      trips++;
      $display("  trip %0d at %0.1f us, output %0.4f V", trips, tb_us(), tb_vout());
      tb_vadc_print_outliers(48);
    end
  end
  ran = (tb_clock() - start - excluded) / 8;

  tb_vadc_config(2.0, 0.0, 0, 0.0, 0.0);
  ag_reg_read(ag_reg("EVT_COUNT"), count);
  events = longint'(count[15:0]) - events_before;
  ag_reg_read(ag_reg("STATUS"), status);
  outliers = tb_adc_outliers() - outliers;
  rate = real'(trips) / real'(ran);
  $display("false triggers in %s: %0d trips (capture triggers), %0d events logged, in %0d voltage samples, %0.3g per sample against a limit of %0.1g; %0d outliers injected over all converters",
           mode == TOB ? "TOB" : (mode == LINEAR_SHED ? "LINEAR_SHED" : "LINEAR"), trips, events,
           ran, rate, FalseTripLimit, outliers);
  $display("false-trigger stimulus: %0.2f of the outliers in equal pairs", pairs);
  $display("false-trigger count: trips %0d events %0d samples %0d", trips, events, ran);
  $display("false-trigger kills: %0d in %0d samples", kills, ran);
  $display("false-trigger kills by first fault: OC %0d, OV %0d, UV %0d, sensor %0d, driver %0d",
           kill_class[0], kill_class[1], kill_class[2], kill_class[3], kill_class[4]);
  tb_check(kills == 0, $sformatf("%0d kills in %0d samples", kills, ran));
  if (judge) begin
    tb_check(real'(trips) < FalseTripLimit * real'(ran),
             $sformatf("%0d trips in %0d samples", trips, ran));
    if (mode == TOB || mode == TOB_ADAPTIVE)
      tb_check(real'(events) < FalseTripLimit * real'(ran),
               $sformatf("%0d events in %0d samples", events, ran));
  end
  if (mode != TOB && mode != TOB_ADAPTIVE)
    tb_check(events == 0, $sformatf("%0d events logged outside TOB", events));
  tb_check(status[StatusPgood], "power good lost during the run");
  tb_expect_no_fault("false-trigger run");
endtask
