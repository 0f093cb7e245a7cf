// Capture engine with the register file's APB front end, which reads its RAM, wired as in the register file.
module ag_capture_formal
  import ag_pkg::*;
  import ag_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB
    input  logic                         psel_i,
    input  logic                         penable_i,
    input  logic                         pwrite_i,
    input  reg_addr_t                    paddr_i,
    input  reg_word_t                    pwdata_i,
    input  logic      [       StrbW-1:0] pstrb_i,
    input  logic      [             2:0] pprot_i,
    input  reg_word_t                    rdata_i,
    input  logic                         addr_err_i,
    input  logic      [NumCoefBanks-1:0] lock_select_i,
    input  logic      [NumCoefBanks-1:0] bank_in_use_i,
    input  logic      [    CapAddrW-1:0] cap_rd_addr_i,
    output reg_word_t                    prdata_o,
    output logic                         pready_o,
    output logic                         pslverr_o,

    // CAPTURE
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
    output logic                        done_o
);

  // APB FRONT END
  reg_addr_t                addr;
  logic                     cap_read;
  logic                     cap_busy;
  logic                     cap_rd_req;
  logic                     cap_read_done;
  logic                     cap_rd_valid;
  logic                     write;
  logic                     read;
  reg_word_t                wmask;
  logic      [CapWidth-1:0] cap_rd_data;

  assign addr     = {paddr_i[ApbAddrW-1:2], 2'b00};
  assign cap_read = !pwrite_i && (addr == OffsetCapDataLo);
  assign cap_busy = status_o.armed && !status_o.done;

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
      .rdata_i      (rdata_i),
      .addr_err_i   (addr_err_i),
      .lock_select_i(lock_select_i),
      .bank_in_use_i(bank_in_use_i),
      .slow_read_i  (cap_read),
      .slow_refuse_i(cap_busy),
      .slow_data_i  (cap_rd_data[RegW-1:0]),
      .slow_req_o   (cap_rd_req),
      .slow_done_o  (cap_read_done),
      .write_o      (write),
      .read_o       (read),
      .wmask_o      (wmask)
  );

  // CAPTURE ENGINE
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
      .arm_i          (arm_i),
      .sw_trigger_i   (sw_trigger_i),
      .status_o       (status_o),
      .done_o         (done_o),
      .rd_req_i       (cap_rd_req),
      .rd_addr_i      (cap_rd_addr_i),
      .rd_valid_o     (cap_rd_valid),
      .rd_data_o      (cap_rd_data)
  );

  logic unused_outputs;

  assign unused_outputs = ^{cap_read_done, cap_rd_valid, write, read, wmask,
                            cap_rd_data[CapWidth-1:RegW]};

endmodule
