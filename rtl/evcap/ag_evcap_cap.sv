// Capture of one 64-bit entry per voltage beat around a trigger, in a 1024-entry RAM.
module ag_evcap_cap
  import ag_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  cfg_cap_t                    cfg_i,
    input  vsample_t                    vout_i,
    input  isum_t                       isum_i,
    input  duty_t                       duty_i,
    input  gate_t       [NumPhases-1:0] gate_i,
    input  logic                        event_open_i,
    input  logic                        override_busy_i,
    input  logic                        kill_i,
    input  logic                        trip_i,
    input  logic                        fault_new_i,
    input  logic                        arm_i,
    input  logic                        sw_trigger_i,
    output cap_status_t                 status_o,
    output logic                        done_o,
    input  logic                        rd_req_i,
    input  logic        [ CapAddrW-1:0] rd_addr_i,
    output logic                        rd_valid_o,
    output logic        [ CapWidth-1:0] rd_data_o
);

  `include "ag_assert.svh"

  localparam logic [CapCountW-1:0] Depth = CapCountW'(CapDepth);
  localparam int unsigned DutyHighW = 8;

  typedef logic [CapCountW-1:0] count_t;
  typedef logic [CapAddrW-1:0] addr_t;

  typedef struct packed {
    ts_t                  ts;
    logic [DutyHighW-1:0] duty_high;
    logic                 kill;
    logic                 override_busy;
    logic                 event_open;
    phase_mask_t          gate_high;
    logic                 isum_ok;
    isum_val_t            isum;
    logic                 v_ok;
    vcode_t               code;
  } cap_entry_t;

  // ENTRY
  cap_entry_t entry;

  always_comb begin
    entry.ts            = vout_i.ts;
    entry.duty_high     = duty_i[DutyW-1-:DutyHighW];
    entry.kill          = kill_i;
    entry.override_busy = override_busy_i;
    entry.event_open    = event_open_i;
    for (int k = 0; k < NumPhases; k++) begin
      entry.gate_high[k] = gate_i[k].high;
    end
    entry.isum_ok = isum_i.beat && isum_i.ok;
    entry.isum    = isum_i.amps;
    entry.v_ok    = vout_i.ok;
    entry.code    = vout_i.code;
  end

  // LIMITS TAKEN AT THE ARM
  count_t pre_limit;
  count_t post_room;
  count_t post_limit;

  assign pre_limit  = (cfg_i.pre > Depth) ? Depth : cfg_i.pre;
  assign post_room  = Depth - pre_limit;
  assign post_limit = (cfg_i.post > post_room) ? post_room : cfg_i.post;

  // SEQUENCE
  // A beat is recorded in its clock and written in the next. The capture is
  // done one clock after its last recorded beat, once that write has landed,
  // or one clock after a trigger that needs no post-trigger entry.
  logic   armed_q;
  logic   triggered_q;
  logic   done_q;
  logic   last_q;
  addr_t  wr_addr_q;
  count_t count_q;
  count_t pre_q;
  count_t post_q;
  count_t post_left_q;

  logic   trigger_source;
  logic   stopped;
  logic   record;
  logic   trigger;
  count_t count_rec;

  always_comb begin
    case (cfg_i.trigger)
      TrigTransient: trigger_source = trip_i;
      TrigFault:     trigger_source = fault_new_i;
      default:       trigger_source = sw_trigger_i;
    endcase
  end

  assign stopped   = triggered_q && (post_left_q == '0);
  assign record    = vout_i.beat && armed_q && !stopped && !arm_i;
  assign trigger   = trigger_source && armed_q && !triggered_q && !arm_i;
  assign count_rec = (record && (count_q != Depth)) ? count_q + 1'b1 : count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q     <= 1'b0;
      triggered_q <= 1'b0;
      done_q      <= 1'b0;
      last_q      <= 1'b0;
      wr_addr_q   <= '0;
      count_q     <= '0;
      pre_q       <= '0;
      post_q      <= '0;
      post_left_q <= '0;
    end else if (arm_i) begin
      armed_q     <= 1'b1;
      triggered_q <= 1'b0;
      done_q      <= 1'b0;
      last_q      <= 1'b0;
      wr_addr_q   <= '0;
      count_q     <= '0;
      pre_q       <= pre_limit;
      post_q      <= post_limit;
      post_left_q <= '0;
    end else begin
      last_q <= 1'b0;
      if (record) begin
        wr_addr_q <= wr_addr_q + 1'b1;
      end
      if (trigger) begin
        triggered_q <= 1'b1;
        count_q     <= (count_rec > pre_q) ? pre_q : count_rec;
        post_left_q <= post_q;
        last_q      <= (post_q == '0);
      end else if (record && triggered_q) begin
        count_q     <= count_q + 1'b1;
        post_left_q <= post_left_q - 1'b1;
        last_q      <= (post_left_q == count_t'(1));
      end else begin
        count_q <= count_rec;
      end
      if (last_q) begin
        armed_q <= 1'b0;
        done_q  <= 1'b1;
      end
    end
  end

  // RAM PORT
  // Writes happen only while armed and reads only when the register file
  // found the capture idle or done, so the two never meet. A write would win.
  logic       write_q;
  addr_t      write_addr_q;
  cap_entry_t write_data_q;
  logic       read;
  logic       read_q;
  logic       ram_req;
  addr_t      ram_addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q      <= 1'b0;
      write_addr_q <= '0;
      write_data_q <= '0;
    end else begin
      write_q <= record;
      if (record) begin
        write_addr_q <= wr_addr_q;
        write_data_q <= entry;
      end
    end
  end

  assign read     = rd_req_i && !write_q;
  assign ram_req  = write_q || read;
  assign ram_addr = write_q ? write_addr_q : rd_addr_i;

  ag_ram_sp #(
      .Depth(CapDepth),
      .Width(CapWidth)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (write_q),
      .addr_i (ram_addr),
      .wdata_i(write_data_q),
      .rdata_o(rd_data_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= read;
    end
  end

  // OUTPUTS
  assign status_o.armed     = armed_q;
  assign status_o.triggered = triggered_q;
  assign status_o.done      = done_q;
  assign status_o.count     = count_q;
  assign status_o.start     = wr_addr_q - addr_t'(count_q);
  assign done_o             = last_q;
  assign rd_valid_o         = read_q;

  logic unused_inputs;

  assign unused_inputs = ^{vout_i.why, isum_i.ts, gate_i, duty_i[DutyW-DutyHighW-1:0]};

  // ASSERTIONS
  `AG_ASSERT(OneWritePerBeat, write_q |-> $past(vout_i.beat) && !$past(write_q))
  `AG_ASSERT(WriteWhileArmed, write_q |-> armed_q)
  `AG_ASSERT_NEVER(ReadWhileWriting, rd_req_i && write_q)
  `AG_ASSERT(CountInRange, count_q <= Depth)
  `AG_ASSERT(PreInRange, pre_q <= Depth && post_q <= Depth - pre_q)
  `AG_ASSERT(PostLeftInRange, post_left_q <= post_q)
  `AG_ASSERT(DoneNotArmed, !(done_q && armed_q))
  `AG_ASSERT(DoneIsPulse, done_o |=> !done_o)
  `AG_ASSERT_KNOWN(StatusKnown, status_o)
  `AG_COVER(CaptureDone, done_o)
  `AG_COVER(BufferWraps, record && (wr_addr_q == '1) && !triggered_q)

endmodule
