#ifndef UARU_REGS_H
#define UARU_REGS_H

#include <stdint.h>

/* IDENTIFICATION */
#define UARU_ID_VALUE 0x55415255u
#define UARU_VERSION_VALUE 0x00010000u

/* CSR OFFSETS */
#define UARU_CSR_ID 0x000u
#define UARU_CSR_VERSION 0x004u
#define UARU_CSR_CONTROL 0x008u
#define UARU_CSR_STATUS 0x00Cu
#define UARU_CSR_INIT_PROGRESS 0x010u
#define UARU_CSR_CONFIG 0x014u
#define UARU_CSR_MOVE_LIMIT 0x018u
#define UARU_CSR_BUCKET_BUDGET 0x01Cu
#define UARU_CSR_IRQ_STATUS 0x020u
#define UARU_CSR_IRQ_ENABLE 0x024u
#define UARU_CSR_KEYS_LO 0x030u
#define UARU_CSR_KEYS_HI 0x034u
#define UARU_CSR_RESULTS_LO 0x038u
#define UARU_CSR_RESULTS_HI 0x03Cu
#define UARU_CSR_BUBBLES 0x040u
#define UARU_CSR_COMMANDS 0x044u
#define UARU_CSR_COMPLETIONS 0x048u
#define UARU_CSR_ECC_CORRECTED 0x050u
#define UARU_CSR_ECC_UNCORRECTABLE 0x054u
#define UARU_CSR_ERRLOG_STATUS 0x060u
/* A read of ENTRY0 takes the snapshot that ENTRY1 and POP act on */
#define UARU_CSR_ERRLOG_ENTRY0 0x064u
#define UARU_CSR_ERRLOG_ENTRY1 0x068u
#define UARU_CSR_ERRLOG_POP 0x06Cu
#define UARU_CSR_ALLOC_FREE(i) (0x080u + 4u * (uint32_t)(i))
#define UARU_CSR_HOST_ROUTES 0x0B0u
#define UARU_CSR_LONG_PREFIX_ROUTES 0x0B4u
#define UARU_CSR_ACL_VERSION_LO 0x0B8u /* tables 0 to 31 */
#define UARU_CSR_ACL_VERSION_HI 0x0BCu /* tables 32 to 63 */
#define UARU_CSR_CUCKOO_MOVES 0x0C4u
#define UARU_CSR_PROFILE(c) (0x100u + 4u * (uint32_t)(c))

#define UARU_NUM_ALLOCATOR 11u
#define UARU_NUM_PROFILE 64u

/* Allocator index of ALLOC_FREE(i) */
#define UARU_ALLOC_TRIE_LEVEL(level) ((uint32_t)(level) - 2u) /* levels 2 to 11 */
#define UARU_ALLOC_ROUTE_RESULT 10u

/* CSR FIELDS */
#define UARU_CONTROL_ERRLOG_CLEAR (1u << 0)

#define UARU_STATUS_INIT_DONE (1u << 0)
#define UARU_STATUS_CMD_BUSY (1u << 1)
#define UARU_STATUS_CPL_STALLED (1u << 2)

#define UARU_CONFIG_LATENCY(v) ((v) & 0xFFu)
#define UARU_CONFIG_RESULT_FIFO_DEPTH(v) (((v) >> 8) & 0xFFu)
#define UARU_CONFIG_SMALL_BUILD (1u << 16)

#define UARU_MOVE_LIMIT_MASK 0xFu
#define UARU_MOVE_LIMIT_RESET 8u
#define UARU_BUCKET_BUDGET_MASK 0xFFu
#define UARU_BUCKET_BUDGET_RESET 64u

#define UARU_IRQ_ECC_CORRECTED (1u << 0)
#define UARU_IRQ_ECC_UNCORRECTABLE (1u << 1)
#define UARU_IRQ_ERRLOG_OVERFLOW (1u << 2)
#define UARU_IRQ_BAD_COMMAND (1u << 3)

/* SCRUBBER */
#define UARU_CSR_SCRUB_CONTROL 0x070u
#define UARU_CSR_SCRUB_INTERVAL 0x074u
#define UARU_CSR_SCRUB_TIMER 0x078u
#define UARU_CSR_SCRUB_POSITION 0x07Cu
#define UARU_CSR_SCRUB_PASSES 0x0C0u
#define UARU_SCRUB_CONTROL_ENABLE (1u << 0)
#define UARU_SCRUB_INTERVAL_RESET 64u
#define UARU_SCRUB_POSITION_MEM(v) (((v) >> 24) & 0x3Fu)
#define UARU_SCRUB_POSITION_ADDR(v) ((v) & 0xFFFFFFu)

/* MEM_INJECT payload: bit i below the data width is data bit i, from it on check bit i - width */
#define UARU_INJECT_PAYLOAD(mem, addr, bit_a, two_bits, bit_b)                                  \
  ((uint64_t)((mem) & 0x3Fu) | ((uint64_t)((addr) & 0xFFFFFFu) << 8) |                        \
   ((uint64_t)((bit_a) & 0x3FFu) << 32) | ((uint64_t)((two_bits) & 1u) << 47) |              \
   ((uint64_t)((bit_b) & 0x3FFu) << 48))

#define UARU_ERRLOG_STATUS_UNCORR_COUNT(v) ((v) & 0xFFu)
#define UARU_ERRLOG_STATUS_CORR_COUNT(v) (((v) >> 8) & 0xFFu)
#define UARU_ERRLOG_STATUS_UNCORR_OVERFLOW (1u << 16)
#define UARU_ERRLOG_STATUS_CORR_OVERFLOW (1u << 17)

/* Error log entry, ENTRY1 in bits 63:32 */
#define UARU_ERRLOG_MEM(e) ((uint32_t)((e) & 0x3Fu))
#define UARU_ERRLOG_ADDR(e) ((uint32_t)(((e) >> 6) & 0xFFFFFFu))
#define UARU_ERRLOG_SYNDROME(e) ((uint32_t)(((e) >> 30) & 0xFFFFu))
#define UARU_ERRLOG_UNCORRECTABLE(e) ((uint32_t)(((e) >> 46) & 0x1u))
#define UARU_ERRLOG_SOURCE(e) ((uint32_t)(((e) >> 47) & 0x3u))
#define UARU_ERRLOG_REPEAT(e) ((uint32_t)(((e) >> 49) & 0x7FFFu))

#define UARU_ECC_SRC_LOOKUP 0u
#define UARU_ECC_SRC_COMMAND 1u
#define UARU_ECC_SRC_SCRUB 2u

/* PROFILE fields */
#define UARU_PROFILE_VRF(v) ((uint32_t)(v) & 0xFFu)
#define UARU_PROFILE_VRF_OVERRIDE (1u << 8)
#define UARU_PROFILE_ROUTE_ENABLE (1u << 9)
#define UARU_PROFILE_ACL4_ENABLE (1u << 10)
#define UARU_PROFILE_ACL4_TABLE(t) (((uint32_t)(t) & 0x3Fu) << 11)
#define UARU_PROFILE_ACL6_ENABLE (1u << 17)
#define UARU_PROFILE_ACL6_TABLE(t) (((uint32_t)(t) & 0x3Fu) << 18)
#define UARU_PROFILE_PORT_CLASS(p) (((uint32_t)(p) & 0xFFu) << 24)
#define UARU_PROFILE_RESET UARU_PROFILE_ROUTE_ENABLE

/* OPCODES */
#define UARU_OP_ROUTE_ADD 0x01u
#define UARU_OP_ROUTE_DEL 0x02u
#define UARU_OP_ROUTE_MOD 0x03u
#define UARU_OP_NH_WRITE 0x10u
#define UARU_OP_ECMP_GROUP 0x11u
#define UARU_OP_ECMP_MEMBER 0x12u
#define UARU_OP_ACL_NODE 0x20u
#define UARU_OP_ACL_RULE 0x21u
#define UARU_OP_ACL_ROOT 0x22u
#define UARU_OP_ACL_SWITCH 0x23u
#define UARU_OP_COUNTER_READ 0x30u
#define UARU_OP_MEM_READ 0x40u
#define UARU_OP_MEM_WRITE 0x41u
#define UARU_OP_MEM_INJECT 0x42u
#define UARU_OP_SYNC 0x50u

/* Beats per command, header included */
#define UARU_BEATS_ROUTE 2u
#define UARU_BEATS_TABLE_WRITE 1u
#define UARU_BEATS_MEM_READ 1u
#define UARU_BEATS_MEM_WRITE 5u
#define UARU_BEATS_SYNC 1u
#define UARU_BEATS_ACL_NODE 2u
#define UARU_BEATS_ACL_ROOT 2u
#define UARU_BEATS_ACL_RULE 5u
#define UARU_BEATS_ONE 1u /* ACL_SWITCH, COUNTER_READ, MEM_INJECT */
#define UARU_MAX_CMD_BEATS 5u

/* STATUSES */
#define UARU_ST_OK 0u
#define UARU_ST_EXISTS 1u
#define UARU_ST_NOT_FOUND 2u
#define UARU_ST_OUT_OF_MEMORY 3u
#define UARU_ST_TABLE_FULL 4u
#define UARU_ST_BAD_COMMAND 5u
#define UARU_ST_ECC_ERROR 6u
#define UARU_ST_UNSUPPORTED 7u

/* MEMORY IDS */
#define UARU_MEM_TRIE_L1 0u
#define UARU_MEM_TRIE(level) ((uint32_t)(level) - 1u) /* levels 1 to 11 */
#define UARU_MEM_ROUTE_RESULT 11u
#define UARU_MEM_NEXT_HOP 12u
#define UARU_MEM_ECMP_GROUP 13u
#define UARU_MEM_ECMP_MEMBER 14u
#define UARU_MEM_HOST_SLOT(i) (15u + (uint32_t)(i)) /* way w, slot s at i = 4w + s */
#define UARU_MEM_LP_GOLDEN 23u
#define UARU_MEM_LP_ARRAY 24u
#define UARU_MEM_ACL_ROOT 25u
#define UARU_MEM_ACL_LEVEL(level) (24u + (uint32_t)(level)) /* levels 2 to 9 */
#define UARU_MEM_ACL_LANE(i) (34u + (uint32_t)(i))
#define UARU_MEM_RULE_COUNTER 42u
#define UARU_MEM_NH_COUNTER 43u

/*
 * COMMAND LAYOUT
 * A command is 128-bit beats, each held here as four 32-bit words with
 * word 0 in bits 31:0. The payload P starts at bit 32 of the header beat
 * and continues through the later beats, so P bit n sits at command bit
 * n + 32.
 */
#define UARU_BEAT_WORDS 4u

#define UARU_CMD_HEADER(opcode, beats, tag) \
  (((uint32_t)(opcode) & 0xFFu) | (((uint32_t)(beats) & 0xFu) << 8) | \
   (((uint32_t)(tag) & 0xFFFFu) << 16))

#define UARU_PAYLOAD_BIT_OFFSET 32u

/* ROUTE_ADD, ROUTE_DEL, ROUTE_MOD payload */
#define UARU_ROUTE_P_LENGTH_LSB 0u    /* 7:0 */
#define UARU_ROUTE_P_FAMILY_LSB 8u    /* 0 IPv4, 1 IPv6 */
#define UARU_ROUTE_P_VRF_LSB 16u      /* 23:16 */
#define UARU_ROUTE_P_RESULT_LSB 24u   /* 41:24 */
#define UARU_ROUTE_P_PREFIX_LSB 96u   /* 223:96, IPv4 in 127:96 */
#define UARU_FAMILY_IPV4 0u
#define UARU_FAMILY_IPV6 1u

/* Route result, 18 bits */
#define UARU_ROUTE_RESULT(kind, index) \
  ((((uint32_t)(kind) & 0x3u) << 16) | ((uint32_t)(index) & 0xFFFFu))
#define UARU_ROUTE_KIND_NEXT_HOP 0u
#define UARU_ROUTE_KIND_ECMP 1u

/* NH_WRITE, ECMP_GROUP, ECMP_MEMBER payload */
#define UARU_TABLE_P_INDEX_LSB 0u     /* 15:0 */
#define UARU_TABLE_P_WORD_LSB 16u     /* 47:16 */

/* Next-hop entry */
#define UARU_NH_EGRESS_PORT(p) ((uint32_t)(p) & 0xFFu)
#define UARU_NH_REWRITE_IDX(r) (((uint32_t)(r) & 0xFFFFu) << 8)
#define UARU_NH_DROP (1u << 24)
#define UARU_NH_PUNT (1u << 25)

/* ECMP group entry */
#define UARU_ECMP_GROUP_WORD(base, count) \
  (((uint32_t)(base) & 0xFFFFu) | (((uint32_t)(count) & 0x1FFFu) << 16))
#define UARU_ECMP_MAX_SLOT_COUNT 4096u

/* ACL_NODE payload */
#define UARU_ACL_NODE_P_LEVEL_LSB 0u  /* 3:0, 2 to 9 */
#define UARU_ACL_NODE_P_ADDR_LSB 8u   /* 19:8 */
#define UARU_ACL_NODE_P_NODE_LSB 64u  /* 127:64 */

/* ACL_RULE payload */
#define UARU_ACL_RULE_P_LANE_LSB 0u   /* 2:0 */
#define UARU_ACL_RULE_P_ROW_LSB 8u    /* 18:8 */
#define UARU_ACL_RULE_P_FAMILY_BIT 24u
#define UARU_ACL_RULE_P_WORD_LSB 96u  /* 607:96 */

/* ACL_ROOT payload */
#define UARU_ACL_ROOT_P_TABLE_LSB 0u  /* 5:0 */
#define UARU_ACL_ROOT_P_VERSION_BIT 8u
#define UARU_ACL_ROOT_P_ROOT_LSB 96u  /* 186:96 */

/* ACL_SWITCH payload */
#define UARU_ACL_SWITCH_P_TABLE_LSB 0u /* 5:0 */

/* COUNTER_READ payload */
#define UARU_COUNTER_P_MEM_LSB 0u     /* 5:0, 42 or 43 */
#define UARU_COUNTER_P_INDEX_LSB 8u   /* 31:8 */
#define UARU_COUNTER_P_CLEAR_BIT 32u

/* MEM_READ, MEM_WRITE payload */
#define UARU_MEM_P_MEM_LSB 0u         /* 5:0 */
#define UARU_MEM_P_ADDR_LSB 8u        /* 31:8 */
#define UARU_MEM_P_CHECK_LSB 32u      /* 47:32 */
#define UARU_MEM_P_ENCODE_BIT 48u
#define UARU_MEM_P_DATA_LSB 96u       /* 607:96 */

/*
 * COMPLETION LAYOUT
 * Beat 0 as four 32-bit words. A MEM_READ that completes OK has four more
 * beats with the stored data bits 511:0, beat 1 holding bits 127:0.
 */
#define UARU_CPL_OPCODE(w0) ((w0) & 0xFFu)
#define UARU_CPL_BEATS(w0) (((w0) >> 8) & 0xFu)
#define UARU_CPL_TAG(w0) (((w0) >> 16) & 0xFFFFu)
#define UARU_CPL_STATUS(w1) ((w1) & 0xFFu)
#define UARU_CPL_COMMIT_POINT(w2) (w2)
#define UARU_CPL_DATA(w3) (w3)

/* MEM_READ completion data word */
#define UARU_CPL_READ_CHECK(d) ((d) & 0xFFFFu)
#define UARU_CPL_READ_SYNDROME(d) (((d) >> 16) & 0xFFFu)
#define UARU_CPL_READ_CORRECTED(d) (((d) >> 28) & 0x1u)
#define UARU_CPL_READ_UNCORRECTABLE(d) (((d) >> 29) & 0x1u)
#define UARU_CPL_MEM_READ_BEATS 5u

/* ACL_SWITCH completion data word */
#define UARU_CPL_SWITCH_VERSION(d) ((d) & 0x1u)

/* A COUNTER_READ that completes OK has one more beat, packets in bits 63:0, bytes in 127:64 */
#define UARU_CPL_COUNTER_READ_BEATS 2u

#endif
