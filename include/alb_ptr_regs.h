/* Albireo-PTR register map for host software */
#ifndef ALB_PTR_REGS_H
#define ALB_PTR_REGS_H

/* Register addresses (byte offsets on the AXI4-Lite port) */
#define ALB_ID                  0x0000u
#define ALB_BUILD               0x0004u
#define ALB_CONTROL             0x0008u
#define ALB_STATUS              0x000Cu
#define ALB_CMD                 0x0010u
#define ALB_CMD_INDEX           0x0014u
#define ALB_CMD_RESULT          0x0018u
#define ALB_CMD_DATA(k)         (0x0040u + 4u * (k))
#define ALB_CMD_RDATA(k)        (0x0080u + 4u * (k))
#define ALB_SESSION_KILL_LO     0x0100u
#define ALB_SESSION_KILL_HI     0x0104u
#define ALB_SESSION_STOPPED_LO  0x0108u
#define ALB_SESSION_STOPPED_HI  0x010Cu
#define ALB_SESSION_RELEASE     0x0110u
#define ALB_SESSION_FLUSH       0x0114u
#define ALB_ACCOUNT_KILL(k)     (0x0120u + 4u * (k))
#define ALB_REJECT_CODE(r)      (0x0200u + 4u * (r))
#define ALB_SENDING_TIME(k)     (0x0300u + 4u * (k))
#define ALB_COUNTER_LO(c)       (0x0400u + 8u * (c))
#define ALB_COUNTER_HI(c)       (0x0404u + 8u * (c))

#define ALB_CMD_WORDS           16u
#define ALB_ACCOUNT_KILL_WORDS  8u
#define ALB_SENDING_TIME_WORDS  6u
#define ALB_SENDING_TIME_CHARS  21u
#define ALB_COUNTERS            64u
#define ALB_REASONS             21u

/* ID */
#define ALB_ID_VALUE            0x414C4231u

/* BUILD */
#define ALB_BUILD_SESSIONS_SHIFT        0u
#define ALB_BUILD_SESSIONS_MASK         0x000000FFu
#define ALB_BUILD_PRICE_SCALE_SHIFT     8u
#define ALB_BUILD_PRICE_SCALE_MASK      0x00000F00u
#define ALB_BUILD_LOG2_ORDERS_SHIFT     16u
#define ALB_BUILD_LOG2_ORDERS_MASK      0x000F0000u
#define ALB_BUILD_LOG2_INSTR_SHIFT      24u
#define ALB_BUILD_LOG2_INSTR_MASK       0x0F000000u

/* CONTROL */
#define ALB_CONTROL_IRQ_ENABLE          0x00000001u
#define ALB_CONTROL_COPY_ENABLE         0x00000002u
#define ALB_CONTROL_RESET_VALUE         0x00000002u

/* STATUS */
#define ALB_STATUS_INIT_DONE            0x00000001u
#define ALB_STATUS_CMD_BUSY             0x00000002u
#define ALB_STATUS_ADMIN_NOT_EMPTY      0x00000004u

/* CMD, CMD_INDEX and CMD_RESULT */
#define ALB_CMD_CODE_MASK               0x0000001Fu
#define ALB_CMD_INDEX_MASK              0x0000FFFFu
#define ALB_CMD_RESULT_BUSY             0x00000001u
#define ALB_CMD_RESULT_STATUS_SHIFT     1u
#define ALB_CMD_RESULT_STATUS_MASK      0x00000006u

/* SESSION_RELEASE and SESSION_FLUSH */
#define ALB_SESSION_MASK                0x0000003Fu

/* REJECT_CODE */
#define ALB_REJECT_CODE_MASK            0x000000FFu

/* COUNTER_HI */
#define ALB_COUNTER_HI_MASK             0x0000FFFFu

/* Command codes */
#define ALB_CMD_NOP              0u
#define ALB_CMD_INSTR_WRITE      1u
#define ALB_CMD_INSTR_READ       2u
#define ALB_CMD_SYMBOL_SLOT_WR   3u
#define ALB_CMD_SYMBOL_SLOT_RD   4u
#define ALB_CMD_ACCOUNT_SLOT_WR  5u
#define ALB_CMD_ACCOUNT_SLOT_RD  6u
#define ALB_CMD_ACCOUNT_WRITE    7u
#define ALB_CMD_ACCOUNT_READ     8u
#define ALB_CMD_GROSS_CLEAR      9u
#define ALB_CMD_POSITION_READ    10u
#define ALB_CMD_ORDER_INSERT     11u
#define ALB_CMD_ORDER_READ       12u
#define ALB_CMD_ORDER_END        13u
#define ALB_CMD_SESSION_WRITE    14u
#define ALB_CMD_SESSION_READ     15u
#define ALB_CMD_HASH_PROBE       16u
#define ALB_CMD_COMP_ID_WRITE    17u
#define ALB_CMD_OUT_SEQ_WRITE    18u
#define ALB_CMD_OUT_SEQ_READ     19u

/* Command status in CMD_RESULT */
#define ALB_CST_OK               0u
#define ALB_CST_NOT_FOUND        1u
#define ALB_CST_EXISTS           2u
#define ALB_CST_REFUSED          3u

/* Mailbox fields */
#define ALB_SLOT_WAY             0x00000001u
#define ALB_SLOT_SLOT            0x00000002u
#define ALB_SLOT_VALID           0x00000004u
#define ALB_INSTR_MULT_MASK      0x0000FFFFu
#define ALB_INSTR_BAND_SHIFT     16u
#define ALB_INSTR_BAND_MASK      0xFFFF0000u
#define ALB_ORDER_SIDE_MASK      0x000000FFu
#define ALB_ORDER_PENDING        0x00000100u
#define ALB_SESSION_WR_IN_CLIENT 0x00000001u
#define ALB_SESSION_WR_IN_EXCH   0x00000002u
#define ALB_SESSION_WR_TOKENS    0x00000004u
#define ALB_OUT_SEQ_CLIENT       0x00000001u
#define ALB_HASH_TABLE_MASK      0x00000003u
#define ALB_HASH_MASK            0x0000FFFFu

/* Hash tables for CMD_HASH_PROBE */
#define ALB_HT_ORDER             0u
#define ALB_HT_SYMBOL            1u
#define ALB_HT_ACCOUNT           2u

/* Reject reasons, the index r of REJECT_CODE(r) and of counter 32 + r */
#define ALB_RSN_SESSION_STOPPED  1u
#define ALB_RSN_SESSION_KILL     2u
#define ALB_RSN_ACCOUNT_KILL     3u
#define ALB_RSN_MALFORMED        4u
#define ALB_RSN_ORD_TYPE         5u
#define ALB_RSN_UNKNOWN_SYMBOL   6u
#define ALB_RSN_UNKNOWN_ACCOUNT  7u
#define ALB_RSN_DUP_CL_ORD_ID    8u
#define ALB_RSN_UNKNOWN_TARGET   9u
#define ALB_RSN_OFF_TICK         10u
#define ALB_RSN_OFF_LOT          11u
#define ALB_RSN_MAX_QTY          12u
#define ALB_RSN_COLLAR           13u
#define ALB_RSN_POSITION         14u
#define ALB_RSN_OPEN_NOTIONAL    15u
#define ALB_RSN_GROSS_NOTIONAL   16u
#define ALB_RSN_TABLE_FULL       17u
#define ALB_RSN_THROTTLE         18u
#define ALB_RSN_UNSUPPORTED_MSG  19u
#define ALB_RSN_OVERFLOW         20u

/* Counter indices */
#define ALB_CNT_C_MESSAGES       0u
#define ALB_CNT_C_FORWARDED      1u
#define ALB_CNT_C_REJECTED       2u
#define ALB_CNT_C_GARBLED        3u
#define ALB_CNT_C_DISCARD_BYTES  4u
#define ALB_CNT_C_BAD_BEATS      5u
#define ALB_CNT_C_POSS_DUP       6u
#define ALB_CNT_C_SEQ_GAP        7u
#define ALB_CNT_C_OVERFLOW       8u
#define ALB_CNT_C_ADMIN          9u
#define ALB_CNT_X_MESSAGES       10u
#define ALB_CNT_X_FORWARDED      11u
#define ALB_CNT_X_UNKNOWN_ORDER  12u
#define ALB_CNT_X_GARBLED        13u
#define ALB_CNT_X_DISCARD_BYTES  14u
#define ALB_CNT_X_BAD_BEATS      15u
#define ALB_CNT_X_POSS_DUP       16u
#define ALB_CNT_X_SEQ_GAP        17u
#define ALB_CNT_X_OVERFLOW       18u
#define ALB_CNT_X_ADMIN          19u
#define ALB_CNT_ADMIN_DROPPED    20u
#define ALB_CNT_HOST_MESSAGES    21u
#define ALB_CNT_REJECTS_SENT     22u
#define ALB_CNT_TABLE_FULL       23u
#define ALB_CNT_STASH_INSERTS    24u
#define ALB_CNT_RELOCATIONS      25u
#define ALB_CNT_MALFORMED_REPORT 26u
#define ALB_CNT_HOST_DROPPED     27u
#define ALB_CNT_REF_NOT_FOUND    28u
#define ALB_CNT_REASON(r)        (32u + (r))

/* Admin queue header beat (64 bits) */
#define ALB_ADMIN_CAUSE_SHIFT    0u
#define ALB_ADMIN_CAUSE_MASK     0x00000000000000FFull
#define ALB_ADMIN_DIR_SHIFT      8u
#define ALB_ADMIN_DIR_MASK       0x0000000000000100ull
#define ALB_ADMIN_SESSION_SHIFT  16u
#define ALB_ADMIN_SESSION_MASK   0x00000000003F0000ull
#define ALB_ADMIN_LENGTH_SHIFT   32u
#define ALB_ADMIN_LENGTH_MASK    0x000007FF00000000ull
#define ALB_ADMIN_SESSION_MSG    1u
#define ALB_ADMIN_SEQ_GAP        2u
#define ALB_ADMIN_EXCH_REJECT    3u
#define ALB_ADMIN_ABANDONED      4u

/* Host transmit queue header beat (64 bits) */
#define ALB_HOST_TX_EXCHANGE     0x0000000000000001ull
#define ALB_HOST_TX_SESSION_SHIFT 8u
#define ALB_HOST_TX_SESSION_MASK 0x0000000000003F00ull
#define ALB_HOST_TX_RENUMBER     0x0000000000010000ull

#endif /* ALB_PTR_REGS_H */
