#ifndef TDY_RC_REGS_H
#define TDY_RC_REGS_H

/* BANKS */
#define TDY_RC_GLB_BANK                      0x0000u
#define TDY_RC_PORT_BANK(n)                  (0x1000u * ((unsigned)(n) + 1u))
#define TDY_RC_PORT_REG(n, offset)           (TDY_RC_PORT_BANK(n) + (offset))
#define TDY_RC_MAX_PORTS                     4u

/* GLOBAL BANK: IDENTIFICATION */
#define TDY_RC_GLB_ID                        0x000u
#define TDY_RC_GLB_ID_RESET                  0x54445243u /* "TDRC" */

#define TDY_RC_GLB_VERSION                   0x004u
#define TDY_RC_GLB_VERSION_MINOR_SHIFT       0u
#define TDY_RC_GLB_VERSION_MINOR_MASK        0x000000FFu
#define TDY_RC_GLB_VERSION_MAJOR_SHIFT       8u
#define TDY_RC_GLB_VERSION_MAJOR_MASK        0x0000FF00u
#define TDY_RC_GLB_VERSION_RESET             0x00000100u

#define TDY_RC_GLB_BUILD                     0x008u
#define TDY_RC_GLB_BUILD_NUM_PORTS_SHIFT     0u
#define TDY_RC_GLB_BUILD_NUM_PORTS_MASK      0x0000000Fu
#define TDY_RC_GLB_BUILD_P2P_EN_SHIFT        8u
#define TDY_RC_GLB_BUILD_P2P_EN_MASK         0x00000100u
#define TDY_RC_GLB_BUILD_ECRC_EN_SHIFT       9u
#define TDY_RC_GLB_BUILD_ECRC_EN_MASK        0x00000200u
#define TDY_RC_GLB_BUILD_HOTPLUG_EN_SHIFT    10u
#define TDY_RC_GLB_BUILD_HOTPLUG_EN_MASK     0x00000400u
#define TDY_RC_GLB_BUILD_RESET_FULL          0x00000704u /* four ports, every option built */
#define TDY_RC_GLB_BUILD_RESET_MIN           0x00000004u /* four ports, no option built */

/* GLOBAL BANK: ECAM */
#define TDY_RC_GLB_ECAM                      0x010u
#define TDY_RC_GLB_ECAM_ROOT_BUS_SHIFT       0u
#define TDY_RC_GLB_ECAM_ROOT_BUS_MASK        0x000000FFu
#define TDY_RC_GLB_ECAM_BUS_LAST_SHIFT       8u
#define TDY_RC_GLB_ECAM_BUS_LAST_MASK        0x0000FF00u
#define TDY_RC_GLB_ECAM_RESET                0x0000FF00u

/* GLOBAL BANK: RESPONSE MODES AND AXI */
#define TDY_RC_GLB_ERR_RSP                   0x014u
#define TDY_RC_GLB_ERR_RSP_UR_CFG_SLVERR_SHIFT 0u
#define TDY_RC_GLB_ERR_RSP_UR_CFG_SLVERR_MASK  0x00000001u
#define TDY_RC_GLB_ERR_RSP_UR_MEM_SLVERR_SHIFT 1u
#define TDY_RC_GLB_ERR_RSP_UR_MEM_SLVERR_MASK  0x00000002u
#define TDY_RC_GLB_ERR_RSP_RESET             0x00000002u

#define TDY_RC_GLB_AXI_CTL                   0x018u
#define TDY_RC_GLB_AXI_CTL_MAX_BURST_SHIFT   0u
#define TDY_RC_GLB_AXI_CTL_MAX_BURST_MASK    0x00000003u /* 64 << n bytes */
#define TDY_RC_GLB_AXI_CTL_STRICT_ORDER_SHIFT 8u
#define TDY_RC_GLB_AXI_CTL_STRICT_ORDER_MASK 0x00000100u
#define TDY_RC_GLB_AXI_CTL_RESET             0x00000003u

/* GLOBAL BANK: RAS SUMMARY */
#define TDY_RC_GLB_RAS_PENDING               0x020u
#define TDY_RC_GLB_RAS_PENDING_PORT_SHIFT    0u
#define TDY_RC_GLB_RAS_PENDING_PORT_MASK     0x0000000Fu
#define TDY_RC_GLB_RAS_PENDING_RESET         0x00000000u

#define TDY_RC_GLB_RAS_ENABLE                0x024u
#define TDY_RC_GLB_RAS_ENABLE_PORT_SHIFT     0u
#define TDY_RC_GLB_RAS_ENABLE_PORT_MASK      0x0000000Fu
#define TDY_RC_GLB_RAS_ENABLE_RESET          0x00000000u

/* GLOBAL BANK: MSI WINDOW */
#define TDY_RC_GLB_MSI_BASE_LO               0x030u
#define TDY_RC_GLB_MSI_BASE_HI               0x034u
#define TDY_RC_GLB_MSI_CTL                   0x038u
#define TDY_RC_GLB_MSI_BASE_LO_RESET         0x00000000u
#define TDY_RC_GLB_MSI_BASE_HI_RESET         0x00000000u
#define TDY_RC_GLB_MSI_CTL_RESET             0x00000C00u

/* Window registers share one layout */
#define TDY_RC_WIN_BASE_LO_ADDR_SHIFT        12u
#define TDY_RC_WIN_BASE_LO_ADDR_MASK         0xFFFFF000u
#define TDY_RC_WIN_BASE_LO_RESET             0x00000000u
#define TDY_RC_WIN_BASE_HI_RESET             0x00000000u
#define TDY_RC_WIN_XLAT_LO_ADDR_SHIFT        12u
#define TDY_RC_WIN_XLAT_LO_ADDR_MASK         0xFFFFF000u
#define TDY_RC_WIN_XLAT_LO_RESET             0x00000000u
#define TDY_RC_WIN_XLAT_HI_RESET             0x00000000u
#define TDY_RC_WIN_CTL_TYPE_SHIFT            0u
#define TDY_RC_WIN_CTL_TYPE_MASK             0x00000003u /* outbound windows */
#define TDY_RC_WIN_CTL_ENABLE_SHIFT          0u
#define TDY_RC_WIN_CTL_ENABLE_MASK           0x00000001u /* inbound and MSI windows */
#define TDY_RC_WIN_CTL_SIZE_LOG2_SHIFT       8u
#define TDY_RC_WIN_CTL_SIZE_LOG2_MASK        0x00003F00u
#define TDY_RC_WIN_CTL_SIZE_LOG2_MIN         12u
#define TDY_RC_WIN_CTL_RESET                 0x00000C00u
#define TDY_RC_WIN_TYPE_OFF                  0u
#define TDY_RC_WIN_TYPE_MEM                  1u
#define TDY_RC_WIN_TYPE_IO                   2u
#define TDY_RC_WIN_TYPE_CFG                  3u

/* GLOBAL BANK: OUTBOUND WINDOWS 0 TO 7 */
#define TDY_RC_NUM_OUT_WINDOWS               8u
#define TDY_RC_GLB_OWIN(i)                   (0x100u + 0x20u * (unsigned)(i))
#define TDY_RC_GLB_OWIN_BASE_LO(i)           (TDY_RC_GLB_OWIN(i) + 0x00u)
#define TDY_RC_GLB_OWIN_BASE_HI(i)           (TDY_RC_GLB_OWIN(i) + 0x04u)
#define TDY_RC_GLB_OWIN_CTL(i)               (TDY_RC_GLB_OWIN(i) + 0x08u)
#define TDY_RC_GLB_OWIN_XLAT_LO(i)           (TDY_RC_GLB_OWIN(i) + 0x10u)
#define TDY_RC_GLB_OWIN_XLAT_HI(i)           (TDY_RC_GLB_OWIN(i) + 0x14u)

/* GLOBAL BANK: INBOUND WINDOWS 0 TO 3 */
#define TDY_RC_NUM_IN_WINDOWS                4u
#define TDY_RC_GLB_IWIN(i)                   (0x200u + 0x20u * (unsigned)(i))
#define TDY_RC_GLB_IWIN_BASE_LO(i)           (TDY_RC_GLB_IWIN(i) + 0x00u)
#define TDY_RC_GLB_IWIN_BASE_HI(i)           (TDY_RC_GLB_IWIN(i) + 0x04u)
#define TDY_RC_GLB_IWIN_CTL(i)               (TDY_RC_GLB_IWIN(i) + 0x08u)
#define TDY_RC_GLB_IWIN_XLAT_LO(i)           (TDY_RC_GLB_IWIN(i) + 0x10u)
#define TDY_RC_GLB_IWIN_XLAT_HI(i)           (TDY_RC_GLB_IWIN(i) + 0x14u)

/* PORT BANK: UNCORRECTABLE ERRORS (status, mask and severity share bits) */
#define TDY_RC_PORT_UNC_STATUS               0x000u
#define TDY_RC_PORT_UNC_MASK                 0x004u
#define TDY_RC_PORT_UNC_SEVERITY             0x008u
#define TDY_RC_UNC_DL_PROTOCOL_SHIFT         4u
#define TDY_RC_UNC_DL_PROTOCOL               (1u << 4)
#define TDY_RC_UNC_SURPRISE_DOWN_SHIFT       5u
#define TDY_RC_UNC_SURPRISE_DOWN             (1u << 5)
#define TDY_RC_UNC_POISONED_SHIFT            12u
#define TDY_RC_UNC_POISONED                  (1u << 12)
#define TDY_RC_UNC_FC_PROTOCOL_SHIFT         13u
#define TDY_RC_UNC_FC_PROTOCOL               (1u << 13)
#define TDY_RC_UNC_CPL_TIMEOUT_SHIFT         14u
#define TDY_RC_UNC_CPL_TIMEOUT               (1u << 14)
#define TDY_RC_UNC_CA_SHIFT                  15u
#define TDY_RC_UNC_CA                        (1u << 15)
#define TDY_RC_UNC_UNEXPECTED_CPL_SHIFT      16u
#define TDY_RC_UNC_UNEXPECTED_CPL            (1u << 16)
#define TDY_RC_UNC_RX_OVERFLOW_SHIFT         17u
#define TDY_RC_UNC_RX_OVERFLOW               (1u << 17)
#define TDY_RC_UNC_MALFORMED_SHIFT           18u
#define TDY_RC_UNC_MALFORMED                 (1u << 18)
#define TDY_RC_UNC_ECRC_SHIFT                19u
#define TDY_RC_UNC_ECRC                      (1u << 19)
#define TDY_RC_UNC_UR_SHIFT                  20u
#define TDY_RC_UNC_UR                        (1u << 20)
#define TDY_RC_UNC_ACS_SHIFT                 21u
#define TDY_RC_UNC_ACS                       (1u << 21)
#define TDY_RC_UNC_TX_STALL_SHIFT            22u
#define TDY_RC_UNC_TX_STALL                  (1u << 22)
#define TDY_RC_UNC_IMPLEMENTED               0x007FF030u
#define TDY_RC_PORT_UNC_STATUS_RESET         0x00000000u
#define TDY_RC_PORT_UNC_MASK_RESET           0x00000000u
#define TDY_RC_PORT_UNC_SEVERITY_RESET       0x00462030u

/* PORT BANK: CORRECTABLE ERRORS */
#define TDY_RC_PORT_COR_STATUS               0x00Cu
#define TDY_RC_PORT_COR_MASK                 0x010u
#define TDY_RC_COR_RECEIVER_SHIFT            0u
#define TDY_RC_COR_RECEIVER                  (1u << 0)
#define TDY_RC_COR_BAD_TLP_SHIFT             6u
#define TDY_RC_COR_BAD_TLP                   (1u << 6)
#define TDY_RC_COR_BAD_DLLP_SHIFT            7u
#define TDY_RC_COR_BAD_DLLP                  (1u << 7)
#define TDY_RC_COR_REPLAY_ROLLOVER_SHIFT     8u
#define TDY_RC_COR_REPLAY_ROLLOVER           (1u << 8)
#define TDY_RC_COR_REPLAY_TIMEOUT_SHIFT      12u
#define TDY_RC_COR_REPLAY_TIMEOUT            (1u << 12)
#define TDY_RC_COR_ADVISORY_NF_SHIFT         13u
#define TDY_RC_COR_ADVISORY_NF               (1u << 13)
#define TDY_RC_COR_IMPLEMENTED               0x000031C1u
#define TDY_RC_PORT_COR_STATUS_RESET         0x00000000u
#define TDY_RC_PORT_COR_MASK_RESET           0x00002000u

/* PORT BANK: FIRST ERROR AND HEADER LOG */
#define TDY_RC_PORT_FIRST_ERR                0x014u
#define TDY_RC_PORT_FIRST_ERR_PTR_SHIFT      0u
#define TDY_RC_PORT_FIRST_ERR_PTR_MASK       0x0000001Fu
#define TDY_RC_PORT_FIRST_ERR_RESET          0x00000000u
#define TDY_RC_PORT_HDR_LOG(i)               (0x018u + 4u * (unsigned)(i))
#define TDY_RC_PORT_HDR_LOG_RESET            0x00000000u

/* PORT BANK: ROOT ERROR REPORTING */
#define TDY_RC_PORT_ROOT_ERR_CMD             0x028u
#define TDY_RC_PORT_ROOT_ERR_CMD_COR_EN_SHIFT 0u
#define TDY_RC_PORT_ROOT_ERR_CMD_COR_EN_MASK 0x00000001u
#define TDY_RC_PORT_ROOT_ERR_CMD_NONFATAL_EN_SHIFT 1u
#define TDY_RC_PORT_ROOT_ERR_CMD_NONFATAL_EN_MASK 0x00000002u
#define TDY_RC_PORT_ROOT_ERR_CMD_FATAL_EN_SHIFT 2u
#define TDY_RC_PORT_ROOT_ERR_CMD_FATAL_EN_MASK 0x00000004u
#define TDY_RC_PORT_ROOT_ERR_CMD_RESET       0x00000000u

#define TDY_RC_PORT_ROOT_ERR_STATUS          0x02Cu
#define TDY_RC_ROOT_COR_RCVD_SHIFT           0u
#define TDY_RC_ROOT_COR_RCVD                 (1u << 0)
#define TDY_RC_ROOT_MULTI_COR_RCVD_SHIFT     1u
#define TDY_RC_ROOT_MULTI_COR_RCVD           (1u << 1)
#define TDY_RC_ROOT_UNC_RCVD_SHIFT           2u
#define TDY_RC_ROOT_UNC_RCVD                 (1u << 2)
#define TDY_RC_ROOT_MULTI_UNC_RCVD_SHIFT     3u
#define TDY_RC_ROOT_MULTI_UNC_RCVD           (1u << 3)
#define TDY_RC_ROOT_FIRST_UNC_FATAL_SHIFT    4u
#define TDY_RC_ROOT_FIRST_UNC_FATAL          (1u << 4)
#define TDY_RC_ROOT_NONFATAL_RCVD_SHIFT      5u
#define TDY_RC_ROOT_NONFATAL_RCVD            (1u << 5)
#define TDY_RC_ROOT_FATAL_RCVD_SHIFT         6u
#define TDY_RC_ROOT_FATAL_RCVD               (1u << 6)
#define TDY_RC_PORT_ROOT_ERR_STATUS_RESET    0x00000000u

#define TDY_RC_PORT_ERR_SRC_ID               0x030u
#define TDY_RC_PORT_ERR_SRC_ID_COR_SHIFT     0u
#define TDY_RC_PORT_ERR_SRC_ID_COR_MASK      0x0000FFFFu
#define TDY_RC_PORT_ERR_SRC_ID_UNC_SHIFT     16u
#define TDY_RC_PORT_ERR_SRC_ID_UNC_MASK      0xFFFF0000u
#define TDY_RC_PORT_ERR_SRC_ID_RESET         0x00000000u

/* PORT BANK: ECRC GENERATION */
#define TDY_RC_PORT_ECRC_CTL                 0x034u
#define TDY_RC_PORT_ECRC_CTL_GEN_EN_SHIFT    0u
#define TDY_RC_PORT_ECRC_CTL_GEN_EN          (1u << 0)
#define TDY_RC_PORT_ECRC_CTL_RESET           0x00000000u

/* PORT BANK: DOWNSTREAM PORT CONTAINMENT */
#define TDY_RC_PORT_DPC_CTL                  0x040u
#define TDY_RC_PORT_DPC_CTL_TRIGGER_EN_SHIFT 0u
#define TDY_RC_PORT_DPC_CTL_TRIGGER_EN_MASK  0x00000003u
#define TDY_RC_DPC_TRIGGER_OFF               0u
#define TDY_RC_DPC_TRIGGER_FATAL             1u
#define TDY_RC_DPC_TRIGGER_NONFATAL          2u
#define TDY_RC_PORT_DPC_CTL_CPL_CA_SHIFT     2u
#define TDY_RC_PORT_DPC_CTL_CPL_CA_MASK      0x00000004u
#define TDY_RC_PORT_DPC_CTL_INT_EN_SHIFT     3u
#define TDY_RC_PORT_DPC_CTL_INT_EN_MASK      0x00000008u
#define TDY_RC_PORT_DPC_CTL_SW_TRIGGER_SHIFT 8u
#define TDY_RC_PORT_DPC_CTL_SW_TRIGGER_MASK  0x00000100u
#define TDY_RC_PORT_DPC_CTL_RESET            0x00000000u

#define TDY_RC_PORT_DPC_STATUS               0x044u
#define TDY_RC_PORT_DPC_STATUS_TRIGGER_SHIFT 0u
#define TDY_RC_PORT_DPC_STATUS_TRIGGER_MASK  0x00000001u
#define TDY_RC_PORT_DPC_STATUS_REASON_SHIFT  1u
#define TDY_RC_PORT_DPC_STATUS_REASON_MASK   0x0000000Eu
#define TDY_RC_DPC_REASON_UNC_ERROR          0u
#define TDY_RC_DPC_REASON_ERR_NONFATAL       1u
#define TDY_RC_DPC_REASON_ERR_FATAL          2u
#define TDY_RC_DPC_REASON_SURPRISE_DOWN      3u
#define TDY_RC_DPC_REASON_TX_STALL           4u
#define TDY_RC_DPC_REASON_SOFTWARE           5u
#define TDY_RC_PORT_DPC_STATUS_BUSY_SHIFT    4u
#define TDY_RC_PORT_DPC_STATUS_BUSY_MASK     0x00000010u
#define TDY_RC_PORT_DPC_STATUS_RESET         0x00000000u

/* PORT BANK: ACCESS CONTROL */
#define TDY_RC_PORT_ACS_CTL                  0x050u
#define TDY_RC_ACS_SOURCE_VALIDATION_SHIFT   0u
#define TDY_RC_ACS_SOURCE_VALIDATION         (1u << 0)
#define TDY_RC_ACS_TRANSLATION_BLOCKING_SHIFT 1u
#define TDY_RC_ACS_TRANSLATION_BLOCKING      (1u << 1)
#define TDY_RC_ACS_REQ_REDIRECT_SHIFT        2u
#define TDY_RC_ACS_REQ_REDIRECT              (1u << 2)
#define TDY_RC_ACS_CPL_REDIRECT_SHIFT        3u
#define TDY_RC_ACS_CPL_REDIRECT              (1u << 3)
#define TDY_RC_ACS_UPSTREAM_FORWARDING_SHIFT 4u
#define TDY_RC_ACS_UPSTREAM_FORWARDING       (1u << 4)
#define TDY_RC_ACS_DIRECT_TRANSLATED_SHIFT   5u
#define TDY_RC_ACS_DIRECT_TRANSLATED         (1u << 5)
#define TDY_RC_ACS_EGRESS_CONTROL_SHIFT      6u
#define TDY_RC_ACS_EGRESS_CONTROL            (1u << 6)
#define TDY_RC_PORT_ACS_CTL_MASK             0x0000007Fu
#define TDY_RC_PORT_ACS_CTL_RESET            0x00000000u

#define TDY_RC_PORT_ACS_EGRESS               0x054u
#define TDY_RC_PORT_ACS_EGRESS_PORT_SHIFT    0u
#define TDY_RC_PORT_ACS_EGRESS_PORT_MASK     0x0000000Fu
#define TDY_RC_PORT_ACS_EGRESS_RESET         0x00000000u

/* PORT BANK: COMPLETION TIMEOUT AND CRS */
#define TDY_RC_PORT_CTO                      0x060u
#define TDY_RC_PORT_CTO_US_SHIFT             0u
#define TDY_RC_PORT_CTO_US_MASK              0x00FFFFFFu /* 0 selects 50 ms */
#define TDY_RC_PORT_CTO_DISABLE_SHIFT        31u
#define TDY_RC_PORT_CTO_DISABLE_MASK         0x80000000u
#define TDY_RC_PORT_CTO_RESET                0x00000000u

#define TDY_RC_PORT_CRS_INTERVAL             0x064u
#define TDY_RC_PORT_CRS_INTERVAL_US_SHIFT    0u
#define TDY_RC_PORT_CRS_INTERVAL_US_MASK     0x0000FFFFu
#define TDY_RC_PORT_CRS_INTERVAL_RESET       0x000003E8u /* 1000 us */

#define TDY_RC_PORT_CRS_LIMIT                0x068u
#define TDY_RC_PORT_CRS_LIMIT_US_SHIFT       0u
#define TDY_RC_PORT_CRS_LIMIT_US_MASK        0x00FFFFFFu
#define TDY_RC_PORT_CRS_LIMIT_RESET          0x000F4240u /* 1,000,000 us */

/* PORT BANK: TRANSMIT STALL AND LINK LAYER TIMERS */
#define TDY_RC_PORT_TX_STALL                 0x06Cu
#define TDY_RC_PORT_TX_STALL_US_SHIFT        0u
#define TDY_RC_PORT_TX_STALL_US_MASK         0x00FFFFFFu /* 0 disables */
#define TDY_RC_PORT_TX_STALL_RESET           0x000003E8u /* 1000 us */

#define TDY_RC_PORT_REPLAY_TIMER             0x070u
#define TDY_RC_PORT_REPLAY_TIMER_CYCLES_SHIFT 0u
#define TDY_RC_PORT_REPLAY_TIMER_CYCLES_MASK 0x0000FFFFu
#define TDY_RC_PORT_REPLAY_TIMER_RESET       0x00000200u /* 512 cycles */

#define TDY_RC_PORT_ACKNAK_TIMER             0x074u
#define TDY_RC_PORT_ACKNAK_TIMER_CYCLES_SHIFT 0u
#define TDY_RC_PORT_ACKNAK_TIMER_CYCLES_MASK 0x0000FFFFu
#define TDY_RC_PORT_ACKNAK_TIMER_RESET       0x00000040u /* 64 cycles */

#define TDY_RC_PORT_UPDATEFC_TIMER           0x078u
#define TDY_RC_PORT_UPDATEFC_TIMER_CYCLES_SHIFT 0u
#define TDY_RC_PORT_UPDATEFC_TIMER_CYCLES_MASK 0x0000FFFFu
#define TDY_RC_PORT_UPDATEFC_TIMER_RESET     0x00000080u /* 128 cycles */

/* PORT BANK: LINK STATE */
#define TDY_RC_PORT_LINK_STATUS              0x080u
#define TDY_RC_PORT_LINK_STATUS_LINK_UP_SHIFT 0u
#define TDY_RC_PORT_LINK_STATUS_LINK_UP_MASK 0x00000001u
#define TDY_RC_PORT_LINK_STATUS_DL_STATE_SHIFT 1u
#define TDY_RC_PORT_LINK_STATUS_DL_STATE_MASK 0x00000006u
#define TDY_RC_DL_INACTIVE                   0u
#define TDY_RC_DL_INIT1                      1u
#define TDY_RC_DL_INIT2                      2u
#define TDY_RC_DL_ACTIVE                     3u
#define TDY_RC_PORT_LINK_STATUS_FENCE_SHIFT  3u
#define TDY_RC_PORT_LINK_STATUS_FENCE_MASK   0x00000008u
#define TDY_RC_PORT_LINK_STATUS_WIDTH_SHIFT  8u
#define TDY_RC_PORT_LINK_STATUS_WIDTH_MASK   0x00003F00u
#define TDY_RC_PORT_LINK_STATUS_SPEED_SHIFT  16u
#define TDY_RC_PORT_LINK_STATUS_SPEED_MASK   0x000F0000u

/* PORT BANK: POWER MANAGEMENT MESSAGES */
#define TDY_RC_PORT_PM_CTL                   0x090u
#define TDY_RC_PORT_PM_CTL_TURN_OFF_SHIFT    0u
#define TDY_RC_PORT_PM_CTL_TURN_OFF_MASK     0x00000001u /* W1S, send PME_Turn_Off */
#define TDY_RC_PORT_PM_CTL_TO_ACK_SHIFT      8u
#define TDY_RC_PORT_PM_CTL_TO_ACK_MASK       0x00000100u /* W1C */
#define TDY_RC_PORT_PM_CTL_TURN_OFF_BUSY_SHIFT 9u
#define TDY_RC_PORT_PM_CTL_TURN_OFF_BUSY_MASK 0x00000200u
#define TDY_RC_PORT_PM_CTL_TO_TIMEOUT_SHIFT  10u
#define TDY_RC_PORT_PM_CTL_TO_TIMEOUT_MASK   0x00000400u /* W1C */
#define TDY_RC_PORT_PM_CTL_RESET             0x00000000u

#define TDY_RC_PORT_PM_TO_LIMIT              0x094u
#define TDY_RC_PORT_PM_TO_LIMIT_US_SHIFT     0u
#define TDY_RC_PORT_PM_TO_LIMIT_US_MASK      0x00FFFFFFu /* 0 disables */
#define TDY_RC_PORT_PM_TO_LIMIT_RESET        0x00002710u /* 10,000 us */

/* ROOT PORT CONFIGURATION HEADER (ECAM bus ROOT_BUS, device = port) */
#define TDY_RC_CFG_VENDOR_ID                 0x1D7Cu
#define TDY_RC_CFG_DEVICE_ID                 0x0400u
#define TDY_RC_CFG_CLASS_CODE                0x060400u
#define TDY_RC_CFG_PCIE_CAP                  0x40u
#define TDY_RC_CFG_MSI_CAP                   0x80u
#define TDY_RC_CFG_MSI_MASK                  0x90u
#define TDY_RC_CFG_MSI_PENDING               0x94u
#define TDY_RC_CFG_ROOT_STATUS               0x60u
#define TDY_RC_CFG_ROOT_STATUS_PME_ID_MASK   0x0000FFFFu
#define TDY_RC_CFG_ROOT_STATUS_PME_STATUS    (1u << 16)
#define TDY_RC_CFG_ROOT_STATUS_PME_PENDING   (1u << 17)
#define TDY_RC_CFG_INTERRUPT_PIN             0x01u /* INTA */

#endif /* TDY_RC_REGS_H */
