/* Niihau-FEC register map: byte offsets from the block's APB base */
#ifndef NH_REGS_H
#define NH_REGS_H

/* identification */
#define NH_ID                       0x000u
#define NH_ID_VALUE                 0x4E484643u

#define NH_CONFIG                   0x004u
#define NH_CONFIG_ZLOG_SHIFT        0
#define NH_CONFIG_ZLOG_MASK         0x0000000Fu
#define NH_CONFIG_ENTRIES_SHIFT     8
#define NH_CONFIG_ENTRIES_MASK      0x0000FF00u

/* status and frame counter */
#define NH_STATUS                   0x010u
#define NH_STATUS_SYNCED            0x00000001u
#define NH_STATUS_LOAD_ARMED        0x00000002u
#define NH_STATUS_LEVEL_SHIFT       8
#define NH_STATUS_LEVEL_MASK        0x00000F00u
#define NH_STATUS_ENTRIES_SHIFT     16
#define NH_STATUS_ENTRIES_MASK      0x00FF0000u

#define NH_FRAME_NEXT               0x014u
#define NH_FRAME_NEXT_MASK          0x0000000Fu

#define NH_FRAME_NOW                0x018u
#define NH_FRAME_NOW_FRAME_SHIFT    0
#define NH_FRAME_NOW_FRAME_MASK     0x0000000Fu
#define NH_FRAME_NOW_WORD_SHIFT     16
#define NH_FRAME_NOW_WORD_MASK      0xFFFF0000u

/* interrupt (IRQ_STATUS is write one to clear) */
#define NH_IRQ_STATUS               0x020u
#define NH_IRQ_ENABLE               0x024u
#define NH_IRQ_REJECT               0x00000001u
#define NH_IRQ_LATE                 0x00000002u
#define NH_IRQ_COLLISION            0x00000004u
#define NH_IRQ_OVERFLOW             0x00000008u
#define NH_IRQ_MISS                 0x00000010u
#define NH_IRQ_CT_REFUSED           0x00000020u
#define NH_IRQ_ALL                  0x0000003Fu

/* global counters: 32 bits, saturating, a write clears */
#define NH_CNT_REJECT               0x030u
#define NH_CNT_LATE                 0x034u
#define NH_CNT_COLLISION            0x038u
#define NH_CNT_OVERFLOW             0x03Cu
#define NH_CNT_MISS                 0x040u
#define NH_CNT_CT_REFUSED           0x044u

/* iteration scheduler */
#define NH_SC_FLOOR                 0x080u
#define NH_SC_FLOOR_MASK            0x0000003Fu
#define NH_SC_FLOOR_RESET           8u
#define NH_SC_CAP                   0x084u
#define NH_SC_CAP_MASK              0x0000003Fu
#define NH_SC_CAP_RESET             16u
#define NH_SC_POOL_CREDIT           0x088u
#define NH_SC_POOL_CREDIT_MASK      0x00000FFFu
#define NH_SC_POOL_CREDIT_RESET     22u
#define NH_SC_POOL_MAX              0x08Cu
#define NH_SC_POOL_MAX_MASK         0x0000FFFFu
#define NH_SC_POOL_MAX_RESET        1024u
#define NH_SC_SOFT_MARK             0x090u
#define NH_SC_SOFT_MARK_MASK        0x0000000Fu
#define NH_SC_SOFT_MARK_RESET       3u
#define NH_SC_HIGH_MARK             0x094u
#define NH_SC_HIGH_MARK_MASK        0x0000000Fu
#define NH_SC_HIGH_MARK_RESET       4u
#define NH_SC_QUANTUM               0x098u
#define NH_SC_QUANTUM_MASK          0x0000003Fu
#define NH_SC_QUANTUM_RESET         1u
#define NH_SC_POOL_LEVEL            0x09Cu
#define NH_SC_POOL_LEVEL_MASK       0x0000FFFFu

/* burst profiles: shadow registers, PRF_COMMIT copies them to the active set */
#define NH_PRF_COUNT                8u
#define NH_PRF_BASE(n)              (0x100u + 0x20u * (n))
#define NH_PRF_DELIM_LO(n)          (NH_PRF_BASE(n) + 0x00u)
#define NH_PRF_DELIM_HI(n)          (NH_PRF_BASE(n) + 0x04u)
#define NH_PRF_SEARCH(n)            (NH_PRF_BASE(n) + 0x08u)
#define NH_PRF_CUT(n)               (NH_PRF_BASE(n) + 0x0Cu)
#define NH_PRF_MODE(n)              (NH_PRF_BASE(n) + 0x10u)
#define NH_PRF_COMMIT(n)            (NH_PRF_BASE(n) + 0x14u)

#define NH_PRF_SEARCH_LEN_SHIFT     0
#define NH_PRF_SEARCH_LEN_MASK      0x0000007Fu
#define NH_PRF_SEARCH_MAXERR_SHIFT  8
#define NH_PRF_SEARCH_MAXERR_MASK   0x00007F00u
#define NH_PRF_SEARCH_WINDOW_SHIFT  16
#define NH_PRF_SEARCH_WINDOW_MASK   0x00FF0000u

#define NH_PRF_CUT_PUNCTURE_SHIFT   0
#define NH_PRF_CUT_PUNCTURE_MASK    0x00003FFFu
#define NH_PRF_CUT_SHORTEN_SHIFT    16
#define NH_PRF_CUT_SHORTEN_MASK     0x3FFF0000u

#define NH_PRF_MODE_CODE_SLOT       0x00000001u
#define NH_PRF_MODE_ENABLE          0x80000000u

/* code table */
#define NH_CT_CMD                   0x400u
#define NH_CT_CMD_OP_SHIFT          0
#define NH_CT_CMD_OP_MASK           0x00000003u
#define NH_CT_CMD_OP_OPEN           1u
#define NH_CT_CMD_OP_COMMIT         2u
#define NH_CT_CMD_OP_WRITE_ROW      3u
#define NH_CT_CMD_SLOT_SHIFT        4
#define NH_CT_CMD_SLOT_MASK         0x00000010u
#define NH_CT_CMD_ROW_SHIFT         8
#define NH_CT_CMD_ROW_MASK          0x00000F00u

#define NH_CT_STATUS                0x404u
#define NH_CT_STATUS_VALID_SHIFT    0
#define NH_CT_STATUS_VALID_MASK     0x00000003u
#define NH_CT_STATUS_OPEN_SHIFT     2
#define NH_CT_STATUS_OPEN_MASK      0x0000000Cu
#define NH_CT_STATUS_USES0_SHIFT    8
#define NH_CT_STATUS_USES0_MASK     0x0000FF00u
#define NH_CT_STATUS_USES1_SHIFT    16
#define NH_CT_STATUS_USES1_MASK     0x00FF0000u

#define NH_CT_SLOTS                 2u
#define NH_CT_GEOM(n)               (0x410u + 4u * (n))
#define NH_CT_GEOM_MB_SHIFT         0
#define NH_CT_GEOM_MB_MASK          0x0000000Fu
#define NH_CT_GEOM_NB_SHIFT         8
#define NH_CT_GEOM_NB_MASK          0x00007F00u
#define NH_CT_GEOM_ZLOG_SHIFT       16
#define NH_CT_GEOM_ZLOG_MASK        0x000F0000u

#define NH_CT_COLUMNS               64u
#define NH_CT_ROW(c)                (0x500u + 4u * (c))
#define NH_CT_ROW_SHIFT_SHIFT       0
#define NH_CT_ROW_SHIFT_MASK        0x000000FFu
#define NH_CT_ROW_ENABLE            0x00000100u

/* statistics: 32 bits, saturating, a write clears */
#define NH_HIST_BINS                64u
#define NH_HIST(i)                  (0x800u + 4u * (i))

#define NH_ONU_COUNT                256u
#define NH_ONU_CORR(u)              (0x1000u + 16u * (u))
#define NH_ONU_FAILED(u)            (0x1004u + 16u * (u))
#define NH_ONU_MISS(u)              (0x1008u + 16u * (u))

#endif
