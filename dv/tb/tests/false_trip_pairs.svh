// EQUAL PAIRS OF EVERY SIZE
// Equal outlier pairs of 14 to 60 LSB either way, at light to heavy loads,
// each in one of four successive sample slots, on 2 LSB rms of converter
// noise. A pair that trips must end its event as a false trip and log nothing
// else. A pair that stays below the thresholds logs nothing.
localparam real FpNoiseLsb = 2.0;
localparam int FpRepeats = 3;

task automatic fp_pair(input real load, input int size, input int slot, output int entries,
                       output bit missed, output bit killed);
  int total_before;
  int total;
  int lost;
  tb_event_t entry;
  ag_event_count(total_before, lost);
  ft_wait_strobes(1 + slot);
  tb_vadc_inject(size, 2);
  tb_wait_us(5.0);
  tob_wait_closed(400_000);
  tb_wait_us(10.0);
  ag_event_count(total, lost);
  entries = total - total_before;
  ft_event_since(total_before, 0, entry);
  missed = entries > 1 || (entries == 1 && entry.fallback_reason != TbFallbackFalseTrip);
  $display("false_trip_pairs: pair of %0d LSB at %0.0f A in slot %0d: %0d entries%s%s", size,
           load, slot, entries, entries > 0 ? ", first " : "",
           entries > 0 ? tb_event_text(entry) : "");
  tb_check(!missed, $sformatf("pair of %0d LSB at %0.0f A in slot %0d: %0d entries, first %s",
                              size, load, slot, entries, tb_event_text(entry)));
  tob_killed(1.0, $sformatf("pair of %0d LSB at %0.0f A", size, load), killed);
endtask

task automatic test_false_trip_pairs();
  real loads[4] = '{10.0, 50.0, 100.0, 150.0};
  int sizes[6] = '{14, 18, 24, 32, 44, 60};
  tb_op_t op;
  int pairs;
  int trips;
  int misses;
  bit killed;
  tb_watchdog(12_000_000);
  op = tb_op_default();
  tob_start(op, TOB);
  ft_open_front_end();
  tb_vadc_config(FpNoiseLsb, 0.0, 0, 0.0, 0.0);
  pairs = 0;
  trips = 0;
  misses = 0;
  killed = 1'b0;
  foreach (loads[l]) begin
    if (killed) break;
    tob_load_slow(loads[l], 15.0);
    foreach (sizes[s]) begin
      for (int sign = -1; sign <= 1 && !killed; sign += 2) begin
        for (int draw = 0; draw < FpRepeats && !killed; draw++) begin
          int entries;
          bit missed;
          fp_pair(loads[l], sign * sizes[s], pairs % 4, entries, missed, killed);
          pairs++;
          if (entries > 0) trips++;
          if (missed) misses++;
        end
      end
      if (killed) break;
    end
  end
  $display("false_trip_pairs: %0d pairs, %0d tripped, %0d not taken for false trips", pairs, trips,
           misses);
  if (!killed) begin
    tob_load_slow(50.0, 10.0);
    tob_expect_recovered(1.0, "false_trip_pairs");
  end
endtask
