localparam int ResetSlewReset = 32'h3E8;  // VREF_SLEW after reset
localparam int ResetStatusReset = 32'h00FF0800;

// Reset at a random point of a cycle in which a high side is on. The read is
// set up in the cycle in which reset rises, or one cycle later.
task automatic reset_in_cycle(input int hold_clocks, input int setup_delay, output int waits,
                              output int unsigned rdata, output bit slverr);
  int delay_ps;
  phase_mask_t high_at;
  @(posedge clk iff |pwmh);
  delay_ps = $urandom_range(2900, 50);
  #(delay_ps * 1ps);
  high_at = pwmh;
  rst_n = 1'b0;
  reset_count++;
  tb_shadow_reset();
  #1ps;
  $display("reset %0d ps into cycle %0d with high sides 0x%02h: gates 0x%02h/0x%02h 1 ps later",
           delay_ps, watch_now + 1, high_at, pwmh, pwml);
  tb_check(pwmh === '0 && pwml === '0, "gates on 1 ps after the reset edge");
  apb_psel = 1'b0;
  apb_penable = 1'b0;
  repeat (hold_clocks) begin
    @(posedge clk);
    #1ps;
    tb_check(pwmh === '0 && pwml === '0, "gates on while reset is held");
  end

  @(negedge clk);
  #1ps;
  rst_n = 1'b1;
  repeat (setup_delay) @(negedge clk);
  #1ps;
  apb_psel = 1'b1;
  apb_penable = 1'b0;
  apb_pwrite = 1'b0;
  apb_paddr = ApbAddrW'(ag_reg("VREF_SLEW"));
  apb_pstrb = 4'b0000;
  @(posedge clk);
  apb_penable <= 1'b1;
  waits = 0;
  forever begin
    @(negedge clk);
    if (apb_pready === 1'b1 || waits > ApbWaitMax) break;
    waits++;
  end
  rdata = apb_prdata;
  slverr = apb_pslverr;
  @(posedge clk);
  apb_psel <= 1'b0;
  apb_penable <= 1'b0;
endtask

task automatic test_reset_under_load();
  localparam real LoadOhm = 0.010;  // 100 A at 1.0 V, and safe with the gates off
  tb_op_t op;
  tb_window_t window;
  longint pgood_clocks;
  int unsigned value;
  bit ok;

  tb_watchdog(1_500_000);
  op = tb_op_default();
  op.load_share = 0.0;
  watch_period = tb_period_ticks(op.fsw_khz);
  tb_plant_setup(op);
  tb_load_resistor(LoadOhm);
  tb_vadc_config(0.0, 0.0, 0, 0.0, 0.0);

  for (int round = 0; round < 3; round++) begin
    int resets_before;
    int waits;
    int unsigned rdata;
    bit slverr;
    int setup_delay;

    // software start
    tb_program(op, 20_000);
    ag_reg_write(ag_reg("VREF_SLEW"), 4321);
    ag_enable(1'b1);
    tb_wait_pgood(mdl_us(300.0), pgood_clocks, ok);
    tb_check(ok, $sformatf("round %0d: no power good after the software start", round));
    tb_wait_us(20.0);
    tb_measure(10.0, window);
    $display("round %0d: power good after %0.1f us, output %0.4f V at %0.1f A", round,
             pgood_clocks / ClockMhz, window.vmean, tb_iload());
    tb_check(window.vmean > 0.99 && window.vmean < 1.01, "output off 1% before the reset");
    tb_expect_no_fault("before the reset");

    // reset inside bus traffic
    setup_delay = round == 1 ? 1 : 0;
    resets_before = reset_count;
    fork
      begin
        while (reset_count == resets_before) begin
          ag_reg_write(ag_reg("IRQ_ENABLE"), $urandom_range(15, 0));
          if (reset_count != resets_before) break;
          ag_reg_read(ag_reg("TELEM_V"), value);
        end
      end
      begin
        tb_wait_clocks($urandom_range(400, 1));
        reset_in_cycle($urandom_range(5, 1), setup_delay, waits, rdata, slverr);
      end
    join

    $display("round %0d: read set up %0d cycles after reset rose waited %0d cycles, VREF_SLEW 0x%08h",
             round, setup_delay, waits, rdata);
    tb_check(waits == (setup_delay == 0 ? 1 : 0),
             $sformatf("PREADY low for %0d cycles, expected %0d", waits, setup_delay == 0 ? 1 : 0));
    tb_check(!slverr && rdata == ResetSlewReset,
             $sformatf("first read returned 0x%08h with PSLVERR %0d", rdata, slverr));
    ag_reg_read(ag_reg("CTRL"), value);
    tb_check(value == 0, $sformatf("CTRL 0x%08h after reset", value));
    ag_reg_read(ag_reg("STATUS"), value);
    tb_check(value == ResetStatusReset, $sformatf("STATUS 0x%08h after reset", value));
    ag_reg_read(ag_reg("FAULT_STATUS"), value);
    tb_check(value == 0, $sformatf("FAULT_STATUS 0x%08h after reset", value));
    tb_wait_us(2.0);
    tb_check(watch_now - watch_any_on > 100, "gates switching after reset without an enable");
  end
endtask
