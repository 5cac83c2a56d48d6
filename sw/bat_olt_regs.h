#ifndef BAT_OLT_REGS_H
#define BAT_OLT_REGS_H

#include <stdint.h>

/* Byte offsets from the block's base address */
#define BAT_ID                 0x0000u
#define BAT_CTRL               0x0004u
#define BAT_STATUS             0x0008u
#define BAT_IRQ_STATUS         0x0010u
#define BAT_IRQ_ENABLE         0x0014u
#define BAT_LAST_LLID          0x0018u
#define BAT_LOCAL_TIME         0x001Cu
#define BAT_OLT_MAC_LO         0x0020u
#define BAT_OLT_MAC_HI         0x0024u
#define BAT_LASER_ON           0x0030u
#define BAT_LASER_OFF          0x0034u
#define BAT_SYNC_TIME          0x0038u
#define BAT_GUARD              0x003Cu
#define BAT_WIN_TOL            0x0040u
#define BAT_BD_TOL             0x0044u
#define BAT_GATE_LEAD          0x0048u
#define BAT_DISC_PERIOD        0x004Cu
#define BAT_DISC_LEN           0x0050u
#define BAT_ONU_TIMEOUT        0x0054u
#define BAT_ACK_LEN            0x0058u
#define BAT_RX_RESET_LEAD      0x005Cu
#define BAT_US_SEED_LO         0x0060u
#define BAT_US_SEED_HI         0x0064u
#define BAT_HGRANT             0x0070u
#define BAT_HGRANT_STATUS      0x0074u
#define BAT_DEREG              0x0078u
#define BAT_DBA_CYCLE          0x0080u
#define BAT_DBA_POLL           0x0084u
#define BAT_DBA_STATUS         0x0088u
#define BAT_DBA_PASSES         0x008Cu
#define BAT_DBA_RPT_DROP       0x0090u
#define BAT_LASER_ON_1G        0x00A0u
#define BAT_LASER_OFF_1G       0x00A4u
#define BAT_SYNC_TIME_1G       0x00A8u
#define BAT_COUNT(n)           (0x0100u + 4u * (uint32_t)(n))
#define BAT_FEC_SYMBOLS        0x0180u
#define BAT_US1G_CODE_ERR      0x0184u
#define BAT_FEC1G_CW_CORR      0x0188u
#define BAT_FEC1G_SYMBOLS      0x018Cu
#define BAT_FEC1G_CW_FAIL      0x0190u
#define BAT_US1G_BUF_DROP      0x0194u
#define BAT_REGISTERED(w)      (0x0200u + 4u * (uint32_t)(w))
#define BAT_ACTIVE(w)          (0x0220u + 4u * (uint32_t)(w))

/* Per-LLID RAM windows, n = link index 0..255 */
#define BAT_LLID_CFG(n)        (0x1000u + 4u * (uint32_t)(n))
#define BAT_LLID_REPORT(n)     (0x1400u + 4u * (uint32_t)(n))
#define BAT_RTT(n)             (0x1800u + 4u * (uint32_t)(n))
#define BAT_ONU_MAC_LO(n)      (0x1C00u + 4u * (uint32_t)(n))
#define BAT_ONU_MAC_HI(n)      (0x2000u + 4u * (uint32_t)(n))
#define BAT_LAST_SEEN(n)       (0x2400u + 4u * (uint32_t)(n))
#define BAT_LLID_STATE(n)      (0x2800u + 4u * (uint32_t)(n))

#define BAT_LLID_N             256u
#define BAT_RAM_WAIT_MAX       8u    /* PREADY low cycles on a RAM window */

/* Reset values */
#define BAT_ID_RST             0xBA700101u
#define BAT_CTRL_RST           0x00000000u
#define BAT_STATUS_RST         0x00000001u
#define BAT_IRQ_STATUS_RST     0x00000000u
#define BAT_IRQ_ENABLE_RST     0x00000000u
#define BAT_LAST_LLID_RST      0x00000000u
#define BAT_LOCAL_TIME_RST     0x00000000u
#define BAT_OLT_MAC_LO_RST     0x00000001u
#define BAT_OLT_MAC_HI_RST     0x000002BAu
#define BAT_LASER_ON_RST       32u
#define BAT_LASER_OFF_RST      32u
#define BAT_SYNC_TIME_RST      50u
#define BAT_GUARD_RST          4u
#define BAT_WIN_TOL_RST        2u
#define BAT_BD_TOL_RST         4u
#define BAT_GATE_LEAD_RST      625u
#define BAT_DISC_PERIOD_RST    1000000u
#define BAT_DISC_LEN_RST       200u
#define BAT_ONU_TIMEOUT_RST    3125000u
#define BAT_ACK_LEN_RST        100u
#define BAT_RX_RESET_LEAD_RST  16u
#define BAT_US_SEED_LO_RST     0xFFFFFFFFu
#define BAT_US_SEED_HI_RST     0x03FFFFFFu
#define BAT_HGRANT_STATUS_RST  0x00000000u
#define BAT_DBA_CYCLE_RST      62500u
#define BAT_DBA_POLL_RST       312500u
#define BAT_DBA_STATUS_RST     0x00000000u
#define BAT_DBA_PASSES_RST     0x00000000u
#define BAT_DBA_RPT_DROP_RST   0x00000000u
#define BAT_LASER_ON_1G_RST    32u
#define BAT_LASER_OFF_1G_RST   32u
#define BAT_SYNC_TIME_1G_RST   54u

/* CTRL */
#define BAT_CTRL_DISC_EN_SHIFT        0u
#define BAT_CTRL_DISC_EN_MASK         0x00000001u
#define BAT_CTRL_DISC_RATE_SHIFT      1u
#define BAT_CTRL_DISC_RATE_MASK       0x00000006u
#define BAT_CTRL_FEC_1G_SHIFT         3u
#define BAT_CTRL_FEC_1G_MASK          0x00000008u
#define BAT_CTRL_CNT_CLEAR_SHIFT      8u
#define BAT_CTRL_CNT_CLEAR_MASK       0x00000100u

/* STATUS */
#define BAT_STATUS_SWEEP_BUSY_SHIFT   0u
#define BAT_STATUS_SWEEP_BUSY_MASK    0x00000001u
#define BAT_STATUS_FEC_FATAL_SHIFT    1u
#define BAT_STATUS_FEC_FATAL_MASK     0x00000002u
#define BAT_STATUS_DISC_HOLD_SHIFT    2u
#define BAT_STATUS_DISC_HOLD_MASK     0x00000004u
#define BAT_STATUS_SCHED_BUSY_SHIFT   3u
#define BAT_STATUS_SCHED_BUSY_MASK    0x00000008u

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define BAT_IRQ_REG_DONE_SHIFT          0u
#define BAT_IRQ_REG_DONE_MASK           0x00000001u
#define BAT_IRQ_DEREG_SHIFT             1u
#define BAT_IRQ_DEREG_MASK              0x00000002u
#define BAT_IRQ_FEC_FATAL_SHIFT         2u
#define BAT_IRQ_FEC_FATAL_MASK          0x00000004u
#define BAT_IRQ_DENY_SHIFT              3u
#define BAT_IRQ_DENY_MASK               0x00000008u
#define BAT_IRQ_GATE_CANCEL_SHIFT       4u
#define BAT_IRQ_GATE_CANCEL_MASK        0x00000010u
#define BAT_IRQ_BURST_MISSED_SHIFT      5u
#define BAT_IRQ_BURST_MISSED_MASK       0x00000020u
#define BAT_IRQ_BURST_UNEXPECTED_SHIFT  6u
#define BAT_IRQ_BURST_UNEXPECTED_MASK   0x00000040u
#define BAT_IRQ_HGRANT_OVERFLOW_SHIFT   7u
#define BAT_IRQ_HGRANT_OVERFLOW_MASK    0x00000080u
#define BAT_IRQ_DBA_OVERLOAD_SHIFT      8u
#define BAT_IRQ_DBA_OVERLOAD_MASK       0x00000100u
#define BAT_IRQ_ALL_MASK                0x000001FFu

/* LAST_LLID */
#define BAT_LAST_LLID_REG_SHIFT       0u
#define BAT_LAST_LLID_REG_MASK        0x000000FFu
#define BAT_LAST_LLID_DEREG_SHIFT     16u
#define BAT_LAST_LLID_DEREG_MASK      0x00FF0000u

/* OLT_MAC_HI, US_SEED_HI */
#define BAT_OLT_MAC_HI_MASK           0x0000FFFFu
#define BAT_US_SEED_HI_MASK           0x03FFFFFFu

/* Timing fields, TQ (16 ns) */
#define BAT_TQ16_MASK                 0x0000FFFFu  /* LASER_ON to GATE_LEAD, DISC_LEN, ACK_LEN, RX_RESET_LEAD, 1G overheads */
#define BAT_WIN_TOL_MASK              0x000000FFu
#define BAT_BD_TOL_MASK               0x0000000Fu
#define BAT_BD_TOL_MAX                8u
#define BAT_SYNC_TIME_MIN             5u    /* a smaller SYNC_TIME write stores this */
#define BAT_SYNC_TIME_1G_MIN          4u    /* a smaller SYNC_TIME_1G write stores this */
#define BAT_TQ_1G_MAX                 16383u  /* a larger LASER_ON_1G or SYNC_TIME_1G write stores this */

/* CTRL.DISC_RATE; a write of 3 stores 2 */
#define BAT_DISC_RATE_10G             0u
#define BAT_DISC_RATE_1G              1u
#define BAT_DISC_RATE_BOTH            2u

/* Line bytes of a 64-byte MPCP frame at 1.25 Gb/s, two to a TQ */
#define BAT_MPCP_LINE_BYTES_1G        84u
#define BAT_MPCP_LINE_BYTES_1G_FEC    102u
#define BAT_ACK_FRAMES_10G_TQ         11u   /* REGISTER_ACK and REPORT at 10G */
#define BAT_DISC_FRAMES_10G_TQ        7u    /* REGISTER_REQ at 10G */
#define BAT_DISC_FRAMES_1G_TQ         51u   /* REGISTER_REQ at 1G, with FEC */

/* HGRANT */
#define BAT_HGRANT_LEN_SHIFT          0u
#define BAT_HGRANT_LEN_MASK           0x0000FFFFu
#define BAT_HGRANT_LINK_SHIFT         16u
#define BAT_HGRANT_LINK_MASK          0x00FF0000u
#define BAT_HGRANT_LAST_SHIFT         31u
#define BAT_HGRANT_LAST_MASK          0x80000000u
#define BAT_HGRANT_FIFO_DEPTH         16u

/* HGRANT_STATUS */
#define BAT_HGRANT_STATUS_LEVEL_SHIFT 0u
#define BAT_HGRANT_STATUS_LEVEL_MASK  0x0000001Fu
#define BAT_HGRANT_STATUS_FULL_SHIFT  8u
#define BAT_HGRANT_STATUS_FULL_MASK   0x00000100u

/* DEREG */
#define BAT_DEREG_LINK_SHIFT          0u
#define BAT_DEREG_LINK_MASK           0x000000FFu

/* DBA_CYCLE, TQ; a write outside the range stores the nearer limit */
#define BAT_DBA_CYCLE_MASK            0x0001FFFFu
#define BAT_DBA_CYCLE_MIN             15625u
#define BAT_DBA_CYCLE_MAX             125000u

/* DBA_POLL, TQ, used in units of 2,048 TQ */
#define BAT_DBA_POLL_UNIT_TQ          2048u

/* DBA_STATUS */
#define BAT_DBA_STATUS_OVERLOAD_SHIFT 0u
#define BAT_DBA_STATUS_OVERLOAD_MASK  0x00000001u
#define BAT_DBA_STATUS_BUSY_SHIFT     1u
#define BAT_DBA_STATUS_BUSY_MASK      0x00000002u

/* LLID_CFG[n], rates in 128 bytes per allocation cycle */
#define BAT_LLID_CFG_GUAR_SHIFT       0u
#define BAT_LLID_CFG_GUAR_MASK        0x00007FFFu
#define BAT_LLID_CFG_MAX_SHIFT        16u
#define BAT_LLID_CFG_MAX_MASK         0x7FFF0000u
#define BAT_LLID_CFG_ADMIN_EN_SHIFT   31u
#define BAT_LLID_CFG_ADMIN_EN_MASK    0x80000000u

/* RTT[n], TQ with the downstream delay Lds included */
#define BAT_RTT_MASK                  0x0000FFFFu
#define BAT_RTT_LDS_TQ                8u

/* ONU_MAC_HI[n] */
#define BAT_ONU_MAC_HI_MASK           0x0000FFFFu

/* LLID_STATE[n] */
#define BAT_LLID_STATE_MASK           0x00000003u
#define BAT_LLID_STATE_FREE           0u
#define BAT_LLID_STATE_REGISTERING    1u
#define BAT_LLID_STATE_REGISTERED     2u
#define BAT_LLID_STATE_QUARANTINE     3u
#define BAT_LLID_STATE_RATE_1G_SHIFT  2u
#define BAT_LLID_STATE_RATE_1G_MASK   0x00000004u
#define BAT_LLID_STATE_FEC_1G_SHIFT   3u
#define BAT_LLID_STATE_FEC_1G_MASK    0x00000008u

/* COUNT[n] indices */
#define BAT_CNT_DS_UNREG_DROP         0u
#define BAT_CNT_DS_OVERSIZE           1u
#define BAT_CNT_DS_CLIENT_ERR         2u
#define BAT_CNT_DS_UNDERRUN           3u
#define BAT_CNT_DS_RESET_DISCARD      4u
#define BAT_CNT_DS_FRAME              5u
#define BAT_CNT_DS_GATE_SENT          6u
#define BAT_CNT_DS_GATE_CANCEL        7u
#define BAT_CNT_DS_REG_SENT           8u
#define BAT_CNT_FEC_BUF_FATAL         9u
#define BAT_CNT_BURST_OK              10u
#define BAT_CNT_BURST_MISSED          11u
#define BAT_CNT_BURST_UNEXPECTED      12u
#define BAT_CNT_BURST_CUT             13u
#define BAT_CNT_BURST_DEREG           14u
#define BAT_CNT_COLLISION             15u
#define BAT_CNT_FEC_CW_OK             16u
#define BAT_CNT_FEC_CW_CORR           17u
#define BAT_CNT_FEC_CW_FAIL           18u
#define BAT_CNT_US_FRAME              19u
#define BAT_CNT_US_CRC8_DROP          20u
#define BAT_CNT_US_LLID_DROP          21u
#define BAT_CNT_US_FCS_DROP           22u
#define BAT_CNT_US_CODE_DROP          23u
#define BAT_CNT_US_FEC_MARKED         24u
#define BAT_CNT_US_OVERFLOW_DROP      25u
#define BAT_CNT_US_MPCP               26u
#define BAT_CNT_US_MPCP_DROP          27u
#define BAT_CNT_REG_DONE              28u
#define BAT_CNT_DEREG                 29u
#define BAT_CNT_DENY                  30u
#define BAT_CNT_HGRANT_OVERFLOW       31u
#define BAT_CNT_N                     32u

/* Per-link statistics, with the statistics unit built in */
#define BAT_STATS_CMD                 0x0094u
#define BAT_STATS_STATUS              0x0098u
#define BAT_SNAP(k)                   (0x0300u + 4u * (uint32_t)(k))
#define BAT_MIB(n, k)                 (0x4000u + 128u * (uint32_t)(n) + 4u * (uint32_t)(k))

#define BAT_STATS_CMD_LINK_SHIFT      0u
#define BAT_STATS_CMD_LINK_MASK       0x000000FFu
#define BAT_STATS_CMD_SNAPSHOT_SHIFT  8u
#define BAT_STATS_CMD_SNAPSHOT_MASK   0x00000100u
#define BAT_STATS_CMD_CLEAR_ALL_SHIFT 9u
#define BAT_STATS_CMD_CLEAR_ALL_MASK  0x00000200u

#define BAT_STATS_STATUS_BUSY_SHIFT   0u
#define BAT_STATS_STATUS_BUSY_MASK    0x00000001u
#define BAT_STATS_STATUS_LINK_SHIFT   8u
#define BAT_STATS_STATUS_LINK_MASK    0x0000FF00u

/* MIB[n][k] and SNAP[k] indices; the octet counters are 48 bits, HI in [15:0] */
#define BAT_MIB_DS_FRAMES             0u
#define BAT_MIB_DS_OCTETS_LO          1u
#define BAT_MIB_DS_OCTETS_HI          2u
#define BAT_MIB_DS_UNREG_DROP         3u
#define BAT_MIB_DS_OVERSIZE           4u
#define BAT_MIB_DS_CLIENT_ERR         5u
#define BAT_MIB_DS_UNDERRUN           6u
#define BAT_MIB_DS_RESET_DISCARD      7u
#define BAT_MIB_US_FRAMES             8u
#define BAT_MIB_US_OCTETS_LO          9u
#define BAT_MIB_US_OCTETS_HI          10u
#define BAT_MIB_US_CRC8_DROP          11u
#define BAT_MIB_US_LLID_DROP          12u
#define BAT_MIB_US_FCS_DROP           13u
#define BAT_MIB_US_CODE_DROP          14u
#define BAT_MIB_US_FEC_MARKED         15u
#define BAT_MIB_US_OVERFLOW_DROP      16u
#define BAT_MIB_MPCP_REPORT           17u
#define BAT_MIB_MPCP_REG_REQ          18u
#define BAT_MIB_MPCP_REG_ACK          19u
#define BAT_MIB_MPCP_DROP             20u
#define BAT_MIB_GRANTS                21u
#define BAT_MIB_BURST_OK              22u
#define BAT_MIB_BURST_MISSED          23u
#define BAT_MIB_BURST_CUT             24u
#define BAT_MIB_BURST_DEREG           25u
#define BAT_MIB_N                     26u
#define BAT_MIB_WORDS                 32u   /* words per link, 26 to 31 read zero */

#endif /* BAT_OLT_REGS_H */
