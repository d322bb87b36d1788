/* =============================================================================
 * pbr_regs.h : register offsets and fields of the risk gate
 * =============================================================================
 */

#ifndef PBR_REGS_H
#define PBR_REGS_H

/* -----------------------------------------------------------------------------
 * Identification and build
 * -----------------------------------------------------------------------------
 */
#define PBR_REG_ID                    0x0000u
#define PBR_REG_VERSION               0x0004u
#define PBR_REG_BUILD0                0x0008u
#define PBR_REG_BUILD1                0x000Cu
#define PBR_REG_N_SYMBOLS             0x0010u
#define PBR_REG_N_ACCOUNTS            0x0014u
#define PBR_REG_N_ORDERS              0x0018u
#define PBR_REG_N_PAIRS               0x001Cu

#define PBR_ID_VALUE                  0x50425452u
#define PBR_VERSION_VALUE             0x00010004u /* release 1.4 */

#define PBR_BUILD0_N_PORTS_SHIFT      0u
#define PBR_BUILD0_N_PORTS_MASK       0x000000FFu
#define PBR_BUILD0_N_SESSIONS_SHIFT   8u
#define PBR_BUILD0_N_SESSIONS_MASK    0x0000FF00u
#define PBR_BUILD0_PRICE_W_SHIFT      16u
#define PBR_BUILD0_PRICE_W_MASK       0x00FF0000u
#define PBR_BUILD0_QTY_W_SHIFT        24u
#define PBR_BUILD0_QTY_W_MASK         0xFF000000u

#define PBR_BUILD1_THROTTLE_EN        0x00000001u
#define PBR_BUILD1_PAIR_LIMIT_EN      0x00000002u
#define PBR_BUILD1_AUDIT_EN           0x00000004u
#define PBR_BUILD1_STP_LEVELS_SHIFT   4u
#define PBR_BUILD1_STP_LEVELS_MASK    0x000000F0u
#define PBR_BUILD1_N_FIRMS_SHIFT      8u
#define PBR_BUILD1_N_FIRMS_MASK       0x0000FF00u
#define PBR_BUILD1_N_TRADERS_SHIFT    16u
#define PBR_BUILD1_N_TRADERS_MASK     0xFFFF0000u

/* -----------------------------------------------------------------------------
 * Status and kill
 * -----------------------------------------------------------------------------
 */
#define PBR_REG_STATUS                0x0020u
#define PBR_STATUS_INIT_DONE          0x00000001u
#define PBR_STATUS_KILL_PIN           0x00000002u
#define PBR_STATUS_KILL_GLOBAL        0x00000004u
#define PBR_STATUS_WALK_ACTIVE        0x00000008u
#define PBR_STATUS_PASS_WAITING       0x00000010u

#define PBR_REG_KILL                  0x0024u
#define PBR_KILL_GLOBAL               0x00000001u

#define PBR_REG_SESSION_KILL          0x0028u

#define PBR_REG_ACCOUNT_KILL          0x002Cu
#define PBR_ACCOUNT_KILL_ACCOUNT_MASK 0x7FFFFFFFu
#define PBR_ACCOUNT_KILL_VALUE        0x80000000u

#define PBR_REG_FIRM_KILL             0x0030u
#define PBR_FIRM_KILL_FIRM_MASK       0x7FFFFFFFu
#define PBR_FIRM_KILL_VALUE           0x80000000u

#define PBR_REG_TRADER_KILL           0x0034u
#define PBR_TRADER_KILL_TRADER_MASK   0x7FFFFFFFu
#define PBR_TRADER_KILL_VALUE         0x80000000u

/* Kinds of kill that send generated cancels */
#define PBR_REG_CANCEL_ON_KILL        0x0038u
#define PBR_CANCEL_ON_KILL_GLOBAL     0x00000001u
#define PBR_CANCEL_ON_KILL_SESSION    0x00000002u
#define PBR_CANCEL_ON_KILL_ACCOUNT    0x00000004u
#define PBR_CANCEL_ON_KILL_FIRM       0x00000008u
#define PBR_CANCEL_ON_KILL_TRADER     0x00000010u

/* Kill record scopes, audit lane 2 */
#define PBR_KILL_SCOPE_GLOBAL         0u
#define PBR_KILL_SCOPE_SESSION        1u
#define PBR_KILL_SCOPE_ACCOUNT        2u
#define PBR_KILL_SCOPE_PIN            3u
#define PBR_KILL_SCOPE_FIRM           4u
#define PBR_KILL_SCOPE_TRADER         5u

/* -----------------------------------------------------------------------------
 * Shadow entry and table commit
 * -----------------------------------------------------------------------------
 */
#define PBR_REG_SHADOW(k)             (0x0040u + 4u * (k))
#define PBR_SHADOW_WORDS              16u

#define PBR_REG_COMMIT                0x0080u
#define PBR_COMMIT_TABLE_SHIFT        0u
#define PBR_COMMIT_TABLE_MASK         0x0000000Fu
#define PBR_COMMIT_INDEX_SHIFT        8u
#define PBR_COMMIT_INDEX_MASK         0xFFFFFF00u

#define PBR_TABLE_ACCOUNT_ORDER       0x1u
#define PBR_TABLE_ACCOUNT_RISK        0x2u
#define PBR_TABLE_ACCOUNT_THROTTLE    0x3u
#define PBR_TABLE_SESSION_THROTTLE    0x4u
#define PBR_TABLE_SYMBOL_ATTR         0x5u
#define PBR_TABLE_TICK_CLASS          0x6u
#define PBR_TABLE_LOT_CLASS           0x7u
#define PBR_TABLE_STALE_LIMIT         0x8u
#define PBR_TABLE_REF_INVALIDATE      0x9u
#define PBR_TABLE_TRADER_RISK         0xCu
#define PBR_TABLE_FIRM_RISK           0xDu

/* Short-exempt permission in an ACCOUNT_ORDER entry */
#define PBR_ACCOUNT_ORDER_EXEMPT_WORD 4u
#define PBR_ACCOUNT_ORDER_EXEMPT      0x00000001u

/* Self-trade prevention enable in an ACCOUNT_RISK entry */
#define PBR_ACCOUNT_RISK_STP_WORD     3u
#define PBR_ACCOUNT_RISK_STP_ENABLE   0x00000001u

/* Firm of the account in an ACCOUNT_RISK entry */
#define PBR_ACCOUNT_RISK_FIRM_WORD    8u
#define PBR_ACCOUNT_RISK_FIRM_MASK    0x0000FFFFu

/* -----------------------------------------------------------------------------
 * Symbol commands
 * -----------------------------------------------------------------------------
 */
#define PBR_REG_SYM_CMD               0x0090u
#define PBR_SYM_CMD_MASK              0x00000003u
#define PBR_SYM_CMD_INSERT            0u
#define PBR_SYM_CMD_DELETE            1u
#define PBR_SYM_CMD_SET_CLASS         2u

#define PBR_REG_SYM_STATUS            0x0094u
#define PBR_SYM_STATUS_MASK           0x00000007u
#define PBR_SYM_STATUS_IDLE           0u
#define PBR_SYM_STATUS_BUSY           1u
#define PBR_SYM_STATUS_DONE           2u
#define PBR_SYM_STATUS_DUPLICATE      3u
#define PBR_SYM_STATUS_NOT_FOUND      4u
#define PBR_SYM_STATUS_FULL           5u
#define PBR_SYM_STATUS_BAD_INDEX      6u

/* -----------------------------------------------------------------------------
 * Control ops on committed state
 * -----------------------------------------------------------------------------
 */
#define PBR_REG_CTL_OP                0x00A0u
#define PBR_CTL_OP_MASK               0x00000007u
#define PBR_CTL_READ_ACCOUNT          1u
#define PBR_CTL_READ_PAIR             2u
#define PBR_CTL_LOAD_POSITION         3u
#define PBR_CTL_READ_ORDER            4u
#define PBR_CTL_READ_THROTTLE         5u
#define PBR_CTL_READ_TRADER           6u
#define PBR_CTL_READ_FIRM             7u

#define PBR_REG_CTL_STATUS            0x00A4u
#define PBR_CTL_STATUS_BUSY           0x00000001u
#define PBR_CTL_STATUS_OK             0x00000002u

#define PBR_REG_CTL_RESULT(k)         (0x00C0u + 4u * (k))
#define PBR_CTL_RESULT_WORDS          8u

/* -----------------------------------------------------------------------------
 * Counters, 32 bits, wrapping
 * -----------------------------------------------------------------------------
 */
#define PBR_REG_PORT_APPROVED(p)      (0x0100u + 8u * (p))
#define PBR_REG_PORT_REJECTED(p)      (0x0104u + 8u * (p))
#define PBR_REG_REASON_REJECTED(r)    (0x0200u + 4u * (r))
#define PBR_REASON_CODES              32u
#define PBR_REG_REPORTS_APPLIED       0x0280u
#define PBR_REG_REPORTS_UNMATCHED     0x0284u
#define PBR_REG_REPORTS_OVERFILL      0x0288u
#define PBR_REG_REPORTS_MALFORMED     0x028Cu
#define PBR_REG_REF_DROPPED           0x0290u
#define PBR_REG_GEN_CANCELS           0x0294u

/* -----------------------------------------------------------------------------
 * Failed-check bitmap bits, also the reason codes
 * -----------------------------------------------------------------------------
 */
#define PBR_CHECK_MALFORMED           0u
#define PBR_CHECK_BAD_SESSION         1u
#define PBR_CHECK_BAD_ACCOUNT         2u
#define PBR_CHECK_BAD_SIDE            3u
#define PBR_CHECK_BAD_QUANTITY        4u
#define PBR_CHECK_BAD_PRICE           5u
#define PBR_CHECK_KILL_GLOBAL         6u
#define PBR_CHECK_KILL_SESSION        7u
#define PBR_CHECK_KILL_ACCOUNT        8u
#define PBR_CHECK_UNKNOWN_SYMBOL      9u
#define PBR_CHECK_HALTED              10u
#define PBR_CHECK_RESTRICTED          11u
#define PBR_CHECK_SHORT_SALE          12u
#define PBR_CHECK_NO_REFERENCE        13u
#define PBR_CHECK_STALE               14u
#define PBR_CHECK_ABOVE_BAND          15u
#define PBR_CHECK_BELOW_BAND          16u
#define PBR_CHECK_TICK                17u
#define PBR_CHECK_LOT                 18u
#define PBR_CHECK_MAX_QUANTITY        19u
#define PBR_CHECK_MAX_NOTIONAL        20u
#define PBR_CHECK_DUPLICATE_ID        21u
#define PBR_CHECK_UNKNOWN_ID          22u
#define PBR_CHECK_MISMATCH            23u
#define PBR_CHECK_PENDING             24u
#define PBR_CHECK_BOOK_FULL           25u
#define PBR_CHECK_PAIR_FULL           26u
#define PBR_CHECK_CREDIT              27u
#define PBR_CHECK_LONG_LIMIT          28u
#define PBR_CHECK_SHORT_LIMIT         29u
#define PBR_CHECK_RATE                30u
#define PBR_CHECK_SELF_TRADE          31u

/* -----------------------------------------------------------------------------
 * Audit decision record, rate buckets behind RATE
 * -----------------------------------------------------------------------------
 */
#define PBR_AUDIT_RATE_LANE           7u
#define PBR_AUDIT_RATE_SHIFT          48u
#define PBR_AUDIT_RATE_MASK           0x000F000000000000ull
#define PBR_RATE_SESSION_MESSAGE      0x1u
#define PBR_RATE_SESSION_NOTIONAL     0x2u
#define PBR_RATE_ACCOUNT_MESSAGE      0x4u
#define PBR_RATE_ACCOUNT_NOTIONAL     0x8u

/* -----------------------------------------------------------------------------
 * Audit decision record, short-sale parts behind SHORT_SALE
 * -----------------------------------------------------------------------------
 */
#define PBR_AUDIT_SHORT_LANE          7u
#define PBR_AUDIT_SHORT_SHIFT         52u
#define PBR_AUDIT_SHORT_MASK          0x0070000000000000ull
#define PBR_SHORT_LOCATE              0x1u
#define PBR_SHORT_AT_BID              0x2u
#define PBR_SHORT_NO_BID              0x4u

/* -----------------------------------------------------------------------------
 * Audit decision record, trader, firm and the levels behind CREDIT and
 * KILL_ACCOUNT
 * -----------------------------------------------------------------------------
 */
#define PBR_AUDIT_LEVEL_LANE          7u
#define PBR_AUDIT_TRADER_SHIFT        32u
#define PBR_AUDIT_TRADER_MASK         0x00000FFF00000000ull
#define PBR_AUDIT_CREDIT_SHIFT        44u
#define PBR_AUDIT_CREDIT_MASK         0x0000700000000000ull
#define PBR_AUDIT_KILL_SHIFT          55u
#define PBR_AUDIT_KILL_MASK           0x0380000000000000ull
#define PBR_AUDIT_FIRM_SHIFT          58u
#define PBR_AUDIT_FIRM_MASK           0xFC00000000000000ull
#define PBR_LEVEL_ACCOUNT             0x1u
#define PBR_LEVEL_FIRM                0x2u
#define PBR_LEVEL_TRADER              0x4u

/* -----------------------------------------------------------------------------
 * Audit record kinds, lane 0 bits 7:0
 * -----------------------------------------------------------------------------
 */
#define PBR_AUDIT_KIND_DECISION       0x01u
#define PBR_AUDIT_KIND_REPORT         0x02u
#define PBR_AUDIT_KIND_LIMIT_WRITE    0x03u
#define PBR_AUDIT_KIND_KILL           0x04u
#define PBR_AUDIT_KIND_SYMBOL         0x05u
#define PBR_AUDIT_KIND_GEN_CANCEL     0x06u

/* -----------------------------------------------------------------------------
 * Audit generated-cancel record, matched kill kinds in lane 2 (bits in the
 * order of CANCEL_ON_KILL), trader and firm as in the decision record
 * -----------------------------------------------------------------------------
 */
#define PBR_AUDIT_MATCHED_LANE        2u
#define PBR_AUDIT_MATCHED_SHIFT       0u
#define PBR_AUDIT_MATCHED_MASK        0x000000000000001Full

/* -----------------------------------------------------------------------------
 * Order message flags, beat 0 bits 31:24
 * -----------------------------------------------------------------------------
 */
#define PBR_ORDER_FLAGS_SHIFT         24u
#define PBR_ORDER_FLAG_LOCATE         0x01u
#define PBR_ORDER_FLAG_SHORT_EXEMPT   0x02u
#define PBR_ORDER_FLAG_GENERATED      0x80u

/* Trader of a new order, beat 0 bits 63:48 */
#define PBR_ORDER_TRADER_SHIFT        48u
#define PBR_ORDER_TRADER_MASK         0xFFFF000000000000ull

/* -----------------------------------------------------------------------------
 * Reference stream record, 128 bits, word 0 in bits 63:0
 * -----------------------------------------------------------------------------
 */
#define PBR_REF_INDEX_MASK            0x00000000FFFFFFFFull
#define PBR_REF_KIND_SHIFT            48u
#define PBR_REF_KIND_MASK             0x000F000000000000ull
#define PBR_REF_KIND_LAST_SALE        0u
#define PBR_REF_KIND_QUOTE            1u

/* Quote restriction, and the signed best bid in word 1 */
#define PBR_REF_QUOTE_RESTRICTED      0x0100000000000000ull
#define PBR_REF_QUOTE_BID_WORD        1u

/* -----------------------------------------------------------------------------
 * Responses
 * -----------------------------------------------------------------------------
 */
#define PBR_RESP_OKAY                 0u
#define PBR_RESP_SLVERR               2u

#endif /* PBR_REGS_H */
