/* ==========================================================================
 * pdc_regs_dpi.c : register header table for the unit bench
 * ========================================================================== */

#include <string.h>

#include "pdc_regs.h"

/* Verilator compiles this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

/* Access classes, in the order of the bench's kind_e */
enum { KIND_RW, KIND_STATIC, KIND_RO, KIND_W1C, KIND_WO, KIND_CMD, KIND_STATS };

/* Reset value that scales with the queue depth, see the watermark note */
#define DEPTH_SCALED 0xFFFFFFFFu

#define MODE_RESET                                          \
  (((PDC_MR5_RESET & PDC_MR5_DM) ? PDC_MODE_DM : 0u) |      \
   ((PDC_MR5_RESET & PDC_MR5_WR_DBI) ? PDC_MODE_WR_DBI : 0u) | \
   ((PDC_MR5_RESET & PDC_MR5_RD_DBI) ? PDC_MODE_RD_DBI : 0u))

#define STATUS_MASK                                                      \
  (PDC_STATUS_INIT_DONE | PDC_STATUS_SR_ACTIVE | PDC_STATUS_MRS_BUSY |  \
   PDC_STATUS_WRITE_MODE | PDC_STATUS_RQ_COUNT_MASK | PDC_STATUS_WQ_COUNT_MASK)

struct reg_entry {
  const char *name;
  unsigned offset;
  unsigned mask;
  unsigned reset;
  int kind;
  int port;
};

#define REG(name, mask, reset, kind) {"PDC_" #name, PDC_##name, mask, reset, kind, -1}
#define TIMING(name) REG(name, PDC_##name##_MASK, PDC_##name##_RESET, KIND_STATIC)
#define STATS(p)                                                         \
  {"PDC_PORT_RD_COUNT", PDC_PORT_RD_COUNT(p), 0xFFFFFFFFu, 0u, KIND_STATS, p}, \
  {"PDC_PORT_RD_LAT_SUM", PDC_PORT_RD_LAT_SUM(p), 0xFFFFFFFFu, 0u, KIND_STATS, p}, \
  {"PDC_PORT_RD_LAT_MAX", PDC_PORT_RD_LAT_MAX(p), 0x0000FFFFu, 0u, KIND_STATS, p}
#define MR(n) {"PDC_MR" #n, PDC_MR(n), PDC_MR_MASK, PDC_MR##n##_RESET, KIND_RW, -1}

static const struct reg_entry table[] = {
  /* Control and status */
  REG(CTRL, PDC_CTRL_MASK, PDC_CTRL_RESET, KIND_CMD),
  REG(STATUS, STATUS_MASK, 0u, KIND_RO),
  REG(MRS_CMD, PDC_MRS_CMD_INDEX_MASK | PDC_MRS_CMD_GO, 0u, KIND_CMD),
  REG(ERR_STATUS, PDC_ERR_MASK, 0u, KIND_W1C),
  REG(IRQ_ENABLE, PDC_ERR_MASK, PDC_IRQ_ENABLE_RESET, KIND_RW),
  REG(UNEXPECTED_COUNT, PDC_UNEXPECTED_COUNT_MASK, 0u, KIND_RO),
  REG(MODE, PDC_MODE_DM | PDC_MODE_WR_DBI | PDC_MODE_RD_DBI, MODE_RESET, KIND_RO),
  REG(ID, 0xFFFFFFFFu, PDC_ID_VALUE, KIND_RO),
  REG(STATS_CLEAR, PDC_STATS_CLEAR_MASK, 0u, KIND_WO),

  /* DRAM timing */
  TIMING(T_CL), TIMING(T_CWL), TIMING(T_RCD), TIMING(T_RP), TIMING(T_RAS),
  TIMING(T_RC), TIMING(T_RTP), TIMING(T_WR), TIMING(T_CCD_S), TIMING(T_CCD_L),
  TIMING(T_RRD_S), TIMING(T_RRD_L), TIMING(T_FAW), TIMING(T_WTR_S), TIMING(T_WTR_L),
  TIMING(T_RFC), TIMING(T_REFI), TIMING(T_XPR), TIMING(T_XS), TIMING(T_MRD),
  TIMING(T_MOD), TIMING(T_ZQINIT), TIMING(T_ZQCS), TIMING(T_DLLK), TIMING(T_XSDLL),
  TIMING(T_RTRS), TIMING(T_CKESR), TIMING(T_INIT_RESET), TIMING(T_INIT_CKE),

  /* Refresh, PHY and map */
  TIMING(REF_POSTPONE), TIMING(REF_PULLIN), TIMING(ZQCS_INTERVAL),
  TIMING(DFI_WRLAT), TIMING(DFI_WRDATA), TIMING(DFI_RDDATA_EN), TIMING(ODT_MAP),
  TIMING(MAP_MODE),

  /* Scheduler */
  REG(WQ_HIGH, PDC_WQ_HIGH_MASK, DEPTH_SCALED, KIND_RW),
  REG(WQ_LOW, PDC_WQ_LOW_MASK, DEPTH_SCALED, KIND_RW),
  REG(RD_AGE_LIMIT, PDC_RD_AGE_LIMIT_MASK, PDC_RD_AGE_LIMIT_RESET, KIND_RW),
  REG(WR_AGE_LIMIT, PDC_WR_AGE_LIMIT_MASK, PDC_WR_AGE_LIMIT_RESET, KIND_RW),
  REG(RT_PORT, PDC_RT_PORT_MASK, PDC_RT_PORT_RESET, KIND_RW),
  REG(RT_RESERVE, PDC_RT_RESERVE_MASK, PDC_RT_RESERVE_RESET, KIND_RW),
  REG(RT_MAX_LINES, PDC_RT_MAX_LINES_MASK, PDC_RT_MAX_LINES_RESET, KIND_RW),

  /* Mode-register image */
  MR(0), MR(1), MR(2), MR(3), MR(4), MR(5), MR(6),

  /* Statistics */
  STATS(0), STATS(1), STATS(2), STATS(3),
};

/* Named constants the bench needs beyond the table */
struct constant {
  const char *name;
  unsigned value;
};

static const struct constant constants[] = {
  {"PDC_CTRL_START", PDC_CTRL_START},
  {"PDC_CTRL_SR_REQ", PDC_CTRL_SR_REQ},
  {"PDC_CTRL_REFRESH_EN", PDC_CTRL_REFRESH_EN},
  {"PDC_CTRL_ZQCS_EN", PDC_CTRL_ZQCS_EN},
  {"PDC_STATUS_INIT_DONE", PDC_STATUS_INIT_DONE},
  {"PDC_STATUS_SR_ACTIVE", PDC_STATUS_SR_ACTIVE},
  {"PDC_STATUS_MRS_BUSY", PDC_STATUS_MRS_BUSY},
  {"PDC_STATUS_WRITE_MODE", PDC_STATUS_WRITE_MODE},
  {"PDC_STATUS_RQ_COUNT_SHIFT", PDC_STATUS_RQ_COUNT_SHIFT},
  {"PDC_STATUS_WQ_COUNT_SHIFT", PDC_STATUS_WQ_COUNT_SHIFT},
  {"PDC_MRS_CMD_INDEX_MASK", PDC_MRS_CMD_INDEX_MASK},
  {"PDC_MRS_CMD_GO", PDC_MRS_CMD_GO},
  {"PDC_ERR_UNEXPECTED_READ", PDC_ERR_UNEXPECTED_READ},
  {"PDC_ERR_REFUSED_WRITE", PDC_ERR_REFUSED_WRITE},
  {"PDC_ERR_FIXED_BURST", PDC_ERR_FIXED_BURST},
  {"PDC_MODE_DM", PDC_MODE_DM},
  {"PDC_MODE_WR_DBI", PDC_MODE_WR_DBI},
  {"PDC_MODE_RD_DBI", PDC_MODE_RD_DBI},
  {"PDC_MR0_DLL_RESET", PDC_MR0_DLL_RESET},
  {"PDC_MR5_DM", PDC_MR5_DM},
  {"PDC_MR5_WR_DBI", PDC_MR5_WR_DBI},
  {"PDC_MR5_RD_DBI", PDC_MR5_RD_DBI},
  {"PDC_MAP_ROW_BANK_COL", PDC_MAP_ROW_BANK_COL},
  {"PDC_MAP_ROW_COL_BANK", PDC_MAP_ROW_COL_BANK},
  {"PDC_MAP_XOR", PDC_MAP_XOR},
  {"PDC_RT_PORT_INDEX_MASK", PDC_RT_PORT_INDEX_MASK},
  {"PDC_RT_PORT_EN", PDC_RT_PORT_EN},
  {"PDC_ODT_MAP_WR_RANK0_SHIFT", PDC_ODT_MAP_WR_RANK0_SHIFT},
  {"PDC_ODT_MAP_WR_RANK1_SHIFT", PDC_ODT_MAP_WR_RANK1_SHIFT},
  {"PDC_ODT_MAP_RD_RANK0_SHIFT", PDC_ODT_MAP_RD_RANK0_SHIFT},
  {"PDC_ODT_MAP_RD_RANK1_SHIFT", PDC_ODT_MAP_RD_RANK1_SHIFT},
  {"PDC_UNEXPECTED_COUNT_MASK", PDC_UNEXPECTED_COUNT_MASK},
  {"PDC_ID_VALUE", PDC_ID_VALUE},
  {"DEPTH_SCALED", DEPTH_SCALED},
};

int pdc_reg_count(void) { return (int)(sizeof table / sizeof table[0]); }

void pdc_reg_info(int index, const char **name, unsigned *offset, unsigned *mask,
                  unsigned *reset, int *kind, int *port) {
  const struct reg_entry *entry = &table[index];
  *name = entry->name;
  *offset = entry->offset;
  *mask = entry->mask;
  *reset = entry->reset;
  *kind = entry->kind;
  *port = entry->port;
}

/* Unknown names return 0xDEADBEEF so that a typo in the bench fails loudly */
unsigned pdc_const(const char *name) {
  for (unsigned i = 0; i < sizeof constants / sizeof constants[0]; i++) {
    if (strcmp(constants[i].name, name) == 0) return constants[i].value;
  }
  for (int i = 0; i < pdc_reg_count(); i++) {
    if (strcmp(table[i].name, name) == 0) return table[i].offset;
  }
  return 0xDEADBEEFu;
}

#ifdef __cplusplus
}
#endif
