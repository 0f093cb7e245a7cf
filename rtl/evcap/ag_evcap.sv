// Event log of the last 16 transients and the 1024-entry sample capture.
module ag_evcap
  import ag_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  cfg_cap_t                    cfg_i,
    input  dev_t                        settle_band_i,
    input  vsample_t                    vout_i,
    input  isum_t                       isum_i,
    input  vcode_t                      vref_i,
    input  duty_t                       duty_i,
    input  gate_t       [NumPhases-1:0] gate_i,
    input  logic                        event_open_i,
    input  logic                        override_busy_i,
    input  logic                        kill_i,
    input  logic                        trip_i,
    input  logic                        fault_new_i,
    input  evt_rec_t                    evt_i,
    input  logic                        log_latch_i,
    input  logic        [  LogIdxW-1:0] log_age_i,
    output evt_entry_t                  log_entry_o,
    output log_status_t                 log_status_o,
    output logic                        evt_logged_o,
    input  logic                        cap_arm_i,
    input  logic                        cap_sw_trigger_i,
    output cap_status_t                 cap_status_o,
    output logic                        cap_done_o,
    input  logic                        cap_rd_req_i,
    input  logic        [ CapAddrW-1:0] cap_rd_addr_i,
    output logic                        cap_rd_valid_o,
    output logic        [ CapWidth-1:0] cap_rd_data_o
);

  `include "ag_assert.svh"

  // EVENT LOG
  ag_evcap_log u_log (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .settle_band_i(settle_band_i),
      .vout_i       (vout_i),
      .vref_i       (vref_i),
      .event_open_i (event_open_i),
      .trip_i       (trip_i),
      .evt_i        (evt_i),
      .latch_i      (log_latch_i),
      .age_i        (log_age_i),
      .entry_o      (log_entry_o),
      .status_o     (log_status_o),
      .logged_o     (evt_logged_o)
  );

  // CAPTURE
  ag_evcap_cap u_cap (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .vout_i         (vout_i),
      .isum_i         (isum_i),
      .duty_i         (duty_i),
      .gate_i         (gate_i),
      .event_open_i   (event_open_i),
      .override_busy_i(override_busy_i),
      .kill_i         (kill_i),
      .trip_i         (trip_i),
      .fault_new_i    (fault_new_i),
      .arm_i          (cap_arm_i),
      .sw_trigger_i   (cap_sw_trigger_i),
      .status_o       (cap_status_o),
      .done_o         (cap_done_o),
      .rd_req_i       (cap_rd_req_i),
      .rd_addr_i      (cap_rd_addr_i),
      .rd_valid_o     (cap_rd_valid_o),
      .rd_data_o      (cap_rd_data_o)
  );

  // ASSERTIONS
  `AG_ASSERT_KNOWN(LoggedKnown, evt_logged_o)
  `AG_ASSERT_KNOWN(CapDoneKnown, cap_done_o)

endmodule
