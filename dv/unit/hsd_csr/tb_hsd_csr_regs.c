/* ============================================================================
 * tb_hsd_csr_regs.c : values of the C register header for the testbench
 * ============================================================================
 */

#include <string.h>

#include "../../../sw/hsd_regs.h"

/* The simulator of the coverage runs compiles this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

/* Evaluates one name of the header, with arg as the argument of a
 * parameterized name. Returns 0 for a name that is not in the table. */
int tb_hsd_regs_value(const char *name, unsigned int arg, unsigned int *value)
{
    static const struct {
        const char  *name;
        unsigned int value;
    } constants[] = {
        {"HSD_ID",                      HSD_ID},
        {"HSD_VERSION",                 HSD_VERSION},
        {"HSD_ID_VALUE",                HSD_ID_VALUE},
        {"HSD_VERSION_VALUE",           HSD_VERSION_VALUE},
        {"HSD_FEC_CTRL",                HSD_FEC_CTRL},
        {"HSD_FEC_STATUS",              HSD_FEC_STATUS},
        {"HSD_CNT_FEC_CORRECTED",       HSD_CNT_FEC_CORRECTED},
        {"HSD_CNT_FEC_UNCORRECTABLE",   HSD_CNT_FEC_UNCORRECTABLE},
        {"HSD_FEC_CTRL_REQUEST",        HSD_FEC_CTRL_REQUEST},
        {"HSD_FEC_CTRL_LIMIT_SH",       HSD_FEC_CTRL_LIMIT_SH},
        {"HSD_FEC_CTRL_LIMIT_MSK",      HSD_FEC_CTRL_LIMIT_MSK},
        {"HSD_FEC_CTRL_FEC_LIMIT_SH",   HSD_FEC_CTRL_FEC_LIMIT_SH},
        {"HSD_FEC_CTRL_FEC_LIMIT_MSK",  HSD_FEC_CTRL_FEC_LIMIT_MSK},
        {"HSD_FEC_TX_ON",               HSD_FEC_TX_ON},
        {"HSD_FEC_RX_ON",               HSD_FEC_RX_ON},
        {"HSD_FEC_PARTNER_REQUEST",     HSD_FEC_PARTNER_REQUEST},
        {"HSD_CNT_PM_TX_IDLE_CYCLES",   HSD_CNT_PM_TX_IDLE_CYCLES},
        {"HSD_LINK_WIDTH",              HSD_LINK_WIDTH},
        {"HSD_MODULE_SKEW",             HSD_MODULE_SKEW},
        {"HSD_FEC_PARITY1",             HSD_FEC_PARITY1},
        {"HSD_SKEW_VALID",              HSD_SKEW_VALID},
        {"HSD_SKEW_APART",              HSD_SKEW_APART},
        {"HSD_PM_HOLD_URGENT",          HSD_PM_HOLD_URGENT},
    };
    size_t i;

    for (i = 0; i < sizeof constants / sizeof constants[0]; i++) {
        if (strcmp(name, constants[i].name) == 0) {
            *value = constants[i].value;
            return 1;
        }
    }

    if (strcmp(name, "HSD_CNT_FEC_LANE") == 0) {
        *value = HSD_CNT_FEC_LANE(arg);
    } else if (strcmp(name, "HSD_FEC_TX_PARITY") == 0) {
        *value = HSD_FEC_TX_PARITY(arg);
    } else if (strcmp(name, "HSD_FEC_RX_PARITY") == 0) {
        *value = HSD_FEC_RX_PARITY(arg);
    } else if (strcmp(name, "HSD_VERSION_MAJOR") == 0) {
        *value = HSD_VERSION_MAJOR(arg);
    } else if (strcmp(name, "HSD_VERSION_MINOR") == 0) {
        *value = HSD_VERSION_MINOR(arg);
    } else if (strcmp(name, "HSD_TX_MAP") == 0) {
        *value = HSD_TX_MAP(arg);
    } else if (strcmp(name, "HSD_RX_MAP") == 0) {
        *value = HSD_RX_MAP(arg);
    } else if (strcmp(name, "HSD_LANE_STATUS") == 0) {
        *value = HSD_LANE_STATUS(arg);
    } else if (strcmp(name, "HSD_LANE_EYE") == 0) {
        *value = HSD_LANE_EYE(arg);
    } else if (strcmp(name, "HSD_LANE_MOVE") == 0) {
        *value = HSD_LANE_MOVE(arg);
    } else if (strcmp(name, "HSD_WIDTH_TX_LANES") == 0) {
        *value = HSD_WIDTH_TX_LANES(arg);
    } else if (strcmp(name, "HSD_WIDTH_RX_LANES") == 0) {
        *value = HSD_WIDTH_RX_LANES(arg);
    } else if (strcmp(name, "HSD_WIDTH_TX_MODULES") == 0) {
        *value = HSD_WIDTH_TX_MODULES(arg);
    } else if (strcmp(name, "HSD_WIDTH_RX_MODULES") == 0) {
        *value = HSD_WIDTH_RX_MODULES(arg);
    } else if (strcmp(name, "HSD_WIDTH_BUILD_MODULES") == 0) {
        *value = HSD_WIDTH_BUILD_MODULES(arg);
    } else if (strcmp(name, "HSD_SKEW_WORDS") == 0) {
        /* A signed number, passed back in two's complement */
        *value = (unsigned int)HSD_SKEW_WORDS(arg);
    } else {
        return 0;
    }
    return 1;
}

/* As tb_hsd_regs_value for names with two arguments */
int tb_hsd_regs_value2(const char *name, unsigned int arg, unsigned int arg2,
                       unsigned int *value)
{
    if (strcmp(name, "HSD_MAP_MODULE") == 0) {
        *value = HSD_MAP_MODULE(arg, arg2);
    } else if (strcmp(name, "HSD_MAP_LANE") == 0) {
        *value = HSD_MAP_LANE(arg, arg2);
    } else {
        return 0;
    }
    return 1;
}

#ifdef __cplusplus
}
#endif
