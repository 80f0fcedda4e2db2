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
          return (int)(uint32_t)cpl.data;
        default:
          return (int)(uint32_t)(cpl.data >> 32);
      }
    }
  }
  return (int)beat[beat_index & 1].word[word_index & 3];
}

#ifdef __cplusplus
}
#endif
