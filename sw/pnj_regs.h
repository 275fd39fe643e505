#ifndef PNJ_REGS_H
#define PNJ_REGS_H

#include <stdint.h>

/* register offsets */
#define PNJ_ID 0x000u
#define PNJ_CTRL 0x004u
#define PNJ_HASH_SEED 0x008u
#define PNJ_STATUS 0x00Cu
#define PNJ_IRQ_STATUS 0x010u
#define PNJ_IRQ_ENABLE 0x014u
#define PNJ_ERR_MEM 0x018u
#define PNJ_ERR_ADDR 0x01Cu
#define PNJ_LOOKUPS 0x020u
#define PNJ_STALL_CYCLES 0x024u
#define PNJ_RECIRCULATIONS 0x028u
#define PNJ_LOST_WORDS 0x02Cu
#define PNJ_MAX_UPDATE_SLOTS 0x030u
#define PNJ_LAST_UPDATE_SLOTS 0x034u
#define PNJ_CMD_COUNT(s) (0x040u + 4u * (uint32_t)(s))
#define PNJ_PARITY_COUNT(m) (0x100u + 4u * (uint32_t)(m))
#define PNJ_OCCUPANCY(a) (0x400u + 4u * (uint32_t)(a))

#define PNJ_ID_VALUE 0x504E4A01u
#define PNJ_NUM_STATUS 8u
#define PNJ_NUM_MEM 78u
#define PNJ_NUM_ALLOC 23u

/* register fields */
#define PNJ_CTRL_MAINT_SHARE_SHIFT 0u
#define PNJ_CTRL_MAINT_SHARE_MASK 0x000000FFu
#define PNJ_CTRL_RESET 0x00000010u

#define PNJ_HASH_SEED_MASK 0x0000FFFFu
#define PNJ_HASH_SEED_RESET 0x0000FFFFu

#define PNJ_STATUS_SWEEP_DONE (1u << 0)
#define PNJ_STATUS_ENGINE_BUSY (1u << 1)

#define PNJ_IRQ_LOOKUP_PARITY (1u << 0)
#define PNJ_IRQ_CMD_FAILED (1u << 1)
#define PNJ_IRQ_LOST_WORDS (1u << 2)
#define PNJ_IRQ_UPDATE_PARITY (1u << 3)
#define PNJ_IRQ_ALL 0x0000000Fu

#define PNJ_ERR_MEM_VALID (1u << 31)
#define PNJ_ERR_MEM_ID_MASK 0x0000007Fu
#define PNJ_ERR_ADDR_MASK 0x0007FFFFu

/* memory ids */
#define PNJ_MEM_VRF 0u
#define PNJ_MEM_ROOT 1u
#define PNJ_MEM_WIDE(stage) (2u + (uint32_t)(stage) - 1u)
#define PNJ_MEM_COMPACT(stage) (12u + (uint32_t)(stage) - 1u)
#define PNJ_MEM_RESULT 22u
#define PNJ_MEM_GROUP 23u
#define PNJ_MEM_MEMBER 24u
#define PNJ_MEM_HOST(way) (25u + (uint32_t)(way))
#define PNJ_MEM_ACL_BOUND(field, level) (32u + 9u * (uint32_t)(field) + (uint32_t)(level))
#define PNJ_MEM_ACL_PROTO 68u
#define PNJ_MEM_ACL_DSCP 69u
#define PNJ_MEM_ACL_VECTOR(field) (70u + (uint32_t)(field))
#define PNJ_MEM_ACL_ACTION 76u
#define PNJ_MEM_ACL_VALID 77u

/* acl fields */
#define PNJ_ACL_FIELD_SRC_ADDR 0u
#define PNJ_ACL_FIELD_DST_ADDR 1u
#define PNJ_ACL_FIELD_SRC_PORT 2u
#define PNJ_ACL_FIELD_DST_PORT 3u
#define PNJ_ACL_FIELD_PROTO 4u
#define PNJ_ACL_FIELD_DSCP 5u

/* occupancy indices */
#define PNJ_ALLOC_ROOT 0u
#define PNJ_ALLOC_WIDE(stage) (1u + (uint32_t)(stage) - 1u)
#define PNJ_ALLOC_COMPACT(stage) (11u + (uint32_t)(stage) - 1u)
#define PNJ_ALLOC_RESULT 21u
#define PNJ_ALLOC_MEMBER 22u

/* opcodes */
#define PNJ_OP_ROUTE_ADD 0x01u
#define PNJ_OP_ROUTE_DELETE 0x02u
#define PNJ_OP_HOST_ADD 0x03u
#define PNJ_OP_HOST_DELETE 0x04u
#define PNJ_OP_ACL_WRITE 0x05u
#define PNJ_OP_ACL_DELETE 0x06u
#define PNJ_OP_ECMP_WRITE 0x07u

/* completion status */
#define PNJ_STATUS_OK 0u
#define PNJ_STATUS_MALFORMED 1u
#define PNJ_STATUS_NOT_FOUND 2u
#define PNJ_STATUS_NO_MEMORY 3u
#define PNJ_STATUS_TABLE_FULL 4u
#define PNJ_STATUS_IN_USE 5u
#define PNJ_STATUS_PARITY 6u
#define PNJ_STATUS_UNSUPPORTED 7u

/* malformed reasons */
#define PNJ_REASON_NONE 0u
#define PNJ_REASON_OPCODE 1u
#define PNJ_REASON_BEATS 2u
#define PNJ_REASON_LENGTH 3u
#define PNJ_REASON_HOST_BITS 4u
#define PNJ_REASON_RESERVED 5u
#define PNJ_REASON_COUNT 6u
#define PNJ_REASON_PORT_RANGE 7u
#define PNJ_REASON_INDEX 8u

#define PNJ_FAMILY_IPV4 0u
#define PNJ_FAMILY_IPV6 1u

/* command header */
#define PNJ_CMD_OPCODE_SHIFT 56u
#define PNJ_CMD_OPCODE_MASK 0xFFull
#define PNJ_CMD_ID_SHIFT 40u
#define PNJ_CMD_ID_MASK 0xFFFFull

/* route and host header body */
#define PNJ_ROUTE_FAMILY_SHIFT 39u
#define PNJ_ROUTE_VRF_SHIFT 27u
#define PNJ_ROUTE_VRF_MASK 0xFFFull
#define PNJ_ROUTE_LENGTH_SHIFT 19u
#define PNJ_ROUTE_LENGTH_MASK 0xFFull
#define PNJ_ROUTE_RESERVED_SHIFT 15u
#define PNJ_ROUTE_RESERVED_MASK 0xFull
#define PNJ_ROUTE_ECMP_SHIFT 14u
#define PNJ_ROUTE_VALUE_MASK 0x3FFFull
#define PNJ_NUM_GROUPS 1024u

/* acl write header body */
#define PNJ_ACL_RULE_SHIFT 30u
#define PNJ_ACL_RULE_MASK 0x3FFull
#define PNJ_ACL_ACTION_SHIFT 22u
#define PNJ_ACL_ACTION_MASK 0xFFull
#define PNJ_ACL_FAMILY_SHIFT 21u
#define PNJ_ACL_PROTO_ANY_SHIFT 20u
#define PNJ_ACL_PROTO_SHIFT 12u
#define PNJ_ACL_PROTO_MASK 0xFFull
#define PNJ_ACL_DSCP_ANY_SHIFT 11u
#define PNJ_ACL_DSCP_SHIFT 5u
#define PNJ_ACL_DSCP_MASK 0x3Full
#define PNJ_ACL_RESERVED_MASK 0x1Full
#define PNJ_ACL_BEATS 7u
#define PNJ_NUM_ACL_RULES 1024u

/* ecmp write header body */
#define PNJ_ECMP_GROUP_SHIFT 30u
#define PNJ_ECMP_GROUP_MASK 0x3FFull
#define PNJ_ECMP_COUNT_SHIFT 23u
#define PNJ_ECMP_COUNT_MASK 0x7Full
#define PNJ_ECMP_MAX_COUNT 64u
#define PNJ_ECMP_MEMBERS_PER_BEAT 4u
#define PNJ_NEXT_HOP_MASK 0x3FFFu

/* completion beat */
#define PNJ_CPL_DETAIL_SHIFT 40u
#define PNJ_CPL_DETAIL_MASK 0xFFull
#define PNJ_CPL_STATUS_SHIFT 32u
#define PNJ_CPL_STATUS_MASK 0xFull
#define PNJ_CPL_ID_SHIFT 16u
#define PNJ_CPL_ID_MASK 0xFFFFull
#define PNJ_CPL_OPCODE_SHIFT 8u
#define PNJ_CPL_OPCODE_MASK 0xFFull

/* 128-bit address as two 64-bit halves */
typedef struct {
  uint64_t high;
  uint64_t low;
} pnj_addr_t;

/* route result */
static inline uint32_t pnj_result_next_hop(uint32_t next_hop) {
  return next_hop & PNJ_NEXT_HOP_MASK;
}

static inline uint32_t pnj_result_group(uint32_t group) {
  return (1u << PNJ_ROUTE_ECMP_SHIFT) | (group & (PNJ_NUM_GROUPS - 1u));
}

static inline uint64_t pnj_cmd_header(uint32_t opcode, uint32_t cmd_id, uint64_t body) {
  return ((uint64_t)(opcode & PNJ_CMD_OPCODE_MASK) << PNJ_CMD_OPCODE_SHIFT) |
         ((uint64_t)(cmd_id & PNJ_CMD_ID_MASK) << PNJ_CMD_ID_SHIFT) | (body & 0xFFFFFFFFFFull);
}

/* route and host commands */
static inline unsigned pnj_route_beats(uint32_t family) {
  return family == PNJ_FAMILY_IPV6 ? 3u : 2u;
}

/*
 * Fills beats[] for a route or host command and returns the beat count. An
 * IPv4 prefix is taken from prefix.low bits 31:0. result is a value built by
 * pnj_result_next_hop() or pnj_result_group(), and must be 0 for a delete.
 */
static inline unsigned pnj_route_cmd(uint64_t *beats, uint32_t opcode, uint32_t cmd_id,
                                     uint32_t family, uint32_t vrf, uint32_t length,
                                     uint32_t result, pnj_addr_t prefix) {
  uint64_t body = ((uint64_t)(family & 1u) << PNJ_ROUTE_FAMILY_SHIFT) |
                  ((uint64_t)(vrf & PNJ_ROUTE_VRF_MASK) << PNJ_ROUTE_VRF_SHIFT) |
                  ((uint64_t)(length & PNJ_ROUTE_LENGTH_MASK) << PNJ_ROUTE_LENGTH_SHIFT) |
                  (uint64_t)(result & 0x7FFFu);
  beats[0] = pnj_cmd_header(opcode, cmd_id, body);
  if (family == PNJ_FAMILY_IPV6) {
    beats[1] = prefix.high;
    beats[2] = prefix.low;
    return 3u;
  }
  beats[1] = prefix.low & 0xFFFFFFFFull;
  return 2u;
}

/* acl commands */
typedef struct {
  uint32_t rule;
  uint32_t action;
  uint32_t family;
  uint32_t proto_any;
  uint32_t protocol;
  uint32_t dscp_any;
  uint32_t dscp;
  uint32_t src_port_lo;
  uint32_t src_port_hi;
  uint32_t dst_port_lo;
  uint32_t dst_port_hi;
  uint32_t src_len;
  uint32_t dst_len;
  pnj_addr_t src_prefix;
  pnj_addr_t dst_prefix;
} pnj_acl_rule_t;

/* Fills the seven beats of an ACL rule write and returns 7. */
static inline unsigned pnj_acl_write_cmd(uint64_t *beats, uint32_t cmd_id,
                                         const pnj_acl_rule_t *rule) {
  uint64_t body = ((uint64_t)(rule->rule & PNJ_ACL_RULE_MASK) << PNJ_ACL_RULE_SHIFT) |
                  ((uint64_t)(rule->action & PNJ_ACL_ACTION_MASK) << PNJ_ACL_ACTION_SHIFT) |
                  ((uint64_t)(rule->family & 1u) << PNJ_ACL_FAMILY_SHIFT) |
                  ((uint64_t)(rule->proto_any & 1u) << PNJ_ACL_PROTO_ANY_SHIFT) |
                  ((uint64_t)(rule->protocol & PNJ_ACL_PROTO_MASK) << PNJ_ACL_PROTO_SHIFT) |
                  ((uint64_t)(rule->dscp_any & 1u) << PNJ_ACL_DSCP_ANY_SHIFT) |
                  ((uint64_t)(rule->dscp & PNJ_ACL_DSCP_MASK) << PNJ_ACL_DSCP_SHIFT);
  beats[0] = pnj_cmd_header(PNJ_OP_ACL_WRITE, cmd_id, body);
  beats[1] = ((uint64_t)(rule->src_port_lo & 0xFFFFu) << 48) |
             ((uint64_t)(rule->src_port_hi & 0xFFFFu) << 32) |
             ((uint64_t)(rule->dst_port_lo & 0xFFFFu) << 16) |
             (uint64_t)(rule->dst_port_hi & 0xFFFFu);
  beats[2] = ((uint64_t)(rule->src_len & 0xFFu) << 8) | (uint64_t)(rule->dst_len & 0xFFu);
  beats[3] = rule->src_prefix.high;
  beats[4] = rule->src_prefix.low;
  beats[5] = rule->dst_prefix.high;
  beats[6] = rule->dst_prefix.low;
  return PNJ_ACL_BEATS;
}

static inline uint64_t pnj_acl_delete_cmd(uint32_t cmd_id, uint32_t rule) {
  return pnj_cmd_header(PNJ_OP_ACL_DELETE, cmd_id,
                        (uint64_t)(rule & PNJ_ACL_RULE_MASK) << PNJ_ACL_RULE_SHIFT);
}

/* ecmp group write */
static inline unsigned pnj_ecmp_beats(uint32_t count) {
  return 1u + (count + PNJ_ECMP_MEMBERS_PER_BEAT - 1u) / PNJ_ECMP_MEMBERS_PER_BEAT;
}

/* Fills beats[] (room for pnj_ecmp_beats(count)) and returns the beat count. */
static inline unsigned pnj_ecmp_write_cmd(uint64_t *beats, uint32_t cmd_id, uint32_t group,
                                          uint32_t count, const uint16_t *members) {
  unsigned total = pnj_ecmp_beats(count);
  uint32_t i;

  beats[0] = pnj_cmd_header(PNJ_OP_ECMP_WRITE, cmd_id,
                            ((uint64_t)(group & PNJ_ECMP_GROUP_MASK) << PNJ_ECMP_GROUP_SHIFT) |
                                ((uint64_t)(count & PNJ_ECMP_COUNT_MASK) << PNJ_ECMP_COUNT_SHIFT));
  for (i = 1u; i < total; i++) {
    beats[i] = 0u;
  }
  for (i = 0u; i < count; i++) {
    beats[1u + i / 4u] |= (uint64_t)(members[i] & PNJ_NEXT_HOP_MASK) << (16u * (i % 4u));
  }
  return total;
}

/* completion fields */
static inline uint32_t pnj_cpl_status(uint64_t beat) {
  return (uint32_t)((beat >> PNJ_CPL_STATUS_SHIFT) & PNJ_CPL_STATUS_MASK);
}

static inline uint32_t pnj_cpl_detail(uint64_t beat) {
  return (uint32_t)((beat >> PNJ_CPL_DETAIL_SHIFT) & PNJ_CPL_DETAIL_MASK);
}

static inline uint32_t pnj_cpl_cmd_id(uint64_t beat) {
  return (uint32_t)((beat >> PNJ_CPL_ID_SHIFT) & PNJ_CPL_ID_MASK);
}

static inline uint32_t pnj_cpl_opcode(uint64_t beat) {
  return (uint32_t)((beat >> PNJ_CPL_OPCODE_SHIFT) & PNJ_CPL_OPCODE_MASK);
}

/* ecmp hash and member choice */
static inline uint16_t pnj_hash_byte(uint16_t crc, uint8_t byte) {
  int bit;

  crc ^= (uint16_t)((uint16_t)byte << 8);
  for (bit = 0; bit < 8; bit++) {
    crc = (crc & 0x8000u) ? (uint16_t)((crc << 1) ^ 0x1021u) : (uint16_t)(crc << 1);
  }
  return crc;
}

static inline uint16_t pnj_hash_addr(uint16_t crc, pnj_addr_t addr) {
  int i;

  for (i = 56; i >= 0; i -= 8) {
    crc = pnj_hash_byte(crc, (uint8_t)(addr.high >> i));
  }
  for (i = 56; i >= 0; i -= 8) {
    crc = pnj_hash_byte(crc, (uint8_t)(addr.low >> i));
  }
  return crc;
}

/* IPv4 callers pass addresses with the upper 96 bits zero. */
static inline uint16_t pnj_ecmp_hash(uint16_t seed, pnj_addr_t dst, pnj_addr_t src,
                                     uint8_t protocol, uint16_t src_port, uint16_t dst_port) {
  uint16_t crc = pnj_hash_addr(seed, dst);

  crc = pnj_hash_addr(crc, src);
  crc = pnj_hash_byte(crc, protocol);
  crc = pnj_hash_byte(crc, (uint8_t)(src_port >> 8));
  crc = pnj_hash_byte(crc, (uint8_t)src_port);
  crc = pnj_hash_byte(crc, (uint8_t)(dst_port >> 8));
  crc = pnj_hash_byte(crc, (uint8_t)dst_port);
  return crc;
}

static inline uint32_t pnj_ecmp_member(uint16_t hash, uint32_t count) {
  return ((uint32_t)hash * count) >> 16;
}

#endif
