module ag_coverage
  import ag_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         apb_psel_i,
    input logic                         apb_penable_i,
    input logic                         apb_pwrite_i,
    input logic         [ApbAddrW-1:0]  apb_paddr_i,
    input logic         [ApbDataW-1:0]  apb_pwdata_i,
    input logic         [         3:0]  apb_pstrb_i,
    input logic         [ApbDataW-1:0]  apb_prdata_i,
    input logic                         apb_pready_i,
    input logic                         apb_pslverr_i,
    input vcode_t                       vout_code_i,
    input logic                         vout_stb_i,
    input icode_t       [NumPhases-1:0] iph_code_i,
    input phase_mask_t                  iph_stb_i,
    input vincode_t                     vin_code_i,
    input logic                         vin_stb_i,
    input phase_mask_t                  pwmh_i,
    input phase_mask_t                  pwml_i
);

  import "DPI-C" function int tb_reg_offset(input string name);
  import "DPI-C" function real tb_iload();
  import "DPI-C" function real tb_iph(input int phase);
  import "DPI-C" function real tb_vout();

  // SETTINGS
  localparam int NumChannels = NumPhases + 2;
  localparam int ChannelVout = NumPhases;  // numbered as in FAULT_FIRST
  localparam int ChannelVin = NumPhases + 1;
  localparam int OutlierLsb = 64;
  localparam int StuckRepeats = 16;
  localparam int LoadSampleClocks = 8;
  localparam real LoadSlewAmps = 0.25;  // per load sample, about 10 A/us
  localparam real LoadStepAmps = 5.0;
  localparam int FastEdgeSamples = 10;  // 240 ns
  localparam real ZeroAmps = 0.01;
  localparam real LoadedAmps = 1.0;
  localparam real PrebiasVolts = 0.05;
  localparam real ClockNs = 3.0;
  localparam real MediumStepAmps = 40.0;  // judged against the latency limit from here
  localparam real LargeStepAmps = 150.0;
  localparam int StepSmall = 0;
  localparam int StepMedium = 1;
  localparam int StepLarge = 2;

  typedef enum int {
    ImpairSingle,
    ImpairPair,
    ImpairStuck,
    ImpairMissing,
    ImpairSatLow,
    ImpairSatHigh
  } impair_e;

  typedef enum int {
    BusIdle,
    BusSetup,
    BusAccess
  } bus_phase_e;

  // COVERGROUPS
  covergroup commit_cg with function sample (
      int phases,
      int period,
      int mode,
      bit enabled,
      bit phases_changed,
      bit period_changed,
      bit timing_changed
  );
    phase_count: coverpoint phases {bins count[] = {[1 : 8]};}
    switching: coverpoint period {
      bins fsw_2mhz = {[167 : 235]};
      bins fsw_1mhz = {[236 : 471]};
      bins fsw_500k = {[472 : 667]};
    }
    mode_value: coverpoint mode {
      bins linear = {0};
      bins linear_shed = {1};
      bins tob = {2};
      bins tob_adaptive = {3};
    }
    run_state: coverpoint enabled {
      bins disabled = {0};
      bins enabled = {1};
    }
    phase_change: coverpoint phases_changed {bins changed = {1};}
    period_change: coverpoint period_changed {bins changed = {1};}
    timing_change: coverpoint timing_changed {bins changed = {1};}
    phases_x_switching: cross phase_count, switching;
    mode_x_run: cross mode_value, run_state;
    timing_x_run: cross timing_change, run_state;
  endgroup

  covergroup fault_cg with function sample (
      int fault_class,
      bit first
  );
    class_seen: coverpoint fault_class {
      bins oc = {FaultOc};
      bins ov = {FaultOv};
      bins uv = {FaultUv};
      bins sensor = {FaultSensor};
      bins driver = {FaultDriver};
    }
    register: coverpoint first {
      bins sticky = {0};
      bins first = {1};
    }
    class_x_register: cross class_seen, register;
  endgroup

  covergroup gate_cg with function sample (
      int phase,
      int state,
      int current_sign
  );
    phase_index: coverpoint phase {bins phase[] = {[0 : NumPhases - 1]};}
    gate_state: coverpoint state {
      bins both_off = {0};
      bins low_on = {1};
      bins high_on = {2};
    }
    current_at_end: coverpoint current_sign {
      bins negative = {-1};
      bins zero = {0};
      bins positive = {1};
    }
    phase_x_state: cross phase_index, gate_state;
    state_x_current: cross gate_state, current_at_end;
  endgroup

  covergroup load_cg with function sample (
      bit up,
      bit fast,
      bit ramping
  );
    direction: coverpoint up {
      bins down = {0};
      bins up = {1};
    }
    edge_rate: coverpoint fast {
      bins slow = {0};
      bins fast = {1};
    }
    during_ramp: coverpoint ramping {bins ramping = {1};}
    direction_x_edge: cross direction, edge_rate;
  endgroup

  covergroup ramp_cg with function sample (
      int direction,
      bit enabled
  );
    ramp_direction: coverpoint direction {
      bins down = {-1};
      bins same = {0};
      bins up = {1};
    }
    run_state: coverpoint enabled {
      bins disabled = {0};
      bins enabled = {1};
    }
    direction_x_run: cross ramp_direction, run_state;
  endgroup

  covergroup reset_cg with function sample (
      int bus_phase,
      bit loaded,
      bit enabled
  );
    bus: coverpoint bus_phase {
      bins idle = {BusIdle};
      bins setup = {BusSetup};
      bins access = {BusAccess};
    }
    load: coverpoint loaded {
      bins no_load = {0};
      bins under_load = {1};
    }
    run_state: coverpoint enabled {
      bins disabled = {0};
      bins enabled = {1};
    }
    bus_x_load: cross bus, load;
  endgroup

  covergroup start_cg with function sample (bit prebiased);
    output_at_enable: coverpoint prebiased {
      bins from_zero = {0};
      bins prebiased = {1};
    }
  endgroup

  covergroup first_access_cg with function sample (int cycles);
    delay: coverpoint cycles {
      bins first_cycle = {0};
      bins early = {[1 : 3]};
      bins later = {[4 : 32'h7fff_ffff]};
    }
  endgroup

  covergroup sensor_cg with function sample (
      int channel,
      int impairment
  );
    channel_kind: coverpoint channel {
      bins current = {[0 : NumPhases - 1]};
      bins vout = {ChannelVout};
      bins vin = {ChannelVin};
    }
    impairment_kind: coverpoint impairment {
      bins single = {ImpairSingle};
      bins pair = {ImpairPair};
      bins stuck = {ImpairStuck};
      bins missing = {ImpairMissing};
      bins saturated_low = {ImpairSatLow};
      bins saturated_high = {ImpairSatHigh};
    }
    channel_x_impairment: cross channel_kind, impairment_kind;
  endgroup

  // TRANSIENT PATH
  covergroup step_cg with function sample (
      bit up,
      int size
  );
    direction: coverpoint up {
      bins step_down = {0};
      bins step_up = {1};
    }
    size_class: coverpoint size {
      bins small_step = {StepSmall};
      bins medium_step = {StepMedium};
      bins large_step = {StepLarge};
    }
    direction_x_size: cross direction, size_class;
  endgroup

  covergroup event_cg with function sample (int fallback);
    reason: coverpoint fallback {
      bins none = {FallbackNone};
      bins volt_invalid = {FallbackVoltInvalid};
      bins sum_invalid = {FallbackSumInvalid};
      bins plausibility = {FallbackPlausibility};
      bins headroom = {FallbackHeadroom};
      bins radicand = {FallbackRadicand};
      bins protection = {FallbackProtection};
      bins saturated = {FallbackSaturated};
      bins not_settled = {FallbackNotSettled};
    }
  endgroup

  covergroup capture_cg with function sample (int trigger);
    source: coverpoint trigger {
      bins transient = {0};
      bins fault = {1};
      bins software = {[2 : 3]};
    }
  endgroup

  covergroup log_cg with function sample (bit wrapped);
    overwritten: coverpoint wrapped {bins wrapped = {1};}
  endgroup

  commit_cg       commit_cover = new();
  fault_cg        fault_cover = new();
  gate_cg         gate_cover = new();
  load_cg         load_cover = new();
  ramp_cg         ramp_cover = new();
  reset_cg        reset_cover = new();
  start_cg        start_cover = new();
  first_access_cg first_access_cover = new();
  sensor_cg       sensor_cover = new();
  step_cg         step_cover = new();
  event_cg        event_cover = new();
  capture_cg      capture_cover = new();
  log_cg          log_cover = new();

  // REGISTER OFFSETS
  int unsigned ctrl_addr;
  int unsigned commit_addr;
  int unsigned fault_status_addr;
  int unsigned fault_first_addr;
  int unsigned vref_target_addr;
  int unsigned vref_slew_addr;
  int unsigned mode_addr;
  int unsigned phases_addr;
  int unsigned period_addr;
  int unsigned dead_addr;
  int unsigned mintime_addr;
  int unsigned evt_info_addr;
  int unsigned evt_count_addr;
  int unsigned cap_ctrl_addr;
  int unsigned cap_cmd_addr;
  int unsigned cap_status_addr;

  initial begin
    ctrl_addr = tb_reg_offset("CTRL");
    commit_addr = tb_reg_offset("COMMIT");
    fault_status_addr = tb_reg_offset("FAULT_STATUS");
    fault_first_addr = tb_reg_offset("FAULT_FIRST");
    vref_target_addr = tb_reg_offset("VREF_TARGET");
    vref_slew_addr = tb_reg_offset("VREF_SLEW");
    mode_addr = tb_reg_offset("MODE");
    phases_addr = tb_reg_offset("PHASES");
    period_addr = tb_reg_offset("DPWM_PERIOD");
    dead_addr = tb_reg_offset("DPWM_DEAD");
    mintime_addr = tb_reg_offset("DPWM_MINTIME");
    evt_info_addr = tb_reg_offset("EVT_INFO");
    evt_count_addr = tb_reg_offset("EVT_COUNT");
    cap_ctrl_addr = tb_reg_offset("CAP_CTRL");
    cap_cmd_addr = tb_reg_offset("CAP_CMD");
    cap_status_addr = tb_reg_offset("CAP_STATUS");
  end

  // PROGRAMMED VALUES
  // Kept from the completed transfers at the pins, and back at the register
  // map's reset values whenever reset is asserted.
  int unsigned ctrl_word;
  int unsigned target_word;
  int unsigned slew_word;
  int unsigned mode_written;
  int unsigned phases_written;
  int unsigned period_written;
  int unsigned dead_written;
  int unsigned mintime_written;
  int unsigned phases_committed;
  int unsigned period_committed;
  int unsigned dead_committed;
  int unsigned mintime_committed;
  int unsigned mode_committed;
  int unsigned cap_ctrl_word;
  bit          capture_open;
  longint      cycle;
  longint      ramp_until;

  function automatic void reset_records();
    ctrl_word = 0;
    target_word = 32'h0000_03e8;
    slew_word = 32'h0000_03e8;
    mode_written = 0;
    phases_written = 32'h0000_0108;
    period_written = 32'h0000_014d;
    dead_written = 32'h0000_0404;
    mintime_written = 32'h0001_0a0a;
    phases_committed = phases_written;
    period_committed = period_written;
    dead_committed = dead_written;
    mintime_committed = mintime_written;
    mode_committed = mode_written;
    cap_ctrl_word = 0;
    capture_open = 1'b0;
    ramp_until = 0;
  endfunction

  function automatic int unsigned merge(input int unsigned old, input int unsigned data,
                                        input logic [3:0] strobes);
    int unsigned result;
    result = old;
    for (int b = 0; b < 4; b++) if (strobes[b]) result[8*b+:8] = data[8*b+:8];
    return result;
  endfunction

  function automatic void note_target(input int unsigned data);
    int unsigned old_target;
    int unsigned new_target;
    int unsigned slew;
    int          direction;
    longint      ramp_clocks;
    old_target = target_word[10:0];
    new_target = data[10:0];
    direction = new_target > old_target ? 1 : (new_target < old_target ? -1 : 0);
    ramp_cover.sample(direction, ctrl_word[0]);

    // the ramp starts from the present reference, which the old target stands in for
    slew = slew_word[15:0] == 0 ? 1 : slew_word[15:0];
    ramp_clocks = longint'(direction < 0 ? old_target - new_target : new_target - old_target) *
        1000 * 1000 / (longint'(slew) * $rtoi(ClockNs));
    if (ctrl_word[0]) ramp_until = cycle + ramp_clocks;
    target_word = data;
  endfunction

  function automatic void note_commit();
    commit_cover.sample(int'(phases_written[3:0]), int'(period_written[9:0]),
                        int'(mode_written[1:0]), ctrl_word[0],
                        phases_written[3:0] != phases_committed[3:0],
                        period_written[9:0] != period_committed[9:0],
                        dead_written != dead_committed || mintime_written != mintime_committed);
    phases_committed = phases_written;
    period_committed = period_written;
    dead_committed = dead_written;
    mintime_committed = mintime_written;
    mode_committed = mode_written;
  endfunction

  function automatic void note_write(input int unsigned addr, input int unsigned data,
                                     input logic [3:0] strobes);
    int unsigned word;
    if (addr == ctrl_addr) begin
      word = merge(ctrl_word, data, strobes);
      if (word[0] && !ctrl_word[0]) start_cover.sample(tb_vout() > PrebiasVolts);
      ctrl_word = word;
    end
    else if (addr == vref_slew_addr) slew_word = merge(slew_word, data, strobes);
    else if (addr == mode_addr) mode_written = merge(mode_written, data, strobes);
    else if (addr == phases_addr) phases_written = merge(phases_written, data, strobes);
    else if (addr == period_addr) period_written = merge(period_written, data, strobes);
    else if (addr == dead_addr) dead_written = merge(dead_written, data, strobes);
    else if (addr == mintime_addr) mintime_written = merge(mintime_written, data, strobes);
    else if (addr == vref_target_addr) note_target(merge(target_word, data, strobes));
    else if (addr == cap_ctrl_addr) cap_ctrl_word = merge(cap_ctrl_word, data, strobes);
    else if (addr == cap_cmd_addr) begin
      word = merge(0, data, strobes);
      if (word[0]) capture_open = 1'b1;
    end
    else if (addr == commit_addr) begin
      word = merge(0, data, strobes);
      if (word[0]) note_commit();
    end
  endfunction

  function automatic void note_read(input int unsigned addr, input int unsigned data);
    if (addr == fault_first_addr && data[0]) fault_cover.sample(int'(data[6:4]), 1'b1);
    if (addr == fault_status_addr)
      for (int k = 0; k <= FaultDriver; k++) if (data[k]) fault_cover.sample(k, 1'b0);
    if (addr == evt_info_addr && data[0]) event_cover.sample(int'(data[7:4]));
    if (addr == evt_count_addr) log_cover.sample(data[31:16] != 0);
    if (addr == cap_status_addr && data[2] && capture_open) begin
      capture_cover.sample(int'(cap_ctrl_word[1:0]));
      capture_open = 1'b0;
    end
  endfunction

  // BUS
  int  cycles_since_release;
  bit  first_access_open;

  initial reset_records();

  // The bench drops PSEL in the same time step as it asserts reset, so the bus
  // phase is kept from before that step.
  bus_phase_e bus_before_reset;

  always @(apb_psel_i, apb_penable_i) begin
    if (rst_ni === 1'b1)
      bus_before_reset = !apb_psel_i ? BusIdle : (apb_penable_i ? BusAccess : BusSetup);
  end

  always @(negedge rst_ni) begin
    reset_cover.sample(bus_before_reset, tb_iload() > LoadedAmps, ctrl_word[0]);
    bus_before_reset = BusIdle;
    reset_records();
  end

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (rst_ni !== 1'b1) begin
      cycles_since_release <= 0;
      first_access_open <= 1'b1;
    end else begin
      if (first_access_open) begin
        if (apb_psel_i === 1'b1) begin
          first_access_cover.sample(cycles_since_release);
          first_access_open <= 1'b0;
        end
        cycles_since_release <= cycles_since_release + 1;
      end
      if (apb_psel_i === 1'b1 && apb_penable_i === 1'b1 && apb_pready_i === 1'b1 &&
          apb_pslverr_i === 1'b0) begin
        if (apb_pwrite_i) note_write(int'(apb_paddr_i), apb_pwdata_i, apb_pstrb_i);
        else note_read(int'(apb_paddr_i), apb_prdata_i);
      end
    end
  end

  initial cycle = 0;

  // GATES
  // An interval of one gate state is sampled when it ends, with the sign of
  // the phase current at that point, so that a both-off interval shows which
  // body diode carried the current or whether the phase sat at zero.
  logic [1:0] gate_state[NumPhases];

  always @(negedge clk_i) begin
    for (int k = 0; k < NumPhases; k++) begin
      logic [1:0] state;
      real        amps;
      state = {pwmh_i[k], pwml_i[k]};
      if (rst_ni === 1'b1 && state != gate_state[k] && !$isunknown(gate_state[k])) begin
        amps = tb_iph(k);
        gate_cover.sample(k, int'(gate_state[k]), amps > ZeroAmps ? 1 : (amps < -ZeroAmps ? -1 : 0));
      end
      gate_state[k] = state;
    end
  end

  // LOAD STEPS
  // A step is a run of load samples that move the same way faster than
  // LoadSlewAmps each. The slower swing of a load resistor during a soft
  // start stays under that rate.
  real load_last;
  real load_start;
  int  load_samples;
  int  load_direction;

  initial begin
    load_last = 0.0;
    load_samples = 0;
    load_direction = 0;
  end

  // Fast steps in TOB and TOB_ADAPTIVE, where the transient path takes them
  function automatic void note_step(input bit up, input bit fast, input real amps);
    if (!fast || !ctrl_word[0] || mode_committed[1:0] < 2) return;
    step_cover.sample(up, amps >= LargeStepAmps ? StepLarge :
                      (amps >= MediumStepAmps ? StepMedium : StepSmall));
  endfunction

  always @(negedge clk_i) begin
    real amps;
    real change;
    int  direction;
    if (cycle % LoadSampleClocks == 0) begin
      amps = tb_iload();
      change = amps - load_last;
      direction = change > LoadSlewAmps ? 1 : (change < -LoadSlewAmps ? -1 : 0);
      if (direction != load_direction) begin
        if (load_direction != 0 &&
            (load_last - load_start > LoadStepAmps || load_start - load_last > LoadStepAmps)) begin
          load_cover.sample(load_direction > 0, load_samples <= FastEdgeSamples,
                            cycle < ramp_until);
          note_step(load_direction > 0, load_samples <= FastEdgeSamples,
                    load_direction > 0 ? load_last - load_start : load_start - load_last);
        end
        load_start = load_last;
        load_samples = 0;
      end
      if (direction != 0) load_samples++;
      load_direction = direction;
      load_last = amps;
    end
  end

  // CONVERTER IMPAIRMENTS
  // Judged from the codes and strobes at the ports alone. Gaps and repeats
  // start over at every reset.
  int     code_history[NumChannels][4];
  int     code_count[NumChannels];
  int     repeat_count[NumChannels];
  longint strobe_last[NumChannels];

  function automatic int far(input int a, input int b);
    return (a - b > OutlierLsb || b - a > OutlierLsb) ? 1 : 0;
  endfunction

  function automatic void note_strobe(input int channel, input int code, input int top,
                                      input int gap_max);
    int history[4];
    if (strobe_last[channel] >= 0 && cycle - strobe_last[channel] > gap_max)
      sensor_cover.sample(channel, ImpairMissing);
    strobe_last[channel] = cycle;

    if (code == 0) sensor_cover.sample(channel, ImpairSatLow);
    if (code == top) sensor_cover.sample(channel, ImpairSatHigh);

    if (code_count[channel] > 0 && code == code_history[channel][3] && code != 0 && code != top)
      repeat_count[channel]++;
    else repeat_count[channel] = 1;
    if (repeat_count[channel] == StuckRepeats) sensor_cover.sample(channel, ImpairStuck);

    for (int i = 0; i < 3; i++) code_history[channel][i] = code_history[channel][i+1];
    code_history[channel][3] = code;
    code_count[channel]++;
    history = code_history[channel];
    if (code_count[channel] >= 3 && far(history[2], history[1]) && !far(history[3], history[1]))
      if (code_count[channel] < 4 || !far(history[1], history[0]))
        sensor_cover.sample(channel, ImpairSingle);
    if (code_count[channel] >= 4 && far(history[1], history[0]) && far(history[2], history[0]) &&
        !far(history[3], history[0]) && !far(history[1], history[2]))
      sensor_cover.sample(channel, ImpairPair);
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni !== 1'b1) begin
      for (int c = 0; c < NumChannels; c++) begin
        code_count[c] = 0;
        repeat_count[c] = 0;
        strobe_last[c] = -1;
      end
    end else begin
      for (int k = 0; k < NumPhases; k++)
        if (iph_stb_i[k] === 1'b1) note_strobe(k, int'(iph_code_i[k]), ICodeTop, 15);
      if (vout_stb_i === 1'b1) note_strobe(ChannelVout, int'(vout_code_i), (1 << VCodeW) - 1, 15);
      if (vin_stb_i === 1'b1) note_strobe(ChannelVin, int'(vin_code_i), (1 << VinCodeW) - 1, 95);
    end
  end

endmodule

bind tb_top ag_coverage u_coverage (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .apb_psel_i   (apb_psel),
    .apb_penable_i(apb_penable),
    .apb_pwrite_i (apb_pwrite),
    .apb_paddr_i  (apb_paddr),
    .apb_pwdata_i (apb_pwdata),
    .apb_pstrb_i  (apb_pstrb),
    .apb_prdata_i (apb_prdata),
    .apb_pready_i (apb_pready),
    .apb_pslverr_i(apb_pslverr),
    .vout_code_i  (vout_code),
    .vout_stb_i   (vout_stb),
    .iph_code_i   (iph_code),
    .iph_stb_i    (iph_stb),
    .vin_code_i   (vin_code),
    .vin_stb_i    (vin_stb),
    .pwmh_i       (pwmh),
    .pwml_i       (pwml)
);
