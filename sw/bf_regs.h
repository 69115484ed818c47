#ifndef BF_REGS_H
#define BF_REGS_H

#include <stdint.h>

/* register addresses, byte offsets on the axi4-lite port */
#define BF_REG_ID 0x0000u
#define BF_REG_BUILD 0x0004u
#define BF_REG_CARD 0x0008u
#define BF_REG_STATUS 0x000Cu
#define BF_REG_CQ_WINDOW 0x0020u
#define BF_REG_CQ_FREE 0x0024u
#define BF_REG_BATCH_STATUS 0x0030u
#define BF_REG_BATCH_RECORDS 0x0034u
#define BF_REG_BATCH_CYCLES 0x0038u
#define BF_REG_POOL_FREE1 0x0040u
#define BF_REG_POOL_FREE2 0x0044u
#define BF_REG_POOL_FREE3 0x0048u
#define BF_REG_POOL_FREE4 0x004Cu
#define BF_REG_POOL_FREE5 0x0050u
#define BF_REG_POOL_FREE(level) (BF_REG_POOL_FREE1 + 4u * ((level) - 1u))
#define BF_REG_CORR_COUNT 0x0060u
#define BF_REG_CORR_WHERE 0x0064u
#define BF_REG_UNCORR_COUNT 0x0068u
#define BF_REG_UNCORR_WHERE 0x006Cu
#define BF_REG_CRC_COUNT 0x0070u
#define BF_REG_RETX_COUNT 0x0074u
#define BF_REG_SCRUB 0x0078u
#define BF_REG_SCRUB_PASSES 0x007Cu
#define BF_REG_IRQ_STATUS 0x0080u
#define BF_REG_IRQ_ENABLE 0x0084u
#define BF_REG_HOST_COUNT_A 0x0090u
#define BF_REG_HOST_COUNT_B 0x0094u
#define BF_REG_ACL_ENTRIES0 0x00A0u
#define BF_REG_ACL_ENTRIES(tuple) (BF_REG_ACL_ENTRIES0 + 4u * ((tuple) >> 1))
#define BF_REG_COORD_BATCH 0x0100u
#define BF_REG_COORD_MASK 0x0104u
#define BF_REG_COORD_TIMEOUT 0x0108u
#define BF_REG_COORD_LEAD_LO 0x010Cu
#define BF_REG_COORD_LEAD_HI 0x0110u
#define BF_REG_COORD_START 0x0114u
#define BF_REG_COORD_STATUS 0x0118u
#define BF_REG_COORD_VOTES 0x011Cu
#define BF_REG_LINK_TIMEOUT 0x0120u
#define BF_REG_COORD_ACK_WAIT 0x0124u
#define BF_REG_COORD_UNACKED 0x0128u
#define BF_REG_COORD_SILENT 0x012Cu
#define BF_REG_PART_STATUS 0x0140u
#define BF_REG_PART_TIME_LO 0x0144u
#define BF_REG_PART_TIME_HI 0x0148u

/* axi4-lite responses */
#define BF_RESP_OKAY 0u
#define BF_RESP_SLVERR 2u

/* identity and build options */
#define BF_ID_VALUE 0x42464942u
#define BF_BUILD_IPV6 (1u << 0)
#define BF_BUILD_ACL (1u << 1)
#define BF_BUILD_COORD (1u << 2)
#define BF_BUILD_REDUCED (1u << 3)
/* the host tables come with IPv6, so bits 0 and 4 are set or clear together */
#define BF_BUILD_HOST (1u << 4)

#define BF_CARD_MASK 0xFu

#define BF_STATUS_INIT_DONE (1u << 0)
#define BF_STATUS_EPOCH (1u << 1)

#define BF_SCRUB_ENABLE (1u << 0)

/* change queue size; read BF_REG_CQ_FREE for the room left */
#define BF_CQ_WORDS 4096u
#define BF_CQ_WORDS_REDUCED 512u

/* pool reserve per level (1 to 5), counted in POOL_FREEn, and the delete batch it guarantees */
#define BF_POOL_RESERVE(level) ((level) == 1u ? 64u : 256u)
#define BF_POOL_RESERVE_REDUCED(level) ((level) <= 2u ? 4u : (level) == 3u ? 8u : 16u)
#define BF_POOL_GUARANTEED_DELETES 64u
#define BF_POOL_GUARANTEED_DELETES_REDUCED 4u

/* batch status */
#define BF_BATCH_STATE_SHIFT 0
#define BF_BATCH_STATE_MASK 0x7u
#define BF_BATCH_REASON_SHIFT 4
#define BF_BATCH_REASON_MASK 0xFu
#define BF_BATCH_NUMBER_SHIFT 16
#define BF_BATCH_NUMBER_MASK 0xFFFFu
#define BF_BATCH_STATE(value) (((value) >> BF_BATCH_STATE_SHIFT) & BF_BATCH_STATE_MASK)
#define BF_BATCH_REASON(value) (((value) >> BF_BATCH_REASON_SHIFT) & BF_BATCH_REASON_MASK)
#define BF_BATCH_NUMBER(value) (((value) >> BF_BATCH_NUMBER_SHIFT) & BF_BATCH_NUMBER_MASK)

enum bf_batch_state {
  BF_BATCH_IDLE = 0,
  BF_BATCH_BUILDING = 1,
  BF_BATCH_PREPARED = 2,
  BF_BATCH_FAILED = 3,
  BF_BATCH_DISCARDING = 4,
  BF_BATCH_REPLAY = 5
};

enum bf_fail_reason {
  BF_FAIL_NONE = 0,
  BF_FAIL_POOL = 1,
  BF_FAIL_HEIGHT = 2,
  BF_FAIL_MALFORMED = 3,
  BF_FAIL_COUNT = 4,
  BF_FAIL_LOG = 5,
  BF_FAIL_UNCORRECTABLE = 6,
  BF_FAIL_CUCKOO = 7,
  BF_FAIL_HOST_B_FULL = 8
};

/* last error location in CORR_WHERE and UNCORR_WHERE */
#define BF_WHERE_TABLE_SHIFT 28
#define BF_WHERE_TABLE_MASK 0xFu
#define BF_WHERE_ADDR_MASK 0x0FFFFFFFu
#define BF_WHERE_TABLE(value) (((value) >> BF_WHERE_TABLE_SHIFT) & BF_WHERE_TABLE_MASK)
#define BF_WHERE_ADDR(value) ((value) & BF_WHERE_ADDR_MASK)

/* table codes 0 to 5 are the node banks of that level, 0 being the root slots */
#define BF_TABLE_NODE(level) (level)
#define BF_TABLE_GROUP 6u
#define BF_TABLE_NEXT_HOP 7u
#define BF_TABLE_HOST_A 8u
#define BF_TABLE_HOST_B 9u

/* a host row's address is its bucket, with this bit for way 1 */
#define BF_WHERE_HOST_WAY (1u << 16)
#define BF_WHERE_HOST_BUCKET_MASK 0xFFFFu

/* host routes: at most this many /65 to /127 routes per VRF and /64 */
#define BF_HOST_B_LIMIT 8u
#define BF_HOST_COUNT_MASK 0xFFFFu
#define BF_TABLE_ACL 10u

/* acl entry counts, two tuples a register */
#define BF_ACL_ENTRIES(value, tuple) ((((value) >> (16u * ((tuple) & 1u))) & 0xFFFFu))

/* acl bucket row address in CORR_WHERE and UNCORR_WHERE */
#define BF_ACL_WHERE_TUPLE(value) (((value) >> 9) & 0xFu)
#define BF_ACL_WHERE_WAY(value) (((value) >> 8) & 1u)
#define BF_ACL_WHERE_BUCKET(value) ((value) & 0xFFu)

/* coordinator */
#define BF_COORD_START_GO 1u
#define BF_COORD_VOTES_YES(value) ((value) & 0xFFFFu)
#define BF_COORD_VOTES_NACK(value) (((value) >> 16) & 0xFFFFu)
#define BF_COORD_STATUS_TIMED_OUT (1u << 7)
#define BF_COORD_STATUS_ACK_TIMED_OUT (1u << 8)
#define BF_COORD_STATUS_RECOVERY_WAIT (1u << 9)
#define BF_COORD_UNACKED_MASK 0xFFFFu
#define BF_COORD_SILENT_MASK 0xFFFFu

/* participant */
#define BF_PART_STATUS_DECISION(value) ((value) & 3u)
#define BF_PART_STATUS_ARMED (1u << 2)
#define BF_PART_STATUS_OPEN (1u << 3)
#define BF_PART_STATUS_VOTE(value) (((value) >> 4) & 3u)
#define BF_PART_STATUS_ABORT_HELD (1u << 6)
#define BF_PART_STATUS_OUT_OF_SYNC (1u << 7)
#define BF_PART_STATUS_BATCH(value) (((value) >> 16) & 0xFFFFu)
#define BF_DECISION_NONE 0u
#define BF_DECISION_COMMIT 1u
#define BF_DECISION_ABORT 2u
#define BF_DECISION_LOST 3u

/* interrupt bits of IRQ_STATUS and IRQ_ENABLE */
#define BF_IRQ_PREPARED (1u << 0)
#define BF_IRQ_FAILED (1u << 1)
#define BF_IRQ_COMMIT (1u << 2)
#define BF_IRQ_ABORT (1u << 3)
#define BF_IRQ_LATE (1u << 4)
#define BF_IRQ_VOTE_TIMEOUT (1u << 5)
#define BF_IRQ_UNCORRECTABLE (1u << 6)
#define BF_IRQ_PROTOCOL (1u << 7)
#define BF_IRQ_ACK_TIMEOUT (1u << 8)
#define BF_IRQ_RECOVERY_WAIT (1u << 9)
#define BF_IRQ_OUT_OF_SYNC (1u << 10)
#define BF_IRQ_ALL 0x7FFu

/* change record head word */
#define BF_HEAD_BODY_MASK 0x3FFFFFu
#define BF_HEAD_WORDS_SHIFT 22
#define BF_HEAD_WORDS_MASK 0x3Fu
#define BF_HEAD_KIND_SHIFT 28
#define BF_HEAD_KIND_MASK 0xFu
#define BF_HEAD(kind, words, body)                                                            \
  ((((uint32_t)(kind) & BF_HEAD_KIND_MASK) << BF_HEAD_KIND_SHIFT) |                           \
   (((uint32_t)(words) & BF_HEAD_WORDS_MASK) << BF_HEAD_WORDS_SHIFT) | ((uint32_t)(body) & BF_HEAD_BODY_MASK))

enum bf_record_kind {
  BF_REC_ROUTE_ADD = 0x1,
  BF_REC_ROUTE_DEL = 0x2,
  BF_REC_NH_SET = 0x3,
  BF_REC_GROUP_SET = 0x4,
  BF_REC_ACL_ADD = 0x5,
  BF_REC_ACL_DEL = 0x6,
  BF_REC_RANGE_SET = 0x7,
  BF_REC_TUPLE_SET = 0x8,
  BF_REC_DEFAULT_SET = 0x9,
  BF_REC_BATCH_END = 0xF
};

/* words in a record, head included */
#define BF_ROUTE_WORDS 6u
#define BF_NH_SET_WORDS 2u
#define BF_GROUP_SET_WORDS 33u
#define BF_BATCH_END_WORDS 2u

/* route add and delete, head body */
#define BF_ROUTE_VRF_MASK 0xFFFu
#define BF_ROUTE_LENGTH_SHIFT 13
#define BF_ROUTE_LENGTH_MASK 0xFFu
#define BF_ROUTE_FAMILY_SHIFT 21
#define BF_ROUTE_BODY(vrf, length, family)                                                    \
  (((uint32_t)(vrf) & BF_ROUTE_VRF_MASK) | (((uint32_t)(length) & BF_ROUTE_LENGTH_MASK) << BF_ROUTE_LENGTH_SHIFT) | \
   (((uint32_t)(family) & 1u) << BF_ROUTE_FAMILY_SHIFT))
#define BF_FAMILY_IPV4 0u
#define BF_FAMILY_IPV6 1u

/* route word, the last word of a route record */
#define BF_RWORD_INDEX_MASK 0xFFFFu
#define BF_RWORD_ECMP (1u << 16)
#define BF_RWORD_LENGTH_SHIFT 24
#define BF_RWORD_LENGTH_MASK 0x7Fu
#define BF_RWORD_VALID (1u << 31)
#define BF_RWORD(valid, length, ecmp, index)                                                  \
  (((valid) ? BF_RWORD_VALID : 0u) | (((uint32_t)(length) & BF_RWORD_LENGTH_MASK) << BF_RWORD_LENGTH_SHIFT) | \
   ((ecmp) ? BF_RWORD_ECMP : 0u) | ((uint32_t)(index) & BF_RWORD_INDEX_MASK))

/* next-hop set and group set, head body */
#define BF_NH_INDEX_MASK 0xFFFFu
#define BF_GROUP_INDEX_MASK 0xFFFu
#define BF_GROUP_SIZE_SHIFT 12
#define BF_GROUP_SIZE_MASK 0x7Fu
#define BF_GROUP_BODY(group, size)                                                            \
  (((uint32_t)(group) & BF_GROUP_INDEX_MASK) | (((uint32_t)(size) & BF_GROUP_SIZE_MASK) << BF_GROUP_SIZE_SHIFT))
#define BF_GROUP_MEMBERS 64u
#define BF_GROUP_PAIR(even, odd) (((uint32_t)(even) & 0xFFFFu) | (((uint32_t)(odd) & 0xFFFFu) << 16))

/* acl records */
#define BF_ACL_ADD_WORDS 12u
#define BF_ACL_DEL_WORDS 11u
#define BF_RANGE_SET_WORDS 2u
#define BF_TUPLE_SET_WORDS 4u
#define BF_DEFAULT_SET_WORDS 2u
#define BF_ACL_TUPLES 16u
#define BF_ACL_RANGES 32u

enum bf_acl_action { BF_ACL_PERMIT = 0, BF_ACL_DENY = 1, BF_ACL_REDIRECT = 2 };

enum bf_acl_port_mode { BF_PORT_ANY = 0, BF_PORT_EXACT = 1, BF_PORT_RANGE = 2 };

/* acl add head body; delete uses the tuple field only, default set the action and ecmp fields */
#define BF_ACL_TUPLE_MASK 0xFu
#define BF_ACL_ACTION_SHIFT 4
#define BF_ACL_ECMP (1u << 6)
#define BF_ACL_PRIORITY_SHIFT 7
#define BF_ACL_PRIORITY_MASK 0x3FFFu
#define BF_ACL_BODY(tuple, action, ecmp, priority)                                            \
  (((uint32_t)(tuple) & BF_ACL_TUPLE_MASK) | (((uint32_t)(action) & 3u) << BF_ACL_ACTION_SHIFT) | \
   ((ecmp) ? BF_ACL_ECMP : 0u) | (((uint32_t)(priority) & BF_ACL_PRIORITY_MASK) << BF_ACL_PRIORITY_SHIFT))

/* acl key words 1 and 2, then the source and destination addresses, four words each */
#define BF_ACL_PORTS(src, dst) (((uint32_t)(src) & 0xFFFFu) | (((uint32_t)(dst) & 0xFFFFu) << 16))
#define BF_ACL_VRF_PROTOCOL(vrf, protocol) (((uint32_t)(vrf) & 0xFFFu) | (((uint32_t)(protocol) & 0xFFu) << 16))

/* acl add word 11 and default set word 1 */
#define BF_ACL_COUNT_MASK 0x3FFFu
#define BF_ACL_RESULT(index, count) (((uint32_t)(index) & 0xFFFFu) | (((uint32_t)(count) & BF_ACL_COUNT_MASK) << 16))

/* range set head body and word 1 */
#define BF_RANGE_BODY(range, destination) (((uint32_t)(range) & 0x1Fu) | ((destination) ? (1u << 5) : 0u))
#define BF_RANGE_WORD(low, high) (((uint32_t)(low) & 0xFFFFu) | (((uint32_t)(high) & 0xFFFFu) << 16))

/* tuple set word 1; words 2 and 3 are the source and destination range enables */
#define BF_TUPLE_WORD(family, vrf_exact, protocol_exact, src_mode, dst_mode, src_length, dst_length) \
  (((uint32_t)(family) & 1u) | (((uint32_t)(vrf_exact) & 1u) << 1) | (((uint32_t)(protocol_exact) & 1u) << 2) | \
   (((uint32_t)(src_mode) & 3u) << 4) | (((uint32_t)(dst_mode) & 3u) << 6) |                 \
   (((uint32_t)(src_length) & 0xFFu) << 8) | (((uint32_t)(dst_length) & 0xFFu) << 16))

/* batch end, head body */
#define BF_BATCH_END_NUMBER_MASK 0xFFFFu

#endif
