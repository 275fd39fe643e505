#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../sw/pnj_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

enum { LEN_CONSTANT, LEN_CONCENTRATED, LEN_RANDOM };
enum { VAL_ONE_SIDED, VAL_CONSTANT_STEP, VAL_RANDOM_STEP };

enum {
  CASE_IPV6 = 9,
  CASE_IPV6_UNIFORM = 10,
  CASE_CAPACITY_SINGLE = 11,
  CASE_CAPACITY_SPREAD = 12,
  NUM_CASES = 13
};

typedef struct {
  int vrf;
  int family;
  int len;
  uint64_t hi;
  uint64_t lo;
  int result;
} prefix_t;

typedef struct {
  uint64_t hi;
  uint64_t lo;
  uint32_t tag;
  int used;
} seen_t;

static prefix_t *prefixes;
static int count;
static int capacity;
static seen_t *seen;
static uint32_t seen_cap;
static uint64_t rng;
static uint64_t lookup_seed;

static const char *case_names[NUM_CASES] = {
    "constant_one_sided",     "constant_constant_step",     "constant_random_step",
    "concentrated_one_sided", "concentrated_constant_step", "concentrated_random_step",
    "random_one_sided",       "random_constant_step",       "random_random_step",
    "ipv6",                   "ipv6_uniform",               "capacity_single_vrf",
    "capacity_spread_vrf"};

static uint64_t next_random(uint64_t *state) {
  uint64_t x = *state;
  x ^= x >> 12;
  x ^= x << 25;
  x ^= x >> 27;
  *state = x;
  return x * 0x2545F4914F6CDD1Dull;
}

static uint64_t uniform(uint64_t *state, uint64_t lo, uint64_t hi) {
  return lo + next_random(state) % (hi - lo + 1);
}

static uint64_t mix(uint64_t x) {
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

/* duplicates after masking */

static int seen_insert(const prefix_t *p) {
  uint32_t tag = (uint32_t)((p->vrf << 9) | (p->family << 8) | p->len);
  uint32_t i;
  if ((uint32_t)count * 2 + 2 >= seen_cap) {
    seen_t *old = seen;
    uint32_t old_cap = seen_cap;
    seen_cap = seen_cap ? seen_cap * 2 : 1024;
    seen = (seen_t *)calloc(seen_cap, sizeof(seen_t));
    for (i = 0; i < old_cap; i++) {
      if (old[i].used) {
        uint32_t j = (uint32_t)mix(old[i].hi ^ mix(old[i].lo ^ old[i].tag)) & (seen_cap - 1);
        while (seen[j].used) {
          j = (j + 1) & (seen_cap - 1);
        }
        seen[j] = old[i];
      }
    }
    free(old);
  }
  for (i = (uint32_t)mix(p->hi ^ mix(p->lo ^ tag)) & (seen_cap - 1);; i = (i + 1) & (seen_cap - 1)) {
    if (!seen[i].used) {
      seen[i].used = 1;
      seen[i].hi = p->hi;
      seen[i].lo = p->lo;
      seen[i].tag = tag;
      return 1;
    }
    if (seen[i].hi == p->hi && seen[i].lo == p->lo && seen[i].tag == tag) {
      return 0;
    }
  }
}

static void mask_prefix(prefix_t *p) {
  if (!p->family) {
    p->hi = 0;
    p->lo = p->len == 0 ? 0 : (p->lo & (0xFFFFFFFFull << (32 - p->len))) & 0xFFFFFFFFull;
  } else if (p->len <= 64) {
    p->hi = p->len == 0 ? 0 : p->hi & (p->len == 64 ? ~0ull : ~(~0ull >> p->len));
    p->lo = 0;
  } else {
    p->lo &= ~(~0ull >> (p->len - 64));
  }
}

static int add_prefix(prefix_t *p) {
  mask_prefix(p);
  if (!seen_insert(p)) {
    return 0;
  }
  if (count == capacity) {
    capacity = capacity ? capacity * 2 : 1024;
    prefixes = (prefix_t *)realloc(prefixes, (size_t)capacity * sizeof(prefix_t));
  }
  p->result = (int)(next_random(&rng) & 0x3FFF);
  prefixes[count++] = *p;
  return 1;
}

/* length distributions, weights in units of 0.125% */

static int ipv4_length(int dist) {
  static const int lengths[] = {8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24};
  static const int weights[] = {1, 1, 1, 1, 1, 1, 1, 1, 12, 8, 12, 24, 32, 36, 60, 64, 544};
  int pick;
  int i;
  if (dist == LEN_CONSTANT) {
    return 24;
  }
  if (dist == LEN_RANDOM) {
    return (int)uniform(&rng, 1, 32);
  }
  pick = (int)uniform(&rng, 0, 799);
  for (i = 0; pick >= weights[i]; i++) {
    pick -= weights[i];
  }
  return lengths[i];
}

static int ipv6_length(int uniform_lengths) {
  static const int lengths[] = {48, 32, 44, 40, 36, 29, 46, 47, 28, 56, 64, 96, 112, 120, 127};
  static const int weights[] = {45, 12, 8, 6, 4, 4, 3, 3, 2, 4, 4, 1, 1, 1, 2};
  int pick;
  int i;
  if (uniform_lengths) {
    return (int)uniform(&rng, 1, 127);
  }
  pick = (int)uniform(&rng, 0, 99);
  for (i = 0; pick >= weights[i]; i++) {
    pick -= weights[i];
  }
  return lengths[i];
}

static int log2_ceil(uint64_t n) {
  int l = 0;
  while ((1ull << l) < n) {
    l++;
  }
  return l;
}

static int attempts_left(int target) { return 20 * target + 100000; }

static void gen_ipv4(int vrf, int target, int len_dist, int val_dist, int step_exponent) {
  uint64_t k = 0;
  uint64_t value = next_random(&rng) & 0xFFFFFFFFull;
  uint64_t max_step = target > 0 ? (2 * (1ull << 32)) / (uint64_t)target - 1 : 1;
  int shift = step_exponent > 0 ? step_exponent : 32 - log2_ceil((uint64_t)target);
  int reached = 0;
  int attempts = attempts_left(target);

  if (max_step < 1) {
    max_step = 1;
  }
  if (shift < 0) {
    shift = 0;
  }
  while (reached < target && attempts-- > 0) {
    prefix_t p;
    memset(&p, 0, sizeof(p));
    p.vrf = vrf;
    p.len = ipv4_length(len_dist);
    switch (val_dist) {
      case VAL_ONE_SIDED:
        p.lo = (k << (32 - p.len)) & 0xFFFFFFFFull;
        break;
      case VAL_CONSTANT_STEP:
        p.lo = (k << shift) & 0xFFFFFFFFull;
        break;
      default:
        value = (value + uniform(&rng, 1, max_step)) & 0xFFFFFFFFull;
        p.lo = value;
        break;
    }
    k++;
    reached += add_prefix(&p);
  }
}

static void gen_ipv6(int vrf, int target, int uniform_lengths) {
  const uint64_t space = 1ull << 61;
  uint64_t offset = next_random(&rng) & (space - 1);
  uint64_t max_step = target > 0 ? (2 * space) / (uint64_t)target - 1 : 1;
  int reached = 0;
  int attempts = attempts_left(target);

  if (max_step < 1) {
    max_step = 1;
  }
  while (reached < target && attempts-- > 0) {
    prefix_t p;
    memset(&p, 0, sizeof(p));
    p.vrf = vrf;
    p.family = 1;
    p.len = ipv6_length(uniform_lengths);
    offset = (offset + uniform(&rng, 1, max_step)) & (space - 1);
    p.hi = 0x2000000000000000ull | offset;
    p.lo = next_random(&rng);
    reached += add_prefix(&p);
  }
}

static void reset_case(int seed) {
  free(prefixes);
  free(seen);
  prefixes = NULL;
  seen = NULL;
  count = capacity = 0;
  seen_cap = 0;
  rng = mix((uint64_t)seed + 1) | 1;
  lookup_seed = mix((uint64_t)seed ^ 0x5A5A5A5Aull);
}

/*
 * Builds one case and returns the prefixes reached. option is the step
 * exponent i of the constant-step cases, 0 for 32 - log2(count).
 */
int pnj_gen_case(int kind, int target, int seed, int option) {
  reset_case(seed);
  if (kind < CASE_IPV6) {
    gen_ipv4(0, target, kind / 3, kind % 3, option);
  } else if (kind == CASE_IPV6 || kind == CASE_IPV6_UNIFORM) {
    gen_ipv6(0, target, kind == CASE_IPV6_UNIFORM);
  } else if (kind == CASE_CAPACITY_SINGLE) {
    gen_ipv4(0, target, LEN_CONCENTRATED, VAL_RANDOM_STEP, 0);
    gen_ipv6(0, target / 4, 0);
  } else if (kind == CASE_CAPACITY_SPREAD) {
    int vrfs = target / 64 < 1 ? 1 : (target / 64 > 4096 ? 4096 : target / 64);
    int per_vrf = target / vrfs;
    int vrf;
    for (vrf = 0; vrf < vrfs; vrf++) {
      gen_ipv4(vrf, per_vrf, LEN_CONCENTRATED, VAL_RANDOM_STEP, 0);
      gen_ipv6(vrf, per_vrf / 4 < 1 ? 1 : per_vrf / 4, 0);
    }
  } else {
    return 0;
  }
  return count;
}

const char *pnj_gen_case_name(int kind) { return kind >= 0 && kind < NUM_CASES ? case_names[kind] : ""; }

int pnj_gen_case_number(const char *name) {
  int kind;
  for (kind = 0; kind < NUM_CASES; kind++) {
    if (strcmp(name, case_names[kind]) == 0) {
      return kind;
    }
  }
  return -1;
}

int pnj_gen_count(void) { return count; }

void pnj_gen_prefix(int index, int *vrf, int *family, int *len, int64_t *hi, int64_t *lo, int *result) {
  const prefix_t *p = &prefixes[index < 0 || index >= count ? 0 : index];
  *vrf = p->vrf;
  *family = p->family;
  *len = p->len;
  *hi = (int64_t)p->hi;
  *lo = (int64_t)p->lo;
  *result = p->result;
}

/*
 * Lookup address number index: a prefix's own value, a random address, or the
 * address just outside one end of a prefix, in turn.
 */
void pnj_gen_lookup(int index, int *vrf, int *family, int64_t *hi, int64_t *lo) {
  uint64_t state = mix(lookup_seed ^ (uint64_t)index) | 1;
  const prefix_t *p;
  uint64_t a_hi;
  uint64_t a_lo;

  if (count == 0) {
    *vrf = 0;
    *family = (int)(next_random(&state) & 1);
    *hi = (int64_t)next_random(&state);
    *lo = (int64_t)next_random(&state);
    return;
  }
  p = &prefixes[next_random(&state) % (uint64_t)count];
  *vrf = p->vrf;
  *family = p->family;
  a_hi = p->hi;
  a_lo = p->lo;
  switch (index % 3) {
    case 0:
      break;
    case 1:
      if (p->family) {
        a_hi = 0x2000000000000000ull | (next_random(&state) >> 3);
        a_lo = next_random(&state);
      } else {
        a_lo = next_random(&state) & 0xFFFFFFFFull;
      }
      break;
    default:
      if ((index / 3) & 1) {
        /* last address plus one */
        if (!p->family) {
          a_lo = (p->lo | (p->len >= 32 ? 0 : 0xFFFFFFFFull >> p->len)) + 1;
          a_lo &= 0xFFFFFFFFull;
        } else if (p->len <= 64) {
          a_hi = (p->hi | (p->len == 64 ? 0 : ~0ull >> p->len)) + 1;
          a_lo = 0;
        } else {
          a_lo = p->lo | (~0ull >> (p->len - 64));
          a_lo++;
          if (a_lo == 0) {
            a_hi++;
          }
        }
      } else {
        /* first address minus one */
        if (!p->family) {
          a_lo = (p->lo - 1) & 0xFFFFFFFFull;
        } else {
          if (a_lo == 0) {
            a_hi--;
          }
          a_lo--;
        }
      }
      break;
  }
  *hi = (int64_t)a_hi;
  *lo = (int64_t)a_lo;
}

#ifdef PNJ_GEN_MAIN
static void usage(void) {
  int kind;
  fprintf(stderr, "usage: pnj_gen CASE COUNT SEED [OUTDIR] [STEP_EXPONENT]\ncases:");
  for (kind = 0; kind < NUM_CASES; kind++) {
    fprintf(stderr, " %s", case_names[kind]);
  }
  fprintf(stderr, "\n");
}

int main(int argc, char **argv) {
  const char *dir = argc > 4 ? argv[4] : ".";
  char path[4096];
  FILE *commands;
  FILE *lookups;
  int kind;
  int reached;
  int i;

  if (argc < 4 || (kind = pnj_gen_case_number(argv[1])) < 0) {
    usage();
    return 2;
  }
  reached = pnj_gen_case(kind, atoi(argv[2]), atoi(argv[3]), argc > 5 ? atoi(argv[5]) : 0);

  snprintf(path, sizeof(path), "%s/%s.cmd", dir, argv[1]);
  commands = fopen(path, "w");
  snprintf(path, sizeof(path), "%s/%s.lkp", dir, argv[1]);
  lookups = fopen(path, "w");
  if (!commands || !lookups) {
    fprintf(stderr, "pnj_gen: cannot write into %s\n", dir);
    return 1;
  }
  for (i = 0; i < reached; i++) {
    const prefix_t *p = &prefixes[i];
    uint64_t beats[3];
    pnj_addr_t prefix;
    unsigned n;
    unsigned b;
    prefix.high = p->hi;
    prefix.low = p->lo;
    n = pnj_route_cmd(beats, PNJ_OP_ROUTE_ADD, (uint32_t)i & 0xFFFF, (uint32_t)p->family, (uint32_t)p->vrf,
                      (uint32_t)p->len, pnj_result_next_hop((uint32_t)p->result), prefix);
    for (b = 0; b < n; b++) {
      fprintf(commands, "%016llx %d\n", (unsigned long long)beats[b], b + 1 == n);
    }
  }
  for (i = 0; i < 3 * reached; i++) {
    int vrf;
    int family;
    int64_t hi;
    int64_t lo;
    pnj_gen_lookup(i, &vrf, &family, &hi, &lo);
    fprintf(lookups, "%d %d %016llx%016llx\n", vrf, family, (unsigned long long)hi, (unsigned long long)lo);
  }
  fclose(commands);
  fclose(lookups);
  printf("%s: %d prefixes reached of %s\n", argv[1], reached, argv[2]);
  return 0;
}
#endif

#ifdef __cplusplus
}
#endif
