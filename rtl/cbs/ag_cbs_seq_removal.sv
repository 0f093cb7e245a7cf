// Load that the removal is measured against, and the removal command after a fallback.
module ag_cbs_seq_removal
  import ag_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  evt_state_e   state_i,
    input  logic         clear_i,         // a trip or a fresh solve after a second step
    input  logic         interrupt_i,
    input  logic         timeout_i,
    input  phase_mask_t  oc_cut_i,
    input  logic         land_i,
    input  isum_val_t    land_load_i,
    input  excess_pick_e land_pick_i,
    input  logic         false_beat_i,
    input  logic         dir_up_i,
    input  isum_val_t    i_base_i,        // load before the event
    input  isum_val_t    load_mean_i,
    input  logic         follow_i,        // a landed working load moves to land_mean_i
    input  isum_val_t    land_mean_i,
    input  tick_t        excess_ticks_i,
    output logic         rebase_o,
    output logic         ref_hold_o,
    output logic         landed_o,        // the reference is a landing's load
    output excess_pick_e excess_pick_o,
    output isum_val_t    ref_o,
    output logic         excess_o,        // the override has added current
    output override_t    removal_o
);

  `include "ag_assert.svh"

  typedef logic signed [ISumW+1:0] wide_load_t;

  // REMOVAL REFERENCE
  // A plausibility fault whose fit is kept, or a false trip, discredits the
  // observed load, so from that beat on the surplus is taken against the
  // fit's load or, after a false trip, against the load before the event. A
  // landing's load then follows the held load mean at each refresh. After a
  // false trip the load never moved, and the reference stays put.
  logic       rebase;
  isum_val_t  ref_now;
  logic       ref_hold_q;
  logic       landed_q;
  isum_val_t  ref_q;
  logic       mean_behind;
  wide_load_t base_wide;
  wide_load_t mean_wide;

  assign base_wide = wide_load_t'(i_base_i);
  assign mean_wide = wide_load_t'(load_mean_i);

  // The observer reads a jump of the voltage code as capacitor current, for
  // instance where a code offset ends, and its mean can then fall behind the
  // load before the event. The removal never goes past that load.
  assign mean_behind = dir_up_i ? (mean_wide < base_wide) : (mean_wide > base_wide);

  assign rebase = (state_i == EvtSolve || state_i == EvtRun) && !interrupt_i && !timeout_i
      && oc_cut_i == '0 && (land_i || false_beat_i);
  assign ref_now = land_i ? land_load_i : i_base_i;
  always_comb begin
    if (rebase) begin
      excess_pick_o = land_i ? land_pick_i : ExcessAtBase;
    end else if (ref_hold_q) begin
      excess_pick_o = ExcessAtRef;
    end else if (mean_behind) begin
      excess_pick_o = ExcessAtBase;
    end else begin
      excess_pick_o = ExcessAtMean;
    end
  end

  assign ref_o = ref_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_hold_q <= 1'b0;
      landed_q   <= 1'b0;
      ref_q      <= '0;
    end else if (clear_i) begin
      ref_hold_q <= 1'b0;
      landed_q   <= 1'b0;
    end else if (rebase) begin
      ref_hold_q <= 1'b1;
      landed_q   <= land_i;
      ref_q      <= ref_now;
    end else if (landed_q && follow_i) begin
      ref_q <= land_mean_i;
    end
  end

  assign rebase_o   = rebase;
  assign ref_hold_o = ref_hold_q;
  assign landed_o   = landed_q;

  // REMOVAL COMMAND
  // After a fallback the override runs the other side for the ticks that take
  // the added current away, or is aborted when it added none.
  logic excess;

  assign excess = excess_ticks_i != '0;

  always_comb begin
    removal_o            = '0;
    removal_o.load       = excess;
    removal_o.abort      = !excess;
    removal_o.high_first = !dir_up_i;
    removal_o.t_on       = dir_up_i ? '0 : excess_ticks_i;
    removal_o.t_off      = dir_up_i ? excess_ticks_i : '0;
  end

  assign excess_o = excess;

endmodule
