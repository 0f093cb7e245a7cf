#ifndef MODEL_CBS_H
#define MODEL_CBS_H

#ifdef __cplusplus
extern "C" {
#endif

/* PHYSICAL PLANT SEEN BY THE SOLVER */
typedef struct {
  int phases;        /* active phases N */
  double l_h;        /* per-phase inductance */
  double c_f;
  double esr_ohm;
  double vin_v;
  double vref_v;     /* Vo in the slopes and D */
  double i_max_a;    /* per-phase current window */
  double i_min_a;
  double t_on_max_s; /* interval maxima */
  double t_off_max_s;
  double t_hold_max_s;
} model_cbs_plant_t;

/* STATE AND SOLUTION */
typedef struct {
  double v;          /* output voltage at the sample */
  double isum_a;     /* summed inductor current at the sample */
  double iload_a;    /* working load current */
  double tau_s;      /* projection from the sample to the takeover */
  double slope_a_s;  /* slope of the summed current over the projection */
} model_cbs_state_t;

typedef struct {
  int high_first;
  int limited;
  int cut;
  int radicand_neg;
  double t_on_s;
  double t_hold_s;
  double t_off_s;
  double hold_duty;
} model_cbs_solution_t;

/* Closed-form charge-balance solution in double precision, as the
   specification's Solver section states it, from the physical values. */
void model_cbs_solve(const model_cbs_plant_t *plant, const model_cbs_state_t *state,
                     model_cbs_solution_t *out);

/* IDEAL RESPONSE
   A load step from i_from_a to i_to_a with a linear edge of edge_s, applied to
   the plant in its steady state at i_from_a. The ideal controller takes over
   delay_s after the step starts (the testbench passes the trip of the
   detector model, so both have the same detection delay), knows the true
   state, and switches every phase together at the instants that restore the
   capacitor charge,
   integrating the actual output voltage (not the reference) and keeping the
   per-phase current inside the window. Afterwards it holds the new load
   current exactly. Peak and settling are taken from the step start against
   vref_v with the band band_v; a response that never leaves the band settles
   at 0. */
typedef struct {
  double peak_v;     /* signed v - vref at the largest deviation */
  double settle_s;   /* from the step start to the last instant outside the band */
  double t_on_s;
  double t_off_s;
  double t_hold_s;
  int high_first;
  double end_dev_v;  /* v_c - vref when the current is back at the load */
  double iph_max_a;  /* phase current extremes from the takeover to that instant */
  double iph_min_a;
} model_ideal_t;

int model_ideal_step(const model_cbs_plant_t *plant, double dcr_ohm, double i_from_a,
                     double i_to_a, double edge_s, double delay_s, double band_v,
                     model_ideal_t *out);

/* Until delay_s every phase runs open loop at the old steady duty
   (Vo + DCR i) / Vin, spread over the ticks, which is the design's own state
   before it acts. All phases switch together at tick resolution. The switch
   is taken at the last tick that leaves the charge short, and single ticks of
   the first ramp's gates during the second ramp take up the rest, so the
   output ends within a few uV of vref. The load is then held with a slow
   charge term (5 us) against the tick ripple. */

/* The same step with every phase on its own carrier of period_ticks, each at
   its position at the step (positions[k] ticks after its last carrier start,
   high side first in the carrier). The phases start from the steady ripple
   at those positions and switch on their carriers at the old steady duty
   until delay_s. The window then bounds each phase's own current. The first
   ramp ends at the last tick from which a hold keeps every phase inside it,
   and in the hold every phase runs its carrier at the duty that holds its
   current at the present output voltage. A period of zero gives
   model_ideal_step. */
int model_ideal_step_carriers(const model_cbs_plant_t *plant, double dcr_ohm, double i_from_a,
                              double i_to_a, double edge_s, double delay_s, double band_v,
                              int period_ticks, const int *positions, model_ideal_t *out);

/* OPTIONS AND DETAIL
   second_half applies the minimum on-time rule of the second interval to an
   unlimited solution. The force fields take a decision away from the state,
   for a check that accepts either answer next to a boundary (-1 keeps the
   decision of the state). */
typedef struct {
  int second_half;
  double min_on_s;
  int force_side;     /* 0 low side first, 1 high side first */
  int force_limited;  /* 0 never limited, 1 always limited */
  int force_round;    /* 0 to zero, 1 to the minimum on-time, 2 kept */

  /* carriers of the phases that take part in the window and the end condition */
  int carriers;                       /* number of such phases, 0 for none */
  double period_s;
  double position_s[8];               /* each one's carrier position at the takeover,
                                         from the start of its high side */
  int carriers_run;                   /* the phases run on their carriers from the
                                         sample to the takeover (free interval, hold) */
  double origin_s;                    /* origin less the takeover */
  double deviation_a[8];              /* each one's mean less the average of the phases,
                                         summed units (N times the phase's own) */
  double hold_shift_extra_s;          /* added to a hold shift G below zero */
  double level_min_a;                 /* a hold level below it is cut, one current LSB */
  int level_raise;                    /* a level below level_min_a is raised to it instead */
} model_cbs_options_t;

typedef struct {
  double delta_a;     /* projected current deficit of the sampled sum */
  double carried_a;   /* ripple carried from the sample to the takeover */
  double charge_c;    /* projected charge deficit */
  double radicand;    /* A^2 */
  double curve_s;     /* t_off for delta' >= 0, else t_on, zero on the curve */
  double window_s;    /* hold the limited solution needs at the level H, negative inside
                         the window */
  double hold_s;      /* hold at the level the sum holds on average */
  double t_on_raw_s;  /* before the minimum on-time rule, rounding and maxima */
  double t_hold_raw_s;
  double t_off_raw_s;
  int rounded;        /* 0 to zero, 1 to the minimum on-time, 2 kept, -1 rule not applied */
  int hold_cut;       /* limited with the load alone outside the window */
  int hold_raised;    /* limited with the level raised to one LSB */
  double offset_max_a; /* largest and smallest phase offset at the origin, summed units */
  double offset_min_a;
  double ramp_margin_a; /* H_r */
  double hold_shift_s;  /* G, zero or negative */
  double hold_level_a;  /* H, the ramp margin moved by G */
  double hold_ripple_a; /* summed ripple at the hold's start */
  double hold_average_a; /* level the sum holds on average, H less that ripple */
  double end_ripple_a;  /* r_end */
  double held_ripple_a; /* summed ripple at the end of a limited result's hold */
  double last_before_s; /* last interval before the end condition moved it */
} model_cbs_detail_t;

void model_cbs_options_init(model_cbs_options_t *options);
void model_cbs_solve_ex(const model_cbs_plant_t *plant, const model_cbs_state_t *state,
                        const model_cbs_options_t *options, model_cbs_solution_t *out,
                        model_cbs_detail_t *detail);

/* Summed ripple r_end of the phases that take part, end_s after the
   takeover, and the rounding and maximum of an instant as the solver has them */
double model_cbs_end_ripple(const model_cbs_plant_t *plant, const model_cbs_options_t *options,
                            double end_s);
double model_cbs_limit_instant(double t_s, double max_s, int *cut);

/* Move of the last interval for a sum that ends short_a below the load plus
   the summed ripple, at end_s after the takeover. Variant 0 is the solver's;
   1 and 2 take the other answer where the distance to the next carrier edge
   or the direction is a tie. */
double model_cbs_end_move(const model_cbs_plant_t *plant, const model_cbs_options_t *options,
                          int high_first, double end_s, double short_a, int variant);

/* Summed-current slopes of the plant, A/s */
double model_cbs_m1(const model_cbs_plant_t *plant);
double model_cbs_m2(const model_cbs_plant_t *plant);

/* Ideal controller run from a state of the test's own plant, for the event
   record: the same sequence as model_ideal_step, started at once from the
   capacitor voltage vc_v, the summed current isum_a (shared equally by the
   phases) and a load held at iload_a. */
int model_ideal_from(const model_cbs_plant_t *plant, double dcr_ohm, double vc_v,
                     double isum_a, double iload_a, double band_v, model_ideal_t *out);

/* EVENT RECORD IN A TOP-LEVEL TEST
   model_event.h holds the event model and model_event_dpi.c its wrappers, one
   event at a time. A test imports the wrappers it uses, for example

     import "DPI-C" function int model_dpi_event_trip(input int run, input int kill,
         input int oc_any, input int win_ok, input int isum_ok, input int dir_up,
         input int trip_ts, input int i_base, input int di_cur);

   and calls them as the detector stream at the ag_cbs boundary shows the event:

   1. model_dpi_event_config with the committed settings (mode TOB or
      TOB_ADAPTIVE, CBS_HEADROOM, the minimum on-time, phases, L, C, ESR, the
      latest Vin code, vref and the CBS_WINDOW and time maxima),
   2. model_dpi_event_trip on the trip beat. It returns -1 when no event opens,
      else the reason at the trip (0 for none),
   3. model_dpi_event_chk and model_dpi_event_second on those beats, with
      running high while the override runs, model_dpi_event_fault on a cut
      or a kill, and model_dpi_event_saturated when a cut interval ended,
   4. optionally model_dpi_event_solve with a request's sample codes, for the
      solver's expected result with the event's working load,
   5. model_dpi_event_times at the takeover with the plant's true state
      (tb_vout, the phase currents, tb_iload) and the uncertainty of the
      capacitor voltage and of the load the design works with,
   6. model_dpi_event_close at the close (settled or not), then
      model_dpi_event_check with the logged record, which returns a mask of the
      fields that differ and prints them.

   dir, fallback, di_est, second and interrupted are exact. The times must lie
   in the range of the ideal controller over the corners of the uncertainty,
   widened by 1 tick + 1% and one voltage-sample period (8 ticks). The
   takeover must be 1 to 44 clocks with an override, else 0. */

#ifdef __cplusplus
}
#endif

#endif
