// Event, record, progress, override and commit properties of the transient path, proved with FORMAL and asserted in simulation otherwise.
module ag_transient_props
  import ag_pkg::*;
#(
    localparam int unsigned ElapsedW = 20  // the sequencer's event clock
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           enable_i,
    input logic                           run_i,
    input tdet_t                          tdet_i,
    input cbs_req_t                       req_o,
    input logic                           event_open_o,
    input evt_rec_t                       evt_o,
    input mode_e                          mode,
    input cfg_cbs_t                       cfg_cbs,
    input logic                           commit,
    input override_t                      override_cmd,
    input override_state_t                override_state,
    input logic            [         2:0] seq_state,       // unit state, for the proof lemmas
    input logic            [ElapsedW-1:0] seq_elapsed,
    input logic                           seq_false,
    input logic                           seq_dir_up,
    input logic            [   TickW-1:0] hold_len,
    input logic            [   TickW-1:0] last_len
);

  `include "ag_assert.svh"

  typedef logic [ElapsedW-1:0] elapsed_t;
  typedef logic [ElapsedW:0] wide_t;

  // Sequencer states as the unit numbers them
  localparam logic [2:0] StateIdle = 3'd0;
  localparam logic [2:0] StateSolve = 3'd1;
  localparam logic [2:0] StateRun = 3'd2;
  localparam logic [2:0] StateHandback = 3'd3;
  localparam logic [2:0] StateSettle = 3'd4;
  localparam logic [2:0] StateClose = 3'd5;
  localparam logic [2:0] StateRemove = 3'd6;

  // An event closes within its settle timeout and this many clocks. The
  // longest case is a removal of the full tick range that starts just
  // before the timeout, after which a second step can reopen the solve.
  localparam wide_t TickMax = wide_t'((1 << TickW) - 1);
  localparam wide_t CloseBound = TickMax + wide_t'(8);

  // HISTORY
  logic     valid_q;
  logic     open_q;
  logic     taken_q;
  logic     record_q;
  logic     recorded_q;  // the open event has written its record
  logic     enable_q;
  logic     false_q;  // a false trip came since the last event opened
  logic     dir_q;  // direction of the open event
  logic     renew_q;
  elapsed_t open_clocks_q;
  elapsed_t limit_q;  // largest timeout seen in the open event
  logic     taken;
  logic     renew;  // a trip of either direction after a false trip takes its event over
  elapsed_t timeout;
  elapsed_t limit;
  elapsed_t open_clocks;

  assign taken = tdet_i.beat && tdet_i.trip && run_i && (mode == ModeTob || mode == ModeTobAdaptive);
  assign renew = taken && event_open_o && false_q;
  assign timeout = elapsed_t'({cfg_cbs.settle_timeout, 3'b000});
  assign limit = (open_q && limit_q > timeout) ? limit_q : timeout;
  assign open_clocks = event_open_o ? open_clocks_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= 1'b0;
      open_q        <= 1'b0;
      taken_q       <= 1'b0;
      record_q      <= 1'b0;
      recorded_q    <= 1'b0;
      enable_q      <= 1'b0;
      false_q       <= 1'b0;
      dir_q         <= 1'b0;
      renew_q       <= 1'b0;
      open_clocks_q <= elapsed_t'(1);
      limit_q       <= '0;
    end else begin
      valid_q <= 1'b1;
      open_q <= event_open_o;
      taken_q <= taken && !event_open_o;
      record_q <= evt_o.valid;
      recorded_q <= event_open_o && !renew && (recorded_q || evt_o.valid);
      enable_q <= enable_i;
      if ((taken && !event_open_o) || renew) begin
        false_q <= 1'b0;
        dir_q   <= tdet_i.dir_up;
      end else if (tdet_i.beat && tdet_i.false_trip) begin
        false_q <= 1'b1;
      end
      renew_q <= renew;
      open_clocks_q <= (!event_open_o || renew) ? elapsed_t'(1) :
          open_clocks_q + elapsed_t'(open_clocks_q != '1);
      limit_q <= (event_open_o && !renew) ? limit : '0;
    end
  end

  // LEMMA TERMS
  logic  in_solve;
  logic  in_remove;
  logic  winding;
  wide_t elapsed_wide;
  wide_t limit_wide;
  wide_t removal_end;

  assign in_solve = seq_state == StateSolve || seq_state == StateRun;
  assign in_remove = seq_state == StateRemove;
  assign winding = seq_state == StateHandback || seq_state == StateClose;
  assign elapsed_wide = wide_t'(seq_elapsed);
  assign limit_wide = wide_t'(limit);
  assign removal_end = elapsed_wide + wide_t'(override_state.remain);

  // PROPERTIES
`ifdef FORMAL
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  // The detector's own output rules: its pulses come with a valid sample, and
  // a valid sample with a beat.
  always_comb begin
    if (first_q) assume (!rst_ni);
    assume (tdet_i.ok || !(tdet_i.trip || tdet_i.chk || tdet_i.second || tdet_i.plaus_fault ||
                           tdet_i.false_trip));
    assume (tdet_i.beat || !tdet_i.ok);
  end

  OpenOnTrip :
  assert property (@(posedge clk_i) !rst_ni || !valid_q || (event_open_o && !open_q) == taken_q);
  RecordOnce :
  assert property (@(posedge clk_i) !rst_ni || !evt_o.valid || (event_open_o && !recorded_q));
  RecordCloses :
  assert property (@(posedge clk_i) !rst_ni || !record_q || renew_q || !event_open_o);
  RenewRecords :
  assert property (@(posedge clk_i) !rst_ni || !renew || evt_o.valid);
  RenewOpens :
  assert property (@(posedge clk_i) !rst_ni || !renew_q || event_open_o);
  RenewDrives :
  assert property (@(posedge clk_i) !rst_ni || !renew_q || override_cmd.abort || (override_cmd.load && override_cmd.high_first == dir_q));
  CloseHasRecord :
  assert property (@(posedge clk_i) !rst_ni || !valid_q || !open_q || event_open_o || record_q);
  CloseInTime :
  assert property (@(posedge clk_i) !rst_ni || wide_t'(open_clocks) <= limit_wide + CloseBound);
  BusyInEvent :
  assert property (@(posedge clk_i) !rst_ni || !override_state.busy || event_open_o);
  CommitOutsideEvent :
  assert property (@(posedge clk_i) !rst_ni || !valid_q || !commit || !enable_q || (!event_open_o && !open_q));
  RequestValidSample :
  assert property (@(posedge clk_i) !rst_ni || !req_o.valid || (tdet_i.beat && tdet_i.ok && tdet_i.isum_ok));

  ElapsedCounts :
  assert property (@(posedge clk_i) !rst_ni || !event_open_o || seq_elapsed == open_clocks);
  OpenMatchesState :
  assert property (@(posedge clk_i) !rst_ni || event_open_o == (seq_state != StateIdle));
  FalseMatches :
  assert property (@(posedge clk_i) !rst_ni || !valid_q || seq_false == false_q);
  DirMatches :
  assert property (@(posedge clk_i) !rst_ni || !valid_q || !event_open_o || seq_dir_up == dir_q);
  SolveInTime :
  assert property (@(posedge clk_i) !rst_ni || !in_solve || elapsed_wide <= limit_wide + CloseBound - wide_t'(2));
  RemovalInTime :
  assert property (@(posedge clk_i) !rst_ni || !in_remove || removal_end <= limit_wide + TickMax + wide_t'(2));
  RemovalOneInterval :
  assert property (@(posedge clk_i) !rst_ni || !in_remove || override_cmd.load || override_cmd.abort || !override_state.busy || (hold_len == '0 && last_len == '0));
  RemovalLoadInTime :
  assert property (@(posedge clk_i) !rst_ni || !in_remove || !override_cmd.load || elapsed_wide <= limit_wide + wide_t'(1));
  IdleNoOverride :
  assert property (@(posedge clk_i) !rst_ni || event_open_o || (!override_cmd.load && !override_state.busy));
  WindDownNoLoad :
  assert property (@(posedge clk_i) !rst_ni || !winding || (!override_cmd.load && (!override_state.busy || override_cmd.abort)));
  SettleNoOverride :
  assert property (@(posedge clk_i) !rst_ni || seq_state != StateSettle || (!override_cmd.load && !override_state.busy));
  RecordedClosed :
  assert property (@(posedge clk_i) !rst_ni || !recorded_q || !event_open_o);
  OverrideTicks :
  assert property (@(posedge clk_i) !rst_ni || override_state.busy == (override_state.remain != '0));

  EventRecorded :
  cover property (@(posedge clk_i) rst_ni && record_q && !event_open_o && open_clocks_q > elapsed_t'(4));
  RemovalRuns :
  cover property (@(posedge clk_i) rst_ni && in_remove && override_state.busy);
  RenewInRemoval :
  cover property (@(posedge clk_i) rst_ni && renew && in_remove);
  RenewOpposite :
  cover property (@(posedge clk_i) rst_ni && renew && in_remove && tdet_i.dir_up != dir_q);
  TimeoutClose :
  cover property (@(posedge clk_i) rst_ni && evt_o.valid && seq_elapsed > timeout && timeout != '0);
  CommitAfterClose :
  cover property (@(posedge clk_i) rst_ni && commit && enable_q && open_q == 1'b0 && record_q == 1'b0 && valid_q);
`else
  `AG_ASSERT(OpenOnTrip, valid_q |-> (event_open_o && !open_q) == taken_q)
  `AG_ASSERT(RecordOnce, evt_o.valid |-> event_open_o && !recorded_q)
  `AG_ASSERT(RecordCloses, evt_o.valid && !renew |=> !event_open_o)
  `AG_ASSERT(RenewRecords, renew |-> evt_o.valid)
  `AG_ASSERT(RenewOpens, renew |=> event_open_o)
  `AG_ASSERT(RenewDrives,
             renew_q |-> override_cmd.abort || (override_cmd.load && override_cmd.high_first == dir_q))
  `AG_ASSERT(CloseHasRecord, $fell(event_open_o) |-> $past(evt_o.valid))
  `AG_ASSERT(CloseInTime, wide_t'(open_clocks) <= limit_wide + CloseBound)
  `AG_ASSERT(BusyInEvent, override_state.busy |-> event_open_o)
  `AG_ASSERT(CommitOutsideEvent, commit && $past(enable_i) |-> !event_open_o && !$past(event_open_o
                                                                                          ))
  `AG_ASSERT(RequestValidSample, req_o.valid |-> tdet_i.beat && tdet_i.ok && tdet_i.isum_ok)

  `AG_ASSERT(ElapsedCounts, event_open_o |-> seq_elapsed == open_clocks)
  `AG_ASSERT(OpenMatchesState, event_open_o == (seq_state != StateIdle))
  `AG_ASSERT(FalseMatches, valid_q |-> seq_false == false_q)
  `AG_ASSERT(DirMatches, valid_q && event_open_o |-> seq_dir_up == dir_q)
  `AG_ASSERT(SolveInTime, in_solve |-> elapsed_wide <= limit_wide + CloseBound - wide_t'(2))
  `AG_ASSERT(RemovalInTime, in_remove |-> removal_end <= limit_wide + TickMax + wide_t'(2))
  `AG_ASSERT(RemovalOneInterval,
             in_remove && !override_cmd.load && !override_cmd.abort && override_state.busy |-> hold_len == '0 && last_len == '0)
  `AG_ASSERT(RemovalLoadInTime,
             in_remove && override_cmd.load |-> elapsed_wide <= limit_wide + wide_t'(1))
  `AG_ASSERT(IdleNoOverride, !event_open_o |-> !override_cmd.load && !override_state.busy)
  `AG_ASSERT(WindDownNoLoad,
             winding |-> !override_cmd.load && (!override_state.busy || override_cmd.abort))
  `AG_ASSERT(SettleNoOverride,
             seq_state == StateSettle |-> !override_cmd.load && !override_state.busy)
  `AG_ASSERT(RecordedClosed, recorded_q |-> !event_open_o)
  `AG_ASSERT(OverrideTicks, override_state.busy == (override_state.remain != '0))

  `AG_COVER(EventRecorded, record_q && !event_open_o && open_clocks_q > elapsed_t'(4))
  `AG_COVER(RemovalRuns, in_remove && override_state.busy)
  `AG_COVER(RenewInRemoval, renew && in_remove)
  `AG_COVER(RenewOpposite, renew && in_remove && tdet_i.dir_up != dir_q)
  `AG_COVER(TimeoutClose, evt_o.valid && seq_elapsed > timeout && timeout != '0)
  `AG_COVER(CommitAfterClose, commit && enable_q && !open_q && !record_q && valid_q)
`endif

endmodule
