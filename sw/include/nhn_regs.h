#ifndef NHN_REGS_H
#define NHN_REGS_H

/* Nenagh-HN register map. Offsets are from the block's APB base, registers are 32 bits. */

#define NHN_BUILD_ID 0x000u
#define NHN_BUILD_ID_BUILD_SHIFT 0u
#define NHN_BUILD_ID_AGENTS_SHIFT 8u
#define NHN_BUILD_ID_TRACKERS_SHIFT 16u
#define NHN_BUILD_ID_DATA_BUFFERS_SHIFT 24u
#define NHN_BUILD_ID_FIELD_MASK 0xFFu

#define NHN_SF_GEOMETRY 0x004u
#define NHN_SF_GEOMETRY_SETS_MASK 0xFFFFu
#define NHN_SF_GEOMETRY_WAYS_SHIFT 16u
#define NHN_SF_GEOMETRY_WAYS_MASK 0xFFu
#define NHN_SF_GEOMETRY_PAIR_VECTOR (1u << 24)

#define NHN_HOME_STATUS 0x008u
#define NHN_HOME_STATUS_INIT_DONE (1u << 0)
#define NHN_HOME_STATUS_SWEEP (1u << 1)

/* one bit per caching agent */
#define NHN_CONNECT_CTRL 0x010u
#define NHN_CONNECT_STATUS 0x014u
#define NHN_CONNECT_BUSY 0x018u

/* one byte per class, class c in bits 8c+7 to 8c */
#define NHN_CLASS_RESERVE 0x020u
#define NHN_AGING_THRESHOLD 0x024u
#define NHN_CLASS_FIELD_SHIFT(c) (8u * (c))
#define NHN_CLASS_FIELD_MASK 0xFFu

#define NHN_ERR_STATUS 0x030u
#define NHN_ERR_STATUS_VALID (1u << 0)
#define NHN_ERR_STATUS_MULTIPLE (1u << 1)
#define NHN_ERR_STATUS_KIND_SHIFT 4u
#define NHN_ERR_STATUS_KIND_MASK 0xFu
#define NHN_ERR_STATUS_SOURCE_SHIFT 8u
#define NHN_ERR_STATUS_SOURCE_MASK 0x1Fu

#define NHN_ERR_ADDR_LO 0x034u
#define NHN_ERR_ADDR_HI 0x038u
#define NHN_ERR_ADDR_HI_MASK 0xFFFu

#define NHN_ERR_COUNT 0x03Cu
#define NHN_ERR_COUNT_MASK 0xFFFFu

#define NHN_IRQ_ENABLE 0x040u
#define NHN_IRQ_STATUS 0x044u
#define NHN_IRQ_ERROR (1u << 0)

/* ERR_STATUS kind */
#define NHN_ERR_NO_CREDIT 1u
#define NHN_ERR_BAD_OPCODE 2u
#define NHN_ERR_MISALIGNED 3u
#define NHN_ERR_SECOND_REQ 4u
#define NHN_ERR_IDLE_TRK 5u
#define NHN_ERR_NOT_SNOOPED 6u
#define NHN_ERR_BAD_ACK 7u
#define NHN_ERR_DISCONNECTED 8u
#define NHN_ERR_MEM_WRITE 9u
#define NHN_ERR_MEM_READ 10u

#endif
