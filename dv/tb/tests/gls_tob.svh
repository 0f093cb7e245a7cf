// TOB step up and release at the default plant, judged from the pins and registers alone.

localparam real GlsStepAmps = 100.0;
localparam real GlsEdgeNs = 100.0;
localparam real GlsPeakLimit = 0.1;  // corner-step limit
localparam real GlsSettleLimitUs = 180.0;  // corner-step limit
localparam int GlsStatusEventOpen = 7;

// Waits for the event to close, then reads the first entry logged since the
// count was taken. The recovery can trip a second, small event, so the entry
// judged is the oldest new one, not the newest.
task automatic gls_tob_logged(input int total_before, input bit up, input string name);
  int unsigned status;
  int total;
  int lost;
  longint start;
  tb_event_t entry;

  start = tb_clock();
  ag_reg_read(ag_reg("STATUS"), status);
  while (status[GlsStatusEventOpen] && tb_clock() - start < 20_000) begin
    repeat (64) @(posedge clk);
    ag_reg_read(ag_reg("STATUS"), status);
  end
  tb_check(!status[GlsStatusEventOpen], $sformatf("%s: event still open", name));

  ag_event_count(total, lost);
  if (total <= total_before) begin
    tb_fail($sformatf("%s: no event logged (EVT_COUNT.TOTAL %0d)", name, total));
    return;
  end
  ag_event_read(total - total_before - 1, entry);
  $display("%s: %0d new events, first %s", name, total - total_before, tb_event_text(entry));

  tb_check(entry.valid, $sformatf("%s: entry not valid", name));
  tb_check(entry.seq == ((total_before + 1) & 16'hffff),
           $sformatf("%s: entry seq %0d after count %0d", name, entry.seq, total_before));
  tb_check(entry.dir == up, $sformatf("%s: direction %0d logged", name, entry.dir));
  tb_check(entry.fallback_reason == TbFallbackNone,
           $sformatf("%s: fallback %s", name, tb_fallback_name(entry.fallback_reason)));
  tb_check(entry.t_on_ticks != 0 && entry.t_off_ticks != 0,
           $sformatf("%s: t_on %0d, t_off %0d", name, entry.t_on_ticks, entry.t_off_ticks));
endtask

task automatic gls_tob_step(input real amps, input bit up, input string name);
  int total;
  int lost;
  real peak;
  real settle_us;
  tb_window_t window;

  ag_event_count(total, lost);
  tb_track_start(1.0, 0.01);
  tb_load(amps, GlsEdgeNs);
  tb_wait_step(GlsSettleLimitUs + 20.0);
  peak = tb_track_peak();
  settle_us = tb_track_settle() / ClockMhz;
  $display("%s: peak %0.1f mV, inside 1%% after %0.1f us", name, 1000.0 * peak, settle_us);
  tb_check((peak < 0.0 ? -peak : peak) < GlsPeakLimit,
           $sformatf("%s: peak %0.1f mV beyond %0.1f mV", name, 1000.0 * peak,
                     1000.0 * GlsPeakLimit));
  tb_check(settle_us < GlsSettleLimitUs, $sformatf("%s: no settling to 1%%", name));

  gls_tob_logged(total, up, name);

  // recovery
  tb_measure(5.0, window);
  $display("%s: output %0.4f to %0.4f V afterwards", name, window.vmin, window.vmax);
  tb_check(window.vmin > 0.99 && window.vmax < 1.01,
           $sformatf("%s: output %0.4f to %0.4f V, not inside 1%%", name, window.vmin,
                     window.vmax));
  tb_expect_no_fault(name);
endtask

task automatic test_gls_tob_step();
  tb_op_t op;
  longint pgood_clocks;
  real base;

  tb_watchdog(160_000);
  op = tb_op_default();
  tb_start(op, tb_soft_slew(op), pgood_clocks);

  // The load placed at power good leaves the output over 10 mV low for some
  // 15 us, and the detector re-arms only inside TDET_RELEASE.BAND, so the
  // step waits 30 us in all.
  tb_wait_us(20.0);
  base = tb_op_load(op);

  ag_mode(TOB);
  ag_commit();
  tb_wait_us(10.0);

  gls_tob_step(base + GlsStepAmps, 1'b1, "tob up");
  gls_tob_step(base, 1'b0, "tob down");
endtask
