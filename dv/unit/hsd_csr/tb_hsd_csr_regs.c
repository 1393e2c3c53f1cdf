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
    } else {
        return 0;
    }
    return 1;
}

#ifdef __cplusplus
}
#endif
