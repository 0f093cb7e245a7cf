// MODES
localparam int LINEAR = 0;
localparam int LINEAR_SHED = 1;
localparam int TOB = 2;
localparam int TOB_ADAPTIVE = 3;

// BUS SETTINGS
localparam int ApbWaitMax = 64;  // PREADY low longer than this is an error
localparam int CommitWaitMax = 200_000;

int unsigned apb_idle_max = 2;  // idle cycles between transfers, drawn 0..max
int apb_transfers = 0;
int apb_slverrs = 0;
bit apb_aborted;  // the last transfer was cut by a reset
int reset_count = 0;  // resets asserted by the bench

// PROGRAMMED VALUES
// The gate checker reads these, never the block. While a commit is pending the
// looser of the old and new values applies.
typedef struct {
  int dead_hl;
  int dead_lh;
  int min_on;
  int min_off;
  int phases;
  int phases_min;
  int period;
  int window_max;  // CBS_WINDOW, current LSB
  int window_min;
} tb_shadow_t;

tb_shadow_t shadow_written;
tb_shadow_t shadow_committed;
bit commit_pending;

import "DPI-C" function int tm_reset(input string field);

function automatic tb_shadow_t tb_shadow_default();
  tb_shadow_t value;
  value.dead_hl = 4;
  value.dead_lh = 4;
  value.min_on = 10;
  value.min_off = 10;
  value.phases = 8;
  value.phases_min = 1;
  value.period = 333;
  value.window_max = tm_reset("CBS_WINDOW.I_MAX");
  value.window_min = tb_sext(tm_reset("CBS_WINDOW.I_MIN"), 11);
  return value;
endfunction

function automatic void tb_shadow_reset();
  shadow_written = tb_shadow_default();
  shadow_committed = tb_shadow_default();
  commit_pending = 0;
endfunction

// REGISTER NAMES
function automatic int unsigned ag_reg(input string name);
  /* verilator no_inline_task */
  int offset;
  offset = tb_reg_offset(name);
  if (offset < 0) $fatal(1, "register %s is not in the map", name);
  return offset;
endfunction

// Offsets of the registers that the shadow follows, looked up once.
int unsigned shadow_dead_addr;
int unsigned shadow_mintime_addr;
int unsigned shadow_phases_addr;
int unsigned shadow_period_addr;
int unsigned shadow_window_addr;

initial begin
  shadow_dead_addr = ag_reg("DPWM_DEAD");
  shadow_mintime_addr = ag_reg("DPWM_MINTIME");
  shadow_phases_addr = ag_reg("PHASES");
  shadow_period_addr = ag_reg("DPWM_PERIOD");
  shadow_window_addr = ag_reg("CBS_WINDOW");
end

function automatic void tb_shadow_note(input int unsigned addr, input int unsigned data);
  if (addr == shadow_dead_addr) begin
    shadow_written.dead_hl = data[5:0];
    shadow_written.dead_lh = data[13:8];
  end else if (addr == shadow_mintime_addr) begin
    shadow_written.min_on = data[7:0];
    shadow_written.min_off = data[15:8];
  end else if (addr == shadow_phases_addr) begin
    shadow_written.phases = data[3:0];
    shadow_written.phases_min = data[11:8];
  end else if (addr == shadow_period_addr) begin
    shadow_written.period = data[9:0];
  end else if (addr == shadow_window_addr) begin
    shadow_written.window_max = tb_sext(data[10:0], 11);
    shadow_written.window_min = tb_sext(data[26:16], 11);
  end
endfunction

// TRANSFER
// One process drives the bus and every task hands it a request. Keeping the
// handshake out of the tasks keeps each call small, since both simulators
// expand a task with timing at every place it is called.
bit             apb_busy = 1'b0;
bit             apb_request = 1'b0;
bit             apb_request_write;
int unsigned    apb_request_addr;
int unsigned    apb_request_wdata;
logic [3:0]     apb_request_strb;
int unsigned    apb_reply_rdata;
bit             apb_reply_slverr;

initial begin
  forever begin
    int waits;
    int resets_at_entry;
    wait (apb_request);
    apb_reply_rdata = 0;
    apb_reply_slverr = 0;
    apb_aborted = 0;
    resets_at_entry = reset_count;

    // a reset during the idle cycles drops the transfer
    repeat ($urandom_range(apb_idle_max, 0)) @(posedge clk);
    while (rst_n !== 1'b1) @(posedge clk);
    if (reset_count != resets_at_entry) begin
      apb_aborted = 1;
    end else begin
      // setup phase
      @(posedge clk);
      apb_psel <= 1'b1;
      apb_penable <= 1'b0;
      apb_pwrite <= apb_request_write;
      apb_paddr <= apb_request_addr[ApbAddrW-1:0];
      apb_pwdata <= apb_request_write ? apb_request_wdata : $urandom();
      apb_pstrb <= apb_request_write ? apb_request_strb : 4'b0000;
      apb_pprot <= 3'($urandom_range(7, 0));

      // access phase, PREADY sampled half a cycle before the completing edge
      @(posedge clk);
      apb_penable <= 1'b1;
      waits = 0;
      forever begin
        @(negedge clk);
        if (rst_n !== 1'b1) begin
          apb_aborted = 1;
          break;
        end
        if (apb_pready === 1'b1) break;
        waits++;
        if (waits > ApbWaitMax) begin
          $error("APB: PREADY low for %0d cycles at 0x%03h", waits, apb_request_addr);
          break;
        end
      end
      if (!apb_aborted) begin
        apb_reply_rdata = apb_prdata;
        apb_reply_slverr = apb_pslverr;
        if ($isunknown(apb_prdata) && !apb_request_write)
          $error("APB: unknown read data at 0x%03h", apb_request_addr);
        @(posedge clk);
      end
      apb_psel <= 1'b0;
      apb_penable <= 1'b0;
      apb_transfers++;
      if (apb_reply_slverr) apb_slverrs++;
    end
    apb_request = 1'b0;
  end
end

task automatic ag_apb_access(input bit write, input int unsigned addr, input int unsigned wdata,
                             input logic [3:0] strb, output int unsigned rdata, output bit slverr);
  while (apb_busy) @(posedge clk);
  apb_busy = 1'b1;
  apb_request_write = write;
  apb_request_addr = addr;
  apb_request_wdata = wdata;
  apb_request_strb = strb;
  apb_request = 1'b1;
  wait (!apb_request);
  rdata = apb_reply_rdata;
  slverr = apb_reply_slverr;
  apb_busy = 1'b0;
endtask

task automatic ag_apb_write(input int unsigned addr, input int unsigned data, output bit slverr);
  int unsigned unused;
  ag_apb_access(1'b1, addr, data, 4'b1111, unused, slverr);
endtask

task automatic ag_apb_read(input int unsigned addr, output int unsigned data, output bit slverr);
  ag_apb_access(1'b0, addr, 0, 4'b0000, data, slverr);
endtask

// REGISTER ACCESS
task automatic ag_reg_write(input int unsigned addr, input int unsigned data);
  bit slverr;
  ag_apb_write(addr, data, slverr);
  if (apb_aborted) return;
  if (slverr) $error("APB: PSLVERR on write of 0x%08h to 0x%03h", data, addr);
  else tb_shadow_note(addr, data);
endtask

task automatic ag_reg_read(input int unsigned addr, output int unsigned data);
  bit slverr;
  ag_apb_read(addr, data, slverr);
  if (!apb_aborted && slverr) $error("APB: PSLVERR on read of 0x%03h", addr);
endtask

// BENCH TASKS
task automatic ag_enable(input bit on = 1'b1);
  ag_reg_write(ag_reg("CTRL"), {31'd0, on});
endtask

task automatic ag_mode(input int mode);
  ag_reg_write(ag_reg("MODE"), mode & 3);
endtask

task automatic ag_phases(input int n);
  ag_reg_write(ag_reg("PHASES"), (shadow_written.phases_min << 8) | (n & 15));
endtask

task automatic ag_phases_min(input int n);
  ag_reg_write(ag_reg("PHASES"), ((n & 15) << 8) | shadow_written.phases);
endtask

task automatic ag_plant(input int l_nh, input int c_uf, input int esr_uohm, input int vin_mv);
  ag_reg_write(ag_reg("PLANT_L"), l_nh);
  ag_reg_write(ag_reg("PLANT_C"), c_uf);
  ag_reg_write(ag_reg("PLANT_ESR"), esr_uohm);
  ag_reg_write(ag_reg("PLANT_VIN"), vin_mv);
endtask

task automatic ag_commit();
  int unsigned pending;
  int waited;
  commit_pending = 1;
  ag_reg_write(ag_reg("COMMIT"), 1);
  waited = 0;
  pending = 1;
  while (pending[0] && waited < CommitWaitMax) begin
    repeat (32) @(posedge clk);
    waited += 32;
    ag_reg_read(ag_reg("COMMIT"), pending);
    if (apb_aborted) return;
  end
  if (pending[0]) $error("commit still pending after %0d clocks", waited);
  shadow_committed = shadow_written;
  commit_pending = 0;
endtask

task automatic ag_vref_ramp(input int target_mv, input real slew_mv_per_us);
  int slew_uv;
  slew_uv = $rtoi(slew_mv_per_us * 1000.0 + 0.5);
  if (slew_uv < 1 || slew_uv > 16'hffff) $error("ag_vref_ramp: slew %f mV/us out of range", slew_mv_per_us);
  ag_reg_write(ag_reg("VREF_SLEW"), slew_uv);
  ag_reg_write(ag_reg("VREF_TARGET"), target_mv);
endtask

// EVENT LOG
// One entry as software reads it, through EVT_INDEX and the snapshot registers.
typedef struct {
  bit valid;
  int seq;
  bit dir;  // 1 step up, 0 release
  int fallback_reason;
  int dv_peak;  // v - vref, voltage LSB
  int di_est;  // current LSB
  int t_on_ticks;
  int t_off_ticks;
  int t_hold;
  int settle_cycles;
  int takeover;
  int trip_ts;
} tb_event_t;

localparam int TbFallbackNone = 0;
localparam int TbFallbackVoltInvalid = 1;
localparam int TbFallbackSumInvalid = 2;
localparam int TbFallbackPlausibility = 3;
localparam int TbFallbackHeadroom = 4;
localparam int TbFallbackRadicand = 5;
localparam int TbFallbackProtection = 6;
localparam int TbFallbackSaturated = 7;
localparam int TbFallbackNotSettled = 8;
localparam int TbFallbackFalseTrip = 9;

function automatic string tb_fallback_name(input int reason);
  case (reason)
    TbFallbackNone:         return "None";
    TbFallbackVoltInvalid:  return "VoltInvalid";
    TbFallbackSumInvalid:   return "SumInvalid";
    TbFallbackPlausibility: return "Plausibility";
    TbFallbackHeadroom:     return "Headroom";
    TbFallbackRadicand:     return "Radicand";
    TbFallbackProtection:   return "Protection";
    TbFallbackSaturated:    return "Saturated";
    TbFallbackNotSettled:   return "NotSettled";
    TbFallbackFalseTrip:    return "FalseTrip";
    default:                return $sformatf("reason %0d", reason);
  endcase
endfunction

function automatic int tb_sext(input int unsigned value, input int bits);
  int shift;
  shift = 32 - bits;
  return int'(value << shift) >>> shift;
endfunction

function automatic string tb_event_text(input tb_event_t entry);
  if (!entry.valid) return "no entry";
  return $sformatf("seq %0d %s %s, peak %0d LSB, di %0d LSB, t_on %0d t_off %0d t_hold %0d, settle %0d, takeover %0d, trip_ts %0d",
                   entry.seq, entry.dir ? "up" : "release", tb_fallback_name(entry.fallback_reason),
                   entry.dv_peak, entry.di_est, entry.t_on_ticks, entry.t_off_ticks, entry.t_hold,
                   entry.settle_cycles, entry.takeover, entry.trip_ts);
endfunction

// The index write latches a snapshot, so the reads that follow belong together.
task automatic ag_event_read(input int age, output tb_event_t entry);
  int unsigned info;
  int unsigned peak;
  int unsigned di;
  int unsigned times;
  int unsigned hold;
  int unsigned settle;
  int unsigned takeover;
  ag_reg_write(ag_reg("EVT_INDEX"), age & 15);
  ag_reg_read(ag_reg("EVT_INFO"), info);
  ag_reg_read(ag_reg("EVT_PEAK"), peak);
  ag_reg_read(ag_reg("EVT_DI"), di);
  ag_reg_read(ag_reg("EVT_TIMES"), times);
  ag_reg_read(ag_reg("EVT_HOLD"), hold);
  ag_reg_read(ag_reg("EVT_SETTLE"), settle);
  ag_reg_read(ag_reg("EVT_TAKEOVER"), takeover);
  entry.valid = info[0];
  entry.dir = info[1];
  entry.fallback_reason = int'(info[7:4]);
  entry.seq = int'(info[31:16]);
  entry.dv_peak = tb_sext(peak & 32'h3fff, DevW);
  entry.di_est = tb_sext(di & 32'h7fff, ISumW);
  entry.t_on_ticks = int'(times[12:0]);
  entry.t_off_ticks = int'(times[28:16]);
  entry.t_hold = int'(hold[12:0]);
  entry.settle_cycles = int'(settle[23:0]);
  entry.takeover = int'(takeover[15:0]);
  entry.trip_ts = int'(takeover[31:16]);
  if (peak != 32'(entry.dv_peak) || di != 32'(entry.di_est))
    $error("event log: EVT_PEAK 0x%08h or EVT_DI 0x%08h not sign-extended", peak, di);
  win_check_entry(entry);
endtask

task automatic ag_event_count(output int total, output int lost);
  int unsigned count;
  ag_reg_read(ag_reg("EVT_COUNT"), count);
  total = int'(count[15:0]);
  lost = int'(count[31:16]);
endtask

// CAPTURE
localparam int TRANSIENT = 0;
localparam int FAULT = 1;
localparam int SOFTWARE = 2;
localparam longint CaptureWaitMax = 400_000;  // clocks

typedef struct {
  int  code;
  bit  v_ok;
  int  isum;  // current LSB
  bit  isum_ok;
  int  high;  // high-side gates, phase 0 in bit 0
  bit  event_open;
  bit  override_run;
  bit  kill;
  int  duty_high;  // duty bits 15:8
  int  ts;
} tb_cap_entry_t;

function automatic tb_cap_entry_t tb_cap_decode(input logic [63:0] word);
  tb_cap_entry_t entry;
  entry.code = int'(word[11:0]);
  entry.v_ok = word[12];
  entry.isum = tb_sext(32'(word[27:13]), ISumW);
  entry.isum_ok = word[28];
  entry.high = int'(word[36:29]);
  entry.event_open = word[37];
  entry.override_run = word[38];
  entry.kill = word[39];
  entry.duty_high = int'(word[47:40]);
  entry.ts = int'(word[63:48]);
  return entry;
endfunction

// PRE and POST are taken at the arm, so they are written first.
task automatic ag_capture_arm(input int trigger, input int pre, input int post);
  ag_reg_write(ag_reg("CAP_CTRL"), trigger & 3);
  ag_reg_write(ag_reg("CAP_COUNT"), ((post & 16'h07ff) << 16) | (pre & 16'h07ff));
  ag_reg_write(ag_reg("CAP_CMD"), 1);
endtask

task automatic ag_capture_trigger();
  ag_reg_write(ag_reg("CAP_CMD"), 2);
endtask

// Waits for DONE, then reads every entry from the oldest on. A capture that
// never completes is an error and returns no entry.
task automatic ag_capture_dump(output tb_cap_entry_t entries[$], input longint wait_max = CaptureWaitMax);
  int unsigned status;
  int count;
  longint start;
  entries.delete();
  start = tb_clock();
  ag_reg_read(ag_reg("CAP_STATUS"), status);
  while (!status[2] && tb_clock() - start < wait_max) begin
    repeat (64) @(posedge clk);
    ag_reg_read(ag_reg("CAP_STATUS"), status);
  end
  if (!status[2]) begin
    $error("capture: DONE not set after %0d clocks, CAP_STATUS 0x%08h", tb_clock() - start, status);
    return;
  end
  count = int'(status[14:4]);
  ag_reg_write(ag_reg("CAP_INDEX"), 0);
  for (int i = 0; i < count; i++) begin
    int unsigned low;
    int unsigned high;
    ag_reg_read(ag_reg("CAP_DATA_LO"), low);
    ag_reg_read(ag_reg("CAP_DATA_HI"), high);
    entries.push_back(tb_cap_decode({high, low}));
  end
endtask

// STROBE LOG
// Every voltage strobe that the rig hands to the block, with its code and the
// stage's summed current at that instant. The log keeps the last 32,768
// strobes, four times the span of the block's 16-bit timestamp.
localparam int VlogDepth = 32768;

longint vlog_clock[VlogDepth];
int     vlog_code [VlogDepth];
real    vlog_amps [VlogDepth];
longint vlog_count = 0;

always @(posedge clk) begin
  if (rst_n === 1'b1 && vout_stb === 1'b1) begin
    real amps;
    amps = 0.0;
    for (int k = 0; k < NumPhases; k++) amps += tb_iph(k);
    vlog_clock[vlog_count % VlogDepth] = tb_clock() - 1;
    vlog_code[vlog_count % VlogDepth] = int'(vout_code);
    vlog_amps[vlog_count % VlogDepth] = amps;
    vlog_count++;
  end
end

// index of the first logged strobe at or after a rig clock, -1 when none
function automatic longint vlog_at_or_after(input longint clock);
  longint first;
  first = vlog_count > VlogDepth ? vlog_count - VlogDepth : 0;
  for (longint i = vlog_count - 1; i >= first; i--) begin
    if (vlog_clock[i % VlogDepth] < clock) return i + 1 < vlog_count ? i + 1 : -1;
  end
  return vlog_count > first ? first : -1;
endfunction

// TIMESTAMPS
// The block stamps a sample with its own 16-bit clock count, which starts at
// 0 out of reset. ts_base is the rig clock of count 0, modulo 2^16, found by
// matching a capture against the strobe log, and forgotten at every reset.
longint ts_base = -1;
int     ts_base_resets = -1;

function automatic bit tb_ts_known();
  return ts_base >= 0 && ts_base_resets == reset_count;
endfunction

// the latest rig clock, not in the future, that carries this timestamp
function automatic longint tb_ts_clock(input int ts);
  longint now;
  longint back;
  now = tb_clock() - 1;
  back = (now - ts_base - longint'(ts)) % 65536;
  if (back < 0) back += 65536;
  return now - back;
endfunction

function automatic int tb_ts_of(input longint clock);
  longint value;
  value = (clock - ts_base) % 65536;
  if (value < 0) value += 65536;
  return int'(value);
endfunction

// Finds the strobe that the first entry belongs to, with the next entries
// matching in code and spacing. Returns its log index, or -1.
function automatic longint tb_cap_align(ref tb_cap_entry_t entries[$], input int check = 16);
  longint first;
  int n;
  n = entries.size() < check ? entries.size() : check;
  if (n == 0) return -1;
  first = vlog_count > VlogDepth ? vlog_count - VlogDepth : 0;
  for (longint j = vlog_count - n; j >= first; j--) begin
    longint base;
    bit ok;
    base = (vlog_clock[j % VlogDepth] - longint'(entries[0].ts)) % 65536;
    if (base < 0) base += 65536;
    ok = 1'b1;
    for (int i = 0; i < n && ok; i++) begin
      longint value;
      value = (vlog_clock[(j + i) % VlogDepth] - base) % 65536;
      if (value < 0) value += 65536;
      if (vlog_code[(j + i) % VlogDepth] != entries[i].code || value != entries[i].ts) ok = 1'b0;
    end
    if (ok) begin
      ts_base = base;
      ts_base_resets = reset_count;
      return j;
    end
  end
  return -1;
endfunction

// A software capture of a few entries, matched against the strobe log, gives
// the timestamp base without any event.
task automatic tb_ts_calibrate();
  tb_cap_entry_t entries[$];
  longint index;
  ag_capture_arm(SOFTWARE, 0, 12);
  ag_capture_trigger();
  ag_capture_dump(entries, 20_000);
  index = tb_cap_align(entries, 12);
  if (index < 0) $error("timestamps: no strobe run matches the %0d captured entries", entries.size());
  else $display("timestamps: block count 0 at rig clock %0d modulo 65536", ts_base);
endtask
