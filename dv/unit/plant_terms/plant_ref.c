#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* floor(num / den) held to an unsigned field of the given width */
static int64_t limited(uint64_t num, uint64_t den, int width)
{
  uint64_t top = ((uint64_t)1 << width) - 1;
  if (den == 0) {
    return (int64_t)top;
  }
  return (int64_t)(num / den > top ? top : num / den);
}

/*
 * Terms from Vin in mV, the reference code (0.5 mV), L in nH, ESR in uOhm and
 * the phase count. Vo is vref / 2 mV, so a difference in half mV is 2 Vin - vref.
 */
void plant_ref(int vin_mv, int vref, int l_nh, int esr_uohm, int phases, int *inv_vin,
               int *duty_ff, int *slope_up, int *slope_down, int *inv_m1, int *inv_m2,
               int *inv_esr)
{
  int64_t diff_half = 2 * (int64_t)vin_mv - vref;

  /* 2^32 / Vin */
  *inv_vin = (int)limited((uint64_t)1 << 32, (uint64_t)vin_mv, 24);

  /* Vo / Vin, Q0.16 */
  *duty_ff = (int)limited((uint64_t)vref << 15, (uint64_t)vin_mv, 16);

  /* (Vin - Vo) 131.072 / L and Vo 131.072 / L, Q6.12 */
  if (diff_half <= 0) {
    *slope_up = 0;
  } else {
    *slope_up = (int)limited((uint64_t)diff_half * 65536, 1000 * (uint64_t)l_nh, 18);
  }
  *slope_down = (int)limited((uint64_t)vref * 65536, 1000 * (uint64_t)l_nh, 18);

  /*
   * 1 / (N slope) in Q4.20 from the exact slope:
   * 2^20 L / (N dV[mV] 0.032) = 2^20 1000 L / (16 N dV[half mV])
   */
  if (diff_half <= 0) {
    *inv_m1 = (1 << 24) - 1;
  } else {
    *inv_m1 = (int)limited(((uint64_t)1 << 20) * 1000 * (uint64_t)l_nh,
                           16 * (uint64_t)phases * (uint64_t)diff_half, 24);
  }
  *inv_m2 = (int)limited(((uint64_t)1 << 20) * 1000 * (uint64_t)l_nh,
                         16 * (uint64_t)phases * (uint64_t)vref, 24);

  /* 0.5 mV / ESR / 93.75 mA = 16000 / (3 ESR), Q8.12 */
  *inv_esr = (int)limited((uint64_t)16000 * 4096, 3 * (uint64_t)esr_uohm, 20);
}

/* L in 1/16 nH rounded to whole nH, held to 16 bits */
int plant_l_round(int l_q4)
{
  int l_nh = (l_q4 + 8) >> 4;
  return l_nh > 65535 ? 65535 : l_nh;
}

/*
 * Transient-path terms from C in 1/16 uF and ESR in uOhm. One voltage LSB on
 * C is C 0.5 mV / (93.75 mA 3 ns) = 16 C / 9 current LSB ticks.
 */
void plant_ref_transient(int c_q4, int esr_uohm, int *c_gain, int *inv_c, int *esr_gain,
                         int *inv_tau)
{
  uint64_t tau = (uint64_t)esr_uohm * (uint64_t)c_q4;
  int shift = 0;

  /* C_eff, Q16.8: 256 C / 9 with C in 1/16 uF */
  *c_gain = (int)limited((uint64_t)c_q4 << 8, 9, 24);

  /* 1 / C_eff, Q0.28: 9 2^28 / C */
  *inv_c = (int)limited((uint64_t)9 << 28, (uint64_t)c_q4, 24);

  /* ESR 93.75 mA / 0.5 mV, Q0.20: 24576 ESR / 125 */
  *esr_gain = (int)limited((uint64_t)esr_uohm * 24576, 125, 20);

  /*
   * 3 ns / (ESR C), Q0.28: 375 2^35 / (ESR C) with C in 1/16 uF. ESR C is cut to
   * its top 24 bits and the numerator shifted alike.
   */
  while ((tau >> shift) >= ((uint64_t)1 << 24)) {
    shift++;
  }
  *inv_tau = (int)limited((uint64_t)375 << (35 - shift), tau >> shift, 24);
}

#ifdef __cplusplus
}
#endif
