/* ===========================================================================
 * mr_regs.h : miri-rtr register map for software
 * ======================================================================== */

#ifndef MR_REGS_H
#define MR_REGS_H

/* Field masks are given in register position: value = (reg & MASK) >> SHIFT. */

/* ---------------------------------------------------------------------------
 * Bus
 * ------------------------------------------------------------------------ */
#define MR_RESP_OKAY                    0x0u
#define MR_RESP_SLVERR                  0x2u

/* ---------------------------------------------------------------------------
 * Global register offsets
 * ------------------------------------------------------------------------ */
#define MR_REG_ID                       0x0000u
#define MR_REG_BUILD                    0x0004u
#define MR_REG_SWITCH_ID                0x0010u
#define MR_REG_GROUP_COUNT              0x0014u
#define MR_REG_GNT_CAP                  0x0018u
#define MR_REG_RX_TIMEOUT               0x001Cu
#define MR_REG_BANK_CTRL                0x0020u
#define MR_REG_TBL_ADDR                 0x0024u
#define MR_REG_TBL_DATA                 0x0028u
#define MR_REG_IRQ_STATUS               0x0030u
#define MR_REG_IRQ_ENABLE               0x0034u
#define MR_REG_ERRLOG_STATUS            0x0040u
#define MR_REG_ERRLOG_DATA              0x0044u
#define MR_REG_ERRLOG_POP               0x0048u
#define MR_REG_ADAPT_BIAS               0x0050u
#define MR_REG_ADAPT_HYST               0x0054u
#define MR_REG_LFSR_SEED                0x0058u
#define MR_REG_REROUTE_TIMEOUT          0x005Cu
#define MR_REG_METRIC_WEIGHT            0x0060u
#define MR_REG_CREDIT_REF               0x0064u
#define MR_REG_CONG_CTRL                0x0068u
#define MR_REG_CONG_SEL_LO              0x0070u
#define MR_REG_CONG_SEL_HI              0x0074u
#define MR_REG_PORT_ROLE0               0x0080u
#define MR_REG_PORT_ROLE1               0x0084u
#define MR_REG_PORT_ROLE2               0x0088u
#define MR_REG_PORT_ROLE3               0x008Cu
#define MR_REG_PORT_MASK_LO             0x0090u
#define MR_REG_PORT_MASK_HI             0x0094u

/* ---------------------------------------------------------------------------
 * Port register blocks
 * ------------------------------------------------------------------------ */
#define MR_PORT_BASE                    0x1000u
#define MR_PORT_STRIDE                  0x0040u
#define MR_PORT_REG(port, offset) \
    (MR_PORT_BASE + (unsigned)(port) * MR_PORT_STRIDE + (offset))

#define MR_PREG_PORT_CREDIT             0x00u
#define MR_PREG_PORT_STATUS             0x04u
#define MR_PREG_CNT_FLITS_IN            0x08u
#define MR_PREG_CNT_PKTS_IN             0x0Cu
#define MR_PREG_CNT_FLITS_OUT           0x10u
#define MR_PREG_CNT_PKTS_OUT            0x14u
#define MR_PREG_CNT_DROPS               0x18u
#define MR_PREG_CNT_ERRORS              0x1Cu
#define MR_PREG_CNT_NONMIN              0x20u
#define MR_PREG_CNT_REVISED             0x24u

/* ---------------------------------------------------------------------------
 * Reset values
 * ------------------------------------------------------------------------ */
#define MR_RST_ID                       0x4D520001u
#define MR_RST_SWITCH_ID                0x00000000u
#define MR_RST_GROUP_COUNT              0x00000001u
#define MR_RST_GNT_CAP                  0x00000036u
#define MR_RST_RX_TIMEOUT               0x00000400u
#define MR_RST_BANK_CTRL                0x00000000u
#define MR_RST_TBL_ADDR                 0x00000000u
#define MR_RST_IRQ_STATUS               0x00000000u
#define MR_RST_IRQ_ENABLE               0x00000000u
#define MR_RST_ERRLOG_STATUS            0x00000000u
#define MR_RST_ERRLOG_DATA              0x00000000u
#define MR_RST_ADAPT_BIAS               0x00000020u
#define MR_RST_ADAPT_HYST               0x00000008u
#define MR_RST_LFSR_SEED                0x00000001u
#define MR_RST_REROUTE_TIMEOUT          0x00000040u
#define MR_RST_METRIC_WEIGHT            0x00000100u
#define MR_RST_CREDIT_REF               0x00000200u
#define MR_RST_CONG_CTRL                0x00000040u
#define MR_RST_CONG_SEL                 0x00000000u
#define MR_RST_PORT_ROLE                0x00000000u
#define MR_RST_PORT_MASK                0x00000000u
#define MR_RST_PORT_CREDIT              0x01800010u
#define MR_RST_CNT                      0x00000000u

/* ---------------------------------------------------------------------------
 * ID, BUILD
 * ------------------------------------------------------------------------ */
#define MR_ID_VALUE                     0x4D520001u

#define MR_BUILD_TILE_DIM_SHIFT         0u
#define MR_BUILD_TILE_DIM_MASK          0x000000FFu
#define MR_BUILD_NUM_PORTS_SHIFT        8u
#define MR_BUILD_NUM_PORTS_MASK         0x0000FF00u

/* ---------------------------------------------------------------------------
 * SWITCH_ID, GROUP_COUNT, GNT_CAP, RX_TIMEOUT
 * ------------------------------------------------------------------------ */
#define MR_SWITCH_ID_GROUP_SHIFT        0u
#define MR_SWITCH_ID_GROUP_MASK         0x000001FFu
#define MR_SWITCH_ID_SWITCH_SHIFT       16u
#define MR_SWITCH_ID_SWITCH_MASK        0x001F0000u

#define MR_GROUP_COUNT_SHIFT            0u
#define MR_GROUP_COUNT_MASK             0x000003FFu
#define MR_GROUP_COUNT_MIN              1u
#define MR_GROUP_COUNT_MAX              512u

#define MR_GNT_CAP_SHIFT                0u
#define MR_GNT_CAP_MASK                 0x000003FFu
#define MR_GNT_CAP_MIN                  18u

#define MR_RX_TIMEOUT_SHIFT             0u
#define MR_RX_TIMEOUT_MASK              0x0000FFFFu

/* ---------------------------------------------------------------------------
 * Adaptive routing and congestion
 * ------------------------------------------------------------------------ */
#define MR_ADAPT_BIAS_MASK              0x000003FFu
#define MR_ADAPT_HYST_MASK              0x000003FFu
#define MR_LFSR_SEED_MASK               0x0000FFFFu
#define MR_REROUTE_TIMEOUT_MASK         0x0000FFFFu

#define MR_METRIC_WEIGHT_UNSENT_SHIFT   0u
#define MR_METRIC_WEIGHT_UNSENT_MASK    0x00000007u
#define MR_METRIC_WEIGHT_WAITING_SHIFT  4u
#define MR_METRIC_WEIGHT_WAITING_MASK   0x00000070u
#define MR_METRIC_WEIGHT_MISSING_SHIFT  8u
#define MR_METRIC_WEIGHT_MISSING_MASK   0x00000700u
#define MR_METRIC_WEIGHT_REMOTE_SHIFT   12u
#define MR_METRIC_WEIGHT_REMOTE_MASK    0x00007000u

#define MR_CREDIT_REF_MASK              0x000003FFu

#define MR_CONG_CTRL_INTERVAL_SHIFT     0u
#define MR_CONG_CTRL_INTERVAL_MASK      0x0000FFFFu
#define MR_CONG_CTRL_USE_SEL_SHIFT      16u
#define MR_CONG_CTRL_USE_SEL_MASK       0x00010000u

/* ---------------------------------------------------------------------------
 * BANK_CTRL, TBL_ADDR, TBL_DATA
 * ------------------------------------------------------------------------ */
/* DONE is a status bit. It reads 1 whenever every input uses the selected
 * bank, also after reset, so it is not part of MR_RST_BANK_CTRL. */
#define MR_BANK_CTRL_SEL_SHIFT          0u
#define MR_BANK_CTRL_SEL_MASK           0x00000001u
#define MR_BANK_CTRL_DONE_SHIFT         8u
#define MR_BANK_CTRL_DONE_MASK          0x00000100u

#define MR_TBL_ADDR_INDEX_SHIFT         0u
#define MR_TBL_ADDR_INDEX_MASK          0x000001FFu
#define MR_TBL_ADDR_TABLE_SHIFT         16u
#define MR_TBL_ADDR_TABLE_MASK          0x00030000u
#define MR_TBL_ADDR_BANK_SHIFT          20u
#define MR_TBL_ADDR_BANK_MASK           0x00100000u

#define MR_TBL_GROUP                    0u
#define MR_TBL_SWITCH                   1u
#define MR_TBL_ENDPOINT                 2u

#define MR_TBL_GROUP_ENTRIES            512u
#define MR_TBL_SWITCH_ENTRIES           32u
#define MR_TBL_ENDPOINT_ENTRIES         64u

#define MR_TBL_DATA_SHIFT               0u
#define MR_TBL_DATA_MASK                0x0003FFFFu

/* group table entry */
#define MR_GRP_PORT0_SHIFT              0u
#define MR_GRP_PORT0_MASK               0x0000003Fu
#define MR_GRP_VALID0_SHIFT             7u
#define MR_GRP_VALID0_MASK              0x00000080u
#define MR_GRP_PORT1_SHIFT              8u
#define MR_GRP_PORT1_MASK               0x00003F00u
#define MR_GRP_VALID1_SHIFT             15u
#define MR_GRP_VALID1_MASK              0x00008000u
#define MR_GRP_HOPS_SHIFT               16u
#define MR_GRP_HOPS_MASK                0x00030000u

/* switch and endpoint table entry */
#define MR_ENT_PORT_SHIFT               0u
#define MR_ENT_PORT_MASK                0x0000003Fu
#define MR_ENT_VALID_SHIFT              6u
#define MR_ENT_VALID_MASK               0x00000040u

/* ---------------------------------------------------------------------------
 * IRQ_STATUS, IRQ_ENABLE
 * ------------------------------------------------------------------------ */
/* Bit 0 follows the log level, so writing 1 to it has no effect. Bit 1 is
 * sticky and cleared by writing 1. */
#define MR_IRQ_LOG_NOT_EMPTY_SHIFT      0u
#define MR_IRQ_LOG_NOT_EMPTY_MASK       0x00000001u
#define MR_IRQ_LOG_OVERFLOW_SHIFT       1u
#define MR_IRQ_LOG_OVERFLOW_MASK        0x00000002u

/* ---------------------------------------------------------------------------
 * ERRLOG_STATUS, ERRLOG_DATA
 * ------------------------------------------------------------------------ */
#define MR_ERRLOG_DEPTH                 16u

#define MR_ERRLOG_STATUS_ENTRIES_SHIFT  0u
#define MR_ERRLOG_STATUS_ENTRIES_MASK   0x000000FFu
#define MR_ERRLOG_STATUS_LOST_SHIFT     16u
#define MR_ERRLOG_STATUS_LOST_MASK      0xFFFF0000u

#define MR_ERRLOG_DATA_VALID_SHIFT      31u
#define MR_ERRLOG_DATA_VALID_MASK       0x80000000u
#define MR_ERRLOG_DATA_CODE_SHIFT       24u
#define MR_ERRLOG_DATA_CODE_MASK        0x0F000000u
#define MR_ERRLOG_DATA_PORT_SHIFT       16u
#define MR_ERRLOG_DATA_PORT_MASK        0x003F0000u
#define MR_ERRLOG_DATA_VC_SHIFT         8u
#define MR_ERRLOG_DATA_VC_MASK          0x00000700u

/* error codes */
#define MR_EV_BAD_HEAD                  1u
#define MR_EV_LEN_LONG                  2u
#define MR_EV_LEN_SHORT                 3u
#define MR_EV_LINK_ERR                  4u
#define MR_EV_POOL_OVF                  5u
#define MR_EV_TRUNC_DOWN                6u
#define MR_EV_TRUNC_TIMEOUT             7u
#define MR_EV_UNROUTABLE                8u
#define MR_EV_NO_LEVEL                  9u
#define MR_EV_DROP_DOWN                 10u
#define MR_EV_EPOCH_DISCARD             11u
#define MR_EV_CREDIT_OVF                12u
#define MR_EV_STRAY_FLIT                13u

/* ---------------------------------------------------------------------------
 * PORT_ROLE, PORT_MASK
 * ------------------------------------------------------------------------ */
#define MR_ROLE_ENDPOINT                0u
#define MR_ROLE_LOCAL                   1u
#define MR_ROLE_GLOBAL                  2u
#define MR_ROLE_OFF                     3u

#define MR_ROLE_PORTS_PER_REG           16u
#define MR_PORT_ROLE_REG(port)          (MR_REG_PORT_ROLE0 + 4u * ((unsigned)(port) / 16u))
#define MR_PORT_ROLE_SHIFT(port)        (2u * ((unsigned)(port) % 16u))
#define MR_PORT_ROLE_MASK(port)         (0x3u << MR_PORT_ROLE_SHIFT(port))

#define MR_MASK_PORTS_PER_REG           32u
#define MR_PORT_MASK_REG(port)          (MR_REG_PORT_MASK_LO + 4u * ((unsigned)(port) / 32u))
#define MR_PORT_MASK_BIT(port)          (1u << ((unsigned)(port) % 32u))

/* ---------------------------------------------------------------------------
 * PORT_CREDIT, PORT_STATUS
 * ------------------------------------------------------------------------ */
#define MR_PORT_CREDIT_RESERVE_SHIFT    0u
#define MR_PORT_CREDIT_RESERVE_MASK     0x000001FFu
#define MR_PORT_CREDIT_SHARED_SHIFT     16u
#define MR_PORT_CREDIT_SHARED_MASK      0x03FF0000u
#define MR_PORT_CREDIT_RESERVE_MIN      9u
#define MR_PORT_CREDIT_TOTAL_MAX        512u

#define MR_PORT_STATUS_UP_SHIFT         0u
#define MR_PORT_STATUS_UP_MASK          0x00000001u
#define MR_PORT_STATUS_LINK_RESET_SHIFT 1u
#define MR_PORT_STATUS_LINK_RESET_MASK  0x00000002u
#define MR_PORT_STATUS_BANK_SHIFT       2u
#define MR_PORT_STATUS_BANK_MASK        0x00000004u
#define MR_PORT_STATUS_BUFFERED_SHIFT   3u
#define MR_PORT_STATUS_BUFFERED_MASK    0x00000008u

#endif /* MR_REGS_H */
