// APB4 slave front end with registered read data and one slow read with a wait state.
module ag_regs_apb
  import ag_pkg::*;
  import ag_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  reg_addr_t             paddr_i,
    input  reg_word_t             pwdata_i,
    input  logic      [StrbW-1:0] pstrb_i,
    input  logic      [      2:0] pprot_i,
    output reg_word_t             prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,

    // DECODE OF PADDR
    input reg_word_t rdata_i,
    input logic addr_err_i,  // unmapped, or a write to a read-only register
    input logic [NumCoefBanks-1:0] lock_select_i,  // coefficient bank addressed by a write
    input logic [NumCoefBanks-1:0] bank_in_use_i,

    // SLOW READ
    input  logic      slow_read_i,    // PADDR and PWRITE select the slow read
    input  logic      slow_refuse_i,  // its source is busy
    input  reg_word_t slow_data_i,    // valid in the clock after slow_req_o
    output logic      slow_req_o,
    output logic      slow_done_o,

    // REGISTER ACCESS
    output logic      write_o,
    output logic      read_o,
    output reg_word_t wmask_o
);

  `include "ag_assert.svh"

  reg_word_t                    rdata_q;
  logic                         addr_err_q;
  logic      [NumCoefBanks-1:0] lock_select_q;
  logic                         access;
  logic                         setup;
  logic                         fail;
  logic                         slow_req_q;
  logic                         slow_sel_q;
  logic                         slow_refuse_q;

  // HANDSHAKE
  // PREADY follows the internal reset, so a transfer that meets the reset
  // waits and is only accepted once the register file has left it. A slow
  // read adds the one wait state in which its source is read.
  assign pready_o = rst_ni && !slow_req_q;
  assign access   = psel_i && penable_i;
  assign setup    = psel_i && !penable_i;
  assign fail     = addr_err_q || slow_refuse_q || ((lock_select_q & bank_in_use_i) != '0);

  // SLOW READ
  // The request and the refusal are judged in the setup cycle only, like the
  // data of every other read. The refusal is kept for the whole transfer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slow_req_q    <= 1'b0;
      slow_sel_q    <= 1'b0;
      slow_refuse_q <= 1'b0;
    end else begin
      slow_req_q <= setup && slow_read_i && !slow_refuse_i && !addr_err_i;
      slow_sel_q <= slow_req_q;
      if (setup) begin
        slow_refuse_q <= slow_read_i && slow_refuse_i;
      end
    end
  end

  assign slow_req_o  = slow_req_q;
  assign slow_done_o = access && slow_sel_q;

  // SETUP CAPTURE
  // Read data and the address checks are captured while a transfer is set up
  // or waits, so PRDATA and PSLVERR leave flops. These flops carry no reset:
  // a read held through the reset release must return the values that the
  // registers hold after it, and the output gating covers their unknown
  // start. Whether a bank is in use is still judged in the access cycle.
  always_ff @(posedge clk_i) begin
    if (psel_i && !(penable_i && pready_o)) begin
      rdata_q       <= rdata_i;
      addr_err_q    <= addr_err_i;
      lock_select_q <= lock_select_i;
    end
  end

  always_comb begin
    prdata_o = '0;
    if (access && !pwrite_i && !fail) begin
      prdata_o = slow_sel_q ? slow_data_i : rdata_q;
    end
  end

  assign pslverr_o = access && pready_o && fail;

  // TRANSFER STROBES
  assign write_o   = access && pready_o && pwrite_i && !fail;
  assign read_o    = access && pready_o && !pwrite_i && !fail;

  always_comb begin
    for (int i = 0; i < StrbW; i++) begin
      wmask_o[8*i+:8] = {8{pstrb_i[i]}};
    end
  end

  // PROTOCOL CHECKS
  `AG_ASSERT_KNOWN(PselKnown, psel_i)
  `AG_ASSERT_KNOWN(PreadyKnown, pready_o)
  `AG_ASSERT(RequestKnown, psel_i |-> !$isunknown({penable_i, pwrite_i, paddr_i, pstrb_i}))
  // Capture RAM words are unknown until a capture writes them
  `AG_ASSERT(ResponseKnown, access |-> !$isunknown(pslverr_o) && (slow_sel_q || !$isunknown
                            (prdata_o)))
  `AG_ASSERT(SlowWaitsOnce, slow_req_q |=> !slow_req_q && pready_o)
  `AG_ASSERT(SlowInAccess, slow_req_q |-> access && !pwrite_i)
  `AG_ASSERT(EnableNeedsSelect, penable_i |-> psel_i)
  `AG_ASSERT(EnableAfterSetup, $rose(penable_i) |-> $past(psel_i && !penable_i))
  `AG_ASSERT(SetupThenAccess, psel_i && !penable_i |=> psel_i && penable_i)
  `AG_ASSERT(RequestStable, psel_i && !(penable_i && pready_o) |=> psel_i && $stable(paddr_i)
                            && $stable(pwrite_i) && $stable(pstrb_i) && $stable(pprot_i)
                            && (!pwrite_i || $stable(pwdata_i)))

endmodule
