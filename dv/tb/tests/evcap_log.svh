// BUS AND INTERRUPT WATCH
// Clocks are numbered as the strobe log numbers them: clock c starts at the
// rising edge at which tb_clock() reads c. The watch samples the bus and
// irq_o at the falling edge, where both simulators see the values of the
// clock that is running, and takes the clock number from the rising edge
// before it. It keeps a transfer's setup clock, its wait states and the edge
// that completes it, the completing edges of EVT_INDEX and CAP_CMD writes,
// and the first edge that would sample irq_o high.
longint evw_now = 0;  // clock started by the last rising edge
longint evw_setup_clock = -1;  // setup clock of the transfer under way
longint evw_last_setup = -1;  // setup clock of the last completed transfer
longint evw_last_edge = -1;  // edge that completed it
int     evw_last_waits = 0;
int     evw_waits = 0;
longint evw_index_edge = -1;  // last EVT_INDEX write
longint evw_index_setup = -1;
int     evw_index_waits = 0;
longint evw_arm_edge = -1;  // last CAP_CMD write with ARM
longint evw_trigger_edge = -1;  // last CAP_CMD write with TRIGGER only
longint evw_irq_rise = -1;  // first edge that sampled irq_o high
int     evw_irq_rises = 0;
bit     evw_irq_q = 1'b0;
int     evw_addr_index;
int     evw_addr_cmd;
longint evw_rise_list[$];  // every irq_o edge, for entries counted from a test's start

initial begin
  evw_addr_index = ag_reg("EVT_INDEX");
  evw_addr_cmd = ag_reg("CAP_CMD");
end

always @(posedge clk) evw_now = tb_clock();

always @(negedge clk) begin
  if (rst_n !== 1'b1) begin
    evw_setup_clock = -1;
    evw_irq_q = 1'b0;
  end else begin
    if (apb_psel === 1'b1 && apb_penable !== 1'b1) begin
      evw_setup_clock = evw_now;
      evw_waits = 0;
    end else if (apb_psel === 1'b1 && apb_penable === 1'b1 && apb_pready !== 1'b1) begin
      evw_waits++;
    end else if (apb_psel === 1'b1 && apb_penable === 1'b1 && apb_pready === 1'b1) begin
      evw_last_setup = evw_setup_clock;
      evw_last_edge = evw_now + 1;
      evw_last_waits = evw_waits;
      if (apb_pwrite === 1'b1 && apb_pslverr !== 1'b1) begin
        if (int'(apb_paddr) == evw_addr_index && apb_pstrb[0]) begin
          evw_index_edge = evw_now + 1;
          evw_index_setup = evw_setup_clock;
          evw_index_waits = evw_waits;
        end
        if (int'(apb_paddr) == evw_addr_cmd && apb_pstrb[0] && apb_pwdata[0])
          evw_arm_edge = evw_now + 1;
        if (int'(apb_paddr) == evw_addr_cmd && apb_pstrb[0] && apb_pwdata[1:0] == 2'b10)
          evw_trigger_edge = evw_now + 1;
      end
    end
    if (irq === 1'b1 && !evw_irq_q) begin
      evw_irq_rise = evw_now + 1;
      evw_irq_rises++;
      evw_rise_list.push_back(evw_now + 1);
    end
    evw_irq_q = irq === 1'b1;
  end
end

// EVENT SET-UP
// Events in TOB on the default plant with 40 A steps, whose ESR jump of about
// 24 LSB passes TDET_THRESH.HIGH on the first two samples. The settle band
// takes every sample, so an event closes EvlSettleCount samples after its
// handback. A headroom above Vin - Vo turns every trip into a fallback.
localparam real EvlBase = 40.0;
localparam real EvlStep = 40.0;
localparam int EvlSettleCount = 4;
localparam int EvlHeadroomFallback = 11_500;
localparam int EvlHeadroomClean = 1000;

task automatic evl_start(input int mode = TOB);
  tb_op_t op;
  op = tb_op_default();
  tob_start(op, mode);
  ag_reg_write(ag_reg("CBS_SETTLE"), (EvlSettleCount << 16) | 12'hfff);
  ag_commit();
  tob_load_slow(EvlBase);
endtask

task automatic evl_headroom(input int mv);
  ag_reg_write(ag_reg("CBS_HEADROOM"), mv);
  ag_commit();
endtask

// The load moves in the clock after a voltage strobe. The loop then gets
// enough time to bring the output inside TDET_RELEASE.BAND for
// TDET_RELEASE.COUNT samples, which re-arms the detector.
task automatic evl_step(input real amps, output longint step_edge);
  @(posedge clk);
  while (vout_stb !== 1'b1) @(posedge clk);
  tb_load(amps, 0.0);
  step_edge = tb_clock();
endtask

task automatic evl_recover();
  tb_wait_step(150.0);
  tob_wait_closed(400_000);
  tb_wait_us(10.0);
endtask

// RAW SNAPSHOT
typedef int unsigned evl_words_t[7];  // EVT_INFO to EVT_TAKEOVER

task automatic evl_snapshot(output evl_words_t words);
  int base;
  base = ag_reg("EVT_INFO");
  for (int i = 0; i < 7; i++) ag_reg_read(base + 4 * i, words[i]);
endtask

task automatic evl_read_raw(input int age, output evl_words_t words);
  ag_reg_write(ag_reg("EVT_INDEX"), age & 15);
  evl_snapshot(words);
endtask

function automatic string evl_words_text(input evl_words_t words);
  return $sformatf("%08h %08h %08h %08h %08h %08h %08h", words[0], words[1], words[2], words[3],
                   words[4], words[5], words[6]);
endfunction

function automatic bit evl_all_zero(input evl_words_t words);
  foreach (words[i]) if (words[i] != 0) return 1'b0;
  return 1'b1;
endfunction

function automatic int evl_seq(input evl_words_t words);
  return int'(words[0][31:16]);
endfunction

// EVENT LOG MODEL
// Every entry is read at age 0 right after it is logged, and kept by its
// sequence number. The log must later return the same words at the age
// that the sequence numbers give.
evl_words_t evl_kept[int];
int         evl_total = 0;  // entries the bench has seen logged

// Reads every entry logged since the last call, oldest first.
task automatic evl_collect(input string where);
  int total;
  int lost;
  int fresh;
  ag_event_count(total, lost);
  fresh = (total - evl_total) & 16'hffff;
  tb_check(fresh <= 16, $sformatf("%s: %0d entries logged since the last read", where, fresh));
  for (int age = (fresh > 16 ? 16 : fresh) - 1; age >= 0; age--) begin
    evl_words_t words;
    evl_read_raw(age, words);
    tb_check(words[0][0] && evl_seq(words) == ((total - age) & 16'hffff),
             $sformatf("%s: age %0d of %0d new entries reads %s", where, age, fresh,
                       evl_words_text(words)));
    evl_kept[(total - age) & 16'hffff] = words;
  end
  evl_total = total;
endtask

// EVT_COUNT against the entries the bench counted through irq_o.
task automatic evl_check_count(input int expected_total, input string where);
  int total;
  int lost;
  int expected_lost;
  ag_event_count(total, lost);
  expected_lost = expected_total > 16 ? expected_total - 16 : 0;
  $display("%s: EVT_COUNT TOTAL %0d LOST %0d, %0d entries seen through irq_o", where, total, lost,
           expected_total);
  tb_check(total == expected_total && lost == expected_lost,
           $sformatf("%s: EVT_COUNT TOTAL %0d LOST %0d, expected %0d and %0d", where, total, lost,
                     expected_total, expected_lost));
endtask

// Ages 0 to 15 against the kept entries, and VALID 0 with zero fields at the
// ages beyond the entries held.
task automatic evl_check_ages(input string where);
  int held;
  held = evl_total > 16 ? 16 : evl_total;
  for (int age = 0; age < 16; age++) begin
    evl_words_t words;
    evl_read_raw(age, words);
    if (age >= held) begin
      tb_check(evl_all_zero(words),
               $sformatf("%s: age %0d beyond the %0d entries held reads %s", where, age, held,
                         evl_words_text(words)));
    end else begin
      int seq;
      bit same;
      seq = (evl_total - age) & 16'hffff;
      same = evl_kept.exists(seq);
      if (same) foreach (words[i]) if (words[i] != evl_kept[seq][i]) same = 1'b0;
      tb_check(same, $sformatf("%s: age %0d reads %s, entry %0d was %s", where, age,
                               evl_words_text(words), seq,
                               evl_kept.exists(seq) ? evl_words_text(evl_kept[seq]) : "not kept"));
    end
  end
endtask

// The irq_o watch counts entries when IRQ_STATUS.EVENT is cleared after each
// one, which this process does while it is on.
bit evl_irq_clear_on = 1'b0;

initial begin
  forever begin
    @(posedge clk iff evl_irq_clear_on && irq === 1'b1);
    ag_reg_write(ag_reg("IRQ_STATUS"), 32'h10);
    repeat (2) @(posedge clk);
  end
end

// dv_peak and settle of an entry from the strobe log. The entry is written
// in clock r - 2 for an irq_o edge first seen at r, so the record's valid is
// in clock r - 3. The log delays each beat by three clocks, so it measures
// the strobes from the trip sample (the pair's second) up to r - 16. With a
// settle band that takes every sample, settle must be 0.
function automatic void evl_check_measured(input evl_words_t words, input longint rise,
                                           input int vref_code, input string where);
  longint first;
  longint trip;
  int peak;
  int dv_peak;
  trip = tob_ts_clock_after(int'(words[6][31:16]), rise - 60_000);
  first = vlog_at_or_after(trip);
  if (first < 0 || vlog_clock[first % VlogDepth] != trip) begin
    tb_fail($sformatf("%s: trip_ts %0d is no strobe of the rig", where, words[6][31:16]));
    return;
  end
  peak = 0;
  for (longint i = first + 1; i < vlog_count && vlog_clock[i % VlogDepth] <= rise - 16; i++) begin
    int dev;
    dev = vlog_code[i % VlogDepth] - vref_code;
    if ((dev < 0 ? -dev : dev) > (peak < 0 ? -peak : peak)) peak = dev;
  end
  dv_peak = tb_sext(words[1] & 32'h3fff, 14);
  tb_check(dv_peak == peak && words[5] == 0,
           $sformatf("%s: dv_peak %0d and settle %0d logged, the strobes sent give %0d and 0",
                     where, dv_peak, words[5], peak));
endfunction

// WRAP AND OVERFLOW
// Twenty events alternate between fallbacks at the trip (headroom) and clean
// events, up and down. The log then holds the last 16, LOST is 4, and every
// age returns the words read when that entry was new.
localparam int EvlWrapEvents = 20;

task automatic test_evcap_log_wrap();
  evl_words_t words;
  int rises0;
  tb_watchdog(6_000_000);

  // snapshot after reset, before any index write, and ages with no entry
  evl_snapshot(words);
  tb_check(evl_all_zero(words), $sformatf("snapshot after reset reads %s", evl_words_text(words)));
  evl_start();
  evl_check_ages("no entry");
  evl_check_count(0, "no entry");

  ag_reg_write(ag_reg("IRQ_ENABLE"), 32'h10);
  ag_reg_write(ag_reg("IRQ_STATUS"), 32'h3f);
  evl_irq_clear_on = 1'b1;
  rises0 = evw_irq_rises;
  evw_rise_list.delete();
  for (int i = 0; i < EvlWrapEvents; i++) begin
    longint step_edge;
    bit fallback;
    bit up;
    int rises_before;
    int total_before;
    int seq;
    fallback = (i % 4) < 2;
    up = i % 2 == 0;
    evl_headroom(fallback ? EvlHeadroomFallback : EvlHeadroomClean);
    rises_before = evw_irq_rises;
    total_before = evl_total;
    evl_step(up ? EvlBase + EvlStep : EvlBase, step_edge);
    evl_recover();
    evl_collect($sformatf("event %0d", i));
    if (evw_irq_rises == rises_before)
      $display("event %0d: no entry for the step, the detector was not armed again yet", i);
    else if (evw_irq_rises > rises_before + 1)
      $display("event %0d: %0d entries for one step, the recovery tripped again", i,
               evw_irq_rises - rises_before);
    // the first entry after the step belongs to it, later ones to the recovery
    seq = (total_before + 1) & 16'hffff;
    if (evl_total != total_before && evl_kept.exists(seq)) begin
      int reason;
      reason = int'(evl_kept[seq][0][7:4]);
      $display("event %0d: entry %0d, %s, %s", i, seq, evl_kept[seq][0][1] ? "up" : "release",
               tb_fallback_name(reason));
      tb_check(evl_kept[seq][0][1] == up, $sformatf("event %0d: direction %0d", i,
                                                   evl_kept[seq][0][1]));
      tb_check(fallback ? reason == TbFallbackHeadroom : reason != TbFallbackHeadroom,
               $sformatf("event %0d: fallback %s with CBS_HEADROOM %0d", i,
                         tb_fallback_name(reason),
                         fallback ? EvlHeadroomFallback : EvlHeadroomClean));
    end
    if (i == 2) begin
      evl_check_count(evw_irq_rises - rises0, "three events");
      evl_check_ages("three events");
    end
    if (i == 15) evl_check_count(evw_irq_rises - rises0, "sixteen events");
  end
  evl_irq_clear_on = 1'b0;
  foreach (evw_rise_list[k])
    if (evl_kept.exists(k + 1))
      evl_check_measured(evl_kept[k + 1], evw_rise_list[k], 2000, $sformatf("entry %0d", k + 1));
  evl_check_count(evw_irq_rises - rises0, "after the wrap");
  evl_check_ages("after the wrap");
  tob_expect_recovered(1.0, "evcap_log_wrap");
endtask

// READ AGAINST A NEW ENTRY
// The EVT_INDEX write is timed so that its latch clock is the clock in which
// an entry is written. With IRQ_ENABLE.EVENT set, irq_o rises after the edge
// that writes the entry, so the watch sees it first at edge r, and the entry
// was written in clock r - 2. The latch clock is the clock that starts at the
// write's completing edge w, so the two meet when r == w + 2. Fallback events
// with a settle band that takes every sample close a fixed number of clocks
// after the step, so the first event gives that offset and the next ones aim
// at it, correcting by what they missed, until the meeting is seen.
localparam int EvlLatchTries = 8;

task automatic test_evcap_log_latch();
  longint offset;
  int hits;
  int idle_saved;
  bit late;
  bit late_done;
  tb_watchdog(4_000_000);
  evl_start();
  evl_headroom(EvlHeadroomFallback);
  ag_reg_write(ag_reg("IRQ_ENABLE"), 32'h10);
  offset = -1;
  hits = 0;
  late_done = 1'b0;
  idle_saved = apb_idle_max;

  for (int i = 0; i < EvlLatchTries + 2 && hits < 2; i++) begin
    longint step_edge;
    longint aim;
    longint request;
    longint timed;
    int total;
    int lost;
    int seq_old;
    evl_words_t old_words;
    evl_words_t first;
    evl_words_t second;
    bit up;
    up = i % 2 == 0;
    ag_event_count(total, lost);
    seq_old = total;
    if (total > 0) evl_read_raw(0, old_words);
    ag_reg_write(ag_reg("IRQ_STATUS"), 32'h3f);
    evw_irq_rise = -1;
    apb_idle_max = 0;
    evl_step(up ? EvlBase + EvlStep : EvlBase, step_edge);

    if (offset < 0 || total == 0) begin
      // learn the offset from the step to the irq_o edge
      while (evw_irq_rise < 0 && tb_clock() - step_edge < 20_000) @(posedge clk);
      if (evw_irq_rise < 0) begin
        tb_fail($sformatf("try %0d: no entry within 20,000 clocks of the step", i));
        break;
      end
      offset = evw_irq_rise - step_edge;
      $display("try %0d: irq_o seen %0d clocks after the step", i, offset);
    end else begin
      // The bus process starts the setup at the edge after the request, so
      // a request made at edge p completes at p + 3.
      // after the first meeting, one try a clock late checks the other side
      late = hits == 1 && !late_done;
      aim = step_edge + offset - 2 + (late ? 1 : 0);
      while (tb_clock() < aim - 3) @(posedge clk);
      request = tb_clock();
      ag_reg_write(ag_reg("EVT_INDEX"), 0);
      timed = evw_index_edge;
      $display("try %0d: EVT_INDEX requested at edge %0d, setup clock %0d, %0d wait states, completed at edge %0d",
               i, request, evw_index_setup, evw_index_waits, timed);
      evl_snapshot(first);
      while (evw_irq_rise < 0 && tb_clock() - step_edge < 20_000) @(posedge clk);
      if (evw_irq_rise < 0) begin
        tb_fail($sformatf("try %0d: no entry within 20,000 clocks of the step", i));
        break;
      end
      evl_read_raw(0, second);
      $display("try %0d: EVT_INDEX completed at edge %0d (aimed at %0d), irq_o first seen at %0d, latch clock %0s entry clock by %0d; snapshot seq %0d, then %0d",
               i, timed, aim, evw_irq_rise,
               timed == evw_irq_rise - 2 ? "meets the" : "misses the",
               timed - (evw_irq_rise - 2), evl_seq(first), evl_seq(second));
      tb_check(evl_seq(second) == ((seq_old + 1) & 16'hffff) && second[0][0],
               $sformatf("try %0d: age 0 after the entry reads seq %0d, expected %0d", i,
                         evl_seq(second), seq_old + 1));
      if (timed <= evw_irq_rise - 2) begin
        // latched in or before the entry clock: the entry that was newest
        bit same;
        same = 1'b1;
        foreach (first[k]) if (first[k] != old_words[k]) same = 1'b0;
        tb_check(same, $sformatf("try %0d: latch %0d clocks before the entry returned %s, the newest entry before was %s",
                                 i, evw_irq_rise - 2 - timed, evl_words_text(first),
                                 evl_words_text(old_words)));
        if (timed == evw_irq_rise - 2) hits++;
      end else begin
        tb_check(evl_seq(first) == ((seq_old + 1) & 16'hffff),
                 $sformatf("try %0d: latch after the entry returned seq %0d, expected %0d", i,
                           evl_seq(first), seq_old + 1));
      end
      if (late) late_done = 1'b1;
      else offset += evw_irq_rise - 2 - timed;
    end
    apb_idle_max = idle_saved;
    evl_recover();
  end
  apb_idle_max = idle_saved;
  $display("evcap_log_latch: %0d tries met the entry clock", hits);
  tb_check(hits > 0, $sformatf("no EVT_INDEX latch met the entry clock in %0d tries",
                               EvlLatchTries));
  tb_check(late_done, "no try latched one clock after the entry clock");
  tob_expect_recovered(1.0, "evcap_log_latch");
endtask
