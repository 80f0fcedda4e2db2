/* gr_cmd testbench DPI support */

#include <stdio.h>
#include <stdlib.h>

#include "gr_fib_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

void gr_tb_exit(int code)
{
  fflush(stdout);
  exit(code);
}

/*
 * Kinds 0 to 5 pack beat 0 of a command through the header and return one
 * word of it. Kinds 6 to 9 unpack a completion given as four words and
 * return one group of its fields.
 */
int gr_tb_header_beat(int kind, int field0, int field1, int field2, int field3, int field4,
                      int field5, int field6, int beat_index, int word_index)
{
  struct gr_fib_word128 beat[2] = {{{0, 0, 0, 0}}, {{0, 0, 0, 0}}};
  const uint32_t prefix[4] = {(uint32_t)field5, (uint32_t)field6, 0u, 0u};
  uint16_t tag = (uint16_t)field0;
  uint32_t f1 = (uint32_t)field1;
  uint32_t f2 = (uint32_t)field2;
  uint32_t f3 = (uint32_t)field3;
  uint32_t f4 = (uint32_t)field4;

  switch (kind) {
    case 0:
    case 1:
      gr_fib_cmd_route(beat, kind == 0 ? GR_FIB_OP_ROUTE_ADD : GR_FIB_OP_ROUTE_DEL, tag,
                       f1 & 0x3ffu, (f1 >> 10) & 1u, f2 & 0xffu, (f2 >> 8) & 1u, f3 & 0xffffu,
                       f4 & 0xffu, prefix);
      break;
    case 2:
      gr_fib_cmd_nh_write(beat, tag, f1 & 0xffffu, ((uint64_t)f3 << 32) | f2);
      break;
    case 3:
      gr_fib_cmd_ecmp_bucket(&beat[0], tag, f1 & 0xfffu, f2 & 0x7fu, f3 & 0xffffu);
      break;
    case 4:
      gr_fib_cmd_ecmp_member(&beat[0], GR_FIB_OP_ECMP_ADD, tag, f1 & 0xfffu, f2 & 0xffffu);
      break;
    case 5:
      gr_fib_cmd_ecmp_replace(&beat[0], tag, f1 & 0xfffu, f2 & 0xffffu, f3 & 0xffffu);
      break;
    default: {
      struct gr_fib_word128 raw = {{(uint32_t)field0, f1, f2, f3}};
      struct gr_fib_cpl cpl;
      gr_fib_cpl_unpack(&raw, &cpl);
      switch (word_index) {
        case 0:
          return (int)(((uint32_t)cpl.opcode << 16) | cpl.tag);
        case 1:
          return (int)(((uint32_t)cpl.level << 9) | ((uint32_t)cpl.no_change << 8) | cpl.code);
        case 2:
          return (int)cpl.packets;
        case 3:
          return (int)(uint32_t)cpl.bytes;
        default:
          return (int)(uint32_t)(cpl.bytes >> 32);
      }
    }
  }
  return (int)beat[beat_index & 1].word[word_index & 3];
}

/*
 * Kinds 0 to 5 pack an ACL insert, delete, commit, discard, tuple and
 * counter read through the header and return one word of one beat.
 */
int gr_tb_header_acl(int kind, const int* field, int beat_index, int word_index)
{
  struct gr_fib_word128 beat[4];
  struct gr_fib_acl_rule rule;
  uint16_t tag = (uint16_t)field[0];
  const uint32_t* value = (const uint32_t*)field;

  for (unsigned index = 0; index < 4u; index++) {
    beat[index] = (struct gr_fib_word128){{0, 0, 0, 0}};
  }
  switch (kind) {
    case 0:
      rule.table = value[1] & 0x1fu;
      rule.id = value[2] & 0xffffu;
      rule.rank = value[3] & 0xffffu;
      rule.action = (enum gr_fib_acl_action)(value[4] & 3u);
      rule.ecmp = value[5] & 1u;
      rule.target = value[6] & 0xffffu;
      rule.tclass = value[7] & 7u;
      rule.vrf = value[8] & 0x3ffu;
      rule.family = value[9] & 1u;
      for (unsigned index = 0; index < 4u; index++) {
        rule.src[index] = value[10 + index];
        rule.dst[index] = value[14 + index];
      }
      rule.src_len = value[18] & 0xffu;
      rule.dst_len = (value[18] >> 8) & 0xffu;
      rule.sport_lo = value[19] & 0xffffu;
      rule.sport_hi = value[19] >> 16;
      rule.dport_lo = value[20] & 0xffffu;
      rule.dport_hi = value[20] >> 16;
      rule.protocol = value[21] & 0xffu;
      rule.protocol_any = (value[21] >> 8) & 1u;
      rule.dscp = (value[21] >> 9) & 0x3fu;
      rule.dscp_any = (value[21] >> 15) & 1u;
      rule.prio = (value[21] >> 16) & 7u;
      rule.prio_any = (value[21] >> 19) & 1u;
      gr_fib_cmd_acl_insert(beat, tag, &rule);
      break;
    case 1:
      gr_fib_cmd_acl_id(&beat[0], GR_FIB_OP_ACL_DELETE, tag, value[2] & 0xffffu);
      break;
    case 2:
      gr_fib_cmd_acl_control(&beat[0], GR_FIB_OP_ACL_COMMIT, tag);
      break;
    case 3:
      gr_fib_cmd_acl_control(&beat[0], GR_FIB_OP_ACL_DISCARD, tag);
      break;
    case 4:
      gr_fib_cmd_acl_tuple(&beat[0], tag, value[1] & 0x1fu, value[2] & GR_FIB_TUPLE_MASK);
      break;
    default:
      gr_fib_cmd_acl_id(&beat[0], GR_FIB_OP_CNT_READ, tag, value[2] & 0xffffu);
      break;
  }
  return (int)beat[beat_index & 3].word[word_index & 3];
}

#ifdef __cplusplus
}
#endif
