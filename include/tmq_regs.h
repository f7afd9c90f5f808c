/* Tamarack-MMQG register map */

#ifndef TMQ_REGS_H
#define TMQ_REGS_H

#define TMQ_ID_VALUE 0x544D5101u

/* Control and status registers */
#define TMQ_REG_ID           0x000u
#define TMQ_REG_CONTROL      0x004u
#define TMQ_REG_KILL         0x008u
#define TMQ_REG_STATUS       0x00Cu
#define TMQ_REG_GENERATION   0x010u
#define TMQ_REG_ERROR        0x014u
#define TMQ_REG_STAGE        0x018u
#define TMQ_REG_COMMIT       0x01Cu
#define TMQ_REG_POS_VALUE    0x020u
#define TMQ_REG_POS_LOAD     0x024u
#define TMQ_REG_POS_READ     0x028u
#define TMQ_REG_GLOBAL_DEPTH 0x030u
#define TMQ_REG_GLOBAL_RATE  0x034u

/* Staging window */
#define TMQ_REG_W_MODE        0x040u
#define TMQ_REG_W_SOURCE      0x044u
#define TMQ_REG_W_BAND_COUNT  0x048u
#define TMQ_REG_W_HALF_SPREAD 0x04Cu
#define TMQ_REG_W_SKEW        0x050u
#define TMQ_REG_W_WIDEN       0x054u
#define TMQ_REG_W_BASE_SIZE   0x058u
#define TMQ_REG_W_SOFT_LIMIT  0x05Cu
#define TMQ_REG_W_HARD_LIMIT  0x060u
#define TMQ_REG_W_LOT         0x064u
#define TMQ_REG_W_EDGE0       0x068u
#define TMQ_REG_W_EDGE1       0x06Cu
#define TMQ_REG_W_EDGE2       0x070u
#define TMQ_REG_W_TICK0       0x074u
#define TMQ_REG_W_TICK1       0x078u
#define TMQ_REG_W_TICK2       0x07Cu
#define TMQ_REG_W_TICK3       0x080u
#define TMQ_REG_W_COLLAR      0x084u
#define TMQ_REG_W_THRESHOLD   0x088u
#define TMQ_REG_W_TOKEN_DEPTH 0x08Cu
#define TMQ_REG_W_TOKEN_SHIFT 0x090u
#define TMQ_REG_W_EDGE(e)      (TMQ_REG_W_EDGE0 + 4u * (e))
#define TMQ_REG_W_TICK(b)      (TMQ_REG_W_TICK0 + 4u * (b))

/* Staging window field widths */
#define TMQ_W_MODE_MASK        0x7u
#define TMQ_W_SOURCE_MASK      0x3u
#define TMQ_W_BAND_COUNT_MASK  0x7u
#define TMQ_W_TOKEN_DEPTH_MASK 0xFFu
#define TMQ_W_TOKEN_SHIFT_MASK 0x1Fu

/* Mode and fair-value source codes */
#define TMQ_MODE_OFF         0u
#define TMQ_MODE_TWO_SIDED   1u
#define TMQ_MODE_BID_ONLY    2u
#define TMQ_MODE_ASK_ONLY    3u
#define TMQ_MODE_REDUCE_ONLY 4u
#define TMQ_SOURCE_MID       0u
#define TMQ_SOURCE_MICRO1    1u
#define TMQ_SOURCE_MICRO3    2u
#define TMQ_BANDS            4u

/* CONTROL */
#define TMQ_CONTROL_CLEAR_COUNTERS (1u << 0)

/* KILL */
#define TMQ_KILL_ENABLE (1u << 0)

/* STATUS */
#define TMQ_STATUS_READY_BIT         0u
#define TMQ_STATUS_BUSY_BIT          1u
#define TMQ_STATUS_GUARD_BIT         2u
#define TMQ_STATUS_KILL_BIT          3u
#define TMQ_STATUS_KILL_DRAINING_BIT 4u
#define TMQ_STATUS_POS_VALID_BIT     5u
#define TMQ_STATUS_READY         (1u << TMQ_STATUS_READY_BIT)
#define TMQ_STATUS_BUSY          (1u << TMQ_STATUS_BUSY_BIT)
#define TMQ_STATUS_GUARD         (1u << TMQ_STATUS_GUARD_BIT)
#define TMQ_STATUS_KILL          (1u << TMQ_STATUS_KILL_BIT)
#define TMQ_STATUS_KILL_DRAINING (1u << TMQ_STATUS_KILL_DRAINING_BIT)
#define TMQ_STATUS_POS_VALID     (1u << TMQ_STATUS_POS_VALID_BIT)

/* GENERATION */
#define TMQ_GENERATION_MASK 0xFFFFu

/* ERROR, write one to clear */
#define TMQ_ERROR_BUSY_BIT       0u
#define TMQ_ERROR_INVALID_BIT    1u
#define TMQ_ERROR_INSTRUMENT_BIT 2u
#define TMQ_ERROR_ADDRESS_BIT    3u
#define TMQ_ERROR_RULE_SHIFT     8u
#define TMQ_ERROR_BUSY       (1u << TMQ_ERROR_BUSY_BIT)
#define TMQ_ERROR_INVALID    (1u << TMQ_ERROR_INVALID_BIT)
#define TMQ_ERROR_INSTRUMENT (1u << TMQ_ERROR_INSTRUMENT_BIT)
#define TMQ_ERROR_ADDRESS    (1u << TMQ_ERROR_ADDRESS_BIT)
#define TMQ_ERROR_RULE_MASK  (0xFu << TMQ_ERROR_RULE_SHIFT)
#define TMQ_ERROR_RULE(v)    (((v) & TMQ_ERROR_RULE_MASK) >> TMQ_ERROR_RULE_SHIFT)

/* Validation rule codes */
#define TMQ_RULE_NONE       0u
#define TMQ_RULE_BAND_COUNT 1u
#define TMQ_RULE_TICK       2u
#define TMQ_RULE_LOT        3u
#define TMQ_RULE_EDGE_ORDER 4u
#define TMQ_RULE_EDGE_GRID  5u
#define TMQ_RULE_LIMITS     6u
#define TMQ_RULE_HARD_LIMIT 7u
#define TMQ_RULE_MODE       8u
#define TMQ_RULE_SOURCE     9u

/* Commands */
#define TMQ_INSTRUMENT_MASK 0x3FFu
#define TMQ_INSTRUMENTS     1024u

/* Global bucket */
#define TMQ_GLOBAL_DEPTH_MASK 0xFFFFu
#define TMQ_GLOBAL_RATE_MASK  0x1FFu

/* Counters, one 32-bit word each */
#define TMQ_REG_COUNTER_BASE 0x100u
#define TMQ_REG_COUNTER(i)   (TMQ_REG_COUNTER_BASE + 4u * (i))

#define TMQ_COUNTER_ACCEPTED       0u
#define TMQ_COUNTER_GAP            1u
#define TMQ_COUNTER_OUT_STALE      2u
#define TMQ_COUNTER_OUT_NO_FAIR    3u
#define TMQ_COUNTER_OUT_QUOTED     4u
#define TMQ_COUNTER_OUT_IN_FLIGHT  5u
#define TMQ_COUNTER_OUT_UNCHANGED  6u
#define TMQ_COUNTER_OUT_THROTTLED  7u
#define TMQ_COUNTER_OUT_POSITION   8u
#define TMQ_COUNTER_OUT_KILLED     9u
#define TMQ_COUNTER_OUT_MODE_OFF   10u
#define TMQ_COUNTER_REPLAYS        11u
#define TMQ_COUNTER_DROPPED        12u
#define TMQ_COUNTER_REJECTED       13u
#define TMQ_COUNTER_RELEASED       14u
#define TMQ_COUNTER_BAD_ACK        15u
#define TMQ_COUNTER_REQUESTS       16u
#define TMQ_COUNTER_ACKS           17u
#define TMQ_COUNTER_FILLS          18u
#define TMQ_COUNTER_OWED           19u
#define TMQ_COUNTER_REPLAY_DROPPED 20u
#define TMQ_COUNTER_STARVED        21u
#define TMQ_COUNTERS               22u

#endif
