#ifndef PNJ_MODEL_MAP_H
#define PNJ_MODEL_MAP_H

#include <stdint.h>
#include <stdlib.h>
#include <string.h>

typedef struct {
  uint64_t hi;
  uint64_t lo;
} u128_t;

typedef struct {
  u128_t key;
  uint32_t tag;
  int32_t v0;
  int32_t v1;
  int32_t v2;
  uint8_t used;
} map_slot_t;

/* open addressing with tombstones; a zeroed map is empty and valid */
typedef struct {
  map_slot_t *slots;
  uint32_t cap;
  uint32_t count;
  uint32_t tombs;
} map_t;

enum { SLOT_EMPTY = 0, SLOT_FULL = 1, SLOT_GONE = 2 };

static inline uint64_t map_mix(uint64_t x) {
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

static inline uint32_t map_hash(u128_t key, uint32_t tag) {
  return (uint32_t)map_mix(map_mix(key.hi ^ ((uint64_t)tag << 32)) ^ key.lo);
}

static inline int u128_eq(u128_t a, u128_t b) { return a.hi == b.hi && a.lo == b.lo; }

static inline map_slot_t *map_find(const map_t *m, u128_t key, uint32_t tag) {
  uint32_t i;

  if (m->cap == 0) {
    return NULL;
  }
  for (i = map_hash(key, tag) & (m->cap - 1);; i = (i + 1) & (m->cap - 1)) {
    map_slot_t *s = &m->slots[i];
    if (s->used == SLOT_EMPTY) {
      return NULL;
    }
    if (s->used == SLOT_FULL && s->tag == tag && u128_eq(s->key, key)) {
      return s;
    }
  }
}

static inline void map_grow(map_t *m) {
  map_t n;
  uint32_t i;

  n.cap = 16;
  while ((m->count + 1) * 2 >= n.cap) {
    n.cap *= 2;
  }
  n.slots = (map_slot_t *)calloc(n.cap, sizeof(map_slot_t));
  n.count = m->count;
  n.tombs = 0;
  for (i = 0; i < m->cap; i++) {
    map_slot_t *s = &m->slots[i];
    if (s->used == SLOT_FULL) {
      uint32_t j = map_hash(s->key, s->tag) & (n.cap - 1);
      while (n.slots[j].used != SLOT_EMPTY) {
        j = (j + 1) & (n.cap - 1);
      }
      n.slots[j] = *s;
    }
  }
  free(m->slots);
  *m = n;
}

/* returns the slot of the key, inserting a zeroed one when absent */
static inline map_slot_t *map_put(map_t *m, u128_t key, uint32_t tag, int *created) {
  map_slot_t *s = map_find(m, key, tag);
  uint32_t i;

  *created = 0;
  if (s) {
    return s;
  }
  if ((m->count + m->tombs + 1) * 4 >= m->cap * 3) {
    map_grow(m);
  }
  for (i = map_hash(key, tag) & (m->cap - 1);; i = (i + 1) & (m->cap - 1)) {
    s = &m->slots[i];
    if (s->used != SLOT_FULL) {
      if (s->used == SLOT_GONE) {
        m->tombs--;
      }
      memset(s, 0, sizeof(*s));
      s->used = SLOT_FULL;
      s->key = key;
      s->tag = tag;
      m->count++;
      *created = 1;
      return s;
    }
  }
}

static inline void map_del(map_t *m, map_slot_t *s) {
  s->used = SLOT_GONE;
  m->count--;
  m->tombs++;
}

static inline void map_clear(map_t *m) {
  free(m->slots);
  memset(m, 0, sizeof(*m));
}

#endif
