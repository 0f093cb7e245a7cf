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
} tb_shadow_t;

tb_shadow_t shadow_written;
tb_shadow_t shadow_committed;
bit commit_pending;

function automatic tb_shadow_t tb_shadow_default();
  tb_shadow_t value;
  value.dead_hl = 4;
  value.dead_lh = 4;
  value.min_on = 10;
  value.min_off = 10;
  value.phases = 8;
  value.phases_min = 1;
  value.period = 333;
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

initial begin
  shadow_dead_addr = ag_reg("DPWM_DEAD");
  shadow_mintime_addr = ag_reg("DPWM_MINTIME");
  shadow_phases_addr = ag_reg("PHASES");
  shadow_period_addr = ag_reg("DPWM_PERIOD");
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
