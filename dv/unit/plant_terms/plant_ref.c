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

#ifdef __cplusplus
}
#endif
