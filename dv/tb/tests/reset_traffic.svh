// Reset asserted at random points of a running regulator with bus traffic,
// and a register access in the first cycle after each release.
task automatic test_reset_traffic();
  tb_op_t op;
  longint pgood_clocks;
  int unsigned value;
  bit slverr;

  tb_watchdog(1_500_000);
  op = tb_op_default();

  for (int round = 0; round < 3; round++) begin
    int delay;
    int resets_before;
    bit inside_transfer;
    tb_start(op, 20_000, pgood_clocks);
    tb_wait_us(5.0);

    // traffic on the bus while reset lands
    delay = $urandom_range(400, 20);
    resets_before = reset_count;
    fork
      begin
        while (reset_count == resets_before) begin
          ag_reg_write(ag_reg("VREF_SLEW"), $urandom_range(5000, 500));
          if (reset_count != resets_before) break;
          ag_reg_read(ag_reg("TELEM_V"), value);
        end
      end
      begin
        tb_wait_clocks(delay);
        tb_reset($urandom_range(8, 1));
      end
    join
    inside_transfer = apb_aborted;

    // first cycle after release
    ag_apb_read(ag_reg("ID"), value, slverr);
    tb_check(value == 32'h4147_5057 && !slverr,
             $sformatf("round %0d: first read after reset gave 0x%08h", round, value));
    ag_reg_read(ag_reg("CTRL"), value);
    tb_check(value == 0, $sformatf("round %0d: CTRL 0x%08h after reset", round, value));
    ag_reg_read(ag_reg("VREF_SLEW"), value);
    tb_check(value == 1000, $sformatf("round %0d: VREF_SLEW %0d after reset", round, value));
    ag_reg_read(ag_reg("STATUS"), value);
    tb_check(value[StatusRun] == 1'b0, $sformatf("round %0d: still running after reset", round));
    tb_check(pwmh === '0 && pwml === '0, $sformatf("round %0d: gates on after reset", round));
    $display("round %0d: reset after %0d clocks of traffic at %0.4f V, %s a transfer", round, delay,
             tb_vout(), inside_transfer ? "inside" : "between");

    // let the output fall before the next start
    tb_load(0.0, 0.0);
    tb_load_resistor(0.025);
    tb_wait_us(10.0);
    tb_load_resistor(0.0);
  end
endtask
