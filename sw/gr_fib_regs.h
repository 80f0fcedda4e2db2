/* Grenoble-FIB registers, commands and completions */

#ifndef GR_FIB_REGS_H
#define GR_FIB_REGS_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Register offsets (bytes) */
#define GR_FIB_REG_ID              0x000u
#define GR_FIB_REG_VERSION         0x004u
#define GR_FIB_REG_BUILD           0x008u
#define GR_FIB_REG_SIZES           0x00Cu
#define GR_FIB_REG_STATUS          0x010u
#define GR_FIB_REG_ERR_LOG         0x014u
#define GR_FIB_REG_ERR_COUNT       0x018u
#define GR_FIB_REG_IRQ_STATUS      0x020u
#define GR_FIB_REG_IRQ_ENABLE      0x024u
#define GR_FIB_REG_HASH_SEED       0x030u
#define GR_FIB_REG_HASH_ROTATE     0x034u
#define GR_FIB_REG_EPOCH           0x040u
#define GR_FIB_REG_EPOCH_INFLIGHT0 0x044u
#define GR_FIB_REG_EPOCH_INFLIGHT1 0x048u
#define GR_FIB_REG_LOOKUPS0        0x050u
#define GR_FIB_REG_LOOKUPS1        0x054u
#define GR_FIB_REG_COMMANDS        0x058u
#define GR_FIB_REG_ACL_STATE       0x060u
#define GR_FIB_REG_NODE_USED(level) (0x100u + 8u * (uint32_t)(level))
#define GR_FIB_REG_RUN_USED(level)  (0x104u + 8u * (uint32_t)(level))
#define GR_FIB_REG_RESERVE(level)   (0x180u + 4u * (uint32_t)(level))
#define GR_FIB_REG_ACL_TUPLE(table) (0x200u + 4u * (uint32_t)(table))
#define GR_FIB_ACL_TUPLES           32u

/* Fixed values */
#define GR_FIB_ID_VALUE      0x47524642u
#define GR_FIB_VERSION_VALUE 0x00010000u

/* BUILD */
#define GR_FIB_BUILD_ACL_EN          0x00000001u
#define GR_FIB_BUILD_LEVELS_SHIFT    8u
#define GR_FIB_BUILD_LEVELS_MASK     0x0000FF00u
#define GR_FIB_BUILD_STRIDE_SHIFT    16u
#define GR_FIB_BUILD_STRIDE_MASK     0x00FF0000u
#define GR_FIB_BUILD_V4_LEVELS_SHIFT 24u
#define GR_FIB_BUILD_V4_LEVELS_MASK  0xFF000000u

/* SIZES */
#define GR_FIB_SIZES_NH_W_SHIFT     0u
#define GR_FIB_SIZES_NH_W_MASK      0x000000FFu
#define GR_FIB_SIZES_GROUP_W_SHIFT  8u
#define GR_FIB_SIZES_GROUP_W_MASK   0x0000FF00u
#define GR_FIB_SIZES_VRF_W_SHIFT    16u
#define GR_FIB_SIZES_VRF_W_MASK     0x00FF0000u
#define GR_FIB_SIZES_BUCKET_W_SHIFT 24u
#define GR_FIB_SIZES_BUCKET_W_MASK  0xFF000000u

/* STATUS */
#define GR_FIB_STATUS_INIT_DONE       0x00000001u
#define GR_FIB_STATUS_POOL_INIT_DONE  0x00000002u
#define GR_FIB_STATUS_NHOP_INIT_DONE  0x00000004u
#define GR_FIB_STATUS_ALLOC_INIT_DONE 0x00000008u
#define GR_FIB_STATUS_BUSY            0x00000010u
#define GR_FIB_STATUS_ACL_INIT_DONE   0x00000020u
#define GR_FIB_STATUS_CNT_INIT_DONE   0x00000040u

/* ERR_LOG */
#define GR_FIB_ERR_LOG_CODE_SHIFT   0u
#define GR_FIB_ERR_LOG_CODE_MASK    0x000000FFu
#define GR_FIB_ERR_LOG_OPCODE_SHIFT 8u
#define GR_FIB_ERR_LOG_OPCODE_MASK  0x0000FF00u
#define GR_FIB_ERR_LOG_TAG_SHIFT    16u
#define GR_FIB_ERR_LOG_TAG_MASK     0xFFFF0000u

/* IRQ_STATUS and IRQ_ENABLE */
#define GR_FIB_IRQ_ERROR 0x00000001u
#define GR_FIB_IRQ_CPL   0x00000002u
#define GR_FIB_IRQ_MASK  0x00000003u

/* HASH_ROTATE */
#define GR_FIB_HASH_ROTATE_MASK 0x0000001Fu

/* EPOCH */
#define GR_FIB_EPOCH_CURRENT_SHIFT 0u
#define GR_FIB_EPOCH_CURRENT_MASK  0x00000007u
#define GR_FIB_EPOCH_LIMBO_SHIFT   16u
#define GR_FIB_EPOCH_LIMBO_MASK    0xFFFF0000u

/* EPOCH_INFLIGHT0 holds epochs 0 to 3, EPOCH_INFLIGHT1 epochs 4 to 7 */
#define GR_FIB_EPOCH_INFLIGHT_SHIFT(epoch) (8u * ((uint32_t)(epoch) & 3u))
#define GR_FIB_EPOCH_INFLIGHT_MASK         0xFFu

/* RESERVE */
#define GR_FIB_RESERVE_NODES_MASK 0x0000FFFFu
#define GR_FIB_RESERVE_RUNS_SHIFT 16u
#define GR_FIB_RESERVE_RUNS_MASK  0xFFFF0000u

/* ACL_STATE */
#define GR_FIB_ACL_STATE_GEN_MASK     0x00000001u
#define GR_FIB_ACL_STATE_STAGED_SHIFT 8u
#define GR_FIB_ACL_STATE_STAGED_MASK  0x0000FF00u
#define GR_FIB_ACL_STATE_RULES_SHIFT  16u
#define GR_FIB_ACL_STATE_RULES_MASK   0xFFFF0000u

/* ACL_TUPLE, also the tuple field of the ACL tuple command */
#define GR_FIB_TUPLE_SRC_LEN_SHIFT    0u
#define GR_FIB_TUPLE_SRC_LEN_MASK     0x000000FFu
#define GR_FIB_TUPLE_DST_LEN_SHIFT    8u
#define GR_FIB_TUPLE_DST_LEN_MASK     0x0000FF00u
#define GR_FIB_TUPLE_FAMILY           0x00010000u
#define GR_FIB_TUPLE_PROTOCOL_EXACT   0x00020000u
#define GR_FIB_TUPLE_SPORT_EXACT      0x00040000u
#define GR_FIB_TUPLE_DPORT_EXACT      0x00080000u
#define GR_FIB_TUPLE_MASK             0x000FFFFFu

/* Opcodes */
enum gr_fib_opcode {
  GR_FIB_OP_ROUTE_ADD    = 0x01,
  GR_FIB_OP_ROUTE_DEL    = 0x02,
  GR_FIB_OP_NH_WRITE     = 0x10,
  GR_FIB_OP_ECMP_BUCKET  = 0x11,
  GR_FIB_OP_ECMP_ADD     = 0x12,
  GR_FIB_OP_ECMP_REMOVE  = 0x13,
  GR_FIB_OP_ECMP_REPLACE = 0x14,
  GR_FIB_OP_BARRIER      = 0x20,
  GR_FIB_OP_ACL_INSERT   = 0x30,
  GR_FIB_OP_ACL_DELETE   = 0x31,
  GR_FIB_OP_ACL_COMMIT   = 0x32,
  GR_FIB_OP_ACL_DISCARD  = 0x33,
  GR_FIB_OP_ACL_TUPLE    = 0x34,
  GR_FIB_OP_CNT_READ     = 0x40
};

/* Completion codes */
enum gr_fib_error {
  GR_FIB_ERR_NONE          = 0,
  GR_FIB_ERR_BAD_OPCODE    = 1,
  GR_FIB_ERR_BAD_FRAME     = 2,
  GR_FIB_ERR_BAD_FIELD     = 3,
  GR_FIB_ERR_TOO_LARGE     = 4,
  GR_FIB_ERR_POOL_FULL     = 5,
  GR_FIB_ERR_UNSUPPORTED   = 6,
  GR_FIB_ERR_NOT_FOUND     = 7,
  GR_FIB_ERR_TABLE_FULL    = 8,
  GR_FIB_ERR_STAGE_FULL    = 9,
  GR_FIB_ERR_NOT_MEMBER    = 10,
  GR_FIB_ERR_GROUP_FULL    = 11,
  GR_FIB_ERR_MEMBER_EXISTS = 12,
  GR_FIB_ERR_RULE_EXISTS   = 13,
  GR_FIB_ERR_TABLE_BUSY    = 14
};

/* ACL rule actions */
enum gr_fib_acl_action {
  GR_FIB_ACL_PERMIT   = 0,
  GR_FIB_ACL_DENY     = 1,
  GR_FIB_ACL_REDIRECT = 2,
  GR_FIB_ACL_REMARK   = 3
};

/* A 128-bit command beat or completion, bits 31:0 in word[0] */
struct gr_fib_word128 {
  uint32_t word[4];
};

/* Command beat 0 fields: bit position and width */
#define GR_FIB_CMD_OPCODE_LSB         0u
#define GR_FIB_CMD_OPCODE_W           8u
#define GR_FIB_CMD_TAG_LSB            8u
#define GR_FIB_CMD_TAG_W              16u
#define GR_FIB_CMD_VRF_LSB            32u
#define GR_FIB_CMD_VRF_W              10u
#define GR_FIB_CMD_FAMILY_LSB         42u
#define GR_FIB_CMD_LEN_LSB            43u
#define GR_FIB_CMD_LEN_W              8u
#define GR_FIB_CMD_ECMP_LSB           51u
#define GR_FIB_CMD_TARGET_LSB         52u
#define GR_FIB_CMD_TARGET_W           16u
#define GR_FIB_CMD_COVER_LEN_LSB      68u
#define GR_FIB_CMD_NH_INDEX_LSB       32u
#define GR_FIB_CMD_NH_INDEX_W         16u
#define GR_FIB_CMD_GROUP_LSB          32u
#define GR_FIB_CMD_GROUP_W            12u
#define GR_FIB_CMD_BUCKET_LSB         44u
#define GR_FIB_CMD_BUCKET_W           7u
#define GR_FIB_CMD_BUCKET_NH_LSB      51u
#define GR_FIB_CMD_MEMBER_LSB         44u
#define GR_FIB_CMD_MEMBER_NEW_LSB     60u
#define GR_FIB_CMD_MEMBER_W           16u
#define GR_FIB_CMD_ACL_TABLE_LSB      32u
#define GR_FIB_CMD_ACL_TABLE_W        5u
#define GR_FIB_CMD_ACL_ID_LSB         40u
#define GR_FIB_CMD_ACL_ID_W           16u
#define GR_FIB_CMD_ACL_RANK_LSB       56u
#define GR_FIB_CMD_ACL_RANK_W         16u
#define GR_FIB_CMD_ACL_ACTION_LSB     72u
#define GR_FIB_CMD_ACL_ACTION_W       2u
#define GR_FIB_CMD_ACL_ECMP_LSB       74u
#define GR_FIB_CMD_ACL_TARGET_LSB     75u
#define GR_FIB_CMD_ACL_TARGET_W       16u
#define GR_FIB_CMD_ACL_TCLASS_LSB     91u
#define GR_FIB_CMD_ACL_TCLASS_W       3u
#define GR_FIB_CMD_ACL_VRF_LSB        96u
#define GR_FIB_CMD_ACL_VRF_W          10u
#define GR_FIB_CMD_ACL_FAMILY_LSB     106u
#define GR_FIB_CMD_ACL_TUPLE_LSB      40u
#define GR_FIB_CMD_ACL_TUPLE_W        20u
#define GR_FIB_FAMILY_IPV4            0u
#define GR_FIB_FAMILY_IPV6            1u

/* ACL rule insert beat 3 fields: bit position and width */
#define GR_FIB_RULE_SRC_LEN_LSB      0u
#define GR_FIB_RULE_DST_LEN_LSB      8u
#define GR_FIB_RULE_LEN_W            8u
#define GR_FIB_RULE_SPORT_LO_LSB     16u
#define GR_FIB_RULE_SPORT_HI_LSB     32u
#define GR_FIB_RULE_DPORT_LO_LSB     48u
#define GR_FIB_RULE_DPORT_HI_LSB     64u
#define GR_FIB_RULE_PORT_W           16u
#define GR_FIB_RULE_PROTOCOL_LSB     80u
#define GR_FIB_RULE_PROTOCOL_W       8u
#define GR_FIB_RULE_PROTOCOL_ANY_LSB 88u
#define GR_FIB_RULE_DSCP_LSB         89u
#define GR_FIB_RULE_DSCP_W           6u
#define GR_FIB_RULE_DSCP_ANY_LSB     95u
#define GR_FIB_RULE_PRIO_LSB         96u
#define GR_FIB_RULE_PRIO_W           3u
#define GR_FIB_RULE_PRIO_ANY_LSB     99u

/* Completion fields: bit position and width */
#define GR_FIB_CPL_TAG_LSB       0u
#define GR_FIB_CPL_TAG_W         16u
#define GR_FIB_CPL_OPCODE_LSB    16u
#define GR_FIB_CPL_OPCODE_W      8u
#define GR_FIB_CPL_CODE_LSB      24u
#define GR_FIB_CPL_CODE_W        8u
#define GR_FIB_CPL_NO_CHANGE_LSB 32u
#define GR_FIB_CPL_LEVEL_LSB     33u
#define GR_FIB_CPL_LEVEL_W       4u
#define GR_FIB_CPL_PACKETS_LSB   48u
#define GR_FIB_CPL_PACKETS_W     32u
#define GR_FIB_CPL_BYTES_LSB     80u
#define GR_FIB_CPL_BYTES_W       48u

/* Beats per command */
#define GR_FIB_ROUTE_BEATS    2u
#define GR_FIB_NH_WRITE_BEATS 2u
#define GR_FIB_ECMP_BEATS     1u
#define GR_FIB_BARRIER_BEATS  1u
#define GR_FIB_ACL_INSERT_BEATS 4u
#define GR_FIB_ACL_BEATS      1u
#define GR_FIB_CNT_READ_BEATS 1u
#define GR_FIB_ACL_TABLES     32u
#define GR_FIB_ACL_RULE_IDS   32768u

struct gr_fib_cpl {
  uint16_t tag;
  uint8_t  opcode;
  uint8_t  code;
  uint8_t  no_change;
  uint8_t  level;
  uint32_t packets;
  uint64_t bytes;
};

/* ACL rule as given to an insert. Addresses hold bits 31:0 in word 0. */
struct gr_fib_acl_rule {
  uint32_t table;
  uint32_t id;
  uint32_t rank;
  enum gr_fib_acl_action action;
  uint32_t ecmp;
  uint32_t target;
  uint32_t tclass;
  uint32_t vrf;
  uint32_t family;
  uint32_t src[4];
  uint32_t dst[4];
  uint32_t src_len;
  uint32_t dst_len;
  uint32_t sport_lo;
  uint32_t sport_hi;
  uint32_t dport_lo;
  uint32_t dport_hi;
  uint32_t protocol;
  uint32_t protocol_any;
  uint32_t dscp;
  uint32_t dscp_any;
  uint32_t prio;
  uint32_t prio_any;
};

/* Insert a field of up to 32 bits at any bit position */
static inline void gr_fib_set_field(struct gr_fib_word128 *beat, unsigned lsb, unsigned width,
                                    uint32_t value)
{
  for (unsigned bit = 0; bit < width; bit++) {
    unsigned pos = lsb + bit;
    uint32_t mask = 1u << (pos % 32u);
    if ((value >> bit) & 1u) {
      beat->word[pos / 32u] |= mask;
    } else {
      beat->word[pos / 32u] &= ~mask;
    }
  }
}

static inline uint32_t gr_fib_get_field(const struct gr_fib_word128 *beat, unsigned lsb,
                                        unsigned width)
{
  uint32_t value = 0;
  for (unsigned bit = 0; bit < width; bit++) {
    unsigned pos = lsb + bit;
    value |= ((beat->word[pos / 32u] >> (pos % 32u)) & 1u) << bit;
  }
  return value;
}

static inline void gr_fib_cmd_head(struct gr_fib_word128 *beat, enum gr_fib_opcode opcode,
                                   uint16_t tag)
{
  beat->word[0] = 0;
  beat->word[1] = 0;
  beat->word[2] = 0;
  beat->word[3] = 0;
  gr_fib_set_field(beat, GR_FIB_CMD_OPCODE_LSB, GR_FIB_CMD_OPCODE_W, (uint32_t)opcode);
  gr_fib_set_field(beat, GR_FIB_CMD_TAG_LSB, GR_FIB_CMD_TAG_W, tag);
}

/*
 * Route add or delete. The prefix is given as four words with bits 31:0 in
 * prefix[0], and an IPv4 prefix goes in prefix[0]. cover_len is used by a
 * delete only.
 */
static inline void gr_fib_cmd_route(struct gr_fib_word128 beat[2], enum gr_fib_opcode opcode,
                                    uint16_t tag, uint32_t vrf, uint32_t family, uint32_t len,
                                    uint32_t ecmp, uint32_t target, uint32_t cover_len,
                                    const uint32_t prefix[4])
{
  gr_fib_cmd_head(&beat[0], opcode, tag);
  gr_fib_set_field(&beat[0], GR_FIB_CMD_VRF_LSB, GR_FIB_CMD_VRF_W, vrf);
  gr_fib_set_field(&beat[0], GR_FIB_CMD_FAMILY_LSB, 1u, family);
  gr_fib_set_field(&beat[0], GR_FIB_CMD_LEN_LSB, GR_FIB_CMD_LEN_W, len);
  gr_fib_set_field(&beat[0], GR_FIB_CMD_ECMP_LSB, 1u, ecmp);
  gr_fib_set_field(&beat[0], GR_FIB_CMD_TARGET_LSB, GR_FIB_CMD_TARGET_W, target);
  if (opcode == GR_FIB_OP_ROUTE_DEL) {
    gr_fib_set_field(&beat[0], GR_FIB_CMD_COVER_LEN_LSB, GR_FIB_CMD_LEN_W, cover_len);
  }
  for (unsigned index = 0; index < 4u; index++) {
    beat[1].word[index] = prefix[index];
  }
}

static inline void gr_fib_cmd_nh_write(struct gr_fib_word128 beat[2], uint16_t tag,
                                       uint32_t nh_index, uint64_t nh_data)
{
  gr_fib_cmd_head(&beat[0], GR_FIB_OP_NH_WRITE, tag);
  gr_fib_set_field(&beat[0], GR_FIB_CMD_NH_INDEX_LSB, GR_FIB_CMD_NH_INDEX_W, nh_index);
  beat[1].word[0] = (uint32_t)nh_data;
  beat[1].word[1] = (uint32_t)(nh_data >> 32);
  beat[1].word[2] = 0;
  beat[1].word[3] = 0;
}

static inline void gr_fib_cmd_ecmp_bucket(struct gr_fib_word128 *beat, uint16_t tag,
                                          uint32_t group, uint32_t bucket, uint32_t nh_index)
{
  gr_fib_cmd_head(beat, GR_FIB_OP_ECMP_BUCKET, tag);
  gr_fib_set_field(beat, GR_FIB_CMD_GROUP_LSB, GR_FIB_CMD_GROUP_W, group);
  gr_fib_set_field(beat, GR_FIB_CMD_BUCKET_LSB, GR_FIB_CMD_BUCKET_W, bucket);
  gr_fib_set_field(beat, GR_FIB_CMD_BUCKET_NH_LSB, GR_FIB_CMD_NH_INDEX_W, nh_index);
}

/* ECMP add or remove of one member */
static inline void gr_fib_cmd_ecmp_member(struct gr_fib_word128 *beat, enum gr_fib_opcode opcode,
                                          uint16_t tag, uint32_t group, uint32_t member)
{
  gr_fib_cmd_head(beat, opcode, tag);
  gr_fib_set_field(beat, GR_FIB_CMD_GROUP_LSB, GR_FIB_CMD_GROUP_W, group);
  gr_fib_set_field(beat, GR_FIB_CMD_MEMBER_LSB, GR_FIB_CMD_MEMBER_W, member);
}

static inline void gr_fib_cmd_ecmp_replace(struct gr_fib_word128 *beat, uint16_t tag,
                                           uint32_t group, uint32_t member, uint32_t member_new)
{
  gr_fib_cmd_head(beat, GR_FIB_OP_ECMP_REPLACE, tag);
  gr_fib_set_field(beat, GR_FIB_CMD_GROUP_LSB, GR_FIB_CMD_GROUP_W, group);
  gr_fib_set_field(beat, GR_FIB_CMD_MEMBER_LSB, GR_FIB_CMD_MEMBER_W, member);
  gr_fib_set_field(beat, GR_FIB_CMD_MEMBER_NEW_LSB, GR_FIB_CMD_MEMBER_W, member_new);
}

static inline void gr_fib_cmd_barrier(struct gr_fib_word128 *beat, uint16_t tag)
{
  gr_fib_cmd_head(beat, GR_FIB_OP_BARRIER, tag);
}

static inline void gr_fib_cmd_acl_insert(struct gr_fib_word128 beat[4], uint16_t tag,
                                         const struct gr_fib_acl_rule *rule)
{
  gr_fib_cmd_head(&beat[0], GR_FIB_OP_ACL_INSERT, tag);
  gr_fib_set_field(&beat[0], GR_FIB_CMD_ACL_TABLE_LSB, GR_FIB_CMD_ACL_TABLE_W, rule->table);
  gr_fib_set_field(&beat[0], GR_FIB_CMD_ACL_ID_LSB, GR_FIB_CMD_ACL_ID_W, rule->id);
  gr_fib_set_field(&beat[0], GR_FIB_CMD_ACL_RANK_LSB, GR_FIB_CMD_ACL_RANK_W, rule->rank);
  gr_fib_set_field(&beat[0], GR_FIB_CMD_ACL_ACTION_LSB, GR_FIB_CMD_ACL_ACTION_W,
                   (uint32_t)rule->action);
  gr_fib_set_field(&beat[0], GR_FIB_CMD_ACL_ECMP_LSB, 1u, rule->ecmp);
  gr_fib_set_field(&beat[0], GR_FIB_CMD_ACL_TARGET_LSB, GR_FIB_CMD_ACL_TARGET_W, rule->target);
  gr_fib_set_field(&beat[0], GR_FIB_CMD_ACL_TCLASS_LSB, GR_FIB_CMD_ACL_TCLASS_W, rule->tclass);
  gr_fib_set_field(&beat[0], GR_FIB_CMD_ACL_VRF_LSB, GR_FIB_CMD_ACL_VRF_W, rule->vrf);
  gr_fib_set_field(&beat[0], GR_FIB_CMD_ACL_FAMILY_LSB, 1u, rule->family);
  for (unsigned index = 0; index < 4u; index++) {
    beat[1].word[index] = rule->src[index];
    beat[2].word[index] = rule->dst[index];
    beat[3].word[index] = 0;
  }
  gr_fib_set_field(&beat[3], GR_FIB_RULE_SRC_LEN_LSB, GR_FIB_RULE_LEN_W, rule->src_len);
  gr_fib_set_field(&beat[3], GR_FIB_RULE_DST_LEN_LSB, GR_FIB_RULE_LEN_W, rule->dst_len);
  gr_fib_set_field(&beat[3], GR_FIB_RULE_SPORT_LO_LSB, GR_FIB_RULE_PORT_W, rule->sport_lo);
  gr_fib_set_field(&beat[3], GR_FIB_RULE_SPORT_HI_LSB, GR_FIB_RULE_PORT_W, rule->sport_hi);
  gr_fib_set_field(&beat[3], GR_FIB_RULE_DPORT_LO_LSB, GR_FIB_RULE_PORT_W, rule->dport_lo);
  gr_fib_set_field(&beat[3], GR_FIB_RULE_DPORT_HI_LSB, GR_FIB_RULE_PORT_W, rule->dport_hi);
  gr_fib_set_field(&beat[3], GR_FIB_RULE_PROTOCOL_LSB, GR_FIB_RULE_PROTOCOL_W, rule->protocol);
  gr_fib_set_field(&beat[3], GR_FIB_RULE_PROTOCOL_ANY_LSB, 1u, rule->protocol_any);
  gr_fib_set_field(&beat[3], GR_FIB_RULE_DSCP_LSB, GR_FIB_RULE_DSCP_W, rule->dscp);
  gr_fib_set_field(&beat[3], GR_FIB_RULE_DSCP_ANY_LSB, 1u, rule->dscp_any);
  gr_fib_set_field(&beat[3], GR_FIB_RULE_PRIO_LSB, GR_FIB_RULE_PRIO_W, rule->prio);
  gr_fib_set_field(&beat[3], GR_FIB_RULE_PRIO_ANY_LSB, 1u, rule->prio_any);
}

/* ACL rule delete or counter read of one rule identifier */
static inline void gr_fib_cmd_acl_id(struct gr_fib_word128 *beat, enum gr_fib_opcode opcode,
                                     uint16_t tag, uint32_t id)
{
  gr_fib_cmd_head(beat, opcode, tag);
  gr_fib_set_field(beat, GR_FIB_CMD_ACL_ID_LSB, GR_FIB_CMD_ACL_ID_W, id);
}

/* ACL commit or discard */
static inline void gr_fib_cmd_acl_control(struct gr_fib_word128 *beat, enum gr_fib_opcode opcode,
                                          uint16_t tag)
{
  gr_fib_cmd_head(beat, opcode, tag);
}

/* The tuple uses the ACL_TUPLE register layout */
static inline void gr_fib_cmd_acl_tuple(struct gr_fib_word128 *beat, uint16_t tag, uint32_t table,
                                        uint32_t tuple)
{
  gr_fib_cmd_head(beat, GR_FIB_OP_ACL_TUPLE, tag);
  gr_fib_set_field(beat, GR_FIB_CMD_ACL_TABLE_LSB, GR_FIB_CMD_ACL_TABLE_W, table);
  gr_fib_set_field(beat, GR_FIB_CMD_ACL_TUPLE_LSB, GR_FIB_CMD_ACL_TUPLE_W, tuple);
}

static inline void gr_fib_cpl_unpack(const struct gr_fib_word128 *raw, struct gr_fib_cpl *cpl)
{
  cpl->tag = (uint16_t)gr_fib_get_field(raw, GR_FIB_CPL_TAG_LSB, GR_FIB_CPL_TAG_W);
  cpl->opcode = (uint8_t)gr_fib_get_field(raw, GR_FIB_CPL_OPCODE_LSB, GR_FIB_CPL_OPCODE_W);
  cpl->code = (uint8_t)gr_fib_get_field(raw, GR_FIB_CPL_CODE_LSB, GR_FIB_CPL_CODE_W);
  cpl->no_change = (uint8_t)gr_fib_get_field(raw, GR_FIB_CPL_NO_CHANGE_LSB, 1u);
  cpl->level = (uint8_t)gr_fib_get_field(raw, GR_FIB_CPL_LEVEL_LSB, GR_FIB_CPL_LEVEL_W);
  cpl->packets = gr_fib_get_field(raw, GR_FIB_CPL_PACKETS_LSB, GR_FIB_CPL_PACKETS_W);
  cpl->bytes = ((uint64_t)gr_fib_get_field(raw, GR_FIB_CPL_BYTES_LSB + 32u, 16u) << 32)
      | gr_fib_get_field(raw, GR_FIB_CPL_BYTES_LSB, 32u);
}

#ifdef __cplusplus
}
#endif

#endif
