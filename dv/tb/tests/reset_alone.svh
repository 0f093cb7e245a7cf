// Reset alone in a running regulator with bus traffic: every gate drops without
// a clock edge, and a write in the first cycle after release waits and lands.

// Asserts reset at a random point in the cycle and releases it with a write
// already in its setup phase, so the transfer meets the internal reset hold.
task automatic mdl_reset_now(input int clocks, input int unsigned addr, input int unsigned data,
                             output int waits);
  int delay_ps;
  delay_ps = $urandom_range(2900, 50);
  #(delay_ps * 1ps);
  rst_n = 1'b0;
  reset_count++;
  tb_shadow_reset();
  $display("reset asserted at %0t, cycle %0d, gates 0x%02h/0x%02h", $time, mdl_cycle, pwmh, pwml);
  #1ps;
  tb_check(pwmh === '0 && pwml === '0,
           $sformatf("gates 0x%02h/0x%02h 1 ps after reset, %0d ps into the cycle", pwmh, pwml,
                     delay_ps));
  apb_psel = 1'b0;
  apb_penable = 1'b0;
  repeat (clocks) @(posedge clk);
  tb_check(pwmh === '0 && pwml === '0, "gates on while reset is held");

  // Release just after the falling edge, because the pin checker samples at
  // that edge and must see the reset at least once.
  @(negedge clk);
  #1ps;
  rst_n = 1'b1;
  apb_psel = 1'b1;
  apb_penable = 1'b0;
  apb_pwrite = 1'b1;
  apb_paddr = addr[ApbAddrW-1:0];
  apb_pwdata = data;
  apb_pstrb = 4'b1111;
  @(posedge clk);
  apb_penable <= 1'b1;
  waits = 0;
  forever begin
    @(negedge clk);
    if (apb_pready === 1'b1 || waits > ApbWaitMax) break;
    waits++;
  end
  tb_check(apb_pslverr !== 1'b1, "PSLVERR on the write in the first cycle after reset");
  @(posedge clk);
  apb_psel <= 1'b0;
  apb_penable <= 1'b0;
endtask

task automatic test_reset_alone();
  tb_op_t op;
  int unsigned value;

  tb_watchdog(1_500_000);
  op = tb_op_default();
  op.load_share = 0.5;

  for (int round = 0; round < 3; round++) begin
    int resets_before;
    int waits;
    int gates_seen;
    bit slverr;
    mdl_start(op);

    // wait for both gates of some phase to be busy, then reset inside the traffic
    gates_seen = 0;
    while (gates_seen < 50) begin
      @(posedge clk);
      if (|pwmh) gates_seen++;
    end
    resets_before = reset_count;
    fork
      begin
        while (reset_count == resets_before) begin
          ag_reg_write(ag_reg("IRQ_ENABLE"), $urandom_range(15, 0));
          if (reset_count != resets_before) break;
          ag_reg_read(ag_reg("TELEM_DUTY"), value);
        end
      end
      begin
        tb_wait_clocks($urandom_range(300, 1));
        mdl_reset_now($urandom_range(6, 1), ag_reg("VREF_SLEW"), 4321, waits);
      end
    join

    // the write met the reset hold, waited, and landed
    $display("round %0d: write in the first cycle after reset waited %0d cycles", round, waits);
    tb_check(waits >= 1 && waits <= 3,
             $sformatf("PREADY low for %0d cycles on the first access after reset", waits));
    ag_apb_read(ag_reg("VREF_SLEW"), value, slverr);
    tb_check(value == 4321 && !slverr, $sformatf("VREF_SLEW read 0x%08h after the first write",
                                                 value));

    // reset values
    ag_reg_read(ag_reg("CTRL"), value);
    tb_check(value == 0, $sformatf("CTRL 0x%08h after reset", value));
    ag_reg_read(ag_reg("FAULT_STATUS"), value);
    tb_check(value == 0, $sformatf("FAULT_STATUS 0x%08h after reset", value));
    ag_reg_read(ag_reg("IRQ_ENABLE"), value);
    tb_check(value == 0, $sformatf("IRQ_ENABLE 0x%08h after reset", value));
    tb_check(pwmh === '0 && pwml === '0, "gates on after reset");

    tb_load(0.0, 0.0);
    tb_load_resistor(0.025);
    tb_wait_us(10.0);
    tb_load_resistor(0.0);
  end
endtask
