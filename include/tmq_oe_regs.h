/* Tamarack-MMQG order-entry engine register map */

#ifndef TMQ_OE_REGS_H
#define TMQ_OE_REGS_H

/* Registers */
#define TMQ_OE_REG_CONTROL          0x000u
#define TMQ_OE_REG_STATUS           0x004u
#define TMQ_OE_REG_IRQ_STATUS       0x008u
#define TMQ_OE_REG_IRQ_ENABLE       0x00Cu
#define TMQ_OE_REG_MAC_LO           0x010u
#define TMQ_OE_REG_MAC_HI           0x014u
#define TMQ_OE_REG_IP               0x018u
#define TMQ_OE_REG_TTL              0x01Cu
#define TMQ_OE_REG_TICK_DIVIDER     0x020u
#define TMQ_OE_REG_RTO_INITIAL      0x024u
#define TMQ_OE_REG_RTO_MAX          0x028u
#define TMQ_OE_REG_RETRY_LIMIT      0x02Cu
#define TMQ_OE_REG_DELAYED_ACK      0x030u
#define TMQ_OE_REG_PERSIST          0x034u
#define TMQ_OE_REG_HEARTBEAT_IDLE   0x038u
#define TMQ_OE_REG_TIME_WAIT        0x03Cu
#define TMQ_OE_REG_INSTR_INDEX      0x040u
#define TMQ_OE_REG_INSTR_FLAGS      0x044u
#define TMQ_OE_REG_INSTR_SECURITY   0x048u
#define TMQ_OE_REG_INSTR_WRITE      0x04Cu
#define TMQ_OE_REG_SIZE             0x050u
#define TMQ_OE_REG_UNMATCHED_INFO   0x060u
#define TMQ_OE_REG_UNMATCHED_TOKEN  0x064u
#define TMQ_OE_REG_SW_TX_BUFFER     0x080u
#define TMQ_OE_REG_SW_SEND          0x0C0u
#define TMQ_OE_REG_SW_RX_STATUS     0x0D0u
#define TMQ_OE_REG_SW_RX_DATA       0x0D4u

/* CONTROL */
#define TMQ_OE_CONTROL_VERDICT_ENABLE_BIT     0u
#define TMQ_OE_CONTROL_SPECULATION_ENABLE_BIT 1u
#define TMQ_OE_CONTROL_CLEAR_COUNTERS_BIT     2u
#define TMQ_OE_CONTROL_VERDICT_ENABLE     (1u << TMQ_OE_CONTROL_VERDICT_ENABLE_BIT)
#define TMQ_OE_CONTROL_SPECULATION_ENABLE (1u << TMQ_OE_CONTROL_SPECULATION_ENABLE_BIT)
#define TMQ_OE_CONTROL_CLEAR_COUNTERS     (1u << TMQ_OE_CONTROL_CLEAR_COUNTERS_BIT)

/* STATUS */
#define TMQ_OE_STATUS_INIT_DONE_BIT    0u
#define TMQ_OE_STATUS_SW_RX_VALID_BIT  1u
#define TMQ_OE_STATUS_SW_SEND_BUSY_BIT 2u
#define TMQ_OE_STATUS_VERDICT_WAIT_BIT 3u
#define TMQ_OE_STATUS_INIT_DONE    (1u << TMQ_OE_STATUS_INIT_DONE_BIT)
#define TMQ_OE_STATUS_SW_RX_VALID  (1u << TMQ_OE_STATUS_SW_RX_VALID_BIT)
#define TMQ_OE_STATUS_SW_SEND_BUSY (1u << TMQ_OE_STATUS_SW_SEND_BUSY_BIT)
#define TMQ_OE_STATUS_VERDICT_WAIT (1u << TMQ_OE_STATUS_VERDICT_WAIT_BIT)

/* IRQ_STATUS and IRQ_ENABLE; SW_RX is a level, the others are cleared by writing 1 */
#define TMQ_OE_IRQ_SESSION_BIT          0u
#define TMQ_OE_IRQ_SW_RX_BIT            4u
#define TMQ_OE_IRQ_UNMATCHED_BIT        5u
#define TMQ_OE_IRQ_VERDICT_MISMATCH_BIT 6u
#define TMQ_OE_IRQ_PROTOCOL_ERROR_BIT   7u
#define TMQ_OE_IRQ_SESSION(s)        (1u << (TMQ_OE_IRQ_SESSION_BIT + (s)))
#define TMQ_OE_IRQ_SW_RX            (1u << TMQ_OE_IRQ_SW_RX_BIT)
#define TMQ_OE_IRQ_UNMATCHED        (1u << TMQ_OE_IRQ_UNMATCHED_BIT)
#define TMQ_OE_IRQ_VERDICT_MISMATCH (1u << TMQ_OE_IRQ_VERDICT_MISMATCH_BIT)
#define TMQ_OE_IRQ_PROTOCOL_ERROR   (1u << TMQ_OE_IRQ_PROTOCOL_ERROR_BIT)
#define TMQ_OE_IRQ_MASK             0xFFu

/* Field masks of the global settings */
#define TMQ_OE_MAC_HI_MASK 0xFFFFu
#define TMQ_OE_TTL_MASK    0xFFu
#define TMQ_OE_TICK_MASK   0xFFFFu
#define TMQ_OE_RETRY_MASK  0xFFu

/* INSTR_INDEX and INSTR_FLAGS */
#define TMQ_OE_INSTRUMENT_MASK           0x3FFu
#define TMQ_OE_INSTR_ENABLED_BIT         0u
#define TMQ_OE_INSTR_ENABLED             (1u << TMQ_OE_INSTR_ENABLED_BIT)
#define TMQ_OE_INSTR_SESSION_SHIFT       4u
#define TMQ_OE_INSTR_SESSION_MASK        0x3u
#define TMQ_OE_INSTR_SESSION(s) \
  (((s) & TMQ_OE_INSTR_SESSION_MASK) << TMQ_OE_INSTR_SESSION_SHIFT)

/* SIZE */
#define TMQ_OE_SIZE_INSTRUMENTS(v) ((v) & 0xFFFFu)
#define TMQ_OE_SIZE_SESSIONS(v)    (((v) >> 16) & 0xFFu)

/* UNMATCHED_INFO */
#define TMQ_OE_UNMATCHED_TYPE(v)    ((v) & 0xFFu)
#define TMQ_OE_UNMATCHED_SESSION(v) (((v) >> 8) & 0x3u)

/* Software message buffer, 16 words in stream order, byte 0 in bits 7:0 of word 0 */
#define TMQ_OE_SW_BUFFER_WORDS 16u
#define TMQ_OE_SW_BUFFER_BYTES 64u
#define TMQ_OE_REG_SW_TX_WORD(k) (TMQ_OE_REG_SW_TX_BUFFER + 4u * (k))

/* SW_SEND: length a multiple of 8 from 8 to 64 */
#define TMQ_OE_SW_SEND_SESSION_SHIFT 0u
#define TMQ_OE_SW_SEND_LENGTH_SHIFT  8u
#define TMQ_OE_SW_SEND(session, length) \
  ((((session) & 0x3u) << TMQ_OE_SW_SEND_SESSION_SHIFT) | \
   (((length) & 0x7Fu) << TMQ_OE_SW_SEND_LENGTH_SHIFT))

/* SW_RX_STATUS; read SW_RX_DATA length / 4 times to take the message */
#define TMQ_OE_SW_RX_VALID_BIT 0u
#define TMQ_OE_SW_RX_VALID     (1u << TMQ_OE_SW_RX_VALID_BIT)
#define TMQ_OE_SW_RX_SESSION(v) (((v) >> 8) & 0x3u)
#define TMQ_OE_SW_RX_LENGTH(v)  (((v) >> 16) & 0x7Fu)

/* Counters, one 32-bit word each */
#define TMQ_OE_REG_COUNTER_BASE 0x200u
#define TMQ_OE_REG_COUNTER(i)   (TMQ_OE_REG_COUNTER_BASE + 4u * (i))

#define TMQ_OE_COUNTER_TX_FRAMES        0u
#define TMQ_OE_COUNTER_TX_BYTES         1u
#define TMQ_OE_COUNTER_RX_FRAMES        2u
#define TMQ_OE_COUNTER_RX_BYTES         3u
#define TMQ_OE_COUNTER_RETRANSMITTED    4u
#define TMQ_OE_COUNTER_DUPLICATE_ACKS   5u
#define TMQ_OE_COUNTER_SPEC_COMMITTED   6u
#define TMQ_OE_COUNTER_SPEC_REJECTED    7u
#define TMQ_OE_COUNTER_SPEC_LATE        8u
#define TMQ_OE_COUNTER_VERDICT_MISMATCH 9u
#define TMQ_OE_COUNTER_REJECTS          10u
#define TMQ_OE_COUNTER_REJECT(reason)   (TMQ_OE_COUNTER_REJECTS + (reason) - TMQ_OE_REASON_FIRST)
#define TMQ_OE_COUNTER_UNMATCHED        16u
#define TMQ_OE_COUNTER_EXCHANGE_CANCELS 17u
#define TMQ_OE_COUNTER_HEARTBEATS_IN    18u
#define TMQ_OE_COUNTER_HEARTBEATS_OUT   19u
#define TMQ_OE_COUNTER_SW_IN            20u
#define TMQ_OE_COUNTER_SW_OUT           21u
#define TMQ_OE_COUNTER_PROTOCOL_ERRORS  22u
#define TMQ_OE_COUNTER_RST_SENT         23u
#define TMQ_OE_COUNTER_DROPS            24u
#define TMQ_OE_COUNTER_DROP(reason)     (TMQ_OE_COUNTER_DROPS + (reason))
#define TMQ_OE_COUNTERS                 33u

/* Receive drop reasons */
#define TMQ_OE_DROP_NOT_IPV4     0u
#define TMQ_OE_DROP_IP_HEADER    1u
#define TMQ_OE_DROP_NOT_TCP      2u
#define TMQ_OE_DROP_ADDRESS      3u
#define TMQ_OE_DROP_IP_CHECKSUM  4u
#define TMQ_OE_DROP_TCP_CHECKSUM 5u
#define TMQ_OE_DROP_NO_SESSION   6u
#define TMQ_OE_DROP_MAC_ERROR    7u
#define TMQ_OE_DROP_LENGTH       8u

/* Reject reasons, in bits 7:0 of a reject ack */
#define TMQ_OE_REASON_MALFORMED    33u
#define TMQ_OE_REASON_IN_FLIGHT    34u
#define TMQ_OE_REASON_LIVE         35u
#define TMQ_OE_REASON_DISABLED     36u
#define TMQ_OE_REASON_SESSION_DOWN 37u
#define TMQ_OE_REASON_SESSION_LOST 38u
#define TMQ_OE_REASON_FIRST        33u
#define TMQ_OE_REASON_EXCHANGE     0x80u

/* Session blocks */
#define TMQ_OE_REG_SESSIONS       0x400u
#define TMQ_OE_SESSION_STRIDE     0x80u
#define TMQ_OE_MAX_SESSIONS       4u
#define TMQ_OE_REG_SESSION(s, reg) (TMQ_OE_REG_SESSIONS + TMQ_OE_SESSION_STRIDE * (s) + (reg))

#define TMQ_OE_SESSION_PEER_MAC_LO     0x00u
#define TMQ_OE_SESSION_PEER_MAC_HI     0x04u
#define TMQ_OE_SESSION_PEER_IP         0x08u
#define TMQ_OE_SESSION_PORTS           0x0Cu
#define TMQ_OE_SESSION_ISS             0x10u
#define TMQ_OE_SESSION_MSS             0x14u
#define TMQ_OE_SESSION_COMMAND         0x18u
#define TMQ_OE_SESSION_STATE           0x1Cu
#define TMQ_OE_SESSION_SND_UNA         0x20u
#define TMQ_OE_SESSION_SND_NXT         0x24u
#define TMQ_OE_SESSION_SND_MAX         0x28u
#define TMQ_OE_SESSION_RCV_NXT         0x2Cu
#define TMQ_OE_SESSION_PEER_WINDOW     0x30u
#define TMQ_OE_SESSION_RETRANSMISSIONS 0x34u

/* PORTS */
#define TMQ_OE_PORTS(local, peer) (((local) & 0xFFFFu) | (((peer) & 0xFFFFu) << 16))

/* COMMAND */
#define TMQ_OE_COMMAND_CONNECT    1u
#define TMQ_OE_COMMAND_CLOSE      2u
#define TMQ_OE_COMMAND_ABORT      3u
#define TMQ_OE_COMMAND_ORDERS_ON  4u
#define TMQ_OE_COMMAND_ORDERS_OFF 5u

/* STATE */
#define TMQ_OE_STATE_TCP(v)       ((v) & 0xFu)
#define TMQ_OE_STATE_ORDERS_ON_BIT 4u
#define TMQ_OE_STATE_SWEEP_BIT     5u
#define TMQ_OE_STATE_ORDERS_ON     (1u << TMQ_OE_STATE_ORDERS_ON_BIT)
#define TMQ_OE_STATE_SWEEP         (1u << TMQ_OE_STATE_SWEEP_BIT)
#define TMQ_OE_STATE_ERROR(v)      (((v) >> 8) & 0xFu)

/* TCP states */
#define TMQ_OE_TCP_CLOSED      0u
#define TMQ_OE_TCP_SYN_SENT    1u
#define TMQ_OE_TCP_ESTABLISHED 2u
#define TMQ_OE_TCP_FIN_WAIT_1  3u
#define TMQ_OE_TCP_FIN_WAIT_2  4u
#define TMQ_OE_TCP_CLOSING     5u
#define TMQ_OE_TCP_TIME_WAIT   6u
#define TMQ_OE_TCP_CLOSE_WAIT  7u
#define TMQ_OE_TCP_LAST_ACK    8u

/* Last error of a session */
#define TMQ_OE_ERROR_NONE        0u
#define TMQ_OE_ERROR_RESET       1u
#define TMQ_OE_ERROR_RETRIES     2u
#define TMQ_OE_ERROR_SYN_RETRIES 3u
#define TMQ_OE_ERROR_PROTOCOL    4u
#define TMQ_OE_ERROR_ABORTED     5u

#endif
