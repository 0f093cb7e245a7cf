// RAM wrapper testbench over the flop and the macro mappings.
`timescale 1ns / 1ps

module tb_ram_sp;

  // SETTINGS
  localparam time ClockPeriod = 3.0ns;
  localparam int SmallDepth = 64;
  localparam int SmallWidth = 32;
  localparam int LargeDepth = 1024;
  localparam int LargeWidth = 64;
  localparam int NumOps = 20_000;
  localparam int WatchdogCycles = NumOps + 1000;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  // DUTS
  logic                          small_req;
  logic                          small_we;
  logic [$clog2(SmallDepth)-1:0] small_addr;
  logic [        SmallWidth-1:0] small_wdata;
  logic [        SmallWidth-1:0] small_rdata;
  logic                          large_req;
  logic                          large_we;
  logic [$clog2(LargeDepth)-1:0] large_addr;
  logic [        LargeWidth-1:0] large_wdata;
  logic [        LargeWidth-1:0] large_rdata;

  ag_ram_sp #(
      .Depth(SmallDepth),
      .Width(SmallWidth)
  ) u_small (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .req_i  (small_req),
      .we_i   (small_we),
      .addr_i (small_addr),
      .wdata_i(small_wdata),
      .rdata_o(small_rdata)
  );

  ag_ram_sp #(
      .Depth(LargeDepth),
      .Width(LargeWidth)
  ) u_large (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .req_i  (large_req),
      .we_i   (large_we),
      .addr_i (large_addr),
      .wdata_i(large_wdata),
      .rdata_o(large_rdata)
  );

  // REFERENCE CONTENTS
  logic [SmallWidth-1:0] small_model  [int];
  logic [LargeWidth-1:0] large_model  [int];
  logic [SmallWidth-1:0] small_expect;
  logic [LargeWidth-1:0] large_expect;
  logic                  small_known;
  logic                  large_known;
  int                    errors;
  int                    small_reads;
  int                    large_reads;

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  // Read data must hold the last read word through idle and write clocks.
  always @(negedge clk) begin
    if (rst_n && small_known && small_rdata !== small_expect) begin
      fail($sformatf("small read %h, expected %h", small_rdata, small_expect));
    end
    if (rst_n && large_known && large_rdata !== large_expect) begin
      fail($sformatf("large read %h, expected %h", large_rdata, large_expect));
    end
  end

  string test_name;
  int    seed;
  int    addr;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "ram_sp";
    if (test_name != "ram_sp") $fatal(1, "unknown test %s", test_name);
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n       = 1'b0;
    small_req   = 1'b0;
    large_req   = 1'b0;
    small_we    = 1'b0;
    large_we    = 1'b0;
    small_addr  = '0;
    large_addr  = '0;
    small_wdata = '0;
    large_wdata = '0;
    small_known = 1'b0;
    large_known = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int i = 0; i < NumOps; i++) begin
      @(posedge clk);
      #0.1;
      // Results of the reads issued at this edge
      if (small_req && !small_we) begin
        small_known  = small_model.exists(int'(small_addr));
        small_expect = small_known ? small_model[int'(small_addr)] : 'x;
        small_reads += int'(small_known);
      end
      if (large_req && !large_we) begin
        large_known  = large_model.exists(int'(large_addr));
        large_expect = large_known ? large_model[int'(large_addr)] : 'x;
        large_reads += int'(large_known);
      end

      small_req = ($urandom_range(3) != 0);
      small_we = (i < SmallDepth) || ($urandom_range(2) == 0);
      small_addr = (i < SmallDepth) ? i : $urandom_range(SmallDepth - 1);
      small_wdata = $urandom();
      if (small_req && small_we) small_model[int'(small_addr)] = small_wdata;

      // Mostly near addresses so that rows are read back soon after writes
      addr = (i < 200) ?
          $urandom_range(LargeDepth - 1) : (int'(large_addr) + $urandom_range(600)) % LargeDepth;
      large_req = ($urandom_range(3) != 0);
      large_we = ($urandom_range(2) == 0);
      large_addr = addr;
      large_wdata = {$urandom(), $urandom()};
      if (large_req && large_we) large_model[int'(large_addr)] = large_wdata;
    end

    if (small_reads < NumOps / 4 || large_reads < NumOps / 8) begin
      fail($sformatf("only %0d and %0d reads checked", small_reads, large_reads));
    end
    $display("checked %0d small and %0d large reads", small_reads, large_reads);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS %s", test_name);
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog");
  end

endmodule
