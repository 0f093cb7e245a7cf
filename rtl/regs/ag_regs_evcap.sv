// Direct registers of the event log, the estimator and the capture buffer.
module ag_regs_evcap
  import ag_pkg::*;
  import ag_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // REGISTER ACCESS
    input  reg_addr_t addr_i,
    input  logic      write_i,
    input  logic      read_i,
    input  reg_word_t wdata_i,
    input  reg_word_t wmask_i,     // byte strobes expanded to bits
    output reg_word_t rdata_o,
    output logic      hit_o,
    output logic      read_only_o,

    // EVENT LOG AND ESTIMATOR
    output logic                       log_latch_o,
    output logic         [LogIdxW-1:0] log_age_o,
    input  evt_entry_t                 log_entry_i,
    input  log_status_t                log_status_i,
    output logic                       pest_reset_o,
    input  pest_status_t               pest_status_i,
    input  logic                       event_open_i,   // the commit hold, trip beat included

    // CAPTURE
    output cfg_cap_t                   cfg_cap_o,
    output logic                       cap_arm_o,
    output logic                       cap_sw_trigger_o,
    input  cap_status_t                cap_status_i,
    output logic        [CapAddrW-1:0] cap_rd_addr_o,
    input  logic                       cap_rd_req_i,       // the RAM is read in this clock
    output logic                       cap_rd_in_range_o,  // the entry read is one held
    input  logic                       cap_read_done_i,    // a CAP_DATA_LO read completes
    input  logic        [CapWidth-1:0] cap_rd_data_i
);

  `include "ag_assert.svh"

  // STATE
  logic              [    LogIdxW-1:0] evt_age_q;
  logic                                log_latch_q;
  logic                                pest_reset_q;
  logic              [CapTriggerW-1:0] cap_trigger_q;
  logic              [  CapCountW-1:0] cap_pre_q;
  logic              [  CapCountW-1:0] cap_post_q;
  logic                                cap_arm_q;
  logic                                cap_sw_trigger_q;
  logic              [   CapAddrW-1:0] cap_index_q;
  logic              [   CapAddrW-1:0] cap_rd_addr_q;
  logic                                cap_in_range_q;  // CAP_INDEX below COUNT
  reg_word_t                           cap_high_q;

  // READ WORDS
  evt_info_reg_t                       evt_info_word;
  tick_pair_reg_t                      evt_times_word;
  tick_reg_t                           evt_hold_word;
  evt_settle_reg_t                     evt_settle_word;
  evt_takeover_reg_t                   evt_takeover_word;
  pair16_reg_t                         evt_count_word;
  pair16_reg_t                         pest_count_word;
  cap_count_reg_t                      cap_count_word;
  cap_status_reg_t                     cap_status_word;

  always_comb begin
    evt_info_word          = '0;
    evt_info_word.valid    = log_entry_i.valid;
    evt_info_word.dir_up   = log_entry_i.dir_up;
    evt_info_word.fallback = log_entry_i.fallback;
    evt_info_word.seq      = log_entry_i.seq;
  end

  always_comb begin
    evt_times_word      = '0;
    evt_times_word.low  = log_entry_i.t_on;
    evt_times_word.high = log_entry_i.t_off;
  end

  always_comb begin
    evt_hold_word       = '0;
    evt_hold_word.value = log_entry_i.t_hold;
  end

  always_comb begin
    evt_settle_word        = '0;
    evt_settle_word.settle = log_entry_i.settle;
  end

  assign evt_takeover_word.takeover = log_entry_i.takeover;
  assign evt_takeover_word.trip_ts  = log_entry_i.trip_ts;
  assign evt_count_word.low         = log_status_i.total;
  assign evt_count_word.high        = log_status_i.lost;
  assign pest_count_word.low        = pest_status_i.used;
  assign pest_count_word.high       = pest_status_i.ignored;

  always_comb begin
    cap_count_word      = '0;
    cap_count_word.pre  = cap_pre_q;
    cap_count_word.post = cap_post_q;
  end

  always_comb begin
    cap_status_word           = '0;
    cap_status_word.armed     = cap_status_i.armed;
    cap_status_word.triggered = cap_status_i.triggered;
    cap_status_word.done      = cap_status_i.done;
    cap_status_word.count     = cap_status_i.count;
    cap_status_word.start     = cap_status_i.start;
  end

  // READ MUX
  always_comb begin
    rdata_o     = '0;
    hit_o       = 1'b1;
    read_only_o = 1'b1;
    case (addr_i)
      OffsetEvtIndex: begin
        rdata_o     = RegW'(evt_age_q);
        read_only_o = 1'b0;
      end
      OffsetEvtInfo:     rdata_o = evt_info_word;
      OffsetEvtPeak:     rdata_o = RegW'(signed'(log_entry_i.dv_peak));
      OffsetEvtDi:       rdata_o = RegW'(signed'(log_entry_i.di_est));
      OffsetEvtTimes:    rdata_o = evt_times_word;
      OffsetEvtHold:     rdata_o = evt_hold_word;
      OffsetEvtSettle:   rdata_o = evt_settle_word;
      OffsetEvtTakeover: rdata_o = evt_takeover_word;
      OffsetEvtCount:    rdata_o = evt_count_word;
      OffsetPestL:       rdata_o = RegW'(pest_status_i.eff.l_nh);
      OffsetPestC:       rdata_o = RegW'(pest_status_i.eff.c_uf);
      OffsetPestCount:   rdata_o = pest_count_word;
      OffsetPestCtrl:    read_only_o = 1'b0;
      OffsetCapCtrl: begin
        rdata_o     = RegW'(cap_trigger_q);
        read_only_o = 1'b0;
      end
      OffsetCapCount: begin
        rdata_o     = cap_count_word;
        read_only_o = 1'b0;
      end
      OffsetCapCmd:      read_only_o = 1'b0;
      OffsetCapStatus:   rdata_o = cap_status_word;
      OffsetCapIndex: begin
        rdata_o     = RegW'(cap_index_q);
        read_only_o = 1'b0;
      end
      OffsetCapDataLo:   rdata_o = '0;  // the slow read path returns the word
      OffsetCapDataHi:   rdata_o = cap_high_q;
      default: begin
        hit_o       = 1'b0;
        read_only_o = 1'b0;
      end
    endcase
  end

  // WRITE DECODE
  logic           write_evt_index;
  logic           write_pest_ctrl;
  logic           write_cap_ctrl;
  logic           write_cap_count;
  logic           write_cap_cmd;
  logic           write_cap_index;
  logic           read_cap_high;
  reg_word_t      wbits;
  cap_count_reg_t cap_count_merged;

  assign write_evt_index  = write_i && (addr_i == OffsetEvtIndex);
  assign write_pest_ctrl  = write_i && (addr_i == OffsetPestCtrl);
  assign write_cap_ctrl   = write_i && (addr_i == OffsetCapCtrl);
  assign write_cap_count  = write_i && (addr_i == OffsetCapCount);
  assign write_cap_cmd    = write_i && (addr_i == OffsetCapCmd);
  assign write_cap_index  = write_i && (addr_i == OffsetCapIndex);
  assign read_cap_high    = read_i && (addr_i == OffsetCapDataHi);
  assign wbits            = wdata_i & wmask_i;
  assign cap_count_merged = cap_count_reg_t'(merge_bytes(cap_count_word, wmask_i, wdata_i));

  // EVENT LOG AND ESTIMATOR
  // An EVT_INDEX write latches the snapshot in the next clock with the new
  // age, whatever the age written. An estimator reset waits like a commit
  // while an event is open or its trip beat is taken, because a reload there
  // would change L and C under the first solve. It is issued in the first
  // clock after the hold.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_age_q    <= '0;
      log_latch_q  <= 1'b0;
      pest_reset_q <= 1'b0;
    end else begin
      if (write_evt_index) begin
        evt_age_q <= LogIdxW'(merge_bytes(RegW'(evt_age_q), wmask_i, wdata_i));
      end
      log_latch_q  <= write_evt_index && wmask_i[0];
      pest_reset_q <= (pest_reset_q && event_open_i) || (write_pest_ctrl && wbits[PestResetBit]);
    end
  end

  // CAPTURE CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_trigger_q    <= '0;
      cap_pre_q        <= CapPreReset;
      cap_post_q       <= CapPostReset;
      cap_arm_q        <= 1'b0;
      cap_sw_trigger_q <= 1'b0;
    end else begin
      if (write_cap_ctrl) begin
        cap_trigger_q <= CapTriggerW'(merge_bytes(RegW'(cap_trigger_q), wmask_i, wdata_i));
      end
      if (write_cap_count) begin
        cap_pre_q  <= cap_count_merged.pre;
        cap_post_q <= cap_count_merged.post;
      end
      cap_arm_q        <= write_cap_cmd && wbits[CapArmBit];
      cap_sw_trigger_q <= write_cap_cmd && wbits[CapTriggerBit];
    end
  end

  // CAPTURE READ-OUT
  // The RAM address is formed every clock, so it is ready in the access
  // cycle that carries the request. A CAP_DATA_HI read moves to the next entry.
  // The in-range flag is kept through the RAM read, so that both words are
  // judged against the COUNT of the setup clock, as the address is. An arm in
  // that clock clears COUNT before the data returns.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_index_q    <= '0;
      cap_rd_addr_q  <= '0;
      cap_in_range_q <= 1'b0;
      cap_high_q     <= '0;
    end else begin
      if (write_cap_index) begin
        cap_index_q <= CapAddrW'(merge_bytes(RegW'(cap_index_q), wmask_i, wdata_i));
      end else if (read_cap_high) begin
        cap_index_q <= cap_index_q + 1'b1;
      end
      cap_rd_addr_q <= cap_status_i.start + cap_index_q;
      if (!cap_rd_req_i) begin
        cap_in_range_q <= CapCountW'(cap_index_q) < cap_status_i.count;
      end
      if (cap_read_done_i) begin
        cap_high_q <= cap_in_range_q ? cap_rd_data_i[CapWidth-1:RegW] : '0;
      end
    end
  end

  // OUTPUTS
  assign log_latch_o       = log_latch_q;
  assign log_age_o         = evt_age_q;
  assign pest_reset_o      = pest_reset_q && !event_open_i;
  assign cfg_cap_o.trigger = cap_trigger_e'(cap_trigger_q);
  assign cfg_cap_o.pre     = cap_pre_q;
  assign cfg_cap_o.post    = cap_post_q;
  assign cap_arm_o         = cap_arm_q;
  assign cap_sw_trigger_o  = cap_sw_trigger_q;
  assign cap_rd_addr_o     = cap_rd_addr_q;
  assign cap_rd_in_range_o = cap_in_range_q;

  // The log's fill level is not reported, and the low word leaves by the slow path
  logic unused_inputs;

  assign unused_inputs = ^{
    log_status_i.held,
    cap_count_merged.reserved_31,
    cap_count_merged.reserved_15,
    cap_rd_data_i[RegW-1:0]
  };

  // ASSERTIONS
  `AG_ASSERT_NEVER(WriteReadOnly, write_i && hit_o && read_only_o)
  `AG_ASSERT_KNOWN(ArmKnown, cap_arm_o)
  `AG_ASSERT_KNOWN(LatchKnown, log_latch_o)

endmodule
