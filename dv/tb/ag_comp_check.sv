// Compensator checker, bound to the compensator's boundary in the top.
module ag_comp_check
  import ag_pkg::*;
(
  input logic        clk_i,
  input logic        rst_ni,
  input cfg_comp_t   cfg_i,
  input coef_banks_t coef_i,
  input logic        run_i,
  input vsample_t    vout_i,
  input vcode_t      vref_i,
  input logic        freeze_i,
  input logic        preset_i,
  input duty_t       preset_duty_i,
  input duty_t       duty_o,
  input logic        update_o,
  input logic        bank_o
);

  import "DPI-C" function int model_dpi_comp_reset();
  import "DPI-C" function int model_dpi_comp_config(input int rate_log2, input int duty_min,
                                                    input int duty_max);
  import "DPI-C" function int model_dpi_comp_coef(input int bank, input int index,
                                                  input int value);
  import "DPI-C" function int model_dpi_comp_preset(input int duty);
  import "DPI-C" function int model_dpi_comp_limit(input int code, input int run,
                                                   input int step);
  import "DPI-C" function int model_dpi_comp_save();
  import "DPI-C" function int model_dpi_comp_restore();
  import "DPI-C" function int model_dpi_comp_update(input int v_avg, input int vref,
                                                    input int bank);
  import "DPI-C" function int model_dpi_comp_saturated();

  localparam int MaxPending = 4;
  localparam int MaxChoices = 8;
  localparam int MaxReports = 10;

  // What an update may legally be computed from. The reference and the bank
  // are taken anywhere between the closing sample and the update strobe,
  // because the arithmetic does not fix the pipeline stage that reads them.
  typedef struct packed {
    vcode_t                   vref;
    logic                     bank;
    duty_t                    duty_min;
    duty_t                    duty_max;
    coef_t [NumCoef-1:0]      coef;
  } choice_t;

  typedef struct packed {
    logic [VCodeW-1:0] v_avg;
    int unsigned       sample;
  } period_t;

  // CHECKER STATE
  period_t             pending [MaxPending];
  choice_t             choices [MaxPending][MaxChoices];
  int                  choice_count [MaxPending];
  int                  pending_count;
  logic [VCodeW+4:0]   sum;
  int                  count;
  int unsigned         samples;       // valid samples taken
  int unsigned         compared;      // updates checked
  int unsigned         mismatches;
  int unsigned         late_choices;  // updates matched on a later reference or bank
  int unsigned         at_limit;      // matched updates clamped to a duty limit
  int unsigned         dropped;       // updates flushed by a preset or a stop
  int unsigned         strays;
  int                  trace_file = 0;  // set by a test to log every matched update
  int                  trace_tag = -1;  // logged with each update while not negative
  int                  step_q = 0;      // COMP_STEP.STEP of the clock before
  int                  limited;         // limited code of the last valid beat

  function automatic choice_t current_choice();
    choice_t choice;
    choice.vref     = vref_i;
    choice.bank     = cfg_i.bank;
    choice.duty_min = cfg_i.duty_min;
    choice.duty_max = cfg_i.duty_max;
    choice.coef     = coef_i[cfg_i.bank];
    return choice;
  endfunction

  function automatic int predict(period_t period, choice_t choice);
    void'(model_dpi_comp_config(int'(cfg_i.rate_log2), int'(choice.duty_min),
                                int'(choice.duty_max)));
    for (int i = 0; i < NumCoef; i++)
      void'(model_dpi_comp_coef(int'(choice.bank), i, int'(choice.coef[i])));
    void'(model_dpi_comp_restore());
    return model_dpi_comp_update(int'(period.v_avg), int'(choice.vref), int'(choice.bank));
  endfunction

  task automatic resolve();
    period_t period;
    int      expected;
    int      first;
    logic    matched;

    period   = pending[0];
    matched  = 1'b0;
    expected = 0;
    first    = 0;
    void'(model_dpi_comp_save());
    for (int c = 0; c < choice_count[0] && !matched; c++) begin
      expected = predict(period, choices[0][c]);
      if (c == 0) first = expected;
      if (expected == int'(duty_o)) begin
        matched = 1'b1;
        if (c != 0) late_choices++;
        if (model_dpi_comp_saturated() != 0) at_limit++;
        if (bank_o !== choices[0][c].bank) begin
          $error("comp check: update %0d (sample %0d) used bank %0d, bank_o reads %0d",
                 compared, period.sample, choices[0][c].bank, bank_o);
        end
      end
    end

    // Keep the model on the first reading after a mismatch
    if (!matched) begin
      first = predict(period, choices[0][0]);
      mismatches++;
      if (mismatches <= MaxReports) begin
        $error("comp check: update %0d at sample %0d: v_avg %0d vref %0d bank %0d expected duty 0x%04h, seen 0x%04h",
               compared, period.sample, period.v_avg, choices[0][0].vref,
               choices[0][0].bank, first, duty_o);
      end
    end
    compared++;
    if (matched && trace_file != 0 && trace_tag >= 0)
      $fdisplay(trace_file, "u %0d %0d %0d %0d", trace_tag, period.sample,
                int'(choices[0][0].vref) - int'(period.v_avg), duty_o);

    for (int p = 1; p < MaxPending; p++) begin
      pending[p-1]      = pending[p];
      choices[p-1]      = choices[p];
      choice_count[p-1] = choice_count[p];
    end
    pending_count--;
  endtask

  // MAIN LOOP
  initial forever @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      void'(model_dpi_comp_reset());
      pending_count = 0;
      sum           = '0;
      count         = 0;
    end else begin
      choice_t now;
      now = current_choice();

      // preset and stop
      if (preset_i) begin
        void'(model_dpi_comp_preset(int'(preset_duty_i)));
        dropped += pending_count;
        pending_count = 0;
        sum   = '0;
        count = 0;
      end else if (!run_i) begin
        // an update already in flight may still land, so only the open period goes
        sum   = '0;
        count = 0;
      end

      // choices seen while an update is in flight
      for (int p = 0; p < pending_count; p++) begin
        if (choices[p][choice_count[p]-1] != now && choice_count[p] < MaxChoices) begin
          choices[p][choice_count[p]] = now;
          choice_count[p]++;
        end
      end

      // averaging of valid samples
      // The step limit follows every valid beat, counted or not, with the
      // STEP of the clock before.
      if (vout_i.beat && vout_i.ok)
        limited = model_dpi_comp_limit(int'(vout_i.code), int'(run_i), step_q);
      step_q = int'(cfg_i.err_step);

      if (run_i && !freeze_i && !preset_i && vout_i.beat && vout_i.ok) begin
        sum = sum + (VCodeW + 5)'(limited);
        count++;
        samples++;
        if (count >= (1 << cfg_i.rate_log2)) begin
          if (pending_count == MaxPending) begin
            $error("comp check: %0d periods closed without an update (sample %0d)",
                   MaxPending, samples);
            pending_count--;
          end
          pending[pending_count].v_avg  = VCodeW'(sum >> cfg_i.rate_log2);
          pending[pending_count].sample = samples;
          choices[pending_count][0]     = now;
          choice_count[pending_count]   = 1;
          pending_count++;
          sum   = '0;
          count = 0;
        end
      end

      // compare
      if (update_o) begin
        if (pending_count == 0) begin
          strays++;
          if (strays <= MaxReports)
            $error("comp check: update strobe with no closed period (after sample %0d)",
                   samples);
        end else begin
          resolve();
        end
      end
    end
  end

  final begin
    $display("comp check: %0d samples, %0d updates compared, %0d mismatches, %0d on a later reference, %0d at a limit, %0d dropped",
             samples, compared, mismatches, late_choices, at_limit, dropped);
  end

endmodule

bind ag_top ag_comp_check u_comp_check (
  .clk_i         (clk_i),
  .rst_ni        (rst_n),
  .cfg_i         (cfg_comp),
  .coef_i        (coef),
  .run_i         (run),
  .vout_i        (vout),
  .vref_i        (vref),
  .freeze_i      (comp_freeze),
  .preset_i      (comp_preset),
  .preset_duty_i (comp_preset_duty),
  .duty_o        (duty),
  .update_o      (duty_update),
  .bank_o        (comp_bank)
);
