#ifndef VQ_REGS_H
#define VQ_REGS_H

/* Voltaic-QSD register map, byte offsets from the block's APB base */

#define VQ_ID_VALUE      0x56515344u
#define VQ_VERSION_VALUE 0x00010300u

/* block control */
#define VQ_REG_ID            0x000u
#define VQ_REG_VERSION       0x004u
#define VQ_REG_CTRL          0x008u
#define VQ_REG_STATUS        0x00Cu
#define VQ_REG_COMMIT        0x010u
#define VQ_REG_IRQ_STATUS    0x014u
#define VQ_REG_IRQ_ENABLE    0x018u
#define VQ_REG_COUNTER_CLEAR 0x01Cu

#define VQ_CTRL_PORT0_ENABLE (1u << 0)
#define VQ_CTRL_PORT1_ENABLE (1u << 1)
#define VQ_CTRL_PANE_STATS   (1u << 2)
#define VQ_CTRL_HEAVY_STATS  (1u << 3)
#define VQ_CTRL_PAUSE        (1u << 4)

#define VQ_STATUS_INIT_DONE      (1u << 0)
#define VQ_STATUS_COMMIT_PENDING (1u << 1)
#define VQ_STATUS_CMD_BUSY       (1u << 2)

#define VQ_COMMIT_GO        (1u << 0)
#define VQ_COUNTER_CLEAR_GO (1u << 0)

/* interrupt status and enable bits */
#define VQ_IRQ_SUSPECT        (1u << 0)
#define VQ_IRQ_GAP            (1u << 1)
#define VQ_IRQ_RECORD_DROPPED (1u << 2)
#define VQ_IRQ_STASH_FULL     (1u << 3)
#define VQ_IRQ_FIFO_OVERFLOW  (1u << 4)
#define VQ_IRQ_INIT_DONE      (1u << 5)
#define VQ_IRQ_CMD_DONE       (1u << 6)
#define VQ_IRQ_ALL            0xFFu

/* port registers, writable only while the port is disabled */
#define VQ_REG_PORT(port, offset) (0x040u + 0x10u * (port) + (offset))
#define VQ_PORT_MAC_HI 0x0u
#define VQ_PORT_MAC_LO 0x4u
#define VQ_PORT_IP     0x8u
#define VQ_PORT_UDP    0xCu

#define VQ_REG_P0_MAC_HI VQ_REG_PORT(0, VQ_PORT_MAC_HI)
#define VQ_REG_P0_MAC_LO VQ_REG_PORT(0, VQ_PORT_MAC_LO)
#define VQ_REG_P0_IP     VQ_REG_PORT(0, VQ_PORT_IP)
#define VQ_REG_P0_UDP    VQ_REG_PORT(0, VQ_PORT_UDP)
#define VQ_REG_P1_MAC_HI VQ_REG_PORT(1, VQ_PORT_MAC_HI)
#define VQ_REG_P1_MAC_LO VQ_REG_PORT(1, VQ_PORT_MAC_LO)
#define VQ_REG_P1_IP     VQ_REG_PORT(1, VQ_PORT_IP)
#define VQ_REG_P1_UDP    VQ_REG_PORT(1, VQ_PORT_UDP)

#define VQ_MAC_HI_ADDR_MASK   0x0000FFFFu
#define VQ_MAC_HI_ADDR_SHIFT  0u
#define VQ_MAC_HI_FILTER_MASK 0x00010000u
#define VQ_MAC_HI_FILTER_SHIFT 16u
#define VQ_UDP_PORT_MASK      0x0000FFFFu

/* shadow configuration; a commit moves it to the pending set */
#define VQ_REG_PANE_NS        0x100u
#define VQ_REG_SKEW_NS        0x104u
#define VQ_REG_FLEETING_NS    0x108u
#define VQ_REG_AWAY_TICKS     0x10Cu
#define VQ_REG_CROSS_GRACE_NS 0x110u
#define VQ_REG_CLASS_ENABLE   0x114u
#define VQ_REG_KEY_MODE       0x118u
#define VQ_REG_SEED(row)      (0x120u + 4u * (row))
#define VQ_REG_RATE_ON        0x130u
#define VQ_REG_RATE_OFF       0x134u
#define VQ_REG_CANCEL_NUM     0x138u
#define VQ_REG_CANCEL_DEN     0x13Cu
#define VQ_REG_CANCEL_MIN     0x140u
#define VQ_REG_ORDER_NUM      0x144u
#define VQ_REG_ORDER_DEN      0x148u
#define VQ_REG_ORDER_MIN      0x14Cu
#define VQ_REG_FLEET_ON       0x150u
#define VQ_REG_FLEET_OFF      0x154u
#define VQ_REG_PAIR_ON        0x158u
#define VQ_REG_PAIR_OFF       0x15Cu
#define VQ_REG_TOKEN_NS       0x160u
#define VQ_REG_TOKEN_DEPTH    0x164u
#define VQ_REG_SPOOF_MIN      0x168u
#define VQ_REG_SPOOF_NUM      0x16Cu
#define VQ_REG_SPOOF_DEN      0x170u
#define VQ_REG_LAYER_LEVELS   0x174u
#define VQ_REG_LAYER_MIN      0x178u
#define VQ_REG_LAYER_TICKS    0x17Cu
#define VQ_REG_PATTERN_NS     0x180u
#define VQ_REG_IGN_NS         0x184u
#define VQ_REG_IGN_TICKS      0x188u
#define VQ_REG_IGN_DRIVES     0x18Cu
#define VQ_REG_IGN_MIN        0x190u

/* active copy of a configuration register, read only */
#define VQ_REG_ACTIVE(shadow) ((shadow) + 0x100u)

#define VQ_SEED_ROWS 4u

#define VQ_CLASS_RATE     (1u << 0)
#define VQ_CLASS_CANCEL   (1u << 1)
#define VQ_CLASS_ORDER    (1u << 2)
#define VQ_CLASS_FLEETING (1u << 3)
#define VQ_CLASS_PAIR     (1u << 4)
#define VQ_CLASS_SPOOF    (1u << 5)
#define VQ_CLASS_LAYER    (1u << 6)
#define VQ_CLASS_MOMENTUM (1u << 7)
#define VQ_CLASS_ALL      0xFFu

#define VQ_KEY_MODE_SYMBOL  0u
#define VQ_KEY_MODE_SESSION 1u

#define VQ_NUM_ON_MASK   0x0000FFFFu
#define VQ_NUM_ON_SHIFT  0u
#define VQ_NUM_OFF_MASK  0xFFFF0000u
#define VQ_NUM_OFF_SHIFT 16u
#define VQ_DEN_MASK      0x0000FFFFu
#define VQ_TOKEN_DEPTH_MASK 0x000000FFu

/* pattern registers: fields and reset values */
#define VQ_SPOOF_NUM_MASK    0x0000FFFFu
#define VQ_LAYER_LEVELS_MASK 0x0000003Fu
#define VQ_LAYER_TICKS_MASK  0x0000001Fu
#define VQ_PATTERN_NS_MASK   0x3FFFFFFFu

#define VQ_SPOOF_MIN_RESET    0xFFFFFFFFu
#define VQ_SPOOF_NUM_RESET    0x0000FFFFu
#define VQ_SPOOF_DEN_RESET    0x00000001u
#define VQ_LAYER_LEVELS_RESET 63u
#define VQ_LAYER_MIN_RESET    0xFFFFFFFFu
#define VQ_LAYER_TICKS_RESET  0u
#define VQ_PATTERN_NS_RESET   1000000u

/* momentum ignition registers: fields and reset values */
#define VQ_IGN_NS_MASK     0x3FFFFFFFu
#define VQ_IGN_TICKS_MASK  0x0000FFFFu
#define VQ_IGN_DRIVES_MASK 0x0000FFFFu

#define VQ_IGN_NS_RESET     1000000u
#define VQ_IGN_TICKS_RESET  0x0000FFFFu
#define VQ_IGN_DRIVES_RESET 0x0000FFFFu
#define VQ_IGN_MIN_RESET    0xFFFFFFFFu

/* table commands */
#define VQ_REG_TBL_CTRL     0x300u
#define VQ_REG_TBL_INDEX    0x304u
#define VQ_REG_TBL_WDATA(n) (0x310u + 4u * (n))
#define VQ_REG_TBL_STATUS   0x320u
#define VQ_REG_TBL_RDATA(n) (0x340u + 4u * (n))

#define VQ_TBL_WDATA_WORDS 4u
#define VQ_TBL_RDATA_WORDS 8u

#define VQ_TBL_CTRL_OP_MASK     0x00000007u
#define VQ_TBL_CTRL_OP_SHIFT    0u
#define VQ_TBL_CTRL_TABLE_MASK  0x000000F0u
#define VQ_TBL_CTRL_TABLE_SHIFT 4u
#define VQ_TBL_CTRL(op, table) \
  ((((op) << VQ_TBL_CTRL_OP_SHIFT) & VQ_TBL_CTRL_OP_MASK) | \
   (((table) << VQ_TBL_CTRL_TABLE_SHIFT) & VQ_TBL_CTRL_TABLE_MASK))

#define VQ_TBL_STATUS_BUSY (1u << 0)
#define VQ_TBL_STATUS_DONE (1u << 1)

#define VQ_OP_SESSION_RESYNC 1u
#define VQ_OP_SYMBOL_RESYNC  2u
#define VQ_OP_TABLE_READ     3u
#define VQ_OP_TABLE_WRITE    4u

/* session resync: TBL_WDATA0 holds the start number, used when the start
   flag in TBL_WDATA1 is set */
#define VQ_RESYNC_START_WORD 1u
#define VQ_RESYNC_START_FLAG (1u << 0)

#define VQ_TABLE_LIMITS      0u
#define VQ_TABLE_SESSION     1u
#define VQ_TABLE_SYMBOL      2u
#define VQ_TABLE_ORDER       3u
#define VQ_TABLE_LEVEL       4u
#define VQ_TABLE_PARTICIPANT 5u
#define VQ_TABLE_SKETCH      6u
#define VQ_TABLE_HEAVY       7u
#define VQ_TABLE_ALERT       8u
#define VQ_TABLE_OVERFLOW    9u
#define VQ_TABLE_PATTERN     10u
#define VQ_TABLE_MOMENTUM    11u

/* limits read and write: TBL_INDEX the symbol; the same words in TBL_WDATA
   for a write and in TBL_RDATA for a read */
#define VQ_LIMITS_MIN_PRICE_WORD 0u
#define VQ_LIMITS_MAX_PRICE_WORD 1u
#define VQ_LIMITS_MAX_QTY_WORD   2u

/* session read: TBL_INDEX the session */
#define VQ_SESSION_STATE(w0)        ((w0) & 0x3u)
#define VQ_SESSION_UNSYNCHRONIZED   0u
#define VQ_SESSION_IN_SEQUENCE      1u
#define VQ_SESSION_GAP_OPEN         2u
#define VQ_SESSION_EXPECTED_WORD    1u

/* symbol read: TBL_INDEX the symbol; a best price is meaningful only while
   its valid bit is set */
#define VQ_SYMBOL_QUARANTINED    (1u << 0)
#define VQ_SYMBOL_SUSPECT        (1u << 1)
#define VQ_SYMBOL_GENERATION(w0) (((w0) >> 4) & 0xFu)
#define VQ_SYMBOL_BID_VALID      (1u << 8)
#define VQ_SYMBOL_ASK_VALID      (1u << 9)
#define VQ_SYMBOL_BEST_BID_WORD  1u
#define VQ_SYMBOL_BEST_ASK_WORD  2u
#define VQ_SYMBOL_CROSSED_WORD   3u
#define VQ_SYMBOL_CROSSED        (1u << 0)

/* order read: TBL_WDATA0 the order ID, TBL_WDATA1 7:0 the session */
#define VQ_ORDER_ID_WORD          0u
#define VQ_ORDER_SESSION_WORD     1u
#define VQ_ORDER_SESSION_MASK     0x000000FFu
#define VQ_ORDER_FOUND            (1u << 0)
#define VQ_ORDER_PARTICIPANT(w0)  (((w0) >> 4) & 0xFFFu)
#define VQ_ORDER_SYMBOL(w0)       (((w0) >> 16) & 0xFFFFu)
#define VQ_ORDER_SIDE_WORD        1u
#define VQ_ORDER_SIDE_ASK         (1u << 0)
#define VQ_ORDER_PRICE_WORD       2u
#define VQ_ORDER_QTY_WORD         3u
#define VQ_ORDER_ADD_TIME_WORD    4u

/* level read: TBL_INDEX the symbol, TBL_WDATA0 0 the side, TBL_WDATA1 the
   price; the aggregate quantity in TBL_RDATA0 */
#define VQ_LEVEL_SIDE_ASK        (1u << 0)
#define VQ_LEVEL_PRICE_WORD      1u
#define VQ_LEVEL_AGGREGATE_WORD  0u

/* participant read: TBL_INDEX the participant; one windowed lane a word */
#define VQ_PARTICIPANT_LANE_WORD(lane) (lane)
#define VQ_LANE_MESSAGES   0u
#define VQ_LANE_ADDS       1u
#define VQ_LANE_CANCELS    2u
#define VQ_LANE_EXECUTIONS 3u
#define VQ_LANE_FLEETING   4u
#define VQ_LANE_AWAY       5u
#define VQ_LANES           6u

/* sketch read: TBL_WDATA0 1:0 the row and 31:16 the column */
#define VQ_SKETCH_ROW_MASK      0x00000003u
#define VQ_SKETCH_ROW_SHIFT     0u
#define VQ_SKETCH_COLUMN_MASK   0xFFFF0000u
#define VQ_SKETCH_COLUMN_SHIFT  16u
#define VQ_SKETCH_TOTAL_WORD    0u
#define VQ_SKETCH_PANE_TAG_WORD 1u

/* heavy-hitter read: TBL_INDEX the slot */
#define VQ_HEAVY_OCCUPIED    (1u << 0)
#define VQ_HEAVY_KEY_WORD    1u
#define VQ_HEAVY_COUNT_WORD  2u
#define VQ_HEAVY_RANK_WORD   3u

/* alert state read: TBL_WDATA0 15:0 selects the pair-class key; class bits
   in TBL_RDATA0, rate-limit time in TBL_RDATA2 (low) and TBL_RDATA3 (high) */
#define VQ_ALERT_STATE_CLASS_MASK   0x0000001Fu
#define VQ_ALERT_STATE_TIME_LO_WORD 2u
#define VQ_ALERT_STATE_TIME_HI_WORD 3u
#define VQ_ALERT_STATE_KEY_MASK     0x0000FFFFu
#define VQ_ALERT_STATE_RATE         (1u << 0)
#define VQ_ALERT_STATE_CANCEL       (1u << 1)
#define VQ_ALERT_STATE_ORDER        (1u << 2)
#define VQ_ALERT_STATE_FLEETING     (1u << 3)
#define VQ_ALERT_STATE_PAIR         (1u << 4)

/* overflow read: TBL_INDEX the symbol, TBL_WDATA0 0 the side, TBL_WDATA1
   4:0 the entry */
#define VQ_OVERFLOW_SIDE_ASK       (1u << 0)
#define VQ_OVERFLOW_ENTRY_WORD     1u
#define VQ_OVERFLOW_ENTRY_MASK     0x0000001Fu
#define VQ_OVERFLOW_AGGREGATE_WORD 0u
#define VQ_OVERFLOW_PRICE_WORD     1u
#define VQ_OVERFLOW_VALID_WORD     2u
#define VQ_OVERFLOW_VALID          (1u << 0)
#define VQ_OVERFLOW_ANCHOR_WORD    3u

/* pattern read: TBL_INDEX the set, TBL_WDATA0 1:0 the way and 8 the trade
   side; the episode in TBL_RDATA0 to TBL_RDATA7, zero when it is closed */
#define VQ_PATTERN_WAY_MASK        0x00000003u
#define VQ_PATTERN_SIDE_ASK        (1u << 8)
#define VQ_PATTERN_OPEN            (1u << 0)
#define VQ_PATTERN_SPOOF_FIRED     (1u << 1)
#define VQ_PATTERN_LAYER_FIRED     (1u << 2)
#define VQ_PATTERN_GENERATION(w0)  (((w0) >> 4) & 0xFu)
#define VQ_PATTERN_PARTICIPANT(w0) (((w0) >> 16) & 0xFFFFu)
#define VQ_PATTERN_SYMBOL(w1)      ((w1) & 0xFFFFu)
#define VQ_PATTERN_TRADED_WORD     2u
#define VQ_PATTERN_PULLED_WORD     3u
#define VQ_PATTERN_ORDERS(w4)      ((w4) & 0xFFFFu)
#define VQ_PATTERN_LEVEL_MAP_WORD  5u
#define VQ_PATTERN_SINCE_START_WORD 6u
#define VQ_PATTERN_TO_DEADLINE_WORD 7u

/* momentum read: TBL_INDEX the set, TBL_WDATA0 1:0 the way and 8 the
   direction (set for down); the episode in TBL_RDATA0 to TBL_RDATA7, zero
   when it is closed, the exit reference zero when its valid bit is clear */
#define VQ_MOMENTUM_WAY_MASK         0x00000003u
#define VQ_MOMENTUM_DOWN             (1u << 8)
#define VQ_MOMENTUM_OPEN             (1u << 0)
#define VQ_MOMENTUM_FIRED            (1u << 1)
#define VQ_MOMENTUM_EXIT_VALID       (1u << 2)
#define VQ_MOMENTUM_GENERATION(w0)   (((w0) >> 4) & 0xFu)
#define VQ_MOMENTUM_PARTICIPANT(w0)  (((w0) >> 16) & 0xFFFFu)
#define VQ_MOMENTUM_SYMBOL(w1)       ((w1) & 0xFFFFu)
#define VQ_MOMENTUM_DRIVES(w1)       (((w1) >> 16) & 0xFFFFu)
#define VQ_MOMENTUM_DRIVE_REF_WORD   2u
#define VQ_MOMENTUM_EXIT_REF_WORD    3u
#define VQ_MOMENTUM_PEAK_WORD        4u
#define VQ_MOMENTUM_EXIT_QTY_WORD    5u
#define VQ_MOMENTUM_SINCE_START_WORD 6u
#define VQ_MOMENTUM_TO_DEADLINE_WORD 7u

/* counters, 32 bits, wrapping */
#define VQ_CNT_MSG(code)   (0x400u + 4u * (code))
#define VQ_CNT_EVENT(n)    (0x480u + 4u * (n))
#define VQ_CNT_PORT(port, n) (0x500u + 0x40u * (port) + 4u * (n))

#define VQ_CAUSE_NONE              0u
#define VQ_CAUSE_CRC               1u
#define VQ_CAUSE_UNKNOWN_TYPE      2u
#define VQ_CAUSE_SESSION_RANGE     3u
#define VQ_CAUSE_SYMBOL_RANGE      4u
#define VQ_CAUSE_PARTICIPANT_RANGE 5u
#define VQ_CAUSE_PRICE_RANGE       6u
#define VQ_CAUSE_QTY_RANGE         7u
#define VQ_CAUSE_TIME_SKEW         8u
#define VQ_CAUSE_DUPLICATE         9u
#define VQ_CAUSE_REPLAY            10u
#define VQ_CAUSE_DUP_ORDER         11u
#define VQ_CAUSE_UNKNOWN_ORDER     12u
#define VQ_CAUSE_FIELD_MISMATCH    13u
#define VQ_CAUSE_STALE_ORDER       14u
#define VQ_CAUSE_TABLE_FULL        15u
#define VQ_CAUSE_OVER_RESTING      16u
#define VQ_CAUSES                  17u

#define VQ_CNT_ACCEPTED VQ_CNT_MSG(VQ_CAUSE_NONE)

#define VQ_EVENT_GAPS              0u
#define VQ_EVENT_ALERTS            1u
#define VQ_EVENT_SUPPRESSED_SYMBOL 2u
#define VQ_EVENT_SUPPRESSED_RATE   3u
#define VQ_EVENT_ALERT_DROPPED     4u
#define VQ_EVENT_STATS_DROPPED     5u
#define VQ_EVENT_OVERFLOW_FULL     6u
#define VQ_EVENT_AGG_OVERFLOW      7u
#define VQ_EVENT_CROSSED           8u
#define VQ_EVENT_SUSPECT_SYMBOLS   9u
#define VQ_EVENT_RELOCATIONS       10u
#define VQ_EVENT_PATTERN_EVICTIONS  11u
#define VQ_EVENT_MOMENTUM_EVICTIONS 12u
#define VQ_EVENT_COUNTERS           18u

#define VQ_PORT_CNT_MESSAGES     0u
#define VQ_PORT_CNT_FRAMES       1u
#define VQ_PORT_CNT_NOT_IP_UDP   2u
#define VQ_PORT_CNT_FILTERED     3u
#define VQ_PORT_CNT_FRAGMENT     4u
#define VQ_PORT_CNT_OVERSIZE     5u
#define VQ_PORT_CNT_IP_CHECKSUM  6u
#define VQ_PORT_CNT_RUNT         7u
#define VQ_PORT_CNT_NOT_READY    8u
#define VQ_PORT_CNT_DISABLED     9u
#define VQ_PORT_CNT_UDP_CHECKSUM 10u
#define VQ_PORT_CNT_FRAME_ERROR  11u
#define VQ_PORT_CNT_LENGTH       12u
#define VQ_PORT_CNT_PARTIAL      13u
#define VQ_PORT_CNT_FIFO_FULL    14u
#define VQ_PORT_CNT_PORT_RESET   15u
#define VQ_PORT_COUNTERS         16u

/* records on the DMA stream, beat 0 header */
#define VQ_REC_TYPE(beat0)   ((unsigned)((beat0) >> 56) & 0xFFu)
#define VQ_REC_LENGTH(beat0) ((unsigned)((beat0) >> 48) & 0xFFu)

#define VQ_REC_ALERT 0x01u
#define VQ_REC_PANE  0x02u
#define VQ_REC_HEAVY 0x03u

#define VQ_REC_ALERT_BEATS 12u
#define VQ_REC_PANE_BEATS  5u
#define VQ_REC_HEAVY_BEATS 4u

#define VQ_ALERT_MASK(beat0)        ((unsigned)((beat0) >> 40) & 0xFFu)
#define VQ_ALERT_PARTICIPANT(beat0) ((unsigned)((beat0) >> 16) & 0xFFFFu)
#define VQ_ALERT_SYMBOL(beat0)      ((unsigned)(beat0) & 0xFFFFu)
#define VQ_ALERT_SESSION(beat1)     ((unsigned)((beat1) >> 56) & 0xFFu)
#define VQ_ALERT_MSG_TYPE(beat1)    ((unsigned)((beat1) >> 52) & 0xFu)
#define VQ_HEAVY_SLOT(beat0)        ((unsigned)((beat0) >> 32) & 0xFFFFu)

/* alert beats 1 to 8; beat 3 is the message timestamp and beat 4 the
   detection time, both whole beats */
#define VQ_ALERT_SEQUENCE(beat1)      ((unsigned)(beat1))
#define VQ_ALERT_ORDER_ID(beat2)      ((unsigned)((beat2) >> 32))
#define VQ_ALERT_PANE(beat2)          ((unsigned)(beat2))
#define VQ_ALERT_TIMESTAMP_BEAT       3u
#define VQ_ALERT_DETECTION_BEAT       4u
#define VQ_ALERT_MESSAGES(beat5)      ((unsigned)((beat5) >> 32))
#define VQ_ALERT_ADDS(beat5)          ((unsigned)(beat5))
#define VQ_ALERT_CANCELS(beat6)       ((unsigned)((beat6) >> 32))
#define VQ_ALERT_EXECUTIONS(beat6)    ((unsigned)(beat6))
#define VQ_ALERT_FLEETING(beat7)      ((unsigned)((beat7) >> 32))
#define VQ_ALERT_AWAY(beat7)          ((unsigned)(beat7))
#define VQ_ALERT_PAIR_ESTIMATE(beat8) ((unsigned)((beat8) >> 32))

/* pane record; beat 1 is the stream time, a whole beat */
#define VQ_PANE_NUMBER(beat0)       ((unsigned)(beat0))
#define VQ_PANE_STREAM_TIME_BEAT    1u
#define VQ_PANE_WINDOW_EVENTS(beat2) ((unsigned)(beat2))
#define VQ_PANE_ACCEPTED(beat3)     ((unsigned)((beat3) >> 32))
#define VQ_PANE_REJECTED(beat3)     ((unsigned)(beat3))

/* heavy-hitter record */
#define VQ_HEAVY_PANE(beat0)  ((unsigned)(beat0))
#define VQ_HEAVY_KEY(beat1)   ((unsigned)(beat1))
#define VQ_HEAVY_COUNT(beat2) ((unsigned)(beat2))

/* alert beats 9 to 11, the episode that raised a pattern class, zero when
   the mask holds none; for spoof and layer, beat 11 is the time since the
   episode's last trade in ns, a whole beat */
#define VQ_ALERT_SINCE_TRADE_BEAT   11u
#define VQ_ALERT_TRADED(beat9)      ((unsigned)((beat9) >> 32))
#define VQ_ALERT_PULLED(beat9)      ((unsigned)(beat9))
#define VQ_ALERT_ORDERS(beat10)     ((unsigned)((beat10) >> 48) & 0xFFFFu)
#define VQ_ALERT_TRADE_SIDE(beat10) ((unsigned)((beat10) >> 40) & 0x1u)
#define VQ_ALERT_LEVELS(beat10)     ((unsigned)((beat10) >> 32) & 0x3Fu)
#define VQ_ALERT_LEVEL_MAP(beat10)  ((unsigned)(beat10))

/* momentum alert beats 9 to 11; beat 11 bits 31:0 are the time since the
   episode's start in ns */
#define VQ_ALERT_DRIVE_REF(beat9)    ((unsigned)((beat9) >> 32))
#define VQ_ALERT_EXIT_REF(beat9)     ((unsigned)(beat9))
#define VQ_ALERT_PEAK(beat10)        ((unsigned)((beat10) >> 32))
#define VQ_ALERT_EXIT_QTY(beat10)    ((unsigned)(beat10))
#define VQ_ALERT_DRIVES(beat11)      ((unsigned)((beat11) >> 48) & 0xFFFFu)
#define VQ_ALERT_DIRECTION(beat11)   ((unsigned)((beat11) >> 40) & 0x1u)
#define VQ_ALERT_SINCE_START(beat11) ((unsigned)(beat11))

/* throttle output: registers, software commands, entry read, counters and
   the commands on the throttle stream */
#define VQ_REG_THR_CTRL     0x194u
#define VQ_REG_THR_CLASS    0x198u
#define VQ_REG_THR_DURATION 0x19Cu
#define VQ_REG_THR_HOLD     0x1A0u
#define VQ_REG_THR_CAP1     0x1A4u
#define VQ_REG_THR_CAP2     0x1A8u
#define VQ_REG_THR_CAP3     0x1ACu

#define VQ_THR_CTRL_ENABLE     (1u << 0)
#define VQ_THR_CTRL_LEVEL_MASK  0x00000030u
#define VQ_THR_CTRL_LEVEL_SHIFT 4u
#define VQ_THR_CAP_MASK        0x00003FFFu

#define VQ_THR_CTRL_RESET     0x00000030u
#define VQ_THR_CLASS_RESET    0u
#define VQ_THR_DURATION_RESET 60000000u
#define VQ_THR_HOLD_RESET     1000000u
#define VQ_THR_CAP1_RESET     1000u
#define VQ_THR_CAP2_RESET     200u
#define VQ_THR_CAP3_RESET     50u

#define VQ_IRQ_THR_DEFERRED (1u << 7)

#define VQ_OP_THR_SET         5u
#define VQ_OP_THR_RELEASE_ALL 6u
#define VQ_OP_THR_REFRESH     7u
#define VQ_TABLE_THROTTLE     12u

/* throttle set: TBL_INDEX the participant, TBL_WDATA0 1:0 the level,
   TBL_WDATA1 the duration and TBL_WDATA2 the guard, both in us */
#define VQ_THR_SET_LEVEL_MASK    0x00000003u
#define VQ_THR_SET_DURATION_WORD 1u
#define VQ_THR_SET_GUARD_WORD    2u

/* throttle entry read: TBL_INDEX the participant; the end and the hold-off
   end are stream times in ns, each in two words, low word first */
#define VQ_THR_ENTRY_LEVEL(w0)      ((w0) & 0x3u)
#define VQ_THR_ENTRY_DEFERRED       (1u << 2)
#define VQ_THR_ENTRY_CLASSES(w0)    (((w0) >> 8) & 0xFFu)
#define VQ_THR_ENTRY_END_LO_WORD    2u
#define VQ_THR_ENTRY_END_HI_WORD    3u
#define VQ_THR_ENTRY_HOLD_LO_WORD   4u
#define VQ_THR_ENTRY_HOLD_HI_WORD   5u

#define VQ_EVENT_THR_RAISES   13u
#define VQ_EVENT_THR_RELEASES 14u
#define VQ_EVENT_THR_SOFTWARE 15u
#define VQ_EVENT_THR_DEFERRED 16u
#define VQ_EVENT_THR_TAKEN    17u

/* one command per beat; the classes use the VQ_CLASS_* bits */
#define VQ_THR_CODE_RELEASE_ALL 0u
#define VQ_THR_CODE_CAPS        1u
#define VQ_THR_CODE_RAISE       2u
#define VQ_THR_CODE_RELEASE     3u
#define VQ_THR_CODE_SET         4u
#define VQ_THR_CODE_RESEND      5u

#define VQ_THR_BEAT_CODE(beat)        ((unsigned)((beat) >> 60) & 0xFu)
#define VQ_THR_BEAT_LEVEL(beat)       ((unsigned)((beat) >> 56) & 0x3u)
#define VQ_THR_BEAT_CLASSES(beat)     ((unsigned)((beat) >> 48) & 0xFFu)
#define VQ_THR_BEAT_PARTICIPANT(beat) ((unsigned)((beat) >> 16) & 0xFFFFu)
#define VQ_THR_BEAT_SEQUENCE(beat)    ((unsigned)(beat) & 0xFFFFu)
#define VQ_THR_BEAT_CAP1(beat)        ((unsigned)((beat) >> 44) & 0x3FFFu)
#define VQ_THR_BEAT_CAP2(beat)        ((unsigned)((beat) >> 30) & 0x3FFFu)
#define VQ_THR_BEAT_CAP3(beat)        ((unsigned)((beat) >> 16) & 0x3FFFu)

#endif
