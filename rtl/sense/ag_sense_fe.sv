// Sense front end: checks every sample and flags it valid or suspect.
module ag_sense_fe
  import ag_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input cfg_sense_t cfg_i,
    input icode_t     oc_limit_i,

    // ADC PORTS
    input vcode_t                      vout_code_i,
    input logic                        vout_stb_i,
    input icode_t      [NumPhases-1:0] iph_code_i,
    input phase_mask_t                 iph_stb_i,
    input vincode_t                    vin_code_i,
    input logic                        vin_stb_i,

    // CONTEXT
    input logic                         switching_i,
    input phase_mask_t                  carry_i,
    input gate_t        [NumPhases-1:0] gate_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the two current slopes of the plant terms are needed here.
    input plant_terms_t                 terms_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // CHECKED STREAMS
    output ts_t                           now_o,
    output vsample_t                      vout_o,
    output vinsample_t                    vin_o,
    output isample_t      [NumPhases-1:0] iph_o,
    output isum_t                         isum_o,
    output phase_mask_t                   over_o,
    output sensor_fault_t                 sensor_fault_o
);

  `include "ag_assert.svh"

  localparam int unsigned WinLen = 7;
  localparam int unsigned KW = 8;
  localparam int unsigned VThrW = VCodeW + KW;
  localparam int unsigned VinThrW = VinCodeW + KW;
  localparam int unsigned IWinW = ICodeW + 2;  // biased and moved current history
  localparam int unsigned IThrW = IWinW + KW;
  localparam int unsigned DriftW = 14;
  localparam int unsigned DriftAccW = DriftW + SlopeFracW;
  localparam int unsigned VTimeoutW = $bits(cfg_i.timeout_v);
  localparam int unsigned VinTimeoutW = $bits(cfg_i.timeout_vin);
  localparam int unsigned ITimeoutW = $bits(cfg_i.timeout_i);
  localparam int unsigned ITagW = PhaseIdxW + 1;
  localparam icode_t ITopCode = icode_t'(ICodeTop);
  localparam ival_t IZero = ival_t'(IZeroCode);

  // CLOCK COUNT
  ts_t now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // OUTPUT VOLTAGE
  logic                            vout_job;
  logic                            vout_job_q;
  logic                            vout_job_slot;
  logic   [WinLen-1:0][VCodeW-1:0] vout_window;
  logic                            vout_stat_we;
  logic                            vout_stat_slot;
  vcode_t                          vout_stat_median;
  logic   [ VThrW-1:0]             vout_stat_thresh;
  logic                            vout_verdict;
  ts_t                             vout_pend_ts;
  logic                            vout_fault;

  /* verilator lint_off PINCONNECTEMPTY */
  // The raw outputs serve the overcurrent check of the phase channels only.
  ag_sense_chan #(
      .CodeW          (VCodeW),
      .TimeoutW       (VTimeoutW),
      .EndCodesSuspect(1'b0),
      .WinLen         (WinLen),
      .ThrW           (VThrW)
  ) u_vout_chan (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .now_i          (now_q),
      .drift_i        ('0),
      .lo_i           (cfg_i.v_lo),
      .hi_i           (cfg_i.v_hi),
      .stuck_i        (cfg_i.stuck_v),
      .timeout_i      (cfg_i.timeout_v),
      .tol_i          (cfg_i.hampel_tol_v),
      .persist_i      (cfg_i.persist_v),
      .switching_i    (switching_i),
      .suspect_count_i(1'b1),
      .persist_clear_i(1'b0),
      .stb_i          (vout_stb_i),
      .code_i         (vout_code_i),
      .raw_stb_o      (),
      .raw_code_o     (),
      .job_o          (vout_job),
      .job_slot_o     (vout_job_slot),
      .window_o       (vout_window),
      .stat_we_i      (vout_stat_we),
      .stat_slot_i    (vout_stat_slot),
      .stat_median_i  (vout_stat_median),
      .stat_thresh_i  (vout_stat_thresh),
      .verdict_o      (vout_verdict),
      .pend_ts_o      (vout_pend_ts),
      .beat_o         (vout_o.beat),
      .ok_o           (vout_o.ok),
      .why_o          (vout_o.why),
      .code_o         (vout_o.code),
      .ts_o           (vout_o.ts),
      .fault_o        (vout_fault)
  );

  ag_sense_hampel #(
      .CodeW (VCodeW),
      .WinLen(WinLen),
      .TagW  (1),
      .KW    (KW),
      .ThrW  (VThrW)
  ) u_vout_hampel (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .k_i     (cfg_i.hampel_k_v),
      .floor_i (cfg_i.hampel_floor_v),
      .start_i (vout_job_q),
      .tag_i   (vout_job_slot),
      .window_i(vout_window),
      .done_o  (vout_stat_we),
      .tag_o   (vout_stat_slot),
      .median_o(vout_stat_median),
      .thresh_o(vout_stat_thresh)
  );

  // INPUT VOLTAGE
  logic                                 vin_job;
  logic                                 vin_job_q;
  logic                                 vin_job_slot;
  logic     [ WinLen-1:0][VinCodeW-1:0] vin_window;
  logic                                 vin_stat_we;
  logic                                 vin_stat_slot;
  vincode_t                             vin_stat_median;
  logic     [VinThrW-1:0]               vin_stat_thresh;
  logic                                 vin_fault;

  ag_sense_chan #(
      .CodeW          (VinCodeW),
      .TimeoutW       (VinTimeoutW),
      .EndCodesSuspect(1'b0),
      .WinLen         (WinLen),
      .ThrW           (VinThrW)
  ) u_vin_chan (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .now_i          (now_q),
      .drift_i        ('0),
      .lo_i           (cfg_i.vin_lo),
      .hi_i           (cfg_i.vin_hi),
      .stuck_i        (cfg_i.stuck_vin),
      .timeout_i      (cfg_i.timeout_vin),
      .tol_i          (cfg_i.hampel_tol_vin),
      .persist_i      (cfg_i.persist_vin),
      .switching_i    (switching_i),
      .suspect_count_i(1'b1),
      .persist_clear_i(1'b0),
      .stb_i          (vin_stb_i),
      .code_i         (vin_code_i),
      .raw_stb_o      (),
      .raw_code_o     (),
      .job_o          (vin_job),
      .job_slot_o     (vin_job_slot),
      .window_o       (vin_window),
      .stat_we_i      (vin_stat_we),
      .stat_slot_i    (vin_stat_slot),
      .stat_median_i  (vin_stat_median),
      .stat_thresh_i  (vin_stat_thresh),
      .verdict_o      (),
      .pend_ts_o      (),
      .beat_o         (vin_o.beat),
      .ok_o           (vin_o.ok),
      .why_o          (vin_o.why),
      .code_o         (vin_o.code),
      .ts_o           (vin_o.ts),
      .fault_o        (vin_fault)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  ag_sense_hampel #(
      .CodeW (VinCodeW),
      .WinLen(WinLen),
      .TagW  (1),
      .KW    (KW),
      .ThrW  (VinThrW)
  ) u_vin_hampel (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .k_i     (cfg_i.hampel_k_vin),
      .floor_i (cfg_i.hampel_floor_vin),
      .start_i (vin_job_q),
      .tag_i   (vin_job_slot),
      .window_i(vin_window),
      .done_o  (vin_stat_we),
      .tag_o   (vin_stat_slot),
      .median_o(vin_stat_median),
      .thresh_o(vin_stat_thresh)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vout_job_q <= 1'b0;
      vin_job_q  <= 1'b0;
    end else begin
      vout_job_q <= vout_job;
      vin_job_q  <= vin_job;
    end
  end

  // EXPECTED PHASE MOVEMENT
  // Each phase integrates the slope its gate implies, in Q.12 current LSB,
  // and wraps. Phases out of the sum, or with switching off, carry no current
  // that the gates move.
  logic [NumPhases-1:0][DriftAccW-1:0] drift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drift_q <= '0;
    end else begin
      for (int p = 0; p < NumPhases; p++) begin
        if (switching_i && carry_i[p]) begin
          if (gate_i[p].high) begin
            drift_q[p] <= drift_q[p] + DriftAccW'(terms_i.slope_up);
          end else begin
            drift_q[p] <= drift_q[p] - DriftAccW'(terms_i.slope_down);
          end
        end
      end
    end
  end

  // PHASE CURRENTS
  phase_mask_t                                        iph_job;
  phase_mask_t                                        iph_job_slot;
  logic        [NumPhases-1:0][WinLen-1:0][IWinW-1:0] iph_window;
  phase_mask_t                                        iph_stat_we;
  phase_mask_t                                        iph_raw_stb;
  phase_mask_t                                        iph_verdict;
  icode_t      [NumPhases-1:0]                        iph_raw_code;
  icode_t      [NumPhases-1:0]                        iph_code;
  phase_mask_t                                        iph_fault;

  logic                                               iph_start;
  phase_idx_t                                         iph_chan;
  logic                                               iph_done;
  logic        [    ITagW-1:0]                        iph_done_tag;
  phase_idx_t                                         iph_done_chan;
  logic                                               iph_done_slot;
  logic        [    IWinW-1:0]                        iph_stat_median;
  logic        [    IThrW-1:0]                        iph_stat_thresh;

  assign {iph_done_chan, iph_done_slot} = iph_done_tag;

  // Carried phases while switching
  phase_mask_t iph_live;

  assign iph_live = switching_i ? carry_i : '0;

  for (genvar p = 0; p < NumPhases; p++) begin : gen_phase
    /* verilator lint_off PINCONNECTEMPTY */
    // Only the output voltage's pending time feeds the current sum.
    ag_sense_chan #(
        .CodeW          (ICodeW),
        .WinW           (IWinW),
        .DriftW         (DriftW),
        .TimeoutW       (ITimeoutW),
        .EndCodesSuspect(1'b1),
        .WinLen         (WinLen),
        .ThrW           (IThrW)
    ) u_iph_chan (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .now_i          (now_q),
        .drift_i        (drift_q[p][DriftAccW-1:SlopeFracW]),
        .lo_i           (cfg_i.i_lo),
        .hi_i           (cfg_i.i_hi),
        .stuck_i        (cfg_i.stuck_i),
        .timeout_i      (cfg_i.timeout_i),
        .tol_i          (cfg_i.hampel_tol_i),
        .persist_i      (cfg_i.persist_i),
        .switching_i    (iph_live[p]),
        .suspect_count_i(iph_live[p]),
        .persist_clear_i(!carry_i[p]),
        .stb_i          (iph_stb_i[p]),
        .code_i         (iph_code_i[p]),
        .raw_stb_o      (iph_raw_stb[p]),
        .raw_code_o     (iph_raw_code[p]),
        .job_o          (iph_job[p]),
        .job_slot_o     (iph_job_slot[p]),
        .window_o       (iph_window[p]),
        .stat_we_i      (iph_stat_we[p]),
        .stat_slot_i    (iph_done_slot),
        .stat_median_i  (iph_stat_median),
        .stat_thresh_i  (iph_stat_thresh),
        .verdict_o      (iph_verdict[p]),
        .pend_ts_o      (),
        .beat_o         (iph_o[p].beat),
        .ok_o           (iph_o[p].ok),
        .why_o          (iph_o[p].why),
        .code_o         (iph_code[p]),
        .ts_o           (iph_o[p].ts),
        .fault_o        (iph_fault[p])
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign iph_stat_we[p] = iph_done && (iph_done_chan == phase_idx_t'(p));
    assign iph_o[p].amps  = ival_t'(iph_code[p]) - IZero;
  end

  ag_sense_queue #(
      .NumReq(NumPhases),
      .IdxW  (PhaseIdxW)
  ) u_iph_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .job_i  (iph_job),
      .start_o(iph_start),
      .chan_o (iph_chan)
  );

  ag_sense_hampel #(
      .CodeW (IWinW),
      .WinLen(WinLen),
      .TagW  (ITagW),
      .KW    (KW),
      .ThrW  (IThrW)
  ) u_iph_hampel (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .k_i     (cfg_i.hampel_k_i),
      .floor_i (cfg_i.hampel_floor_i),
      .start_i (iph_start),
      .tag_i   ({iph_chan, iph_job_slot[iph_chan]}),
      .window_i(iph_window[iph_chan]),
      .done_o  (iph_done),
      .tag_o   (iph_done_tag),
      .median_o(iph_stat_median),
      .thresh_o(iph_stat_thresh)
  );

  // OVERCURRENT ON RAW SAMPLES
  phase_mask_t over_now;
  phase_mask_t over_last_q;
  phase_mask_t over_q;

  for (genvar p = 0; p < NumPhases; p++) begin : gen_over
    assign over_now[p] = (iph_raw_code[p] > oc_limit_i) || (iph_raw_code[p] == ITopCode);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      over_last_q <= '0;
      over_q      <= '0;
    end else begin
      over_q      <= iph_raw_stb & over_now & over_last_q;
      over_last_q <= (iph_raw_stb & over_now) | (~iph_raw_stb & over_last_q);
    end
  end

  // SUMMED CURRENT
  ag_sense_isum #(
      .IntegralW(DriftAccW)
  ) u_isum (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .now_i        (now_q),
      .age_max_i    (cfg_i.isum_age),
      .integral_i   (drift_q),
      .iph_stb_i    (iph_stb_i),
      .iph_taken_i  (iph_raw_stb),
      .iph_verdict_i(iph_verdict),
      .iph_i        (iph_o),
      .carry_i      (carry_i),
      .vout_stb_i   (vout_stb_i),
      .target_ts_i  (vout_pend_ts),
      .verdict_i    (vout_verdict),
      .isum_o       (isum_o)
  );

  // OUTPUTS
  assign now_o               = now_q;
  assign over_o              = over_q;
  assign sensor_fault_o.vout = vout_fault;
  assign sensor_fault_o.vin  = vin_fault;
  assign sensor_fault_o.iph  = iph_fault;

  // ASSERTIONS
  `AG_ASSERT(fe_isum_with_vout, isum_o.beat == vout_o.beat)
  `AG_ASSERT(fe_isum_ts_matches, isum_o.beat |-> (isum_o.ts == vout_o.ts))
  `AG_ASSERT(fe_vout_ok_why, vout_o.beat |-> (vout_o.ok == (vout_o.why == '0)))
  `AG_ASSERT(fe_vin_ok_why, vin_o.beat |-> (vin_o.ok == (vin_o.why == '0)))
  `AG_ASSERT_KNOWN(fe_over_known, over_o)
  `AG_ASSERT_KNOWN(fe_fault_known, sensor_fault_o)
  `AG_ASSERT_KNOWN(fe_now_known, now_o)

  for (genvar p = 0; p < NumPhases; p++) begin : gen_assert
    `AG_ASSERT(fe_iph_ok_why, iph_o[p].beat |-> (iph_o[p].ok == (iph_o[p].why == '0)))
  end

endmodule
