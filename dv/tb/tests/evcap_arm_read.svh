// CAP_DATA_LO READ IN THE ARM CLOCK
// A finished software capture of 64 entries is read whole, CAP_INDEX is set,
// and CAP_CMD.ARM is written with a CAP_DATA_LO read straight behind it, so
// the read's setup cycle is the arm clock. The read must take its wait state
// and return the low word of the entry at CAP_INDEX of the finished capture,
// and the CAP_DATA_HI read after it that entry's high word (Requests that
// meet, Capture). The arm starts the capture that the next try reads.
localparam int CarTries = 8;
localparam int CarPre = 32;
localparam int CarPost = 32;

typedef struct {
  int unsigned low;
  bit          low_slverr;
  int          low_waits;
  bit          write_slverr;
  int          write_waits;
} car_pair_t;

// The pins are driven here, because the bus process leaves an idle cycle
// between two transfers.
task automatic car_arm_then_read(output car_pair_t result);
  int waits;
  while (apb_busy) @(posedge clk);
  apb_busy = 1'b1;
  @(posedge clk);
  apb_psel <= 1'b1;
  apb_penable <= 1'b0;
  apb_pwrite <= 1'b1;
  apb_paddr <= ApbAddrW'(ag_reg("CAP_CMD"));
  apb_pwdata <= 32'h1;
  apb_pstrb <= 4'b1111;
  apb_pprot <= 3'b000;
  @(posedge clk);
  apb_penable <= 1'b1;
  waits = 0;
  forever begin
    @(negedge clk);
    if (apb_pready === 1'b1 || waits > 8) break;
    waits++;
  end
  result.write_waits = waits;
  result.write_slverr = apb_pslverr;

  // write edge, then the read's setup cycle in the arm clock
  @(posedge clk);
  apb_penable <= 1'b0;
  apb_pwrite <= 1'b0;
  apb_paddr <= ApbAddrW'(ag_reg("CAP_DATA_LO"));
  apb_pwdata <= $urandom();
  apb_pstrb <= 4'b0000;
  @(posedge clk);
  apb_penable <= 1'b1;
  waits = 0;
  forever begin
    @(negedge clk);
    if (apb_pready === 1'b1 || waits > 8) break;
    waits++;
  end
  result.low_waits = waits;
  result.low = apb_prdata;
  result.low_slverr = apb_pslverr;
  @(posedge clk);
  apb_psel <= 1'b0;
  apb_penable <= 1'b0;
  apb_transfers += 2;
  apb_busy = 1'b0;
endtask

task automatic car_wait_strobes(input int count);
  repeat (count) @(posedge clk iff vout_stb === 1'b1);
endtask

// Triggers the armed capture and reads every entry of it once DONE is set.
task automatic car_finish(output logic [63:0] words[$]);
  int unsigned status;
  longint start;
  words.delete();
  car_wait_strobes(CarPre + 8);
  ag_capture_trigger();
  start = tb_clock();
  ag_reg_read(ag_reg("CAP_STATUS"), status);
  while (!status[2] && tb_clock() - start < 20_000) begin
    repeat (16) @(posedge clk);
    ag_reg_read(ag_reg("CAP_STATUS"), status);
  end
  if (!status[2]) begin
    tb_fail($sformatf("capture not done, CAP_STATUS 0x%08h", status));
    return;
  end
  ag_reg_write(ag_reg("CAP_INDEX"), 0);
  for (int i = 0; i < int'(status[14:4]); i++) begin
    int unsigned low;
    int unsigned high;
    ag_reg_read(ag_reg("CAP_DATA_LO"), low);
    ag_reg_read(ag_reg("CAP_DATA_HI"), high);
    words.push_back({high, low});
  end
endtask

task automatic test_evcap_cap_arm_read();
  int indexes[CarTries] = '{44, 5, 63, 20, 0, 37, 52, 11};
  tb_op_t op;
  longint pgood_clocks;
  int misses;
  tb_watchdog(1_000_000);
  op = tb_op_default();
  tb_start(op, tb_soft_slew(op), pgood_clocks);
  tb_wait_us(10.0);
  ag_capture_arm(SOFTWARE, CarPre, CarPost);
  misses = 0;
  foreach (indexes[i]) begin
    logic [63:0] words[$];
    car_pair_t pair;
    int unsigned high;
    bit high_slverr;
    logic [63:0] expected;
    car_finish(words);
    tb_check(words.size() == CarPre + CarPost,
             $sformatf("try %0d: %0d entries in the finished capture", i, words.size()));
    if (words.size() != CarPre + CarPost) break;
    expected = words[indexes[i]];
    ag_reg_write(ag_reg("CAP_INDEX"), indexes[i]);
    car_arm_then_read(pair);
    ag_apb_read(ag_reg("CAP_DATA_HI"), high, high_slverr);
    $display("try %0d: CAP_INDEX %0d: CAP_DATA_LO 0x%08h (%0d wait states, PSLVERR %0d), CAP_DATA_HI 0x%08h (PSLVERR %0d), entry 0x%08h_%08h",
             i, indexes[i], pair.low, pair.low_waits, pair.low_slverr, high, high_slverr,
             expected[63:32], expected[31:0]);
    if (pair.low != expected[31:0] || high != expected[63:32]) misses++;
    tb_check(!pair.write_slverr && pair.write_waits == 0,
             $sformatf("try %0d: CAP_CMD write with %0d wait states, PSLVERR %0d", i,
                       pair.write_waits, pair.write_slverr));
    tb_check(pair.low_waits == 1 && !pair.low_slverr,
             $sformatf("try %0d: CAP_DATA_LO in the arm clock with %0d wait states, PSLVERR %0d",
                       i, pair.low_waits, pair.low_slverr));
    tb_check(pair.low == expected[31:0],
             $sformatf("try %0d: CAP_DATA_LO 0x%08h in the arm clock, entry %0d holds 0x%08h", i,
                       pair.low, indexes[i], expected[31:0]));
    tb_check(!high_slverr && high == expected[63:32],
             $sformatf("try %0d: CAP_DATA_HI 0x%08h (PSLVERR %0d), entry %0d holds 0x%08h", i,
                       high, high_slverr, indexes[i], expected[63:32]));
  end
  $display("evcap_cap_arm_read: %0d of %0d tries returned another entry", misses, CarTries);
  tb_expect_no_fault("evcap_cap_arm_read");
endtask
