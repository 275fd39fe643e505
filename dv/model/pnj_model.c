#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#include "pnj_model_map.h"

#ifdef __cplusplus
extern "C" {
#endif

enum {
  OP_ROUTE_ADD = 1,
  OP_ROUTE_DELETE = 2,
  OP_HOST_ADD = 3,
  OP_HOST_DELETE = 4,
  OP_ACL_WRITE = 5,
  OP_ACL_DELETE = 6,
  OP_ECMP_WRITE = 7
};

enum {
  ST_OK = 0,
  ST_MALFORMED = 1,
  ST_NOT_FOUND = 2,
  ST_NO_MEMORY = 3,
  ST_TABLE_FULL = 4,
  ST_IN_USE = 5,
  ST_PARITY = 6,
  ST_UNSUPPORTED = 7
};

enum {
  RS_NONE = 0,
  RS_OPCODE = 1,
  RS_BEATS = 2,
  RS_LENGTH = 3,
  RS_HOST_BITS = 4,
  RS_RESERVED = 5,
  RS_COUNT = 6,
  RS_PORT_RANGE = 7,
  RS_INDEX = 8
};

enum { CH_NONE, CH_ROUTE, CH_HOST, CH_ACL, CH_ECMP };

#define NUM_TABLES 8192
#define NUM_RULES 1024
#define NUM_GROUPS 1024
#define MAX_MEMBERS 64
#define KEPT_BEATS 17
#define ACL_CLASS_BOUNDARIES 511
#define ACL_FIRST_MEM 32
#define ACL_LAST_MEM 77

typedef struct {
  int route_hit;
  int next_hop;
  int match_len;
  int acl_hit;
  int acl_rule;
  int acl_action;
} answer_t;

typedef struct {
  int vrf;
  int family;
  u128_t src;
  u128_t dst;
  int protocol;
  int src_port;
  int dst_port;
  int dscp;
  int seed;
} request_t;

typedef struct {
  int valid;
  int action;
  int family;
  int proto_any;
  int protocol;
  int dscp_any;
  int dscp;
  int src_port_lo;
  int src_port_hi;
  int dst_port_lo;
  int dst_port_hi;
  int src_len;
  int dst_len;
  u128_t src;
  u128_t dst;
} acl_rule_t;

typedef struct {
  int count;
  uint16_t members[MAX_MEMBERS];
} group_t;

/* one key of one table, with its value before and after the command */
typedef struct {
  int kind;
  int vrf;
  int family;
  int len;
  u128_t addr;
  int index;
  int old_present;
  int old_value;
  int new_present;
  int new_value;
  acl_rule_t old_rule;
  acl_rule_t new_rule;
  group_t old_group;
  group_t new_group;
} change_t;

typedef struct {
  uint64_t beats[KEPT_BEATS];
  int nbeats;
  int opcode;
  int cmd_id;
  int status;
  int detail;
  int alt;
  int done;
  change_t change;
} cmd_t;

typedef struct {
  map_t real[129];
  map_t mark[129];
  int routes;
} rtable_t;

typedef struct {
  rtable_t *tables[NUM_TABLES];
  map_t hosts;
  map_t subtree;
  acl_rule_t rules[NUM_RULES];
  u128_t acl_kept[4][2 * NUM_RULES];
  int acl_kept_count[4];
  int acl_repeats[4];
  group_t groups[NUM_GROUPS];
  cmd_t *log;
  int log_base;
  int log_count;
  int log_cap;
  int pending_beats;
  uint64_t beats[KEPT_BEATS];
  int host_full_threshold;
  int allow_no_memory;
  int parity_mem;
  long routes[2];
} model_t;

static model_t *models[2];
static model_t *cur;
static char message[1024];

/* addresses */

static const u128_t zero128 = {0, 0};

static int addr_width(int family) { return family ? 128 : 32; }

static int max_route_len(int family) { return family ? 127 : 32; }

static u128_t u128_shl(u128_t x, int n) {
  u128_t r;
  if (n == 0) {
    return x;
  }
  if (n >= 128) {
    return zero128;
  }
  if (n >= 64) {
    r.hi = x.lo << (n - 64);
    r.lo = 0;
    return r;
  }
  r.hi = (x.hi << n) | (x.lo >> (64 - n));
  r.lo = x.lo << n;
  return r;
}

static u128_t u128_or(u128_t a, u128_t b) {
  u128_t r = {a.hi | b.hi, a.lo | b.lo};
  return r;
}

static u128_t u128_add1(u128_t a) {
  u128_t r = a;
  r.lo++;
  if (r.lo == 0) {
    r.hi++;
  }
  return r;
}

static int u128_cmp(u128_t a, u128_t b) {
  if (a.hi != b.hi) {
    return a.hi < b.hi ? -1 : 1;
  }
  if (a.lo != b.lo) {
    return a.lo < b.lo ? -1 : 1;
  }
  return 0;
}

/* keep the top len bits of a width-bit value held in the low bits */
static u128_t pfx_mask(u128_t a, int len, int width) {
  u128_t r = zero128;
  if (len <= 0) {
    return r;
  }
  if (width == 32) {
    r.lo = (a.lo & 0xFFFFFFFFull) & ((0xFFFFFFFFull << (32 - (len > 32 ? 32 : len))) & 0xFFFFFFFFull);
    return r;
  }
  if (len >= 128) {
    return a;
  }
  if (len <= 64) {
    r.hi = a.hi & (len == 64 ? ~0ull : ~(~0ull >> len));
    return r;
  }
  r.hi = a.hi;
  r.lo = a.lo & ~(~0ull >> (len - 64));
  return r;
}

/* bits below the top len bits of a width-bit value set to one */
static u128_t pfx_last(u128_t a, int len, int width) {
  u128_t r = pfx_mask(a, len, width);
  u128_t ones;
  if (width == 32) {
    r.lo |= len >= 32 ? 0 : (0xFFFFFFFFull >> len);
    return r;
  }
  if (len >= 128) {
    return r;
  }
  if (len >= 64) {
    ones.hi = 0;
    ones.lo = len == 64 ? ~0ull : (~0ull >> (len - 64));
  } else {
    ones.hi = ~0ull >> len;
    ones.lo = ~0ull;
  }
  return u128_or(r, ones);
}

static u128_t addr_norm(u128_t a, int family) {
  if (!family) {
    a.hi = 0;
    a.lo &= 0xFFFFFFFFull;
  }
  return a;
}

/* the 128-bit value the ACL compares, IPv4 mapped into ::ffff:0:0/96 */
static u128_t acl_addr(u128_t a, int family) {
  u128_t r;
  if (family) {
    return a;
  }
  r.hi = 0;
  r.lo = 0x0000FFFF00000000ull | (a.lo & 0xFFFFFFFFull);
  return r;
}

/* route tables and binary search on prefix lengths */

static rtable_t *table_of(int vrf, int family, int create) {
  int index = ((vrf & 0xFFF) << 1) | (family & 1);
  if (!cur->tables[index] && create) {
    cur->tables[index] = (rtable_t *)calloc(1, sizeof(rtable_t));
  }
  return cur->tables[index];
}

static void bmp_compute(rtable_t *t, int family, int len, u128_t value, int *bmp_len, int *bmp_result) {
  int l;
  for (l = len; l >= 0; l--) {
    map_slot_t *s = map_find(&t->real[l], pfx_mask(value, l, addr_width(family)), 0);
    if (s) {
      *bmp_len = l;
      *bmp_result = s->v0;
      return;
    }
  }
  *bmp_len = -1;
  *bmp_result = 0;
}

static void marker_refresh(rtable_t *t, int family, int len, map_slot_t *marker) {
  bmp_compute(t, family, len, marker->key, &marker->v1, &marker->v2);
}

/* markers longer than len under prefix carry a best match that may change with it */
static void markers_refresh_under(rtable_t *t, int family, int len, u128_t prefix) {
  int width = addr_width(family);
  int m;
  for (m = len + 1; m <= max_route_len(family); m++) {
    map_t *marks = &t->mark[m];
    int span = m - len;
    if (marks->count == 0) {
      continue;
    }
    if (span <= 12 && (1u << span) < marks->count) {
      uint32_t suffix;
      for (suffix = 0; suffix < (1u << span); suffix++) {
        u128_t low = {0, suffix};
        map_slot_t *s = map_find(marks, u128_or(prefix, u128_shl(low, width - m)), 0);
        if (s) {
          marker_refresh(t, family, m, s);
        }
      }
    } else {
      uint32_t i;
      for (i = 0; i < marks->cap; i++) {
        map_slot_t *s = &marks->slots[i];
        if (s->used == SLOT_FULL && u128_eq(pfx_mask(s->key, len, width), prefix)) {
          marker_refresh(t, family, m, s);
        }
      }
    }
  }
}

static void markers_path(rtable_t *t, int family, int len, u128_t prefix, int delta) {
  int lo = 1;
  int hi = max_route_len(family);
  while (lo <= hi) {
    int mid = (lo + hi) / 2;
    if (mid == len) {
      break;
    }
    if (mid < len) {
      u128_t key = pfx_mask(prefix, mid, addr_width(family));
      int created;
      if (delta > 0) {
        map_slot_t *s = map_put(&t->mark[mid], key, 0, &created);
        s->v0++;
        if (created) {
          marker_refresh(t, family, mid, s);
        }
      } else {
        map_slot_t *s = map_find(&t->mark[mid], key, 0);
        if (s && --s->v0 == 0) {
          map_del(&t->mark[mid], s);
        }
      }
      lo = mid + 1;
    } else {
      hi = mid - 1;
    }
  }
}

static void subtree_count(int vrf, int len, u128_t prefix, int delta) {
  int depth;
  for (depth = 1; depth <= 11; depth++) {
    int offset = 8 + 6 * (depth - 1);
    int created;
    map_slot_t *s;
    if (len < offset) {
      break;
    }
    s = map_put(&cur->subtree, pfx_mask(prefix, offset, 128), (uint32_t)((vrf << 5) | depth), &created);
    s->v0 += delta;
    s->v1 += delta * len;
    if (s->v0 == 0) {
      map_del(&cur->subtree, s);
    }
  }
}

static int route_get(int vrf, int family, int len, u128_t prefix, int *result) {
  rtable_t *t = table_of(vrf, family, 0);
  map_slot_t *s;
  if (!t) {
    return 0;
  }
  s = map_find(&t->real[len], pfx_mask(prefix, len, addr_width(family)), 0);
  if (s && result) {
    *result = s->v0;
  }
  return s != NULL;
}

static void route_set(int vrf, int family, int len, u128_t prefix, int present, int result) {
  rtable_t *t = table_of(vrf, family, 1);
  u128_t key = pfx_mask(prefix, len, addr_width(family));
  map_slot_t *s = map_find(&t->real[len], key, 0);
  int created;

  if (present && s) {
    s->v0 = result;
  } else if (present) {
    s = map_put(&t->real[len], key, 0, &created);
    s->v0 = result;
    t->routes++;
    cur->routes[family]++;
    if (len > 0) {
      markers_path(t, family, len, key, 1);
    }
    if (family) {
      subtree_count(vrf, len, key, 1);
    }
  } else if (s) {
    map_del(&t->real[len], s);
    t->routes--;
    cur->routes[family]--;
    if (len > 0) {
      markers_path(t, family, len, key, -1);
    }
    if (family) {
      subtree_count(vrf, len, key, -1);
    }
  } else {
    return;
  }
  s = map_find(&t->mark[len], key, 0);
  if (s) {
    marker_refresh(t, family, len, s);
  }
  markers_refresh_under(t, family, len, key);
}

static int route_lpm(int vrf, int family, u128_t addr, int *len, int *result) {
  rtable_t *t = table_of(vrf, family, 0);
  int width = addr_width(family);
  int best_len = -1;
  int best_result = 0;
  int lo = 1;
  int hi = max_route_len(family);
  map_slot_t *s;

  if (!t) {
    return 0;
  }
  s = map_find(&t->real[0], zero128, 0);
  if (s) {
    best_len = 0;
    best_result = s->v0;
  }
  while (lo <= hi) {
    int mid = (lo + hi) / 2;
    u128_t key = pfx_mask(addr, mid, width);
    map_slot_t *real = map_find(&t->real[mid], key, 0);
    map_slot_t *marker = real ? NULL : map_find(&t->mark[mid], key, 0);
    if (real) {
      best_len = mid;
      best_result = real->v0;
      lo = mid + 1;
    } else if (marker) {
      best_len = marker->v1;
      best_result = marker->v2;
      lo = mid + 1;
    } else {
      hi = mid - 1;
    }
  }
  if (best_len < 0) {
    return 0;
  }
  *len = best_len;
  *result = best_result;
  return 1;
}

/* linear probe, used where the answer must ignore the longer routes */
static int route_lpm_below(int vrf, int family, u128_t addr, int limit, int *len, int *result) {
  rtable_t *t = table_of(vrf, family, 0);
  int l;
  if (!t) {
    return 0;
  }
  for (l = limit - 1 > max_route_len(family) ? max_route_len(family) : limit - 1; l >= 0; l--) {
    map_slot_t *s = map_find(&t->real[l], pfx_mask(addr, l, addr_width(family)), 0);
    if (s) {
      *len = l;
      *result = s->v0;
      return 1;
    }
  }
  return 0;
}

static void table_clear(rtable_t *t) {
  int l;
  for (l = 0; l <= 128; l++) {
    map_clear(&t->real[l]);
    map_clear(&t->mark[l]);
  }
}

/* host routes */

static uint32_t host_tag(int vrf, int family) { return (uint32_t)(((vrf & 0xFFF) << 1) | (family & 1)); }

static int host_get(int vrf, int family, u128_t addr, int *result) {
  map_slot_t *s = map_find(&cur->hosts, addr_norm(addr, family), host_tag(vrf, family));
  if (s && result) {
    *result = s->v0;
  }
  return s != NULL;
}

static void host_set(int vrf, int family, u128_t addr, int present, int result) {
  u128_t key = addr_norm(addr, family);
  map_slot_t *s = map_find(&cur->hosts, key, host_tag(vrf, family));
  int created;
  if (present) {
    s = map_put(&cur->hosts, key, host_tag(vrf, family), &created);
    s->v0 = result;
  } else if (s) {
    map_del(&cur->hosts, s);
  }
}

/* ecmp hash, crc-16 0x1021 msb first */

static uint16_t crc_byte(uint16_t crc, uint8_t byte) {
  int bit;
  for (bit = 7; bit >= 0; bit--) {
    int feedback = ((crc >> 15) & 1) ^ ((byte >> bit) & 1);
    crc = (uint16_t)(crc << 1);
    if (feedback) {
      crc ^= 0x1021;
    }
  }
  return crc;
}

static uint16_t crc_u128(uint16_t crc, u128_t a) {
  int i;
  for (i = 15; i >= 0; i--) {
    uint64_t half = i >= 8 ? a.hi : a.lo;
    crc = crc_byte(crc, (uint8_t)(half >> (8 * (i & 7))));
  }
  return crc;
}

static uint16_t ecmp_hash(const request_t *r) {
  uint16_t crc = (uint16_t)r->seed;
  crc = crc_u128(crc, addr_norm(r->dst, r->family));
  crc = crc_u128(crc, addr_norm(r->src, r->family));
  crc = crc_byte(crc, (uint8_t)r->protocol);
  crc = crc_byte(crc, (uint8_t)(r->src_port >> 8));
  crc = crc_byte(crc, (uint8_t)r->src_port);
  crc = crc_byte(crc, (uint8_t)(r->dst_port >> 8));
  crc = crc_byte(crc, (uint8_t)r->dst_port);
  return crc;
}

/* acl */

static int acl_prefix_match(u128_t addr, int addr_family, u128_t prefix, int len, int rule_family) {
  int effective = rule_family ? len : 96 + len;
  return u128_eq(pfx_mask(acl_addr(addr, addr_family), effective, 128),
                 pfx_mask(acl_addr(prefix, rule_family), effective, 128));
}

static int acl_rule_match(const acl_rule_t *rule, const request_t *r) {
  return rule->valid && acl_prefix_match(r->src, r->family, rule->src, rule->src_len, rule->family) &&
         acl_prefix_match(r->dst, r->family, rule->dst, rule->dst_len, rule->family) &&
         r->src_port >= rule->src_port_lo && r->src_port <= rule->src_port_hi &&
         r->dst_port >= rule->dst_port_lo && r->dst_port <= rule->dst_port_hi &&
         (rule->proto_any || rule->protocol == r->protocol) && (rule->dscp_any || rule->dscp == r->dscp);
}

typedef struct {
  u128_t lo;
  u128_t hi;
} range_t;

static range_t acl_field_range(const acl_rule_t *rule, int field) {
  range_t r;
  switch (field) {
    case 0:
      r.lo = pfx_mask(acl_addr(rule->src, rule->family), rule->family ? rule->src_len : 96 + rule->src_len, 128);
      r.hi = pfx_last(acl_addr(rule->src, rule->family), rule->family ? rule->src_len : 96 + rule->src_len, 128);
      break;
    case 1:
      r.lo = pfx_mask(acl_addr(rule->dst, rule->family), rule->family ? rule->dst_len : 96 + rule->dst_len, 128);
      r.hi = pfx_last(acl_addr(rule->dst, rule->family), rule->family ? rule->dst_len : 96 + rule->dst_len, 128);
      break;
    case 2:
      r.lo.hi = r.hi.hi = 0;
      r.lo.lo = (uint64_t)rule->src_port_lo;
      r.hi.lo = (uint64_t)rule->src_port_hi;
      break;
    default:
      r.lo.hi = r.hi.hi = 0;
      r.lo.lo = (uint64_t)rule->dst_port_lo;
      r.hi.lo = (uint64_t)rule->dst_port_hi;
      break;
  }
  return r;
}

static int cmp_u128_qsort(const void *a, const void *b) { return u128_cmp(*(const u128_t *)a, *(const u128_t *)b); }

/*
 * A boundary is where a class interval starts: the low end of a range unless it
 * is the bottom of the field, and the value after the high end unless that is
 * past the top of the field. With kept set, the boundaries that a delete or a
 * failed write may have left behind after a parity error are counted too, and
 * a boundary that a second parity error may have left in two ranks counts twice.
 */
static int acl_edges(const acl_rule_t *rule, int field, u128_t *values) {
  u128_t top;
  range_t range;
  int n = 0;
  top.hi = field < 2 ? ~0ull : 0;
  top.lo = field < 2 ? ~0ull : 0xFFFFull;
  range = acl_field_range(rule, field);
  if (!u128_eq(range.lo, zero128)) {
    values[n++] = range.lo;
  }
  if (!u128_eq(range.hi, top)) {
    values[n++] = u128_add1(range.hi);
  }
  return n;
}

static int acl_boundaries(const acl_rule_t *extra, int field, int kept) {
  static u128_t values[4 * (NUM_RULES + 1)];
  int n = 0;
  int distinct = 0;
  int i;

  for (i = 0; i <= NUM_RULES; i++) {
    const acl_rule_t *rule = i < NUM_RULES ? &cur->rules[i] : extra;
    if (rule && rule->valid) {
      n += acl_edges(rule, field, values + n);
    }
  }
  for (i = 0; kept && i < cur->acl_kept_count[field]; i++) {
    values[n++] = cur->acl_kept[field][i];
  }
  qsort(values, (size_t)n, sizeof(u128_t), cmp_u128_qsort);
  for (i = 0; i < n; i++) {
    if (i == 0 || !u128_eq(values[i], values[i - 1])) {
      distinct++;
    }
  }
  return distinct + (kept ? cur->acl_repeats[field] : 0);
}

static void acl_keep_edges(const acl_rule_t *rule, int repeats) {
  u128_t values[2];
  int field;
  int i;
  for (field = 0; field < 4; field++) {
    int n = acl_edges(rule, field, values);
    for (i = 0; i < n && cur->acl_kept_count[field] < 2 * NUM_RULES; i++) {
      cur->acl_kept[field][cur->acl_kept_count[field]++] = values[i];
    }
    cur->acl_repeats[field] += repeats;
  }
}

/* lookup */

static void resolve(int result, int len, const request_t *r, answer_t *a) {
  if (result & 0x4000) {
    const group_t *g = &cur->groups[result & 0x3FF];
    if (g->count == 0) {
      return;
    }
    a->route_hit = 1;
    a->next_hop = g->members[((uint32_t)ecmp_hash(r) * (uint32_t)g->count) >> 16];
    a->match_len = len;
    return;
  }
  a->route_hit = 1;
  a->next_hop = result & 0x3FFF;
  a->match_len = len;
}

/* route_limit 129 for a whole lookup, l for routes shorter than l only, -1 for no route */
static void evaluate(const request_t *r, int route_limit, answer_t *a) {
  int result;
  int len;
  int i;

  memset(a, 0, sizeof(*a));
  if (host_get(r->vrf, r->family, r->dst, &result)) {
    resolve(result, r->family ? 128 : 32, r, a);
  } else if (route_limit > 128) {
    if (route_lpm(r->vrf, r->family, addr_norm(r->dst, r->family), &len, &result)) {
      resolve(result, len, r, a);
    }
  } else if (route_limit >= 0) {
    if (route_lpm_below(r->vrf, r->family, addr_norm(r->dst, r->family), route_limit, &len, &result)) {
      resolve(result, len, r, a);
    }
  }
  for (i = 0; i < NUM_RULES; i++) {
    if (acl_rule_match(&cur->rules[i], r)) {
      a->acl_hit = 1;
      a->acl_rule = i;
      a->acl_action = cur->rules[i].action;
      break;
    }
  }
}

static int answer_eq(const answer_t *a, const answer_t *b) {
  return a->route_hit == b->route_hit && a->next_hop == b->next_hop && a->match_len == b->match_len &&
         a->acl_hit == b->acl_hit && a->acl_rule == b->acl_rule && a->acl_action == b->acl_action;
}

static int answer_text(char *buf, size_t size, const answer_t *a) {
  return snprintf(buf, size, "route_hit %d next_hop %d match_len %d acl_hit %d acl_rule %d acl_action %d",
                  a->route_hit, a->next_hop, a->match_len, a->acl_hit, a->acl_rule, a->acl_action);
}

/* changes */

static void change_apply(const change_t *c, int use_new) {
  int present = use_new ? c->new_present : c->old_present;
  int value = use_new ? c->new_value : c->old_value;
  switch (c->kind) {
    case CH_ROUTE:
      route_set(c->vrf, c->family, c->len, c->addr, present, value);
      break;
    case CH_HOST:
      host_set(c->vrf, c->family, c->addr, present, value);
      break;
    case CH_ACL:
      cur->rules[c->index] = use_new ? c->new_rule : c->old_rule;
      break;
    case CH_ECMP:
      cur->groups[c->index] = use_new ? c->new_group : c->old_group;
      break;
    default:
      break;
  }
}

/* command decode */

typedef struct {
  int opcode;
  int cmd_id;
  int reason;
  int family;
  int vrf;
  int len;
  int ecmp;
  int value;
  u128_t prefix;
  acl_rule_t rule;
  int index;
  group_t group;
} decoded_t;

static int lowest(int reason, int candidate) { return reason == RS_NONE || candidate < reason ? candidate : reason; }

static void decode(const uint64_t *beats, int nbeats, decoded_t *d) {
  uint64_t head = beats[0];
  int expected;
  int reason = RS_NONE;
  int i;

  memset(d, 0, sizeof(*d));
  d->opcode = (int)(head >> 56);
  d->cmd_id = (int)((head >> 40) & 0xFFFF);

  if (d->opcode < OP_ROUTE_ADD || d->opcode > OP_ECMP_WRITE) {
    d->reason = RS_OPCODE;
    return;
  }

  switch (d->opcode) {
    case OP_ROUTE_ADD:
    case OP_ROUTE_DELETE:
    case OP_HOST_ADD:
    case OP_HOST_DELETE:
      expected = ((head >> 39) & 1) ? 3 : 2;
      break;
    case OP_ACL_WRITE:
      expected = 7;
      break;
    case OP_ACL_DELETE:
      expected = 1;
      break;
    default: {
      int count = (int)((head >> 23) & 0x7F);
      if (count > MAX_MEMBERS) {
        d->reason = (head & 0x7FFFFF) ? RS_RESERVED : RS_COUNT;
        return;
      }
      expected = 1 + (count + 3) / 4;
      break;
    }
  }
  if (nbeats != expected) {
    d->reason = RS_BEATS;
    return;
  }

  switch (d->opcode) {
    case OP_ROUTE_ADD:
    case OP_ROUTE_DELETE:
    case OP_HOST_ADD:
    case OP_HOST_DELETE: {
      int host = d->opcode == OP_HOST_ADD || d->opcode == OP_HOST_DELETE;
      int add = d->opcode == OP_ROUTE_ADD || d->opcode == OP_HOST_ADD;
      d->family = (int)((head >> 39) & 1);
      d->vrf = (int)((head >> 27) & 0xFFF);
      d->len = (int)((head >> 19) & 0xFF);
      d->ecmp = (int)((head >> 14) & 1);
      d->value = (int)(head & 0x3FFF);
      if (d->family) {
        d->prefix.hi = beats[1];
        d->prefix.lo = beats[2];
      } else {
        d->prefix.hi = 0;
        d->prefix.lo = beats[1] & 0xFFFFFFFFull;
        if (beats[1] >> 32) {
          reason = lowest(reason, RS_RESERVED);
        }
      }
      if (host ? d->len != addr_width(d->family) : d->len > max_route_len(d->family)) {
        reason = lowest(reason, RS_LENGTH);
      } else if (!u128_eq(pfx_mask(d->prefix, d->len, addr_width(d->family)), d->prefix)) {
        reason = lowest(reason, RS_HOST_BITS);
      }
      if ((head >> 15) & 0xF) {
        reason = lowest(reason, RS_RESERVED);
      }
      if (!add && (head & 0x7FFF)) {
        reason = lowest(reason, RS_RESERVED);
      }
      if (add && d->ecmp && d->value >= NUM_GROUPS) {
        reason = lowest(reason, RS_INDEX);
      }
      break;
    }
    case OP_ACL_WRITE: {
      acl_rule_t *r = &d->rule;
      int limit;
      d->index = (int)((head >> 30) & 0x3FF);
      r->valid = 1;
      r->action = (int)((head >> 22) & 0xFF);
      r->family = (int)((head >> 21) & 1);
      r->proto_any = (int)((head >> 20) & 1);
      r->protocol = (int)((head >> 12) & 0xFF);
      r->dscp_any = (int)((head >> 11) & 1);
      r->dscp = (int)((head >> 5) & 0x3F);
      r->src_port_lo = (int)((beats[1] >> 48) & 0xFFFF);
      r->src_port_hi = (int)((beats[1] >> 32) & 0xFFFF);
      r->dst_port_lo = (int)((beats[1] >> 16) & 0xFFFF);
      r->dst_port_hi = (int)(beats[1] & 0xFFFF);
      r->src_len = (int)((beats[2] >> 8) & 0xFF);
      r->dst_len = (int)(beats[2] & 0xFF);
      r->src.hi = beats[3];
      r->src.lo = beats[4];
      r->dst.hi = beats[5];
      r->dst.lo = beats[6];
      if (head & 0x1F) {
        reason = lowest(reason, RS_RESERVED);
      }
      if (beats[2] >> 16) {
        reason = lowest(reason, RS_RESERVED);
      }
      if (!r->family) {
        if (beats[3] || beats[5] || (beats[4] >> 32) || (beats[6] >> 32)) {
          reason = lowest(reason, RS_RESERVED);
        }
        r->src = addr_norm(r->src, 0);
        r->dst = addr_norm(r->dst, 0);
      }
      limit = r->family ? 128 : 32;
      if (r->src_len > limit || r->dst_len > limit) {
        reason = lowest(reason, RS_LENGTH);
      } else if (!u128_eq(pfx_mask(r->src, r->src_len, addr_width(r->family)), r->src) ||
                 !u128_eq(pfx_mask(r->dst, r->dst_len, addr_width(r->family)), r->dst)) {
        reason = lowest(reason, RS_HOST_BITS);
      }
      if (r->src_port_lo > r->src_port_hi || r->dst_port_lo > r->dst_port_hi) {
        reason = lowest(reason, RS_PORT_RANGE);
      }
      break;
    }
    case OP_ACL_DELETE:
      d->index = (int)((head >> 30) & 0x3FF);
      if (head & 0x3FFFFFFF) {
        reason = lowest(reason, RS_RESERVED);
      }
      break;
    default:
      d->index = (int)((head >> 30) & 0x3FF);
      d->group.count = (int)((head >> 23) & 0x7F);
      if (head & 0x7FFFFF) {
        reason = lowest(reason, RS_RESERVED);
      }
      for (i = 0; i < 4 * (nbeats - 1); i++) {
        uint64_t lane = (beats[1 + i / 4] >> (16 * (i % 4))) & 0xFFFF;
        if (i < d->group.count) {
          d->group.members[i] = (uint16_t)(lane & 0x3FFF);
          if (lane >> 14) {
            reason = lowest(reason, RS_RESERVED);
          }
        } else if (lane) {
          reason = lowest(reason, RS_RESERVED);
        }
      }
      break;
  }
  d->reason = reason;
}

/* prediction */

static cmd_t *cmd_at(int index) {
  if (index < cur->log_base || index >= cur->log_base + cur->log_count) {
    return NULL;
  }
  return &cur->log[index - cur->log_base];
}

static void predict(cmd_t *c) {
  decoded_t d;
  change_t *ch = &c->change;
  int parity = cur->parity_mem >= 0 ? 1 << ST_PARITY : 0;

  decode(c->beats, c->nbeats, &d);
  c->opcode = d.opcode;
  c->cmd_id = d.cmd_id;
  c->status = ST_OK;
  c->detail = 0;
  c->alt = 0;
  memset(ch, 0, sizeof(*ch));
  ch->kind = CH_NONE;

  if (d.reason != RS_NONE) {
    c->status = ST_MALFORMED;
    c->detail = d.reason;
    return;
  }

  switch (d.opcode) {
    case OP_ROUTE_ADD:
    case OP_ROUTE_DELETE:
    case OP_HOST_ADD:
    case OP_HOST_DELETE: {
      int host = d.opcode == OP_HOST_ADD || d.opcode == OP_HOST_DELETE;
      int add = d.opcode == OP_ROUTE_ADD || d.opcode == OP_HOST_ADD;
      ch->kind = host ? CH_HOST : CH_ROUTE;
      ch->vrf = d.vrf;
      ch->family = d.family;
      ch->len = d.len;
      ch->addr = d.prefix;
      ch->old_present = host ? host_get(d.vrf, d.family, d.prefix, &ch->old_value)
                             : route_get(d.vrf, d.family, d.len, d.prefix, &ch->old_value);
      if (!ch->old_present) {
        ch->old_value = 0;
      }
      if (add) {
        ch->new_present = 1;
        ch->new_value = (d.ecmp << 14) | (d.ecmp ? d.value & 0x3FF : d.value);
        c->alt = parity;
        if (!host && cur->allow_no_memory) {
          c->alt |= 1 << ST_NO_MEMORY;
        }
        if (host && !ch->old_present && (int)cur->hosts.count >= cur->host_full_threshold) {
          c->alt |= 1 << ST_TABLE_FULL;
        }
      } else if (!ch->old_present) {
        /* the delete reads the words that would hold the entry, and one of them may be the bad word */
        c->status = ST_NOT_FOUND;
        c->alt = parity;
        ch->kind = CH_NONE;
        return;
      } else {
        c->alt = parity;
      }
      break;
    }
    case OP_ACL_WRITE: {
      int field;
      if (cur->rules[d.index].valid) {
        c->status = ST_IN_USE;
        return;
      }
      for (field = 0; field < 4; field++) {
        if (acl_boundaries(&d.rule, field, 0) > ACL_CLASS_BOUNDARIES) {
          c->status = ST_TABLE_FULL;
          return;
        }
      }
      ch->kind = CH_ACL;
      ch->index = d.index;
      ch->old_rule = cur->rules[d.index];
      ch->new_rule = d.rule;
      c->alt = parity;
      for (field = 0; field < 4; field++) {
        if (acl_boundaries(&d.rule, field, 1) > ACL_CLASS_BOUNDARIES) {
          c->alt |= 1 << ST_TABLE_FULL;
        }
      }
      break;
    }
    case OP_ACL_DELETE:
      if (!cur->rules[d.index].valid) {
        c->status = ST_NOT_FOUND;
        return;
      }
      ch->kind = CH_ACL;
      ch->index = d.index;
      ch->old_rule = cur->rules[d.index];
      memset(&ch->new_rule, 0, sizeof(ch->new_rule));
      c->alt = parity;
      break;
    default:
      ch->kind = CH_ECMP;
      ch->index = d.index;
      ch->old_group = cur->groups[d.index];
      ch->new_group = d.group;
      c->alt = parity | (cur->allow_no_memory ? 1 << ST_NO_MEMORY : 0);
      break;
  }
  change_apply(ch, 1);
}

static const char *status_name(int status) {
  static const char *names[] = {"OK", "MALFORMED", "NOT_FOUND", "NO_MEMORY", "TABLE_FULL", "IN_USE", "PARITY", "UNSUPPORTED"};
  return status >= 0 && status < 8 ? names[status] : "?";
}

/* instances and configuration */

static void model_free(model_t *m) {
  int i;
  model_t *saved = cur;
  cur = m;
  for (i = 0; i < NUM_TABLES; i++) {
    if (m->tables[i]) {
      table_clear(m->tables[i]);
      free(m->tables[i]);
    }
  }
  map_clear(&m->hosts);
  map_clear(&m->subtree);
  free(m->log);
  cur = saved;
}

static void model_init(model_t *m) {
  memset(m, 0, sizeof(*m));
  m->host_full_threshold = 16384;
  m->parity_mem = -1;
}

static void ensure(void) {
  if (!cur) {
    models[0] = (model_t *)malloc(sizeof(model_t));
    model_init(models[0]);
    cur = models[0];
  }
}

void pnj_model_select(int which) {
  ensure();
  which &= 1;
  if (!models[which]) {
    models[which] = (model_t *)malloc(sizeof(model_t));
    model_init(models[which]);
  }
  cur = models[which];
}

void pnj_model_reset(void) {
  int threshold;
  int allow;
  int parity;
  int which;
  ensure();
  threshold = cur->host_full_threshold;
  allow = cur->allow_no_memory;
  parity = cur->parity_mem;
  which = cur == models[1];
  model_free(cur);
  memset(cur, 0, sizeof(*cur));
  cur->host_full_threshold = threshold;
  cur->allow_no_memory = allow;
  cur->parity_mem = parity;
  models[which] = cur;
}

void pnj_model_config(int host_full_threshold, int allow_no_memory, int parity_mem) {
  ensure();
  cur->host_full_threshold = host_full_threshold;
  cur->allow_no_memory = allow_no_memory;
  cur->parity_mem = parity_mem;
}

const char *pnj_model_message(void) { return message; }

/* commands */

/* returns the command index on the last beat, -1 before it */
int pnj_model_cmd_beat(int64_t data, int last) {
  cmd_t *c;
  ensure();
  if (cur->pending_beats < KEPT_BEATS) {
    cur->beats[cur->pending_beats] = (uint64_t)data;
  }
  cur->pending_beats++;
  if (!last) {
    return -1;
  }
  if (cur->log_count == cur->log_cap) {
    cur->log_cap = cur->log_cap ? 2 * cur->log_cap : 64;
    cur->log = (cmd_t *)realloc(cur->log, (size_t)cur->log_cap * sizeof(cmd_t));
  }
  c = &cur->log[cur->log_count++];
  memset(c, 0, sizeof(*c));
  memcpy(c->beats, cur->beats, sizeof(c->beats));
  c->nbeats = cur->pending_beats;
  cur->pending_beats = 0;
  predict(c);
  return cur->log_base + cur->log_count - 1;
}

void pnj_model_cmd_expect(int index, int *opcode, int *cmd_id, int *status, int *detail, int *alt) {
  cmd_t *c;
  ensure();
  c = cmd_at(index);
  if (!c) {
    *opcode = *cmd_id = *status = *detail = *alt = -1;
    return;
  }
  *opcode = c->opcode;
  *cmd_id = c->cmd_id;
  *status = c->status;
  *detail = c->detail;
  *alt = c->alt;
}

static int valid_no_memory_detail(int detail, int kind) {
  if (kind == CH_ECMP) {
    return detail == 24;
  }
  return detail >= 1 && detail <= 22;
}

/*
 * Checks a completion. A failure the model cannot predict takes the command
 * back out, and the later commands are predicted again on the table without it.
 */
int pnj_model_cmd_complete(int index, int opcode, int cmd_id, int status, int detail) {
  cmd_t *c;
  int i;
  ensure();
  c = cmd_at(index);
  if (!c) {
    snprintf(message, sizeof(message), "completion for unknown command %d", index);
    return 0;
  }
  c->done = 1;
  if (opcode != c->opcode || cmd_id != c->cmd_id) {
    snprintf(message, sizeof(message), "command %d: expected opcode 0x%02x id 0x%04x, seen opcode 0x%02x id 0x%04x", index,
             c->opcode, c->cmd_id, opcode, cmd_id);
    return 0;
  }
  if (status == c->status) {
    if (detail != c->detail) {
      snprintf(message, sizeof(message), "command %d opcode 0x%02x: %s detail expected %d, seen %d", index, c->opcode,
               status_name(status), c->detail, detail);
      return 0;
    }
    if (status == ST_OK && c->opcode == OP_ACL_DELETE && cur->parity_mem >= ACL_FIRST_MEM &&
        cur->parity_mem <= ACL_LAST_MEM) {
      acl_keep_edges(&c->change.old_rule, 1);
    }
    return 1;
  }
  if (status >= 0 && status < 8 && ((c->alt >> status) & 1)) {
    int ok = 1;
    if (status == ST_NO_MEMORY && !valid_no_memory_detail(detail, c->change.kind)) {
      ok = 0;
    }
    if (status == ST_PARITY && cur->parity_mem >= 0 && detail != cur->parity_mem) {
      ok = 0;
    }
    if (status == ST_TABLE_FULL && detail != 0) {
      ok = 0;
    }
    if (!ok) {
      snprintf(message, sizeof(message), "command %d opcode 0x%02x: %s with detail %d not allowed", index, c->opcode,
               status_name(status), detail);
      return 0;
    }
    if (status == ST_PARITY && c->opcode == OP_ACL_WRITE && cur->parity_mem >= ACL_FIRST_MEM &&
        cur->parity_mem <= ACL_LAST_MEM) {
      acl_keep_edges(&c->change.new_rule, 1);
    }
    for (i = cur->log_base + cur->log_count - 1; i > index; i--) {
      change_apply(&cmd_at(i)->change, 0);
    }
    change_apply(&c->change, 0);
    c->change.kind = CH_NONE;
    c->status = status;
    c->detail = detail;
    for (i = index + 1; i < cur->log_base + cur->log_count; i++) {
      predict(cmd_at(i));
    }
    return 1;
  }
  snprintf(message, sizeof(message), "command %d opcode 0x%02x id 0x%04x: expected %s detail %d, seen %s detail %d", index,
           c->opcode, c->cmd_id, status_name(c->status), c->detail, status_name(status), detail);
  return 0;
}

/* forget commands that no lookup can still see either way */
void pnj_model_retire(int before) {
  int n;
  ensure();
  n = before - cur->log_base;
  if (n <= 0) {
    return;
  }
  if (n > cur->log_count) {
    n = cur->log_count;
  }
  memmove(cur->log, cur->log + n, (size_t)(cur->log_count - n) * sizeof(cmd_t));
  cur->log_count -= n;
  cur->log_base += n;
}

int pnj_model_cmd_count(void) {
  ensure();
  return cur->log_base + cur->log_count;
}

/* lookups */

static request_t make_request(int vrf, int family, int64_t src_hi, int64_t src_lo, int64_t dst_hi, int64_t dst_lo,
                              int protocol, int src_port, int dst_port, int dscp, int seed) {
  request_t r;
  r.vrf = vrf & 0xFFF;
  r.family = family & 1;
  r.src.hi = (uint64_t)src_hi;
  r.src.lo = (uint64_t)src_lo;
  r.dst.hi = (uint64_t)dst_hi;
  r.dst.lo = (uint64_t)dst_lo;
  r.src = addr_norm(r.src, r.family);
  r.dst = addr_norm(r.dst, r.family);
  r.protocol = protocol & 0xFF;
  r.src_port = src_port & 0xFFFF;
  r.dst_port = dst_port & 0xFFFF;
  r.dscp = dscp & 0x3F;
  r.seed = seed & 0xFFFF;
  return r;
}

/*
 * Each in-flight command changes one key and is applied or not independently
 * of the others, so a key can hold its value from before the first of them or
 * the value that any one of them writes. The answers reachable this way are
 * searched key by key rather than by enumerating every subset.
 */

#define MAX_OPTIONS 64

typedef struct {
  int first;
  int last;
} window_t;

typedef struct {
  int present;
  int value;
} option_t;

static int key_options(const window_t *w, int kind, int vrf, int family, int len, u128_t key, option_t *opts) {
  int n = 0;
  int i;
  int width = addr_width(family);
  for (i = w->first; i < w->last; i++) {
    const change_t *c = &cmd_at(i)->change;
    if (c->kind != kind || c->vrf != vrf || c->family != family) {
      continue;
    }
    if (kind == CH_ROUTE && (c->len != len || !u128_eq(pfx_mask(c->addr, len, width), key))) {
      continue;
    }
    if (kind == CH_HOST && !u128_eq(addr_norm(c->addr, family), key)) {
      continue;
    }
    if (n == 0) {
      opts[n].present = c->old_present;
      opts[n++].value = c->old_value;
    }
    if (n < MAX_OPTIONS) {
      opts[n].present = c->new_present;
      opts[n++].value = c->new_value;
    }
  }
  if (n == 0) {
    opts[0].present = kind == CH_ROUTE ? route_get(vrf, family, len, key, &opts[0].value)
                                       : host_get(vrf, family, key, &opts[0].value);
    n = 1;
  }
  return n;
}

static int can_be_absent(const option_t *opts, int n) {
  int i;
  for (i = 0; i < n; i++) {
    if (!opts[i].present) {
      return 1;
    }
  }
  return 0;
}

static int group_options(const window_t *w, int group, const group_t **opts) {
  int n = 0;
  int i;
  for (i = w->first; i < w->last; i++) {
    const change_t *c = &cmd_at(i)->change;
    if (c->kind != CH_ECMP || c->index != group) {
      continue;
    }
    if (n == 0) {
      opts[n++] = &c->old_group;
    }
    if (n < MAX_OPTIONS) {
      opts[n++] = &c->new_group;
    }
  }
  if (n == 0) {
    opts[n++] = &cur->groups[group];
  }
  return n;
}

/* can this result resolve to the route part of the answer seen */
static int resolves_to(const window_t *w, int result, int len, const request_t *r, const answer_t *seen) {
  const group_t *groups[MAX_OPTIONS];
  int n;
  int i;
  if (!(result & 0x4000)) {
    return seen->route_hit && seen->next_hop == (result & 0x3FFF) && seen->match_len == len;
  }
  n = group_options(w, result & 0x3FF, groups);
  for (i = 0; i < n; i++) {
    if (groups[i]->count == 0) {
      if (!seen->route_hit && seen->next_hop == 0 && seen->match_len == 0) {
        return 1;
      }
    } else if (seen->route_hit && seen->match_len == len &&
               seen->next_hop == groups[i]->members[((uint32_t)ecmp_hash(r) * (uint32_t)groups[i]->count) >> 16]) {
      return 1;
    }
  }
  return 0;
}

static int route_part_possible(const window_t *w, const request_t *r, int route_limit, const answer_t *seen) {
  option_t host[MAX_OPTIONS];
  option_t opts[MAX_OPTIONS];
  int nhost = key_options(w, CH_HOST, r->vrf, r->family, 128, r->dst, host);
  int top = route_limit > max_route_len(r->family) ? max_route_len(r->family) : route_limit - 1;
  int longer_absent = 1;
  int len;
  int i;

  for (i = 0; i < nhost; i++) {
    if (host[i].present && resolves_to(w, host[i].value, r->family ? 128 : 32, r, seen)) {
      return 1;
    }
  }
  if (!can_be_absent(host, nhost)) {
    return 0;
  }
  for (len = top; len >= 0 && longer_absent; len--) {
    u128_t key = pfx_mask(r->dst, len, addr_width(r->family));
    int n = key_options(w, CH_ROUTE, r->vrf, r->family, len, key, opts);
    for (i = 0; i < n; i++) {
      if (opts[i].present && resolves_to(w, opts[i].value, len, r, seen)) {
        return 1;
      }
    }
    longer_absent = can_be_absent(opts, n);
  }
  return longer_absent && !seen->route_hit && seen->next_hop == 0 && seen->match_len == 0;
}

static int acl_part_possible(const window_t *w, const request_t *r, const answer_t *seen) {
  int rule;
  int i;
  for (rule = 0; rule < NUM_RULES; rule++) {
    const acl_rule_t *states[MAX_OPTIONS];
    int n = 0;
    int can_miss = 0;
    int can_hit = 0;
    for (i = w->first; i < w->last; i++) {
      const change_t *c = &cmd_at(i)->change;
      if (c->kind == CH_ACL && c->index == rule) {
        if (n == 0) {
          states[n++] = &c->old_rule;
        }
        if (n < MAX_OPTIONS) {
          states[n++] = &c->new_rule;
        }
      }
    }
    if (n == 0) {
      states[n++] = &cur->rules[rule];
    }
    for (i = 0; i < n; i++) {
      if (!acl_rule_match(states[i], r)) {
        can_miss = 1;
      } else if (seen->acl_hit && seen->acl_rule == rule && seen->acl_action == states[i]->action) {
        can_hit = 1;
      }
    }
    if (can_hit) {
      return 1;
    }
    if (!can_miss) {
      return 0;
    }
  }
  return !seen->acl_hit && seen->acl_rule == 0 && seen->acl_action == 0;
}

/*
 * Judges one response. Commands from first_optional on were in flight for the
 * lookup, each applied or not, and every earlier one is applied.
 */
int pnj_model_lookup_check(int vrf, int family, int64_t src_hi, int64_t src_lo, int64_t dst_hi, int64_t dst_lo,
                           int protocol, int src_port, int dst_port, int dscp, int seed, int first_optional,
                           int route_limit, int route_hit, int next_hop, int match_len, int acl_hit, int acl_rule,
                           int acl_action) {
  request_t r = make_request(vrf, family, src_hi, src_lo, dst_hi, dst_lo, protocol, src_port, dst_port, dscp, seed);
  answer_t seen = {route_hit, next_hop, match_len, acl_hit, acl_rule, acl_action};
  answer_t expected;
  window_t w;
  int route_ok;
  int acl_ok;
  int in_flight = 0;
  int i;
  size_t used;

  ensure();
  evaluate(&r, route_limit, &expected);
  if (answer_eq(&expected, &seen)) {
    return 1;
  }
  w.first = first_optional < cur->log_base ? cur->log_base : first_optional;
  w.last = cur->log_base + cur->log_count;
  for (i = w.first; i < w.last; i++) {
    in_flight += cmd_at(i)->change.kind != CH_NONE;
  }
  route_ok = route_part_possible(&w, &r, route_limit, &seen);
  acl_ok = acl_part_possible(&w, &r, &seen);
  if (route_ok && acl_ok) {
    return 1;
  }
  used = (size_t)snprintf(message, sizeof(message), "%s wrong, expected ", route_ok ? "acl answer" : "route answer");
  used += (size_t)answer_text(message + used, sizeof(message) - used, &expected);
  used += (size_t)snprintf(message + used, sizeof(message) - used, " (%d updates in flight), seen ", in_flight);
  answer_text(message + used, sizeof(message) - used, &seen);
  return 0;
}

/*
 * The stricter reading of the ordering rule: updates are applied in command
 * order, so the answer must be that of the table with a leading part of the
 * updates in flight applied, the same part for the route and the ACL answer.
 * Returns 2 where an update in flight may still fail in a way the model does
 * not predict, and the answer is then not judged.
 */
int pnj_model_lookup_check_ordered(int vrf, int family, int64_t src_hi, int64_t src_lo, int64_t dst_hi, int64_t dst_lo,
                                   int protocol, int src_port, int dst_port, int dscp, int seed, int first_optional,
                                   int route_limit, int route_hit, int next_hop, int match_len, int acl_hit,
                                   int acl_rule, int acl_action) {
  request_t r = make_request(vrf, family, src_hi, src_lo, dst_hi, dst_lo, protocol, src_port, dst_port, dscp, seed);
  answer_t seen = {route_hit, next_hop, match_len, acl_hit, acl_rule, acl_action};
  answer_t a;
  int first;
  int last;
  int found = 0;
  int i;
  size_t used;

  ensure();
  first = first_optional < cur->log_base ? cur->log_base : first_optional;
  last = cur->log_base + cur->log_count;
  for (i = first; i < last; i++) {
    if (!cmd_at(i)->done && cmd_at(i)->alt) {
      return 2;
    }
  }

  /* the whole window applied is the table as it stands, the part seen by most lookups */
  evaluate(&r, route_limit, &a);
  if (answer_eq(&a, &seen)) {
    return 1;
  }

  /* undo the window from its end, judging each leading part on the way, then apply it again */
  for (i = last - 1; i >= first; i--) {
    change_apply(&cmd_at(i)->change, 0);
    if (!found) {
      evaluate(&r, route_limit, &a);
      found = answer_eq(&a, &seen);
    }
  }
  for (i = first; i < last; i++) {
    change_apply(&cmd_at(i)->change, 1);
  }
  if (found) {
    return 1;
  }

  used = (size_t)snprintf(message, sizeof(message), "answer of no leading part of the %d commands in flight, seen ",
                          last - first);
  used += (size_t)answer_text(message + used, sizeof(message) - used, &seen);
  used += (size_t)snprintf(message + used, sizeof(message) - used, "; by leading part:");
  for (i = last; i >= first && used < sizeof(message) - 80; i--) {
    if (i < last) {
      change_apply(&cmd_at(i)->change, 0);
    }
    evaluate(&r, route_limit, &a);
    used += (size_t)snprintf(message + used, sizeof(message) - used, " [%d] hit %d nh %d len %d acl %d/%d",
                             i - first, a.route_hit, a.next_hop, a.match_len, a.acl_hit, a.acl_rule);
  }
  for (i = i + 1; i < last; i++) {
    change_apply(&cmd_at(i)->change, 1);
  }
  return 0;
}

/*
 * The leading-part check against a case the independent rule lets pass:
 * 10.0.0.0/8 held, then an add of 10.1.0.0/16 and a delete of the /8 in
 * flight. A miss of 10.1.2.3 needs the delete without the add before it.
 */
int pnj_model_order_selftest(void) {
  model_t *saved;
  model_t scratch;
  int errors = 0;
  int index;

  ensure();
  saved = cur;
  model_init(&scratch);
  cur = &scratch;
  message[0] = 0;

  pnj_model_cmd_beat((int64_t)(0x01ull << 56 | 1ull << 40 | 8ull << 19 | 1), 0);
  index = pnj_model_cmd_beat(0x0A000000ll, 1);
  pnj_model_cmd_complete(index, 0x01, 1, ST_OK, 0);
  pnj_model_cmd_beat((int64_t)(0x01ull << 56 | 2ull << 40 | 16ull << 19 | 2), 0);
  pnj_model_cmd_beat(0x0A010000ll, 1);
  pnj_model_cmd_beat((int64_t)(0x02ull << 56 | 3ull << 40 | 8ull << 19), 0);
  pnj_model_cmd_beat(0x0A000000ll, 1);

  if (!pnj_model_lookup_check(0, 0, 0, 0, 0, 0x0A010203ll, 6, 1, 2, 0, 0xFFFF, 1, 129, 0, 0, 0, 0, 0, 0)) {
    errors++;
  }
  if (pnj_model_lookup_check_ordered(0, 0, 0, 0, 0, 0x0A010203ll, 6, 1, 2, 0, 0xFFFF, 1, 129, 0, 0, 0, 0, 0, 0) != 0) {
    errors++;
  }
  if (pnj_model_lookup_check_ordered(0, 0, 0, 0, 0, 0x0A010203ll, 6, 1, 2, 0, 0xFFFF, 1, 129, 1, 1, 8, 0, 0, 0) != 1 ||
      pnj_model_lookup_check_ordered(0, 0, 0, 0, 0, 0x0A010203ll, 6, 1, 2, 0, 0xFFFF, 1, 129, 1, 2, 16, 0, 0, 0) != 1) {
    errors++;
  }
  if (pnj_model_lookup_check_ordered(0, 0, 0, 0, 0, 0x0A020203ll, 6, 1, 2, 0, 0xFFFF, 1, 129, 1, 1, 8, 0, 0, 0) != 1 ||
      pnj_model_lookup_check_ordered(0, 0, 0, 0, 0, 0x0A020203ll, 6, 1, 2, 0, 0xFFFF, 1, 129, 0, 0, 0, 0, 0, 0) != 1) {
    errors++;
  }
  if (errors) {
    snprintf(message, sizeof(message), "%d of 4 checks of the leading-part rule wrong", errors);
  }
  model_free(&scratch);
  cur = saved;
  return errors;
}

/*
 * CPU time of the calling thread, for the testbench's account of what a check
 * costs. A simulator that runs threads of its own would add their time to a
 * process clock.
 */
double pnj_model_cpu_seconds(void) {
  struct timespec t;
  if (clock_gettime(CLOCK_THREAD_CPUTIME_ID, &t) != 0) {
    return 0.0;
  }
  return (double)t.tv_sec + 1e-9 * (double)t.tv_nsec;
}

void pnj_model_lookup(int vrf, int family, int64_t src_hi, int64_t src_lo, int64_t dst_hi, int64_t dst_lo, int protocol,
                      int src_port, int dst_port, int dscp, int seed, int *route_hit, int *next_hop, int *match_len,
                      int *acl_hit, int *acl_rule, int *acl_action) {
  request_t r = make_request(vrf, family, src_hi, src_lo, dst_hi, dst_lo, protocol, src_port, dst_port, dscp, seed);
  answer_t a;
  ensure();
  evaluate(&r, 129, &a);
  *route_hit = a.route_hit;
  *next_hop = a.next_hop;
  *match_len = a.match_len;
  *acl_hit = a.acl_hit;
  *acl_rule = a.acl_rule;
  *acl_action = a.acl_action;
}

int pnj_model_hash(int seed, int family, int64_t src_hi, int64_t src_lo, int64_t dst_hi, int64_t dst_lo, int protocol,
                   int src_port, int dst_port) {
  request_t r = make_request(0, family, src_hi, src_lo, dst_hi, dst_lo, protocol, src_port, dst_port, 0, seed);
  return ecmp_hash(&r);
}

/*
 * An IPv6 walk goes past its depth-10 node when a node exists at depth 11 on
 * its path and no node above it is a tail, that is the only prefix of its
 * subtree within 24 bits of the node's offset.
 */
int pnj_model_recirculates(int vrf, int64_t dst_hi, int64_t dst_lo) {
  u128_t addr = {(uint64_t)dst_hi, (uint64_t)dst_lo};
  int depth;
  ensure();
  for (depth = 1; depth <= 11; depth++) {
    int offset = 8 + 6 * (depth - 1);
    map_slot_t *s = map_find(&cur->subtree, pfx_mask(addr, offset, 128), (uint32_t)((vrf << 5) | depth));
    if (!s) {
      return 0;
    }
    if (depth <= 10 && s->v0 == 1 && s->v1 - offset <= 24) {
      return 0;
    }
  }
  return 1;
}

/* host table buckets: crc-16 msb first, 0x1021 for way 0 and 0x8BB7 for way 1, from 0xFFFF */

static uint16_t crc_byte_poly(uint16_t crc, uint8_t byte, uint16_t poly) {
  int bit;
  for (bit = 7; bit >= 0; bit--) {
    int feedback = ((crc >> 15) & 1) ^ ((byte >> bit) & 1);
    crc = (uint16_t)(crc << 1);
    if (feedback) {
      crc ^= poly;
    }
  }
  return crc;
}

static int host_bucket(int way, int buckets, int vrf, int family, u128_t addr) {
  uint16_t poly = way ? 0x8BB7 : 0x1021;
  uint16_t crc = 0xFFFF;
  int i;
  addr = addr_norm(addr, family);
  crc = crc_byte_poly(crc, (uint8_t)((vrf >> 8) & 0xF), poly);
  crc = crc_byte_poly(crc, (uint8_t)vrf, poly);
  crc = crc_byte_poly(crc, (uint8_t)(family & 1), poly);
  for (i = 15; i >= 0; i--) {
    uint64_t half = i >= 8 ? addr.hi : addr.lo;
    crc = crc_byte_poly(crc, (uint8_t)(half >> (8 * (i & 7))), poly);
  }
  return (int)(((uint32_t)crc * (uint32_t)buckets) >> 16);
}

int pnj_model_host_bucket(int way, int buckets, int vrf, int family, int64_t hi, int64_t lo) {
  u128_t addr = {(uint64_t)hi, (uint64_t)lo};
  return host_bucket(way, buckets, vrf, family, addr);
}

/*
 * Searches keys from position start on for one whose bucket in way 0 is
 * bucket0 and in way 1 is bucket1 (-1 for any), under the IPv6 prefix
 * 2001:db8::/32 or the IPv4 prefix 10.0.0.0/8. Returns the next position, or
 * -1 when none was found within the limit.
 */
int64_t pnj_model_host_find(int buckets, int vrf, int family, int bucket0, int bucket1, int64_t start, int64_t *hi,
                            int64_t *lo) {
  uint64_t position;
  for (position = (uint64_t)start; position < (uint64_t)start + (1ull << 26); position++) {
    uint64_t mixed = map_mix(position);
    u128_t addr;
    if (family) {
      addr.hi = 0x20010DB800000000ull | (mixed >> 32);
      addr.lo = map_mix(mixed);
    } else {
      addr.hi = 0;
      addr.lo = 0x0A000000ull | (mixed & 0xFFFFFFull);
    }
    if ((bucket0 < 0 || host_bucket(0, buckets, vrf, family, addr) == bucket0) &&
        (bucket1 < 0 || host_bucket(1, buckets, vrf, family, addr) == bucket1)) {
      *hi = (int64_t)addr.hi;
      *lo = (int64_t)addr.lo;
      return (int64_t)(position + 1);
    }
  }
  return -1;
}

/* routes of at least length offset under the prefix of that length */
int pnj_model_routes_under(int vrf, int family, int offset, int64_t hi, int64_t lo) {
  u128_t prefix = {(uint64_t)hi, (uint64_t)lo};
  rtable_t *t;
  int width = addr_width(family);
  int count = 0;
  int len;
  ensure();
  t = table_of(vrf, family, 0);
  if (!t || offset > max_route_len(family)) {
    return 0;
  }
  prefix = pfx_mask(addr_norm(prefix, family), offset, width);
  for (len = offset; len <= max_route_len(family); len++) {
    map_t *m = &t->real[len];
    uint32_t i;
    for (i = 0; i < m->cap && m->count > 0; i++) {
      if (m->slots[i].used == SLOT_FULL && u128_eq(pfx_mask(m->slots[i].key, offset, width), prefix)) {
        count++;
      }
    }
  }
  return count;
}

/* table queries for the walker */

int pnj_model_route_find(int vrf, int family, int len, int64_t hi, int64_t lo) {
  u128_t prefix = {(uint64_t)hi, (uint64_t)lo};
  int result;
  ensure();
  if (len < 0 || len > 128) {
    return -1;
  }
  return route_get(vrf, family, len, addr_norm(prefix, family), &result) ? result : -1;
}

int pnj_model_route_count(int vrf, int family) {
  rtable_t *t;
  ensure();
  if (vrf < 0) {
    return (int)cur->routes[family & 1];
  }
  t = table_of(vrf, family, 0);
  return t ? t->routes : 0;
}

int pnj_model_host_count(void) {
  ensure();
  return (int)cur->hosts.count;
}

/* self test against the worked examples of the interface specification */

int pnj_model_selftest(void) {
  static const struct {
    int seed;
    int family;
    uint64_t dst_hi, dst_lo, src_hi, src_lo;
    int protocol, src_port, dst_port;
    int hash;
    int member5;
    int member64;
  } cases[] = {
      {0xFFFF, 0, 0, 0xC0000201ull, 0, 0xC6336407ull, 6, 49152, 443, 0x7720, 2, 29},
      {0x1234, 0, 0, 0xC0000201ull, 0, 0xC6336407ull, 6, 49152, 443, 0xE7B2, 4, -1},
      {0xFFFF, 1, 0x20010DB800000000ull, 1, 0x20010DB800010000ull, 2, 17, 1024, 53, 0x8907, 2, 34},
  };
  const char *check = "123456789";
  uint16_t crc = 0xFFFF;
  int errors = 0;
  size_t i;

  message[0] = 0;
  for (i = 0; check[i]; i++) {
    crc = crc_byte(crc, (uint8_t)check[i]);
  }
  if (crc != 0x29B1) {
    snprintf(message, sizeof(message), "check string crc 0x%04x, expected 0x29B1", crc);
    errors++;
  }
  for (i = 0; i < sizeof(cases) / sizeof(cases[0]); i++) {
    int hash = pnj_model_hash(cases[i].seed, cases[i].family, (int64_t)cases[i].src_hi, (int64_t)cases[i].src_lo,
                              (int64_t)cases[i].dst_hi, (int64_t)cases[i].dst_lo, cases[i].protocol, cases[i].src_port,
                              cases[i].dst_port);
    int member5 = (int)(((uint32_t)hash * 5u) >> 16);
    int member64 = (int)(((uint32_t)hash * 64u) >> 16);
    if (hash != cases[i].hash || member5 != cases[i].member5 ||
        (cases[i].member64 >= 0 && member64 != cases[i].member64)) {
      snprintf(message, sizeof(message), "example %d: hash 0x%04x members %d and %d, expected 0x%04x, %d and %d", (int)i,
               hash, member5, member64, cases[i].hash, cases[i].member5, cases[i].member64);
      errors++;
    }
  }
  return errors;
}

/* self test of the ACL rules of the interface specification, on a scratch model */

static void acl_beats(uint64_t *beats, int index, int action, int family, const acl_rule_t *r) {
  beats[0] = ((uint64_t)OP_ACL_WRITE << 56) | ((uint64_t)(index & 0x3FF) << 30) | ((uint64_t)(action & 0xFF) << 22) |
             ((uint64_t)family << 21) | ((uint64_t)r->proto_any << 20) | ((uint64_t)(r->protocol & 0xFF) << 12) |
             ((uint64_t)r->dscp_any << 11) | ((uint64_t)(r->dscp & 0x3F) << 5);
  beats[1] = ((uint64_t)r->src_port_lo << 48) | ((uint64_t)r->src_port_hi << 32) | ((uint64_t)r->dst_port_lo << 16) |
             (uint64_t)r->dst_port_hi;
  beats[2] = ((uint64_t)r->src_len << 8) | (uint64_t)r->dst_len;
  beats[3] = r->src.hi;
  beats[4] = r->src.lo;
  beats[5] = r->dst.hi;
  beats[6] = r->dst.lo;
}

static int acl_last;

static int acl_send(const uint64_t *beats, int n) {
  int i;
  for (i = 0; i < n; i++) {
    acl_last = pnj_model_cmd_beat((int64_t)beats[i], i == n - 1);
  }
  return cmd_at(acl_last)->status;
}

static int acl_write_status(int index, int action, int family, const acl_rule_t *r) {
  uint64_t beats[7];
  acl_beats(beats, index, action, family, r);
  return acl_send(beats, 7);
}

static int acl_delete_status(int index) {
  uint64_t beat = ((uint64_t)OP_ACL_DELETE << 56) | ((uint64_t)(index & 0x3FF) << 30);
  return acl_send(&beat, 1);
}

static acl_rule_t acl_rule_any(void) {
  acl_rule_t r;
  memset(&r, 0, sizeof(r));
  r.proto_any = 1;
  r.dscp_any = 1;
  r.src_port_hi = 0xFFFF;
  r.dst_port_hi = 0xFFFF;
  return r;
}

/* the destination is 0.0.0.1, or ::ffff:0.0.0.1 for an ipv6 request */
static int acl_answer(int family, uint64_t src_hi, uint64_t src_lo, int dst_port) {
  int64_t dst_lo = family ? 0x0000FFFF00000001ll : 1;
  request_t r = make_request(0, family, (int64_t)src_hi, (int64_t)src_lo, 0, dst_lo, 6, 1, dst_port, 0, 0xFFFF);
  answer_t a;
  evaluate(&r, -1, &a);
  return a.acl_hit ? a.acl_rule : -1;
}

/* the ipv4 request from 10.1.2.3 to 0.0.0.1, destination port 7, judged with commands from first on in flight */
static int acl_seen(int first, int hit, int rule, int action) {
  return pnj_model_lookup_check(0, 0, 0, 0x0A010203ll, 0, 1, 6, 1, 7, 0, 0xFFFF, first, -1, 0, 0, 0, hit, rule, action);
}

#define ACL_EXPECT(cond, ...)                                  \
  do {                                                         \
    if (!(cond) && errors++ == 0) {                            \
      snprintf(message, sizeof(message), __VA_ARGS__);         \
    }                                                          \
  } while (0)

int pnj_model_acl_selftest(void) {
  model_t *saved;
  model_t scratch;
  acl_rule_t r;
  int errors = 0;
  int status;
  int k;

  ensure();
  saved = cur;
  model_init(&scratch);
  cur = &scratch;
  message[0] = 0;

  /* ipv4 rule 10.0.0.0/8 against ipv4, mapped ipv6 and plain ipv6 sources */
  r = acl_rule_any();
  r.src_len = 8;
  r.src.lo = 0x0A000000ull;
  ACL_EXPECT(acl_write_status(20, 1, 0, &r) == ST_OK, "ipv4 rule write refused");
  ACL_EXPECT(acl_answer(0, 0, 0x0A010203ull, 80) == 20, "ipv4 rule missed 10.1.2.3");
  ACL_EXPECT(acl_answer(0, 0x1234ull, 0xABCD00000A010203ull, 80) == 20, "upper bits of an ipv4 request were used");
  ACL_EXPECT(acl_answer(1, 0, 0x0000FFFF0A010203ull, 80) == 20, "ipv4 rule missed ::ffff:10.1.2.3");
  ACL_EXPECT(acl_answer(1, 0, 0x0A010203ull, 80) == -1, "ipv4 rule matched ::10.1.2.3");
  ACL_EXPECT(acl_answer(0, 0, 0x0B010203ull, 80) == -1, "ipv4 rule matched 11.1.2.3");

  /* ipv6 rule ::ffff:0:0/96 matches every ipv4 request, and only mapped ipv6 ones */
  r = acl_rule_any();
  r.src_len = 96;
  r.src.lo = 0x0000FFFF00000000ull;
  ACL_EXPECT(acl_write_status(30, 2, 1, &r) == ST_OK, "ipv6 rule write refused");
  ACL_EXPECT(acl_answer(0, 0, 0xC0000201ull, 80) == 30, "::ffff:0:0/96 missed an ipv4 request");
  ACL_EXPECT(acl_answer(1, 0x20010DB800000000ull, 1, 80) == -1, "::ffff:0:0/96 matched 2001:db8::1");

  /* first match by index, whatever the order of the writes */
  r = acl_rule_any();
  r.dst_port_lo = 1000;
  r.dst_port_hi = 2000;
  ACL_EXPECT(acl_write_status(10, 3, 1, &r) == ST_OK, "port rule write refused");
  ACL_EXPECT(acl_answer(0, 0, 0x0A010203ull, 1500) == 10, "rule 10 did not win over rule 20");
  ACL_EXPECT(acl_answer(0, 0, 0x0A010203ull, 2001) == 20, "rule 20 lost past the port range of rule 10");
  ACL_EXPECT(acl_answer(0, 0, 0x0B010203ull, 999) == 30, "rule 30 lost below the port range of rule 10");

  /* statuses */
  ACL_EXPECT(acl_write_status(10, 4, 1, &r) == ST_IN_USE, "write to a valid index not IN_USE");
  ACL_EXPECT(acl_delete_status(11) == ST_NOT_FOUND, "delete of an invalid index not NOT_FOUND");
  ACL_EXPECT(acl_delete_status(10) == ST_OK, "delete refused");
  ACL_EXPECT(acl_answer(0, 0, 0x0A010203ull, 1500) == 20, "deleted rule still matches");
  ACL_EXPECT(acl_delete_status(10) == ST_NOT_FOUND, "second delete not NOT_FOUND");

  /* class count: 1,000 and 2,001 from 1000..2000, 0 and 65,536 are no boundaries */
  r.valid = 1;
  ACL_EXPECT(acl_boundaries(&r, 3, 0) == 2, "ports 1000..2000 give %d boundaries", acl_boundaries(&r, 3, 0));
  r.dst_port_lo = 0;
  r.dst_port_hi = 0xFFFF;
  ACL_EXPECT(acl_boundaries(&r, 3, 0) == 0, "ports 0..65535 give %d boundaries", acl_boundaries(&r, 3, 0));
  ACL_EXPECT(acl_boundaries(NULL, 0, 0) == 4, "ipv4 /8 and ::ffff:0:0/96 give %d source boundaries",
             acl_boundaries(NULL, 0, 0));

  /* 511 boundaries in the destination port field are allowed, the 512th is not */
  for (k = 0; k < 255; k++) {
    r = acl_rule_any();
    r.dst_port_lo = 2 * k + 1;
    r.dst_port_hi = 2 * k + 1;
    status = acl_write_status(100 + k, 5, 1, &r);
    ACL_EXPECT(status == ST_OK, "port rule %d completed %s", k, status_name(status));
  }
  r.dst_port_lo = 600;
  r.dst_port_hi = 600;
  ACL_EXPECT(acl_write_status(400, 6, 1, &r) == ST_TABLE_FULL, "512 port boundaries not TABLE_FULL");
  ACL_EXPECT(!cur->rules[400].valid, "TABLE_FULL write took effect");
  r.dst_port_lo = 510;
  r.dst_port_hi = 510;
  ACL_EXPECT(acl_write_status(400, 6, 1, &r) == ST_OK, "511th port boundary refused");
  ACL_EXPECT(acl_write_status(401, 6, 1, &r) == ST_OK, "shared boundaries refused");
  r.dst_port_lo = 0;
  r.dst_port_hi = 0xFFFF;
  ACL_EXPECT(acl_write_status(402, 6, 1, &r) == ST_OK, "full port range refused at 511 boundaries");
  r.dst_port_lo = 700;
  r.dst_port_hi = 0xFFFF;
  ACL_EXPECT(acl_write_status(403, 6, 1, &r) == ST_TABLE_FULL, "one more boundary not TABLE_FULL");
  ACL_EXPECT(acl_delete_status(100) == ST_OK, "delete at the limit refused");
  ACL_EXPECT(acl_write_status(403, 6, 1, &r) == ST_OK, "write refused with room for its boundary");

  /* a delete that met a parity error after its commit may leave its boundaries, so TABLE_FULL becomes possible */
  cur->parity_mem = ACL_FIRST_MEM;
  ACL_EXPECT(acl_delete_status(101) == ST_OK, "delete of rule 101 refused");
  ACL_EXPECT(pnj_model_cmd_complete(acl_last, OP_ACL_DELETE, 0, ST_OK, 0), "delete completion of rule 101 refused");
  cur->parity_mem = -1;
  r.dst_port_lo = 800;
  r.dst_port_hi = 800;
  ACL_EXPECT(acl_write_status(404, 6, 1, &r) == ST_OK, "write refused after a delete with a parity error");
  ACL_EXPECT((cmd_at(acl_last)->alt >> ST_TABLE_FULL) & 1, "TABLE_FULL not allowed with kept boundaries");

  /* a write in flight: the rule is seen or not, and no other answer is taken */
  r = acl_rule_any();
  r.dst_port_lo = 7;
  r.dst_port_hi = 7;
  ACL_EXPECT(acl_write_status(2, 9, 1, &r) == ST_OK, "rule 2 write refused");
  ACL_EXPECT(acl_seen(acl_last, 1, 2, 9), "rule 2 in flight not accepted");
  ACL_EXPECT(acl_seen(acl_last, 1, 20, 1), "rule 20 with rule 2 in flight not accepted");
  ACL_EXPECT(!acl_seen(acl_last, 1, 30, 2), "rule 30 accepted where rule 20 matches");
  ACL_EXPECT(!acl_seen(acl_last, 0, 0, 0), "a miss accepted where rule 20 matches");
  ACL_EXPECT(!acl_seen(acl_last + 1, 1, 20, 1), "rule 20 accepted after the write of rule 2 completed");
  ACL_EXPECT(!acl_seen(acl_last, 1, 2, 8), "rule 2 accepted with a wrong action");

  if (errors == 0) {
    message[0] = 0;
  }
  model_free(&scratch);
  cur = saved;
  return errors;
}

#ifdef __cplusplus
}
#endif
