#include <string.h>

#include "../../sw/ag_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

int tb_reg_offset(const char *name);

#ifdef __cplusplus
}
#endif

/* REGISTER MAP */
typedef struct {
  const char *name;
  int offset;
} tb_reg_t;

#define REG(name) {#name, (int)AG_##name##_OFFSET}

static const tb_reg_t reg_table[] = {
    REG(ID),
    REG(CTRL),
    REG(COMMIT),
    REG(STATUS),
    REG(IRQ_STATUS),
    REG(IRQ_ENABLE),
    REG(FAULT_STATUS),
    REG(FAULT_FIRST),
    REG(FAULT_CLEAR),
    REG(VREF_TARGET),
    REG(VREF_SLEW),
    REG(VREF_NOW),
    REG(TELEM_V),
    REG(TELEM_I),
    REG(TELEM_DUTY),
    REG(MODE),
    REG(PHASES),
    REG(PLANT_L),
    REG(PLANT_C),
    REG(PLANT_ESR),
    REG(PLANT_VIN),
    REG(DPWM_PERIOD),
    REG(DPWM_DEAD),
    REG(DPWM_MINTIME),
    REG(COMP_CFG),
    REG(COMP_DUTY_LIM),
    REG(PM_ROTATE),
    REG(PM_BALANCE),
    REG(PM_SHED_THRESH),
    REG(PM_DWELL),
    REG(PM_HANDOVER),
    REG(SEQ_SS_SLEW),
    REG(PROT_OC),
    REG(PROT_OVUV),
    REG(PROT_RESP),
    REG(PROT_HICCUP),
    REG(SENSE_V_RANGE),
    REG(SENSE_I_RANGE),
    REG(SENSE_VIN_RANGE),
    REG(SENSE_STUCK),
    REG(SENSE_STUCK_VIN),
    REG(SENSE_TIMEOUT),
    REG(SENSE_HAMPEL_V),
    REG(SENSE_HAMPEL_I),
    REG(SENSE_HAMPEL_VIN),
    REG(SENSE_PERSIST),
    REG(SENSE_ISUM_AGE),
    REG(TDET_THRESH),
    REG(TDET_RELEASE),
    REG(TDET_SLOPE),
    REG(TDET_PLAUS),
    REG(TDET_SECOND),
    REG(CBS_WINDOW),
    REG(CBS_TMAX),
    REG(CBS_THOLD),
    REG(CBS_HEADROOM),
    REG(CBS_SETTLE),
    REG(CBS_TIMEOUT),
    REG(PEST_GAIN),
    REG(PEST_L_BOUNDS),
    REG(PEST_C_BOUNDS),
    REG(TDET_FALSE),
    REG(COMP_STEP),
    {"COEF0_B0", AG_COEF_OFFSET(0, AG_COEF_B0)},
    {"COEF0_B1", AG_COEF_OFFSET(0, AG_COEF_B1)},
    {"COEF0_B2", AG_COEF_OFFSET(0, AG_COEF_B2)},
    {"COEF0_B3", AG_COEF_OFFSET(0, AG_COEF_B3)},
    {"COEF0_A1", AG_COEF_OFFSET(0, AG_COEF_A1)},
    {"COEF0_A2", AG_COEF_OFFSET(0, AG_COEF_A2)},
    {"COEF0_A3", AG_COEF_OFFSET(0, AG_COEF_A3)},
    {"COEF1_B0", AG_COEF_OFFSET(1, AG_COEF_B0)},
    {"COEF1_B1", AG_COEF_OFFSET(1, AG_COEF_B1)},
    {"COEF1_B2", AG_COEF_OFFSET(1, AG_COEF_B2)},
    {"COEF1_B3", AG_COEF_OFFSET(1, AG_COEF_B3)},
    {"COEF1_A1", AG_COEF_OFFSET(1, AG_COEF_A1)},
    {"COEF1_A2", AG_COEF_OFFSET(1, AG_COEF_A2)},
    {"COEF1_A3", AG_COEF_OFFSET(1, AG_COEF_A3)},
    REG(EVT_INDEX),
    REG(EVT_INFO),
    REG(EVT_PEAK),
    REG(EVT_DI),
    REG(EVT_TIMES),
    REG(EVT_HOLD),
    REG(EVT_SETTLE),
    REG(EVT_TAKEOVER),
    REG(EVT_COUNT),
    REG(PEST_L),
    REG(PEST_C),
    REG(PEST_COUNT),
    REG(PEST_CTRL),
    REG(CAP_CTRL),
    REG(CAP_COUNT),
    REG(CAP_CMD),
    REG(CAP_STATUS),
    REG(CAP_INDEX),
    REG(CAP_DATA_LO),
    REG(CAP_DATA_HI),
};

/* Unknown names return -1, and the caller stops the test. */
int tb_reg_offset(const char *name) {
  for (unsigned i = 0; i < sizeof(reg_table) / sizeof(reg_table[0]); i++)
    if (strcmp(reg_table[i].name, name) == 0) return reg_table[i].offset;
  return -1;
}
