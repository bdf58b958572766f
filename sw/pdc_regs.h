/* ==========================================================================
 * pdc_regs.h : Plasencia-DDRC register map
 * ========================================================================== */

#ifndef PDC_REGS_H
#define PDC_REGS_H

/* Every register is 32 bits wide. Offsets are from the APB base. */

/* ---- Control and status -------------------------------------------------- */

#define PDC_CTRL                  0x000u
#define PDC_CTRL_START            (1u << 0)
#define PDC_CTRL_SR_REQ           (1u << 1)
#define PDC_CTRL_REFRESH_EN       (1u << 2)
#define PDC_CTRL_ZQCS_EN          (1u << 3)
#define PDC_CTRL_MASK             0x0000000Fu
#define PDC_CTRL_RESET            0x0000000Cu

#define PDC_STATUS                0x004u
#define PDC_STATUS_INIT_DONE      (1u << 0)
#define PDC_STATUS_SR_ACTIVE      (1u << 1)
#define PDC_STATUS_MRS_BUSY       (1u << 2)
#define PDC_STATUS_WRITE_MODE     (1u << 3)
#define PDC_STATUS_RQ_COUNT_SHIFT 8
#define PDC_STATUS_RQ_COUNT_MASK  0x0000FF00u
#define PDC_STATUS_WQ_COUNT_SHIFT 16
#define PDC_STATUS_WQ_COUNT_MASK  0x00FF0000u

#define PDC_MRS_CMD               0x008u
#define PDC_MRS_CMD_INDEX_MASK    0x00000007u
#define PDC_MRS_CMD_GO            (1u << 8)

#define PDC_ERR_STATUS            0x00Cu
#define PDC_ERR_UNEXPECTED_READ   (1u << 0)
#define PDC_ERR_REFUSED_WRITE     (1u << 1)
#define PDC_ERR_FIXED_BURST       (1u << 2)
#define PDC_ERR_MASK              0x00000007u

#define PDC_IRQ_ENABLE            0x010u
#define PDC_IRQ_ENABLE_RESET      0x00000000u

#define PDC_UNEXPECTED_COUNT      0x014u
#define PDC_UNEXPECTED_COUNT_MASK 0x0000FFFFu

#define PDC_MODE                  0x018u
#define PDC_MODE_DM               (1u << 0)
#define PDC_MODE_WR_DBI           (1u << 1)
#define PDC_MODE_RD_DBI           (1u << 2)

#define PDC_ID                    0x01Cu
#define PDC_ID_VALUE              0x50444331u

#define PDC_STATS_CLEAR           0x020u
#define PDC_STATS_CLEAR_MASK      0x0000000Fu

/* ---- DRAM timing, memory clocks, static ---------------------------------- */

#define PDC_T_CL                  0x040u
#define PDC_T_CWL                 0x044u
#define PDC_T_RCD                 0x048u
#define PDC_T_RP                  0x04Cu
#define PDC_T_RAS                 0x050u
#define PDC_T_RC                  0x054u
#define PDC_T_RTP                 0x058u
#define PDC_T_WR                  0x05Cu
#define PDC_T_CCD_S               0x060u
#define PDC_T_CCD_L               0x064u
#define PDC_T_RRD_S               0x068u
#define PDC_T_RRD_L               0x06Cu
#define PDC_T_FAW                 0x070u
#define PDC_T_WTR_S               0x074u
#define PDC_T_WTR_L               0x078u
#define PDC_T_RFC                 0x07Cu
#define PDC_T_REFI                0x080u
#define PDC_T_XPR                 0x084u
#define PDC_T_XS                  0x088u
#define PDC_T_MRD                 0x08Cu
#define PDC_T_MOD                 0x090u
#define PDC_T_ZQINIT              0x094u
#define PDC_T_ZQCS                0x098u
#define PDC_T_DLLK                0x09Cu
#define PDC_T_XSDLL               0x0A0u
#define PDC_T_RTRS                0x0A4u
#define PDC_T_CKESR               0x0A8u
#define PDC_T_INIT_RESET          0x0B0u
#define PDC_T_INIT_CKE            0x0B4u

#define PDC_T_CL_MASK             0x0000003Fu
#define PDC_T_CWL_MASK            0x0000003Fu
#define PDC_T_RCD_MASK            0x0000003Fu
#define PDC_T_RP_MASK             0x0000003Fu
#define PDC_T_RAS_MASK            0x0000007Fu
#define PDC_T_RC_MASK             0x000000FFu
#define PDC_T_RTP_MASK            0x0000001Fu
#define PDC_T_WR_MASK             0x0000003Fu
#define PDC_T_CCD_S_MASK          0x0000000Fu
#define PDC_T_CCD_L_MASK          0x0000000Fu
#define PDC_T_RRD_S_MASK          0x0000001Fu
#define PDC_T_RRD_L_MASK          0x0000001Fu
#define PDC_T_FAW_MASK            0x0000007Fu
#define PDC_T_WTR_S_MASK          0x0000001Fu
#define PDC_T_WTR_L_MASK          0x0000001Fu
#define PDC_T_RFC_MASK            0x000003FFu
#define PDC_T_REFI_MASK           0x0000FFFFu
#define PDC_T_XPR_MASK            0x000003FFu
#define PDC_T_XS_MASK             0x000003FFu
#define PDC_T_MRD_MASK            0x0000001Fu
#define PDC_T_MOD_MASK            0x0000003Fu
#define PDC_T_ZQINIT_MASK         0x000007FFu
#define PDC_T_ZQCS_MASK           0x000000FFu
#define PDC_T_DLLK_MASK           0x000007FFu
#define PDC_T_XSDLL_MASK          0x000007FFu
#define PDC_T_RTRS_MASK           0x00000007u
#define PDC_T_CKESR_MASK          0x0000001Fu
#define PDC_T_INIT_RESET_MASK     0x000FFFFFu
#define PDC_T_INIT_CKE_MASK       0x000FFFFFu

#define PDC_T_CL_RESET            15u
#define PDC_T_CWL_RESET           11u
#define PDC_T_RCD_RESET           15u
#define PDC_T_RP_RESET            15u
#define PDC_T_RAS_RESET           36u
#define PDC_T_RC_RESET            51u
#define PDC_T_RTP_RESET           8u
#define PDC_T_WR_RESET            16u
#define PDC_T_CCD_S_RESET         4u
#define PDC_T_CCD_L_RESET         6u
#define PDC_T_RRD_S_RESET         6u
#define PDC_T_RRD_L_RESET         7u
#define PDC_T_FAW_RESET           32u
#define PDC_T_WTR_S_RESET         3u
#define PDC_T_WTR_L_RESET         8u
#define PDC_T_RFC_RESET           374u
#define PDC_T_REFI_RESET          8320u
#define PDC_T_XPR_RESET           385u
#define PDC_T_XS_RESET            385u
#define PDC_T_MRD_RESET           8u
#define PDC_T_MOD_RESET           24u
#define PDC_T_ZQINIT_RESET        1024u
#define PDC_T_ZQCS_RESET          128u
#define PDC_T_DLLK_RESET          768u
#define PDC_T_XSDLL_RESET         768u
#define PDC_T_RTRS_RESET          2u
#define PDC_T_CKESR_RESET         7u
#define PDC_T_INIT_RESET_RESET    213334u
#define PDC_T_INIT_CKE_RESET      533334u

/* ---- Refresh, static ----------------------------------------------------- */

#define PDC_REF_POSTPONE          0x0C0u
#define PDC_REF_POSTPONE_MASK     0x0000000Fu
#define PDC_REF_POSTPONE_RESET    8u
#define PDC_REF_PULLIN            0x0C4u
#define PDC_REF_PULLIN_MASK       0x0000000Fu
#define PDC_REF_PULLIN_RESET      8u
#define PDC_ZQCS_INTERVAL         0x0C8u
#define PDC_ZQCS_INTERVAL_MASK    0x000000FFu
#define PDC_ZQCS_INTERVAL_RESET   128u

/* ---- PHY latencies and ODT, memory clocks, static ------------------------ */

#define PDC_DFI_WRLAT             0x0D0u
#define PDC_DFI_WRLAT_MASK        0x0000003Fu
#define PDC_DFI_WRLAT_RESET       9u
#define PDC_DFI_WRDATA            0x0D4u
#define PDC_DFI_WRDATA_MASK       0x0000000Fu
#define PDC_DFI_WRDATA_RESET      2u
#define PDC_DFI_RDDATA_EN         0x0D8u
#define PDC_DFI_RDDATA_EN_MASK    0x0000003Fu
#define PDC_DFI_RDDATA_EN_RESET   13u
#define PDC_ODT_MAP               0x0DCu
#define PDC_ODT_MAP_WR_RANK0_SHIFT 0
#define PDC_ODT_MAP_WR_RANK1_SHIFT 2
#define PDC_ODT_MAP_RD_RANK0_SHIFT 4
#define PDC_ODT_MAP_RD_RANK1_SHIFT 6
#define PDC_ODT_MAP_MASK          0x000000FFu
#define PDC_ODT_MAP_RESET         0x00000009u

/* ---- Address map, static ------------------------------------------------- */

#define PDC_MAP_MODE              0x0E0u
#define PDC_MAP_ROW_BANK_COL      0u
#define PDC_MAP_ROW_COL_BANK      1u
#define PDC_MAP_XOR               2u
#define PDC_MAP_MODE_MASK         0x00000003u
#define PDC_MAP_MODE_RESET        PDC_MAP_ROW_COL_BANK

/* ---- Scheduler, dynamic -------------------------------------------------- */

/* Watermark reset values depend on the queue depth D: D - D/4 and D/4. */
#define PDC_WQ_HIGH               0x100u
#define PDC_WQ_HIGH_MASK          0x0000003Fu
#define PDC_WQ_LOW                0x104u
#define PDC_WQ_LOW_MASK           0x0000003Fu
#define PDC_RD_AGE_LIMIT          0x108u
#define PDC_RD_AGE_LIMIT_MASK     0x00000FFFu
#define PDC_RD_AGE_LIMIT_RESET    256u
#define PDC_WR_AGE_LIMIT          0x10Cu
#define PDC_WR_AGE_LIMIT_MASK     0x00000FFFu
#define PDC_WR_AGE_LIMIT_RESET    512u
#define PDC_RT_PORT               0x110u
#define PDC_RT_PORT_INDEX_MASK    0x00000003u
#define PDC_RT_PORT_EN            (1u << 8)
#define PDC_RT_PORT_MASK          0x00000103u
#define PDC_RT_PORT_RESET         0x00000100u
#define PDC_RT_RESERVE            0x114u
#define PDC_RT_RESERVE_MASK       0x0000003Fu
#define PDC_RT_RESERVE_RESET      4u
#define PDC_RT_MAX_LINES          0x118u
#define PDC_RT_MAX_LINES_MASK     0x0000003Fu
#define PDC_RT_MAX_LINES_RESET    4u

/* ---- Mode-register image, A13:A0, dynamic -------------------------------- */

#define PDC_MR(n)                 (0x140u + 4u * (n))
#define PDC_MR_MASK               0x00003FFFu
#define PDC_MR0_RESET             0x0730u
#define PDC_MR1_RESET             0x0301u
#define PDC_MR2_RESET             0x0010u
#define PDC_MR3_RESET             0x0000u
#define PDC_MR4_RESET             0x0000u
#define PDC_MR5_RESET             0x0400u
#define PDC_MR6_RESET             0x0814u
#define PDC_MR0_DLL_RESET         (1u << 8)
#define PDC_MR5_DM                (1u << 10)
#define PDC_MR5_WR_DBI            (1u << 11)
#define PDC_MR5_RD_DBI            (1u << 12)

/* ---- Per-port read statistics, read-only --------------------------------- */

#define PDC_PORT_RD_COUNT(p)      (0x200u + 0x10u * (p))
#define PDC_PORT_RD_LAT_SUM(p)    (0x204u + 0x10u * (p))
#define PDC_PORT_RD_LAT_MAX(p)    (0x208u + 0x10u * (p))

#endif
