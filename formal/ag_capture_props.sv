// Ownership of the capture RAM between the capture engine and APB reads, proved with FORMAL and asserted in simulation otherwise.
module ag_capture_props
  import ag_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input cap_status_t                status_o,
    input logic                       cap_rd_req,
    input logic                       cap_rd_valid,
    input logic        [CapAddrW-1:0] cap_rd_addr_i,
    input logic                       ram_req,        // the RAM port as the unit drives it
    input logic                       ram_write,
    input logic        [CapAddrW-1:0] ram_addr,
    input logic                       armed,          // unit state, for the proof lemmas
    input logic                       done
);

  `include "ag_assert.svh"

  // HISTORY
  logic valid_q;
  logic busy_q;
  logic armed_q;
  logic read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      busy_q  <= 1'b0;
      armed_q <= 1'b0;
      read_q  <= 1'b0;
    end else begin
      valid_q <= 1'b1;
      busy_q  <= status_o.armed && !status_o.done;
      armed_q <= armed;
      read_q  <= cap_rd_req;
    end
  end

  // PROPERTIES
`ifdef FORMAL
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  RamOneOwner :
  assert property (@(posedge clk_i) !rst_ni || !(ram_write && cap_rd_req));
  ReadGetsPort :
  assert property (@(posedge clk_i) !rst_ni || !cap_rd_req || (ram_req && !ram_write && ram_addr == cap_rd_addr_i));
  PortOnlyOnDemand :
  assert property (@(posedge clk_i) !rst_ni || ram_req == (ram_write || cap_rd_req));
  WriteWhileArmed :
  assert property (@(posedge clk_i) !rst_ni || !ram_write || (armed && armed_q));
  ReadWhileIdle :
  assert property (@(posedge clk_i) !rst_ni || !cap_rd_req || !busy_q);
  ReadReturns :
  assert property (@(posedge clk_i) !rst_ni || !valid_q || cap_rd_valid == read_q);

  DoneNotArmed :
  assert property (@(posedge clk_i) !rst_ni || !(armed && done));

  ReadAfterCapture :
  cover property (@(posedge clk_i) rst_ni && cap_rd_req && status_o.done && status_o.count > '0);
  ReadBeforeArm :
  cover property (@(posedge clk_i) rst_ni && cap_rd_req && status_o.armed);
`else
  `AG_ASSERT_NEVER(RamOneOwner, ram_write && cap_rd_req)
  `AG_ASSERT(ReadGetsPort, cap_rd_req |-> ram_req && !ram_write && ram_addr == cap_rd_addr_i)
  `AG_ASSERT(PortOnlyOnDemand, ram_req == (ram_write || cap_rd_req))
  `AG_ASSERT(WriteWhileArmed, ram_write |-> armed && $past(armed))
  `AG_ASSERT(ReadWhileIdle, cap_rd_req |-> !$past(status_o.armed && !status_o.done))
  `AG_ASSERT(ReadReturns, valid_q |-> cap_rd_valid == $past(cap_rd_req))

  `AG_ASSERT_NEVER(DoneNotArmed, armed && done)

  `AG_COVER(ReadAfterCapture, cap_rd_req && status_o.done && status_o.count > '0)
  `AG_COVER(ReadBeforeArm, cap_rd_req && status_o.armed)
`endif

endmodule
