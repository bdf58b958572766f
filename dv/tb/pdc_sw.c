/* ==========================================================================
 * pdc_sw.c : register table and init program for the testbench
 * ========================================================================== */

#include <string.h>

#include "pdc_regs.h"

/* Verilator compiles this file as C++, so keep the DPI names unmangled */
#ifdef __cplusplus
extern "C" {
#endif

/* ---- Register table ------------------------------------------------------ */

enum {
  PDC_SW_RW      = 0,
  PDC_SW_STATIC  = 1,
  PDC_SW_RO      = 2,
  PDC_SW_W1C     = 3,
  PDC_SW_WO      = 4,
  PDC_SW_CTRL    = 5,
  PDC_SW_MRS_CMD = 6,
  PDC_SW_STATS   = 7
};

/* Reset values of the watermarks depend on the queue depth, so they are
 * marked here and filled in by pdc_sw_reg_reset(). */
#define PDC_SW_RESET_WQ_HIGH 0xFFFFFFF0u
#define PDC_SW_RESET_WQ_LOW  0xFFFFFFF1u

typedef struct {
  const char  *name;
  unsigned int offset;
  unsigned int mask;
  unsigned int reset;
  int          access;
} pdc_sw_reg_t;

static const pdc_sw_reg_t pdc_sw_regs[] = {
  {"CTRL",             PDC_CTRL,             PDC_CTRL_MASK,             PDC_CTRL_RESET,          PDC_SW_CTRL},
  {"STATUS",           PDC_STATUS,           0x00FFFF0Fu,               0u,                      PDC_SW_RO},
  {"MRS_CMD",          PDC_MRS_CMD,          PDC_MRS_CMD_INDEX_MASK | PDC_MRS_CMD_GO, 0u,      PDC_SW_MRS_CMD},
  {"ERR_STATUS",       PDC_ERR_STATUS,       PDC_ERR_MASK,              0u,                      PDC_SW_W1C},
  {"IRQ_ENABLE",       PDC_IRQ_ENABLE,       PDC_ERR_MASK,              PDC_IRQ_ENABLE_RESET,    PDC_SW_RW},
  {"UNEXPECTED_COUNT", PDC_UNEXPECTED_COUNT, PDC_UNEXPECTED_COUNT_MASK, 0u,                      PDC_SW_RO},
  {"MODE",             PDC_MODE,             PDC_MODE_DM | PDC_MODE_WR_DBI | PDC_MODE_RD_DBI, PDC_MODE_DM, PDC_SW_RO},
  {"ID",               PDC_ID,               0xFFFFFFFFu,               PDC_ID_VALUE,            PDC_SW_RO},
  {"STATS_CLEAR",      PDC_STATS_CLEAR,      PDC_STATS_CLEAR_MASK,      0u,                      PDC_SW_WO},

  {"T_CL",             PDC_T_CL,             PDC_T_CL_MASK,             PDC_T_CL_RESET,          PDC_SW_STATIC},
  {"T_CWL",            PDC_T_CWL,            PDC_T_CWL_MASK,            PDC_T_CWL_RESET,         PDC_SW_STATIC},
  {"T_RCD",            PDC_T_RCD,            PDC_T_RCD_MASK,            PDC_T_RCD_RESET,         PDC_SW_STATIC},
  {"T_RP",             PDC_T_RP,             PDC_T_RP_MASK,             PDC_T_RP_RESET,          PDC_SW_STATIC},
  {"T_RAS",            PDC_T_RAS,            PDC_T_RAS_MASK,            PDC_T_RAS_RESET,         PDC_SW_STATIC},
  {"T_RC",             PDC_T_RC,             PDC_T_RC_MASK,             PDC_T_RC_RESET,          PDC_SW_STATIC},
  {"T_RTP",            PDC_T_RTP,            PDC_T_RTP_MASK,            PDC_T_RTP_RESET,         PDC_SW_STATIC},
  {"T_WR",             PDC_T_WR,             PDC_T_WR_MASK,             PDC_T_WR_RESET,          PDC_SW_STATIC},
  {"T_CCD_S",          PDC_T_CCD_S,          PDC_T_CCD_S_MASK,          PDC_T_CCD_S_RESET,       PDC_SW_STATIC},
  {"T_CCD_L",          PDC_T_CCD_L,          PDC_T_CCD_L_MASK,          PDC_T_CCD_L_RESET,       PDC_SW_STATIC},
  {"T_RRD_S",          PDC_T_RRD_S,          PDC_T_RRD_S_MASK,          PDC_T_RRD_S_RESET,       PDC_SW_STATIC},
  {"T_RRD_L",          PDC_T_RRD_L,          PDC_T_RRD_L_MASK,          PDC_T_RRD_L_RESET,       PDC_SW_STATIC},
  {"T_FAW",            PDC_T_FAW,            PDC_T_FAW_MASK,            PDC_T_FAW_RESET,         PDC_SW_STATIC},
  {"T_WTR_S",          PDC_T_WTR_S,          PDC_T_WTR_S_MASK,          PDC_T_WTR_S_RESET,       PDC_SW_STATIC},
  {"T_WTR_L",          PDC_T_WTR_L,          PDC_T_WTR_L_MASK,          PDC_T_WTR_L_RESET,       PDC_SW_STATIC},
  {"T_RFC",            PDC_T_RFC,            PDC_T_RFC_MASK,            PDC_T_RFC_RESET,         PDC_SW_STATIC},
  {"T_REFI",           PDC_T_REFI,           PDC_T_REFI_MASK,           PDC_T_REFI_RESET,        PDC_SW_STATIC},
  {"T_XPR",            PDC_T_XPR,            PDC_T_XPR_MASK,            PDC_T_XPR_RESET,         PDC_SW_STATIC},
  {"T_XS",             PDC_T_XS,             PDC_T_XS_MASK,             PDC_T_XS_RESET,          PDC_SW_STATIC},
  {"T_MRD",            PDC_T_MRD,            PDC_T_MRD_MASK,            PDC_T_MRD_RESET,         PDC_SW_STATIC},
  {"T_MOD",            PDC_T_MOD,            PDC_T_MOD_MASK,            PDC_T_MOD_RESET,         PDC_SW_STATIC},
  {"T_ZQINIT",         PDC_T_ZQINIT,         PDC_T_ZQINIT_MASK,         PDC_T_ZQINIT_RESET,      PDC_SW_STATIC},
  {"T_ZQCS",           PDC_T_ZQCS,           PDC_T_ZQCS_MASK,           PDC_T_ZQCS_RESET,        PDC_SW_STATIC},
  {"T_DLLK",           PDC_T_DLLK,           PDC_T_DLLK_MASK,           PDC_T_DLLK_RESET,        PDC_SW_STATIC},
  {"T_XSDLL",          PDC_T_XSDLL,          PDC_T_XSDLL_MASK,          PDC_T_XSDLL_RESET,       PDC_SW_STATIC},
  {"T_RTRS",           PDC_T_RTRS,           PDC_T_RTRS_MASK,           PDC_T_RTRS_RESET,        PDC_SW_STATIC},
  {"T_CKESR",          PDC_T_CKESR,          PDC_T_CKESR_MASK,          PDC_T_CKESR_RESET,       PDC_SW_STATIC},
  {"T_INIT_RESET",     PDC_T_INIT_RESET,     PDC_T_INIT_RESET_MASK,     PDC_T_INIT_RESET_RESET,  PDC_SW_STATIC},
  {"T_INIT_CKE",       PDC_T_INIT_CKE,       PDC_T_INIT_CKE_MASK,       PDC_T_INIT_CKE_RESET,    PDC_SW_STATIC},

  {"REF_POSTPONE",     PDC_REF_POSTPONE,     PDC_REF_POSTPONE_MASK,     PDC_REF_POSTPONE_RESET,  PDC_SW_STATIC},
  {"REF_PULLIN",       PDC_REF_PULLIN,       PDC_REF_PULLIN_MASK,       PDC_REF_PULLIN_RESET,    PDC_SW_STATIC},
  {"ZQCS_INTERVAL",    PDC_ZQCS_INTERVAL,    PDC_ZQCS_INTERVAL_MASK,    PDC_ZQCS_INTERVAL_RESET, PDC_SW_STATIC},
  {"DFI_WRLAT",        PDC_DFI_WRLAT,        PDC_DFI_WRLAT_MASK,        PDC_DFI_WRLAT_RESET,     PDC_SW_STATIC},
  {"DFI_WRDATA",       PDC_DFI_WRDATA,       PDC_DFI_WRDATA_MASK,       PDC_DFI_WRDATA_RESET,    PDC_SW_STATIC},
  {"DFI_RDDATA_EN",    PDC_DFI_RDDATA_EN,    PDC_DFI_RDDATA_EN_MASK,    PDC_DFI_RDDATA_EN_RESET, PDC_SW_STATIC},
  {"ODT_MAP",          PDC_ODT_MAP,          PDC_ODT_MAP_MASK,          PDC_ODT_MAP_RESET,       PDC_SW_STATIC},
  {"MAP_MODE",         PDC_MAP_MODE,         PDC_MAP_MODE_MASK,         PDC_MAP_MODE_RESET,      PDC_SW_STATIC},

  {"WQ_HIGH",          PDC_WQ_HIGH,          PDC_WQ_HIGH_MASK,          PDC_SW_RESET_WQ_HIGH,    PDC_SW_RW},
  {"WQ_LOW",           PDC_WQ_LOW,           PDC_WQ_LOW_MASK,           PDC_SW_RESET_WQ_LOW,     PDC_SW_RW},
  {"RD_AGE_LIMIT",     PDC_RD_AGE_LIMIT,     PDC_RD_AGE_LIMIT_MASK,     PDC_RD_AGE_LIMIT_RESET,  PDC_SW_RW},
  {"WR_AGE_LIMIT",     PDC_WR_AGE_LIMIT,     PDC_WR_AGE_LIMIT_MASK,     PDC_WR_AGE_LIMIT_RESET,  PDC_SW_RW},
  {"RT_PORT",          PDC_RT_PORT,          PDC_RT_PORT_MASK,          PDC_RT_PORT_RESET,       PDC_SW_RW},
  {"RT_RESERVE",       PDC_RT_RESERVE,       PDC_RT_RESERVE_MASK,       PDC_RT_RESERVE_RESET,    PDC_SW_RW},
  {"RT_MAX_LINES",     PDC_RT_MAX_LINES,     PDC_RT_MAX_LINES_MASK,     PDC_RT_MAX_LINES_RESET,  PDC_SW_RW},

  {"MR0",              PDC_MR(0),            PDC_MR_MASK,               PDC_MR0_RESET,           PDC_SW_RW},
  {"MR1",              PDC_MR(1),            PDC_MR_MASK,               PDC_MR1_RESET,           PDC_SW_RW},
  {"MR2",              PDC_MR(2),            PDC_MR_MASK,               PDC_MR2_RESET,           PDC_SW_RW},
  {"MR3",              PDC_MR(3),            PDC_MR_MASK,               PDC_MR3_RESET,           PDC_SW_RW},
  {"MR4",              PDC_MR(4),            PDC_MR_MASK,               PDC_MR4_RESET,           PDC_SW_RW},
  {"MR5",              PDC_MR(5),            PDC_MR_MASK,               PDC_MR5_RESET,           PDC_SW_RW},
  {"MR6",              PDC_MR(6),            PDC_MR_MASK,               PDC_MR6_RESET,           PDC_SW_RW},

  {"PORT0_RD_COUNT",   PDC_PORT_RD_COUNT(0),   0xFFFFFFFFu,             0u,                      PDC_SW_STATS},
  {"PORT0_RD_LAT_SUM", PDC_PORT_RD_LAT_SUM(0), 0xFFFFFFFFu,             0u,                      PDC_SW_STATS},
  {"PORT0_RD_LAT_MAX", PDC_PORT_RD_LAT_MAX(0), 0x0000FFFFu,             0u,                      PDC_SW_STATS},
  {"PORT1_RD_COUNT",   PDC_PORT_RD_COUNT(1),   0xFFFFFFFFu,             0u,                      PDC_SW_STATS},
  {"PORT1_RD_LAT_SUM", PDC_PORT_RD_LAT_SUM(1), 0xFFFFFFFFu,             0u,                      PDC_SW_STATS},
  {"PORT1_RD_LAT_MAX", PDC_PORT_RD_LAT_MAX(1), 0x0000FFFFu,             0u,                      PDC_SW_STATS},
  {"PORT2_RD_COUNT",   PDC_PORT_RD_COUNT(2),   0xFFFFFFFFu,             0u,                      PDC_SW_STATS},
  {"PORT2_RD_LAT_SUM", PDC_PORT_RD_LAT_SUM(2), 0xFFFFFFFFu,             0u,                      PDC_SW_STATS},
  {"PORT2_RD_LAT_MAX", PDC_PORT_RD_LAT_MAX(2), 0x0000FFFFu,             0u,                      PDC_SW_STATS},
  {"PORT3_RD_COUNT",   PDC_PORT_RD_COUNT(3),   0xFFFFFFFFu,             0u,                      PDC_SW_STATS},
  {"PORT3_RD_LAT_SUM", PDC_PORT_RD_LAT_SUM(3), 0xFFFFFFFFu,             0u,                      PDC_SW_STATS},
  {"PORT3_RD_LAT_MAX", PDC_PORT_RD_LAT_MAX(3), 0x0000FFFFu,             0u,                      PDC_SW_STATS},
};

#define PDC_SW_REG_COUNT ((int)(sizeof(pdc_sw_regs) / sizeof(pdc_sw_regs[0])))

int pdc_sw_reg_count(void) { return PDC_SW_REG_COUNT; }

static int pdc_sw_valid(int index) { return index >= 0 && index < PDC_SW_REG_COUNT; }

const char *pdc_sw_reg_name(int index) {
  return pdc_sw_valid(index) ? pdc_sw_regs[index].name : "";
}

unsigned int pdc_sw_reg_offset(int index) {
  return pdc_sw_valid(index) ? pdc_sw_regs[index].offset : 0xFFFFFFFFu;
}

unsigned int pdc_sw_reg_mask(int index) {
  return pdc_sw_valid(index) ? pdc_sw_regs[index].mask : 0u;
}

int pdc_sw_reg_access(int index) {
  return pdc_sw_valid(index) ? pdc_sw_regs[index].access : -1;
}

unsigned int pdc_sw_reg_reset(int index, int queue_depth) {
  unsigned int depth = (unsigned int)queue_depth;

  if (!pdc_sw_valid(index)) return 0u;
  if (pdc_sw_regs[index].reset == PDC_SW_RESET_WQ_HIGH) return depth - depth / 4u;
  if (pdc_sw_regs[index].reset == PDC_SW_RESET_WQ_LOW) return depth / 4u;
  return pdc_sw_regs[index].reset;
}

int pdc_sw_reg_find(const char *name) {
  for (int i = 0; i < PDC_SW_REG_COUNT; i++) {
    if (strcmp(pdc_sw_regs[i].name, name) == 0) return i;
  }
  return -1;
}

unsigned int pdc_sw_offset(const char *name) { return pdc_sw_reg_offset(pdc_sw_reg_find(name)); }

/* ---- Init program -------------------------------------------------------- */

/* The program is a list of register writes in order. Fields come from the
 * header, and the caller overrides single values before it is read. */
#define PDC_SW_PROGRAM_MAX 64

static unsigned int pdc_sw_program_offset[PDC_SW_PROGRAM_MAX];
static unsigned int pdc_sw_program_value[PDC_SW_PROGRAM_MAX];
static int          pdc_sw_program_length;

static void pdc_sw_program_put(unsigned int offset, unsigned int value) {
  for (int i = 0; i < pdc_sw_program_length; i++) {
    if (pdc_sw_program_offset[i] == offset) {
      pdc_sw_program_value[i] = value;
      return;
    }
  }
  if (pdc_sw_program_length < PDC_SW_PROGRAM_MAX) {
    pdc_sw_program_offset[pdc_sw_program_length] = offset;
    pdc_sw_program_value[pdc_sw_program_length]  = value;
    pdc_sw_program_length++;
  }
}

/* Start from the reset image of every static register, with short init
 * waits when requested, because 200 us and 500 us cost 320k clocks. */
void pdc_sw_program_init(int short_waits) {
  pdc_sw_program_length = 0;
  for (int i = 0; i < PDC_SW_REG_COUNT; i++) {
    if (pdc_sw_regs[i].access == PDC_SW_STATIC) {
      pdc_sw_program_put(pdc_sw_regs[i].offset, pdc_sw_regs[i].reset);
    }
  }
  if (short_waits) {
    pdc_sw_program_put(PDC_T_INIT_RESET, 40u);
    pdc_sw_program_put(PDC_T_INIT_CKE, 60u);
  }
}

/* Override one register, masked to its field. Returns 0 for an unknown name. */
int pdc_sw_program_set(const char *name, unsigned int value) {
  int index = pdc_sw_reg_find(name);

  if (index < 0) return 0;
  pdc_sw_program_put(pdc_sw_regs[index].offset, value & pdc_sw_regs[index].mask);
  return 1;
}

int pdc_sw_program_length_get(void) { return pdc_sw_program_length; }

unsigned int pdc_sw_program_offset_get(int step) {
  return (step >= 0 && step < pdc_sw_program_length) ? pdc_sw_program_offset[step] : 0xFFFFFFFFu;
}

unsigned int pdc_sw_program_value_get(int step) {
  return (step >= 0 && step < pdc_sw_program_length) ? pdc_sw_program_value[step] : 0u;
}

/* ---- Control words ------------------------------------------------------- */

unsigned int pdc_sw_ctrl_start(int refresh, int zqcs) {
  return PDC_CTRL_START | (refresh ? PDC_CTRL_REFRESH_EN : 0u) | (zqcs ? PDC_CTRL_ZQCS_EN : 0u);
}

unsigned int pdc_sw_status_init_done(void) { return PDC_STATUS_INIT_DONE; }
unsigned int pdc_sw_status_sr_active(void) { return PDC_STATUS_SR_ACTIVE; }
unsigned int pdc_sw_status_mrs_busy(void) { return PDC_STATUS_MRS_BUSY; }
unsigned int pdc_sw_ctrl_sr_req(void) { return PDC_CTRL_SR_REQ; }
unsigned int pdc_sw_err_unexpected_read(void) { return PDC_ERR_UNEXPECTED_READ; }
unsigned int pdc_sw_err_refused_write(void) { return PDC_ERR_REFUSED_WRITE; }
unsigned int pdc_sw_err_fixed_burst(void) { return PDC_ERR_FIXED_BURST; }
unsigned int pdc_sw_mrs_go(void) { return PDC_MRS_CMD_GO; }
unsigned int pdc_sw_mr5_dm(void) { return PDC_MR5_DM; }
unsigned int pdc_sw_mr5_wr_dbi(void) { return PDC_MR5_WR_DBI; }
unsigned int pdc_sw_mr5_rd_dbi(void) { return PDC_MR5_RD_DBI; }
unsigned int pdc_sw_rt_port_en(void) { return PDC_RT_PORT_EN; }

#ifdef __cplusplus
}
#endif
