// APB4 register file with shadow registers committed at a carrier wrap.
module ag_regs
  import ag_pkg::*;
  import ag_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pready_o,
    output logic                pslverr_o,

    // COMMIT TIMING
    input logic wrap_i,
    input logic event_open_i,

    // CONFIGURATION
    output logic               enable_o,
    output logic               commit_o,
    output cfg_core_t          cfg_core_o,
    output cfg_plant_t         cfg_plant_o,
    output cfg_dpwm_t          cfg_dpwm_o,
    output cfg_comp_t          cfg_comp_o,
    output coef_banks_t        coef_o,
    output cfg_pm_t            cfg_pm_o,
    output cfg_seq_t           cfg_seq_o,
    output cfg_prot_t          cfg_prot_o,
    output cfg_sense_t         cfg_sense_o,
    output logic        [10:0] vref_target_o,
    output logic        [15:0] vref_slew_o,
    output logic               vref_go_o,
    output logic               fault_clear_o,
    output cfg_tdet_t          cfg_tdet_o,
    output cfg_cbs_t           cfg_cbs_o,
    output cfg_pest_t          cfg_pest_o,
    output cfg_cap_t           cfg_cap_o,
    output logic               pest_reset_o,

    // EVENT LOG, CAPTURE AND ESTIMATOR
    output logic                        log_latch_o,
    output logic         [ LogIdxW-1:0] log_age_o,
    input  evt_entry_t                  log_entry_i,
    input  log_status_t                 log_status_i,
    input  logic                        evt_logged_i,
    output logic                        cap_arm_o,
    output logic                        cap_sw_trigger_o,
    input  cap_status_t                 cap_status_i,
    input  logic                        cap_done_i,
    output logic                        cap_rd_req_o,
    output logic         [CapAddrW-1:0] cap_rd_addr_o,
    input  logic                        cap_rd_valid_i,
    input  logic         [CapWidth-1:0] cap_rd_data_i,
    input  pest_status_t                pest_status_i,

    // STATUS
    input fault_status_t fault_status_i,
    input logic          fault_new_i,
    input logic          kill_i,
    input logic          run_i,
    input logic          pgood_i,
    input logic          ss_active_i,
    input logic          ramp_busy_i,
    input logic          ramp_done_i,
    input vcode_t        vref_i,
    input vsample_t      vout_i,
    input vinsample_t    vin_i,
    input isum_t         isum_i,
    input duty_t         duty_i,
    input logic          comp_bank_i,
    input phase_mask_t   active_i,
    input phase_cnt_t    n_active_i,

    output logic irq_o
);

  `include "ag_assert.svh"

  localparam int unsigned CoefBankBit = CoefIdxW + 2;
  localparam int unsigned ShadowTopBit = ShadowIdxW + 2;
  localparam reg_addr_t ShadowSpan = reg_addr_t'(NumShadow * RegW / 8);

  // STATE
  logic                           enable_q;
  logic        [      NumIrq-1:0] irq_status_q;
  logic        [      NumIrq-1:0] irq_enable_q;
  logic        [ VrefTargetW-1:0] vref_target_q;
  logic        [   VrefSlewW-1:0] vref_slew_q;
  logic                           vref_go_q;
  logic                           fault_clear_q;
  coef_banks_t                    coef_q;
  logic                           pgood_q;
  vcode_t                         telem_vout_q;
  vincode_t                       telem_vin_q;
  isum_val_t                      telem_isum_q;
  logic                           telem_isum_ok_q;

  // APB FRONT END
  reg_addr_t                      addr;
  reg_word_t                      rdata;
  logic                           addr_err;
  logic        [NumCoefBanks-1:0] lock_select;
  logic        [NumCoefBanks-1:0] bank_in_use;
  logic                           write;
  logic                           read;
  reg_word_t                      wmask;
  logic                           cap_read;
  logic                           cap_in_range;
  reg_word_t                      cap_low_word;
  logic                           cap_busy;
  logic                           cap_read_done;

  ag_regs_apb u_apb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .psel_i       (psel_i),
      .penable_i    (penable_i),
      .pwrite_i     (pwrite_i),
      .paddr_i      (paddr_i),
      .pwdata_i     (pwdata_i),
      .pstrb_i      (pstrb_i),
      .pprot_i      (pprot_i),
      .prdata_o     (prdata_o),
      .pready_o     (pready_o),
      .pslverr_o    (pslverr_o),
      .rdata_i      (rdata),
      .addr_err_i   (addr_err),
      .lock_select_i(lock_select),
      .bank_in_use_i(bank_in_use),
      .slow_read_i  (cap_read),
      .slow_refuse_i(cap_busy),
      .slow_data_i  (cap_low_word),
      .slow_req_o   (cap_rd_req_o),
      .slow_done_o  (cap_read_done),
      .write_o      (write),
      .read_o       (read),
      .wmask_o      (wmask)
  );

  // The capture RAM is read through the slow path, and only while no
  // capture is running, because its single port is kept for the writes.
  assign cap_read = !pwrite_i && (addr == OffsetCapDataLo);

  // An entry the capture does not hold reads as zero, not as stale RAM
  assign cap_low_word = cap_in_range ? cap_rd_data_i[RegW-1:0] : '0;
  assign cap_busy = cap_status_i.armed && !cap_status_i.done;

  // ADDRESS DECODE
  // PPROT is ignored and paddr[1:0] selects nothing.
  reg_addr_t                  shadow_offset;
  logic                       shadow_hit;
  shadow_idx_e                shadow_index;
  logic                       coef_hit;
  logic                       coef_bank;
  logic        [CoefIdxW-1:0] coef_index;

  assign addr = {paddr_i[ApbAddrW-1:2], 2'b00};
  assign shadow_offset = addr - ShadowBase;
  assign shadow_hit = (addr >= ShadowBase) && (shadow_offset < ShadowSpan);
  assign shadow_index = shadow_idx_e'(shadow_offset[ShadowTopBit-1:2]);
  assign coef_bank = addr[CoefBankBit];
  assign coef_index = addr[CoefBankBit-1:2];
  assign coef_hit     = (addr[ApbAddrW-1:CoefBankBit+1] == CoefBase[ApbAddrW-1:CoefBankBit+1])
                     && (int'(coef_index) < NumCoef);

  // A bank is in use while enabled if it is committed or still read by the
  // compensator, which takes a new bank only at its next update.
  for (genvar b = 0; b < NumCoefBanks; b++) begin : g_bank_in_use
    assign bank_in_use[b] = enable_q && ((cfg_comp_o.bank == 1'(b)) || (comp_bank_i == 1'(b)));
  end

  // The bank a write would change, if it addresses a coefficient
  assign lock_select = (pwrite_i && coef_hit) ? NumCoefBanks'(1 << coef_bank) : '0;

  // STATUS WORDS
  status_reg_t       status_word;
  fault_status_reg_t fault_status_word;
  fault_first_reg_t  fault_first_word;
  telem_v_reg_t      telem_v_word;
  reg_word_t         telem_i_word;
  shadow_words_t     shadow_words;
  logic              pending;

  always_comb begin
    status_word                = '0;
    status_word.run            = run_i;
    status_word.pgood          = pgood_i;
    status_word.commit_pending = pending;
    status_word.soft_start     = ss_active_i;
    status_word.ramp_busy      = ramp_busy_i;
    status_word.kill           = kill_i;
    status_word.latched        = fault_status_i.latched;
    status_word.event_open     = event_open_i;
    status_word.n_active       = n_active_i;
    status_word.active         = active_i;
    status_word.mode           = cfg_core_o.mode;
    status_word.bank           = comp_bank_i;
  end

  always_comb begin
    fault_status_word             = '0;
    fault_status_word.sticky      = fault_status_i.sticky;
    fault_status_word.oc_phases   = fault_status_i.oc_phases;
    fault_status_word.drv_phases  = fault_status_i.drv_phases;
    fault_status_word.latched     = fault_status_i.latched;
    fault_status_word.hiccup      = fault_status_i.hiccup;
    fault_status_word.retry_count = fault_status_i.retry_count;
  end

  always_comb begin
    fault_first_word             = '0;
    fault_first_word.valid       = fault_status_i.first_valid;
    fault_first_word.fault_class = fault_status_i.first_class;
    fault_first_word.chan        = fault_status_i.first_chan;
  end

  always_comb begin
    telem_v_word      = '0;
    telem_v_word.vout = telem_vout_q;
    telem_v_word.vin  = telem_vin_q;
  end

  assign telem_i_word = {
    telem_isum_ok_q, {(RegW - 1 - ISumW) {telem_isum_q[ISumW-1]}}, telem_isum_q
  };

  // EVENT LOG, ESTIMATOR AND CAPTURE REGISTERS
  reg_word_t evcap_rdata;
  logic      evcap_hit;
  logic      evcap_read_only;

  ag_regs_evcap u_evcap (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .addr_i           (addr),
      .write_i          (write),
      .read_i           (read),
      .wdata_i          (pwdata_i),
      .wmask_i          (wmask),
      .rdata_o          (evcap_rdata),
      .hit_o            (evcap_hit),
      .read_only_o      (evcap_read_only),
      .log_latch_o      (log_latch_o),
      .log_age_o        (log_age_o),
      .log_entry_i      (log_entry_i),
      .log_status_i     (log_status_i),
      .pest_reset_o     (pest_reset_o),
      .pest_status_i    (pest_status_i),
      .event_open_i     (event_open_i),
      .cfg_cap_o        (cfg_cap_o),
      .cap_arm_o        (cap_arm_o),
      .cap_sw_trigger_o (cap_sw_trigger_o),
      .cap_status_i     (cap_status_i),
      .cap_rd_addr_o    (cap_rd_addr_o),
      .cap_rd_req_i     (cap_rd_req_o),
      .cap_rd_in_range_o(cap_in_range),
      .cap_read_done_i  (cap_read_done),
      .cap_rd_data_i    (cap_rd_data_i)
  );

  // READ MUX
  logic mapped;
  logic read_only;
  coef_t coef_word;

  // Pad the bank to a power of two so the unmapped eighth word reads zero
  coef_t [2**CoefIdxW-1:0] coef_view;

  // Likewise the shadow bank, whose two reserved words never hit
  reg_word_t [2**ShadowIdxW-1:0] shadow_view;

  assign shadow_view = $bits(shadow_view)'(shadow_words);

  assign coef_view   = $bits(coef_view)'(coef_q[coef_bank]);
  assign coef_word   = coef_view[coef_index];

  always_comb begin
    rdata     = '0;
    mapped    = 1'b1;
    read_only = 1'b0;
    case (addr)
      OffsetId: begin
        rdata     = IdValue;
        read_only = 1'b1;
      end
      OffsetCtrl:       rdata = RegW'(enable_q);
      OffsetCommit:     rdata = RegW'(pending);
      OffsetStatus: begin
        rdata     = status_word;
        read_only = 1'b1;
      end
      OffsetIrqStatus:  rdata = RegW'(irq_status_q);
      OffsetIrqEnable:  rdata = RegW'(irq_enable_q);
      OffsetFaultStatus: begin
        rdata     = fault_status_word;
        read_only = 1'b1;
      end
      OffsetFaultFirst: begin
        rdata     = fault_first_word;
        read_only = 1'b1;
      end
      OffsetFaultClear: rdata = '0;
      OffsetVrefTarget: rdata = RegW'(vref_target_q);
      OffsetVrefSlew:   rdata = RegW'(vref_slew_q);
      OffsetVrefNow: begin
        rdata     = RegW'(vref_i);
        read_only = 1'b1;
      end
      OffsetTelemV: begin
        rdata     = telem_v_word;
        read_only = 1'b1;
      end
      OffsetTelemI: begin
        rdata     = telem_i_word;
        read_only = 1'b1;
      end
      OffsetTelemDuty: begin
        rdata     = RegW'(duty_i);
        read_only = 1'b1;
      end
      default: begin
        if (shadow_hit) begin
          rdata = shadow_view[shadow_index];
        end else if (coef_hit) begin
          rdata = {{(RegW - CoefW) {coef_word[CoefW-1]}}, coef_word};
        end else if (evcap_hit) begin
          rdata     = evcap_rdata;
          read_only = evcap_read_only;
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  assign addr_err = !mapped || (pwrite_i && read_only);

  // WRITE DECODE
  logic      write_ctrl;
  logic      write_commit;
  logic      write_irq_status;
  logic      write_irq_enable;
  logic      write_fault_clear;
  logic      write_vref_target;
  logic      write_vref_slew;
  logic      write_shadow;
  logic      write_coef;
  reg_word_t wbits;

  assign write_ctrl        = write && (addr == OffsetCtrl);
  assign write_commit      = write && (addr == OffsetCommit);
  assign write_irq_status  = write && (addr == OffsetIrqStatus);
  assign write_irq_enable  = write && (addr == OffsetIrqEnable);
  assign write_fault_clear = write && (addr == OffsetFaultClear);
  assign write_vref_target = write && (addr == OffsetVrefTarget);
  assign write_vref_slew   = write && (addr == OffsetVrefSlew);
  assign write_shadow      = write && shadow_hit;
  assign write_coef        = write && coef_hit;

  // Bits that a write sets or, on a W1C or command register, acts on
  assign wbits             = pwdata_i & wmask;

  function automatic reg_word_t merge(reg_word_t old_word);
    return merge_bytes(old_word, wmask, pwdata_i);
  endfunction

  // CONTROL AND REFERENCE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q      <= 1'b0;
      irq_enable_q  <= '0;
      vref_target_q <= VrefTargetReset;
      vref_slew_q   <= VrefSlewReset;
    end else begin
      if (write_ctrl && wmask[CtrlEnableBit]) begin
        enable_q <= pwdata_i[CtrlEnableBit];
      end
      if (write_irq_enable) begin
        irq_enable_q <= NumIrq'(merge(RegW'(irq_enable_q)));
      end
      if (write_vref_target) begin
        vref_target_q <= VrefTargetW'(merge(RegW'(vref_target_q)));
      end
      if (write_vref_slew) begin
        vref_slew_q <= VrefSlewW'(merge(RegW'(vref_slew_q)));
      end
    end
  end

  // COMMAND PULSES
  // A target write starts a ramp only during a soft start or while the
  // converter runs. Otherwise the value waits for the next soft start.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vref_go_q     <= 1'b0;
      fault_clear_q <= 1'b0;
    end else begin
      vref_go_q <= write_vref_target && (run_i || ss_active_i) && (wmask[VrefTargetW-1:0] != '0);
      fault_clear_q <= write_fault_clear && wbits[FaultClearBit];
    end
  end

  // SHADOW BANK AND COMMIT
  logic apply;

  ag_regs_shadow u_shadow (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (write_shadow),
      .index_i     (shadow_index),
      .wdata_i     (pwdata_i),
      .wmask_i     (wmask),
      .shadow_o    (shadow_words),
      .commit_req_i(write_commit && wbits[CommitRequestBit]),
      .enable_i    (enable_q),
      .wrap_i      (wrap_i),
      .event_open_i(event_open_i),
      .pending_o   (pending),
      .apply_o     (apply),
      .commit_o    (commit_o),
      .cfg_core_o  (cfg_core_o),
      .cfg_plant_o (cfg_plant_o),
      .cfg_dpwm_o  (cfg_dpwm_o),
      .cfg_comp_o  (cfg_comp_o),
      .cfg_pm_o    (cfg_pm_o),
      .cfg_seq_o   (cfg_seq_o),
      .cfg_prot_o  (cfg_prot_o),
      .cfg_sense_o (cfg_sense_o),
      .cfg_tdet_o  (cfg_tdet_o),
      .cfg_cbs_o   (cfg_cbs_o),
      .cfg_pest_o  (cfg_pest_o)
  );

  // COEFFICIENT BANKS
  // Coefficients are written directly. The lock check in the front end
  // refuses a write to a bank in use before it gets here.
  // Each word merges with its own flops, so the write path holds no read mux.
  for (genvar b = 0; b < NumCoefBanks; b++) begin : g_coef_bank
    for (genvar k = 0; k < NumCoef; k++) begin : g_coef
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          coef_q[b][k] <= (b == 0) ? Coef0Reset[k] : Coef1Reset[k];
        end else if (write_coef && (coef_bank == 1'(b)) && (coef_index == CoefIdxW'(k))) begin
          coef_q[b][k] <= CoefW'(merge(RegW'(coef_q[b][k])));
        end
      end
    end
  end

  // INTERRUPTS
  // An event in the same clock as its W1C clear wins, so none is lost.
  logic [NumIrq-1:0] irq_set;
  logic [NumIrq-1:0] irq_clear;
  logic [NumIrq-1:0] irq_status_d;

  always_comb begin
    irq_set             = '0;
    irq_set[IrqFault]   = fault_new_i;
    irq_set[IrqPgood]   = pgood_i && !pgood_q;
    irq_set[IrqCommit]  = apply;
    irq_set[IrqRamp]    = ramp_done_i;
    irq_set[IrqEvent]   = evt_logged_i;
    irq_set[IrqCapture] = cap_done_i;
  end

  assign irq_clear    = write_irq_status ? NumIrq'(wbits) : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      pgood_q      <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      pgood_q      <= pgood_i;
    end
  end

  // TELEMETRY
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      telem_vout_q    <= '0;
      telem_vin_q     <= '0;
      telem_isum_q    <= '0;
      telem_isum_ok_q <= 1'b0;
    end else begin
      if (vout_i.beat && vout_i.ok) begin
        telem_vout_q <= vout_i.code;
      end
      if (vin_i.beat && vin_i.ok) begin
        telem_vin_q <= vin_i.code;
      end
      if (isum_i.beat) begin
        telem_isum_q    <= isum_i.amps;
        telem_isum_ok_q <= isum_i.ok;
      end
    end
  end

  // Timestamps and suspect reasons are not reported
  logic unused_inputs;

  assign unused_inputs = ^{vout_i.ts, vout_i.why, vin_i.ts, vin_i.why, isum_i.ts, cap_rd_valid_i};

  // OUTPUTS
  assign enable_o = enable_q;
  assign coef_o = coef_q;
  assign vref_target_o = vref_target_q;
  assign vref_slew_o = vref_slew_q;
  assign vref_go_o = vref_go_q;
  assign fault_clear_o = fault_clear_q;
  assign irq_o = |(irq_status_q & irq_enable_q);


  // ASSERTIONS
  `AG_ASSERT_NEVER(WriteUnmapped, write && !mapped)
  `AG_ASSERT_NEVER(WriteReadOnly, write && read_only)
  `AG_ASSERT_NEVER(WriteBankInUse, write_coef && bank_in_use[coef_bank])
  `AG_ASSERT(GoOnlyWhileRunning, vref_go_q |-> $past(run_i || ss_active_i))
  `AG_ASSERT_KNOWN(IrqKnown, irq_o)
  `AG_ASSERT_KNOWN(EnableKnown, enable_o)
  `AG_ASSERT(CapDataReturns, cap_rd_req_o |=> cap_rd_valid_i)
  `AG_ASSERT_NEVER(CapReadWhileBusy, cap_rd_req_o && cap_busy && !$past(cap_arm_o))

endmodule
