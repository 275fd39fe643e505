#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

enum { SLOT_IDLE = -1 };
enum { KIND_LOOKUP = 0, KIND_MAINT = 1 };

// fixed cycles: issue to the root stage's output, merge to the exit of S10, S10 to the reorder
#define ISSUE_TO_MERGE 6
#define LOOP 21
#define LOOP_TO_REORDER 2
#define INPUT_DEPTH 16
#define MAINT_DEPTH 2
#define REORDER_DEPTH 128
#define QUEUE_SIZE 64

typedef struct {
  int kind;
  int seq;
  long accept;
  int recirc;
  int pass2;
  long issue;
  long stage;
  long entry;
  long response;
} slot_t;

typedef struct {
  int tail;
  int rule;
  slot_t *slots;
  long slot_count;
  long slot_room;
  int input[QUEUE_SIZE];
  int input_head;
  int input_count;
  int merge[QUEUE_SIZE];
  int merge_head;
  int merge_count;
  int merge_high;
  int maint_count;
  int bubble_owed;
  int credits;
  int credit_in;
  int since_maint;
  int seq;
  long head;
  int *order;
  long order_count;
  long order_room;
  int issued[ISSUE_TO_MERGE];
  int loop[LOOP];
  long cycle;
  int input_high;
} model_t;

static void *grow(void *p, long *room, long need, size_t size) {
  if (need <= *room) return p;
  long next = *room ? *room : 1024;
  while (next < need) next *= 2;
  p = realloc(p, (size_t)next * size);
  if (!p) {
    fprintf(stderr, "queue model: out of memory\n");
    exit(2);
  }
  *room = next;
  return p;
}

static void model_init(model_t *m, int tail, int rule) {
  free(m->slots);
  free(m->order);
  memset(m, 0, sizeof(*m));
  m->tail = tail;
  m->rule = rule;
  m->credits = REORDER_DEPTH;
  m->since_maint = 255;
  for (int k = 0; k < ISSUE_TO_MERGE; k++) m->issued[k] = SLOT_IDLE;
  for (int k = 0; k < LOOP; k++) m->loop[k] = SLOT_IDLE;
}

static int new_slot(model_t *m, int kind, long accept) {
  m->slots = grow(m->slots, &m->slot_room, m->slot_count + 1, sizeof(slot_t));
  slot_t *s = &m->slots[m->slot_count];
  memset(s, 0, sizeof(*s));
  s->kind = kind;
  s->accept = accept;
  s->issue = -1;
  s->stage = -1;
  s->entry = -1;
  s->response = -1;
  s->seq = -1;
  return (int)m->slot_count++;
}

// Idle slots issued and not yet at the root stage's output, with the owed one not yet issued. The
// rule "every" owes an idle slot for every recirculation that keeps a slot from S1 and ignores them.
static int idle_in_flight(const model_t *m) {
  int count = m->bubble_owed;
  for (int k = 0; k < ISSUE_TO_MERGE - 1; k++) count += m->issued[k] == SLOT_IDLE;
  return count;
}

// recirc_seq is the sequence number that a trace saw recirculate in this cycle, -1 for none, or -2
// to take the slot's own flag; -1 is returned when the trace does not fit the model
static int model_step(model_t *m, int accept, int maint_push, int share, int recirc_seq, int *request) {
  long t = m->cycle;
  int error = 0;

  // split and merge
  int root = m->issued[ISSUE_TO_MERGE - 1];
  int last = m->loop[LOOP - 1];
  int recirc = 0;
  if (last != SLOT_IDLE) {
    slot_t *s = &m->slots[last];
    if (recirc_seq >= -1) {
      if (recirc_seq >= 0) {
        if (s->seq != recirc_seq || s->pass2) error = -1;
        recirc = 1;
      }
    } else {
      recirc = s->recirc && !s->pass2;
    }
  } else if (recirc_seq >= 0) {
    error = -1;
  }
  int bubble = 0;
  if (recirc) {
    if (m->rule == 0) {
      bubble = root != SLOT_IDLE || m->merge_count > 0;
    } else {
      int after = m->merge_count + (root != SLOT_IDLE);
      int coming = idle_in_flight(m);
      bubble = after > coming;
    }
  }
  int into_loop;
  if (recirc) {
    m->slots[last].pass2 = 1;
    into_loop = last;
    if (root != SLOT_IDLE) m->merge[(m->merge_head + m->merge_count++) % QUEUE_SIZE] = root;
  } else {
    if (last != SLOT_IDLE) m->slots[last].entry = t + LOOP_TO_REORDER;
    if (m->merge_count > 0) {
      into_loop = m->merge[m->merge_head];
      m->merge_head = (m->merge_head + 1) % QUEUE_SIZE;
      m->merge_count--;
      if (root != SLOT_IDLE) m->merge[(m->merge_head + m->merge_count++) % QUEUE_SIZE] = root;
    } else {
      into_loop = root;
    }
  }
  if (m->merge_count > m->merge_high) m->merge_high = m->merge_count;
  if (into_loop != SLOT_IDLE && m->slots[into_loop].stage < 0) m->slots[into_loop].stage = t;

  // retirement in issue order
  int retire = 0;
  if (m->head < m->order_count) {
    slot_t *h = &m->slots[m->order[m->head]];
    if (h->entry >= 0 && h->entry <= t) {
      retire = 1;
      if (h->kind == KIND_LOOKUP) h->response = t + m->tail;
      m->head++;
    }
  }

  // scheduler
  if (accept && m->input_count >= INPUT_DEPTH) error = -1;
  if (maint_push && m->maint_count >= MAINT_DEPTH) error = -1;
  int waiting = m->input_count > 0 || accept;
  int forced = share != 0 && m->since_maint + 1 >= share;
  int issue = SLOT_IDLE;
  int issue_kind = -1;
  if (!m->bubble_owed && m->credits > 0) {
    if (m->maint_count > 0 && (forced || !waiting))
      issue_kind = KIND_MAINT;
    else if (waiting)
      issue_kind = KIND_LOOKUP;
  }
  int arrived = -1;
  if (accept) arrived = new_slot(m, KIND_LOOKUP, t);
  if (issue_kind == KIND_LOOKUP) {
    if (m->input_count > 0) {
      issue = m->input[m->input_head];
      m->input_head = (m->input_head + 1) % QUEUE_SIZE;
      m->input_count--;
      if (arrived >= 0) m->input[(m->input_head + m->input_count++) % QUEUE_SIZE] = arrived;
    } else {
      issue = arrived;
    }
  } else if (arrived >= 0) {
    m->input[(m->input_head + m->input_count++) % QUEUE_SIZE] = arrived;
  }
  if (m->input_count > m->input_high) m->input_high = m->input_count;
  if (issue_kind == KIND_MAINT) {
    issue = new_slot(m, KIND_MAINT, t);
    m->maint_count--;
  }
  if (maint_push) m->maint_count++;
  if (issue != SLOT_IDLE) {
    m->slots[issue].issue = t;
    m->slots[issue].seq = m->seq++ % REORDER_DEPTH;
    m->order = grow(m->order, &m->order_room, m->order_count + 1, sizeof(int));
    m->order[m->order_count++] = issue;
  }
  if (request) *request = arrived;

  m->credits += m->credit_in - (issue != SLOT_IDLE);
  m->credit_in = retire;
  m->since_maint = issue_kind == KIND_MAINT ? 0 : (m->since_maint < 255 ? m->since_maint + 1 : 255);
  m->bubble_owed = bubble;

  memmove(&m->loop[1], &m->loop[0], (LOOP - 1) * sizeof(int));
  m->loop[0] = into_loop;
  memmove(&m->issued[1], &m->issued[0], (ISSUE_TO_MERGE - 1) * sizeof(int));
  m->issued[0] = issue;
  m->cycle++;
  return error;
}

// replay

typedef struct {
  long cycle;
  int accept;
  int maint;
  int share;
  int recirc;
  int valid;
} event_t;

static int read_event(FILE *f, event_t *e) {
  char line[256];
  while (fgets(line, sizeof line, f)) {
    if (line[0] == '#' || line[0] == '\n') continue;
    if (sscanf(line, "%ld %d %d %d %d %d", &e->cycle, &e->accept, &e->maint, &e->share, &e->recirc, &e->valid) == 6)
      return 1;
    fprintf(stderr, "queue model: bad trace line: %s", line);
    exit(2);
  }
  return 0;
}

static int replay(const char *path, int tail, int rule) {
  FILE *f = fopen(path, "r");
  if (!f) {
    perror(path);
    return 2;
  }
  model_t m = {0};
  model_init(&m, tail, rule);
  long *valid = NULL;
  long valid_room = 0;
  long valid_count = 0;
  int *lookups = NULL;
  long lookup_room = 0;
  long lookup_count = 0;
  event_t e;
  int have = read_event(f, &e);
  int share = 0;
  long errors = 0;
  long end = -1;
  while (have || m.cycle <= end + 200) {
    event_t now = {m.cycle, 0, 0, share, -1, 0};
    if (have && e.cycle < m.cycle) {
      fprintf(stderr, "queue model: trace out of order at cycle %ld\n", e.cycle);
      return 2;
    }
    if (have && e.cycle == m.cycle) {
      now = e;
      share = e.share;
      end = e.cycle;
      have = read_event(f, &e);
    }
    int request = -1;
    if (model_step(&m, now.accept, now.maint, now.share, now.recirc, &request) != 0) {
      if (errors < 10) fprintf(stderr, "queue model: trace does not fit the model at cycle %ld\n", now.cycle);
      errors++;
    }
    if (request >= 0) {
      lookups = grow(lookups, &lookup_room, lookup_count + 1, sizeof(int));
      lookups[lookup_count++] = request;
    }
    if (now.valid) {
      valid = grow(valid, &valid_room, valid_count + 1, sizeof(long));
      valid[valid_count++] = now.cycle;
    }
  }
  fclose(f);

  long matched = 0;
  long mismatched = 0;
  long worst_plain = 0;
  long worst_recirc = 0;
  long histogram[128] = {0};
  for (long i = 0; i < lookup_count; i++) {
    slot_t *s = &m.slots[lookups[i]];
    if (i >= valid_count || s->response != valid[i]) {
      if (mismatched < 10)
        fprintf(stderr, "queue model: lookup %ld accepted at %ld: model %ld, trace %ld\n", i, s->accept, s->response,
                i < valid_count ? valid[i] : -1L);
      mismatched++;
      continue;
    }
    matched++;
    long latency = s->response - s->accept;
    if (latency < 128) histogram[latency]++;
    if (s->pass2) {
      if (latency > worst_recirc) worst_recirc = latency;
    } else if (latency > worst_plain) {
      worst_plain = latency;
    }
  }
  printf("replay %s: %ld cycles, %ld lookups, %ld responses in the trace, %ld matched, %ld mismatched, %ld misfits\n",
         path, m.cycle, lookup_count, valid_count, matched, mismatched, errors);
  printf("replay: latency not recirculated at most %ld, recirculated at most %ld, input FIFO %d, merge FIFO %d\n",
         worst_plain, worst_recirc, m.input_high, m.merge_high);
  printf("replay: latency histogram");
  for (int k = 0; k < 128; k++)
    if (histogram[k]) printf(" %d:%ld", k, histogram[k]);
  printf("\n");
  free(valid);
  free(lookups);
  return (mismatched || errors || valid_count != lookup_count) ? 1 : 0;
}

// search

#define WINDOW 240
#define MAX_REQUESTS WINDOW

typedef struct {
  unsigned char offer[WINDOW];
  unsigned char recirc[MAX_REQUESTS];
  unsigned char maint[WINDOW];
  int share;
  int since;
} pattern_t;

typedef struct {
  int plain;
  int plain_index;
  int recirc;
  int input_high;
  int merge_high;
  int merge_wait;
  int requests;
  int recirculated;
  int stalled;
} result_t;

static uint64_t rng_state = 0x9E3779B97F4A7C15ull;

static uint32_t rng(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return (uint32_t)(rng_state >> 11);
}

static int range(int lo, int hi) { return lo + (int)(rng() % (uint32_t)(hi - lo + 1)); }

// at most 0.776 n + 3 requests in any n cycles, at most 4 recirculated in any 16 requests and 18 in
// any 128; the share of 14% holds once plain requests are added long before the window
static int inside_envelope(const pattern_t *p) {
  int times[MAX_REQUESTS];
  int count = 0;
  for (int t = 0; t < WINDOW; t++) {
    if (!p->offer[t]) continue;
    for (int i = 0; i < count; i++)
      if (1000 * (count - i + 1) > 776 * (t - times[i] + 1) + 3000) return 0;
    times[count++] = t;
  }
  for (int i = 0; i < count; i++) {
    int in16 = 0;
    int in128 = 0;
    for (int j = i; j < count && j < i + 128; j++) {
      if (j < i + 16) in16 += p->recirc[j];
      in128 += p->recirc[j];
    }
    if (in16 > 4 || in128 > 18) return 0;
  }
  return 1;
}

static model_t search_model;

static result_t run_pattern(const pattern_t *p, int tail, int rule) {
  model_t *m = &search_model;
  model_init(m, tail, rule);
  m->since_maint = p->since;
  result_t r = {0};
  r.plain_index = -1;
  int slot_of[MAX_REQUESTS];
  for (int t = 0; t < WINDOW + 200; t++) {
    int accept = t < WINDOW && p->offer[t];
    if (accept && m->input_count >= INPUT_DEPTH) {
      r.stalled++;
      accept = 0;
    }
    int push = t < WINDOW && p->maint[t] && m->maint_count < MAINT_DEPTH;
    int request = -1;
    model_step(m, accept, push, p->share, -2, &request);
    if (request >= 0) {
      m->slots[request].recirc = p->recirc[r.requests];
      r.recirculated += p->recirc[r.requests];
      slot_of[r.requests++] = request;
    }
  }
  for (int i = 0; i < r.requests; i++) {
    slot_t *s = &m->slots[slot_of[i]];
    int latency = s->response < 0 ? 1000 : (int)(s->response - s->accept);
    int wait = (int)(s->stage - s->issue - ISSUE_TO_MERGE);
    if (wait > r.merge_wait) r.merge_wait = wait;
    if (s->recirc) {
      if (latency > r.recirc) r.recirc = latency;
    } else if (latency > r.plain) {
      r.plain = latency;
      r.plain_index = i;
    }
  }
  r.input_high = m->input_high;
  r.merge_high = m->merge_high;
  return r;
}

// densest offers that the envelope allows, with pauses
static void dense_offers(pattern_t *p, const int *pause_start, const int *pause_length, int pauses, int stop) {
  int times[MAX_REQUESTS];
  int count = 0;
  memset(p->offer, 0, sizeof p->offer);
  for (int t = 0; t < stop && t < WINDOW; t++) {
    int take = 1;
    for (int k = 0; k < pauses; k++)
      if (t >= pause_start[k] && t < pause_start[k] + pause_length[k]) take = 0;
    for (int i = 0; take && i < count; i++)
      if (1000 * (count - i + 1) > 776 * (t - times[i] + 1) + 3000) take = 0;
    if (take) {
      p->offer[t] = 1;
      times[count++] = t;
    }
  }
}

// groups of recirculated requests at every 16th request, as many as the limits allow
static void grouped_recirc(pattern_t *p, int group, int offset, int limit) {
  memset(p->recirc, 0, sizeof p->recirc);
  int total = 0;
  for (int i = 0; i < MAX_REQUESTS && total < limit; i++)
    if (((i - offset) % 16 + 16) % 16 < group) {
      p->recirc[i] = 1;
      total++;
    }
}

static void print_pattern(const pattern_t *p, const result_t *r, const char *what) {
  printf("%s: latency %d at request %d, recirculated %d, input FIFO %d, merge FIFO %d, %d requests, %d recirculated,"
         " MAINT_SHARE %d\n",
         what, r->plain, r->plain_index, r->recirc, r->input_high, r->merge_high, r->requests, r->recirculated,
         p->share);
  printf("  requests    ");
  int last = 0;
  for (int t = 0; t < WINDOW; t++)
    if (p->offer[t] || p->maint[t]) last = t;
  for (int t = 0; t <= last; t++) putchar(p->offer[t] ? '|' : '.');
  printf("\n  maintenance ");
  for (int t = 0; t <= last; t++) putchar(p->maint[t] ? 'm' : '.');
  printf("\n  recirculated");
  for (int i = 0; i < r->requests; i++) putchar(p->recirc[i] ? 'r' : '-');
  printf("\n");
}

static result_t highest;

static void note(const result_t *r) {
  if (r->stalled) return;
  if (r->input_high > highest.input_high) highest.input_high = r->input_high;
  if (r->merge_high > highest.merge_high) highest.merge_high = r->merge_high;
  if (r->merge_wait > highest.merge_wait) highest.merge_wait = r->merge_wait;
}

static int better(const result_t *a, const result_t *b) {
  return a->stalled == 0 && (a->plain > b->plain || (a->plain == b->plain && a->input_high > b->input_high));
}

static void mutate(pattern_t *p) {
  int kind = range(0, 6);
  if (kind == 0) {
    int t = range(0, WINDOW - 1);
    p->offer[t] ^= 1;
  } else if (kind == 1) {
    int t = range(0, WINDOW - 2);
    unsigned char v = p->offer[t];
    p->offer[t] = p->offer[t + 1];
    p->offer[t + 1] = v;
  } else if (kind == 2) {
    int i = range(0, MAX_REQUESTS / 2);
    p->recirc[i] ^= 1;
  } else if (kind == 3) {
    int i = range(0, MAX_REQUESTS / 2 - 1);
    unsigned char v = p->recirc[i];
    p->recirc[i] = p->recirc[i + 1];
    p->recirc[i + 1] = v;
  } else if (kind == 4) {
    int a = range(0, WINDOW - 1);
    int b = a + range(1, 60);
    int v = range(0, 1);
    for (int t = a; t < b && t < WINDOW; t++) p->maint[t] = (unsigned char)v;
  } else if (kind == 5) {
    int t = range(0, WINDOW - 1);
    p->maint[t] ^= 1;
  } else {
    p->since = range(0, 255);
  }
}

static int search(int tail, int rule, long iterations, int verbose) {
  static const int shares[] = {0, 16, 17, 18, 20, 24, 32, 64, 255};
  const int share_count = (int)(sizeof shares / sizeof shares[0]);
  pattern_t best_pattern;
  result_t best = {0};
  best.plain = -1;
  long evaluated = 0;

  // families of the derivation
  for (int s = 0; s < share_count; s++)
    for (int pause_at = 20; pause_at <= 100; pause_at += 2)
      for (int pause_length = 0; pause_length <= 6; pause_length++)
        for (int group = 1; group <= 4; group++)
          for (int offset = 0; offset < 16; offset++)
            for (int maint_case = 0; maint_case < 12; maint_case++) {
              pattern_t p;
              memset(&p, 0, sizeof p);
              int start[1] = {pause_at};
              int length[1] = {pause_length};
              dense_offers(&p, start, length, 1, pause_at + 80);
              grouped_recirc(&p, group, offset, 18);
              p.share = shares[s];
              p.since = 255;
              int from = maint_case == 0 ? WINDOW : maint_case == 1 ? 0 : pause_at + (maint_case - 6);
              for (int t = from; t < WINDOW; t++) p.maint[t] = 1;
              if (!inside_envelope(&p)) continue;
              result_t r = run_pattern(&p, tail, rule);
              evaluated++;
              note(&r);
              if (better(&r, &best)) {
                best = r;
                best_pattern = p;
                if (verbose) print_pattern(&p, &r, "family");
              }
            }
  print_pattern(&best_pattern, &best, "best of the families");

  // local search from the best family pattern and from random patterns with two pauses
  for (long restart = 0; restart < 16; restart++) {
    pattern_t current;
    if (restart == 0) {
      current = best_pattern;
    } else {
      memset(&current, 0, sizeof current);
      int starts[2] = {range(0, 60), range(40, 140)};
      int lengths[2] = {range(0, 8), range(0, 8)};
      dense_offers(&current, starts, lengths, 2, range(100, WINDOW));
      grouped_recirc(&current, range(1, 4), range(0, 15), 18);
      current.share = shares[range(0, share_count - 1)];
      current.since = range(0, 255);
      int a = range(0, WINDOW - 1);
      int b = range(a, WINDOW);
      for (int t = a; t < b; t++) current.maint[t] = 1;
      if (!inside_envelope(&current)) continue;
    }
    result_t now = run_pattern(&current, tail, rule);
    for (long i = 0; i < iterations; i++) {
      pattern_t next = current;
      int steps = range(1, 4);
      for (int k = 0; k < steps; k++) mutate(&next);
      if (range(0, 99) == 0) next.share = shares[range(0, share_count - 1)];
      if (!inside_envelope(&next)) continue;
      result_t r = run_pattern(&next, tail, rule);
      evaluated++;
      note(&r);
      if (r.stalled) continue;
      if (r.plain >= now.plain) {
        current = next;
        now = r;
      }
      if (better(&r, &best)) {
        best = r;
        best_pattern = next;
        if (verbose) print_pattern(&next, &r, "local");
      }
    }
  }
  print_pattern(&best_pattern, &best, "worst found");
  printf("search: %ld patterns inside the envelope, worst latency not recirculated %d (queueing %d)\n", evaluated,
         best.plain, best.plain - (ISSUE_TO_MERGE + 2 * LOOP + LOOP_TO_REORDER + tail));
  printf("search: over every pattern, input FIFO at most %d, merge FIFO at most %d, wait at the merge at most %d\n",
         highest.input_high, highest.merge_high, highest.merge_wait);
  return 0;
}

// the requests of tb/worst_queueing: as dense as the envelope allows with a pause at cycles 68 to 70,
// and requests 0 to 65 recirculated in groups of four at every 16th request
static void worst_plan(pattern_t *p) {
  int start[1] = {68};
  int length[1] = {3};
  memset(p, 0, sizeof *p);
  dense_offers(p, start, length, 1, 170);
  for (int i = 0; i < 66; i++) p->recirc[i] = i % 16 < 4;
  p->share = 16;
  p->since = 255;
}

static int plan(int tail, int rule, int maint_from) {
  pattern_t p;
  worst_plan(&p);
  if (maint_from >= 0)
    for (int t = maint_from; t < WINDOW; t++) p.maint[t] = 1;
  result_t r = run_pattern(&p, tail, rule);
  print_pattern(&p, &r, maint_from >= 0 ? "worst plan, maintenance waiting" : "worst plan, no maintenance");
  return 0;
}

static void usage(void) {
  fprintf(stderr, "usage: pnj_queue [--tail N] [--rule in-flight|every] replay TRACE\n"
                  "       pnj_queue [--tail N] [--rule in-flight|every] plan [MAINTENANCE_FROM]\n"
                  "       pnj_queue [--tail N] [--rule in-flight|every] [--seed N] [--iterations N] [--verbose] search\n");
  exit(2);
}

int main(int argc, char **argv) {
  int tail = 5;
  int rule = 1;
  long iterations = 200000;
  int verbose = 0;
  int i = 1;
  for (; i < argc && argv[i][0] == '-'; i++) {
    if (!strcmp(argv[i], "--tail") && i + 1 < argc) {
      tail = atoi(argv[++i]);
    } else if (!strcmp(argv[i], "--rule") && i + 1 < argc) {
      i++;
      if (!strcmp(argv[i], "every"))
        rule = 0;
      else if (!strcmp(argv[i], "in-flight"))
        rule = 1;
      else
        usage();
    } else if (!strcmp(argv[i], "--seed") && i + 1 < argc) {
      rng_state = 0x9E3779B97F4A7C15ull * (uint64_t)(atol(argv[++i]) + 1);
    } else if (!strcmp(argv[i], "--iterations") && i + 1 < argc) {
      iterations = atol(argv[++i]);
    } else if (!strcmp(argv[i], "--verbose")) {
      verbose = 1;
    } else {
      usage();
    }
  }
  if (i < argc && !strcmp(argv[i], "replay") && i + 1 < argc) return replay(argv[i + 1], tail, rule);
  if (i < argc && !strcmp(argv[i], "plan")) return plan(tail, rule, i + 1 < argc ? atoi(argv[i + 1]) : -1);
  if (i < argc && !strcmp(argv[i], "search")) return search(tail, rule, iterations, verbose);
  usage();
  return 2;
}
