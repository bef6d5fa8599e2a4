#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../model/ilc_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define GF_M 14
#define GF_N ((1 << GF_M) - 1)
#define GF_POLY 0x4443
#define NCOEF 73
#define MAX_BYTES (1024 + 126)
#define MAX_JOBS 128
#define MAX_LIST 160

// Error kinds, matched by the testbench
enum {
  K_RANDOM = 0,   // errors anywhere
  K_PARITY = 1,   // errors in parity bits only
  K_EDGES = 2,    // first and last bit of the code among the errors
  K_CLUSTER = 3,  // errors packed into a few slot words
  K_BADPOLY = 4,  // random polynomial with fewer roots in range than its degree
  K_SHORT = 5,    // locator misses one of the errors
  K_OVER = 6,     // two roots in one block, degree given as one
  K_APPLYMIX = 7  // apply list with a cancelling pair and an out-of-range position
};

enum { OP_CORRECT = 0, OP_COUNT = 1, OP_LIST = 2, OP_APPLY = 3, OP_FLIP = 4 };

typedef struct {
  int t, s_bytes, n, nbytes, op;
  uint8_t code[MAX_BYTES];
  uint8_t slot[MAX_BYTES];
  uint8_t expect[MAX_BYTES];
  int lambda[NCOEF];
  int degree;
  int search_ok, search_count;
  int roots[MAX_LIST], nroots;
  int apply[256], napply, apply_count;
  int expect_ok, expect_count, expect_write;
} job_t;

static job_t jobs[MAX_JOBS];
static int exp_tab[2 * GF_N];
static int log_tab[GF_N + 1];
static int tables_ready;
static uint64_t rng_state = 88172645463325252ull;

static void make_tables(void) {
  int x = 1;
  for (int i = 0; i < GF_N; i++) {
    exp_tab[i] = x;
    exp_tab[i + GF_N] = x;
    log_tab[x] = i;
    x <<= 1;
    if (x & (1 << GF_M)) x ^= GF_POLY;
  }
  tables_ready = 1;
}

static int mul(int a, int b) {
  if (a == 0 || b == 0) return 0;
  return exp_tab[log_tab[a] + log_tab[b]];
}

static int alpha_pow(long e) {
  e %= GF_N;
  if (e < 0) e += GF_N;
  return exp_tab[e];
}

static uint32_t rnd(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return (uint32_t)(rng_state >> 16);
}

static int rnd_below(int n) { return (int)(rnd() % (uint32_t)n); }

static void flip(job_t *j, uint8_t *buf, int pos) {
  buf[(j->n - 1 - pos) >> 3] ^= (uint8_t)(1u << (pos & 7));
}

static int eval_at(const int *poly, int pos) {
  int x = alpha_pow(-(long)pos);
  int acc = 0;
  for (int k = NCOEF - 1; k >= 0; k--) acc = mul(acc, x) ^ poly[k];
  return acc;
}

// Lambda(x) = prod (1 + alpha^p x)
static void locator(const int *pos, int count, int *poly) {
  memset(poly, 0, sizeof(int) * NCOEF);
  poly[0] = 1;
  for (int e = 0; e < count; e++) {
    int a = alpha_pow(pos[e]);
    for (int k = NCOEF - 1; k > 0; k--) poly[k] ^= mul(poly[k - 1], a);
  }
}

static int distinct_positions(int *pos, int count, int lo, int hi) {
  int made = 0;
  while (made < count) {
    int p = lo + rnd_below(hi - lo);
    int seen = 0;
    for (int k = 0; k < made; k++) seen |= (pos[k] == p);
    if (!seen) pos[made++] = p;
  }
  return made;
}

static int syndromes_zero(job_t *j, const uint8_t *buf) {
  int synd[72];
  ilc_syndromes(j->t, j->s_bytes, buf, synd);
  for (int k = 0; k < j->t; k++)
    if (synd[k]) return 0;
  return 1;
}

// Block-wise search with the early stop of the engine.
static void search(job_t *j) {
  int total = 0;
  int blocks = (j->n + 31) / 32;
  j->search_ok = 0;
  j->nroots = 0;
  for (int b = 0; b < blocks; b++) {
    int in_block = 0;
    for (int k = 0; k < 32 && 32 * b + k < j->n; k++) {
      if (eval_at(j->lambda, 32 * b + k) == 0) {
        if (j->nroots < MAX_LIST) j->roots[j->nroots++] = 32 * b + k;
        in_block++;
      }
    }
    total += in_block;
    if (total == j->degree) {
      j->search_ok = (j->degree <= j->t);
      break;
    }
    if (total > j->degree) break;
  }
  j->search_count = total;
}

void cr_seed(int seed) {
  rng_state = 0x9E3779B97F4A7C15ull ^ (uint64_t)(uint32_t)seed * 0x2545F4914F6CDD1Dull;
  if (!rng_state) rng_state = 1;
  for (int k = 0; k < 8; k++) rnd();
}

int cr_rand(int below) { return rnd_below(below); }

// Builds job id and returns the degree to hand to the engine.
int cr_make(int id, int t, int s_bytes, int op, int kind, int nerr) {
  job_t *j = &jobs[id % MAX_JOBS];
  int pos[256];
  int npos = 0;
  int p_bytes = ilc_parity_bytes(t);

  if (!tables_ready) make_tables();
  memset(j, 0, sizeof(*j));
  j->t = t;
  j->s_bytes = s_bytes;
  j->op = op;
  j->nbytes = s_bytes + p_bytes;
  j->n = 8 * j->nbytes;

  for (int k = 0; k < s_bytes; k++) j->code[k] = (uint8_t)rnd();
  ilc_bch_parity(t, s_bytes, j->code, j->code + s_bytes);
  memcpy(j->slot, j->code, (size_t)j->nbytes);

  // Error positions and the locator
  switch (kind) {
    case K_PARITY:
      npos = distinct_positions(pos, nerr, 0, 14 * t);
      break;
    case K_EDGES:
      pos[0] = 0;
      npos = 1;
      if (nerr > 1) {
        pos[1] = j->n - 1;
        npos = 2;
      }
      while (npos < nerr) {
        int p = 1 + rnd_below(j->n - 2);
        int seen = 0;
        for (int k = 0; k < npos; k++) seen |= (pos[k] == p);
        if (!seen) pos[npos++] = p;
      }
      break;
    case K_CLUSTER: {
      int span = 3 * nerr + 8;
      int base = rnd_below(j->n - span);
      npos = distinct_positions(pos, nerr, base, base + span);
      break;
    }
    case K_OVER: {
      int base = 32 * rnd_below(j->n / 32);
      pos[0] = base + rnd_below(16);
      pos[1] = base + 16 + rnd_below(16);
      npos = 2;
      break;
    }
    default:
      npos = distinct_positions(pos, nerr, 0, j->n);
      break;
  }
  for (int k = 0; k < npos; k++) flip(j, j->slot, pos[k]);

  if (kind == K_BADPOLY) {
    // Redraw until fewer roots than the degree lie in range.
    for (;;) {
      int in_range = 0;
      memset(j->lambda, 0, sizeof(j->lambda));
      for (int k = 0; k <= nerr; k++) j->lambda[k] = rnd() & GF_N;
      if (!j->lambda[0]) j->lambda[0] = 1;
      if (!j->lambda[nerr]) j->lambda[nerr] = 1;
      for (int p = 0; p < j->n; p++) in_range += (eval_at(j->lambda, p) == 0);
      if (in_range < nerr) break;
    }
    j->degree = nerr;
  } else if (kind == K_SHORT) {
    locator(pos, npos - 1, j->lambda);
    j->degree = npos - 1;
  } else if (kind == K_OVER) {
    locator(pos, npos, j->lambda);
    j->degree = 1;
  } else {
    locator(pos, npos, j->lambda);
    j->degree = npos;
  }

  // Any non-zero multiple of the locator is allowed.
  if (rnd() & 1) {
    int scale = 1 + rnd_below(GF_N);
    for (int k = 0; k < NCOEF; k++) j->lambda[k] = mul(j->lambda[k], scale);
  }

  // Apply list: the error positions in random order.
  for (int k = 0; k < npos; k++) j->apply[j->napply++] = pos[k];
  for (int k = j->napply - 1; k > 0; k--) {
    int r = rnd_below(k + 1);
    int tmp = j->apply[k];
    j->apply[k] = j->apply[r];
    j->apply[r] = tmp;
  }
  if (kind == K_APPLYMIX) {
    int twice = rnd_below(j->n);
    int at = rnd_below(j->napply + 1);
    memmove(&j->apply[at + 2], &j->apply[at], sizeof(int) * (size_t)(j->napply - at));
    j->apply[at] = twice;
    j->apply[at + 1] = twice;
    j->napply += 2;
    j->apply[j->napply++] = j->n + rnd_below(16383 - j->n);
  }
  j->apply_count = 0;
  for (int k = 0; k < j->napply; k++) j->apply_count += (j->apply[k] < j->n);

  // Expected outcome
  memcpy(j->expect, j->slot, (size_t)j->nbytes);
  search(j);
  switch (op) {
    case OP_CORRECT:
      if (j->search_ok) {
        for (int k = 0; k < j->nroots; k++) flip(j, j->expect, j->roots[k]);
        j->expect_ok = syndromes_zero(j, j->expect);
        j->expect_write = (j->nroots > 0);
      }
      j->expect_count = j->search_count;
      break;
    case OP_FLIP:
      // Roots are flipped and nothing is recomputed, so the search decides.
      if (j->search_ok) {
        for (int k = 0; k < j->nroots; k++) flip(j, j->expect, j->roots[k]);
        j->expect_write = (j->nroots > 0);
      }
      j->expect_ok = j->search_ok;
      j->expect_count = j->search_count;
      break;
    case OP_APPLY:
      for (int k = 0; k < j->napply; k++)
        if (j->apply[k] < j->n) flip(j, j->expect, j->apply[k]);
      j->expect_ok = syndromes_zero(j, j->expect);
      j->expect_count = j->apply_count;
      j->expect_write = (j->apply_count > 0);
      break;
    default:
      j->expect_ok = j->search_ok;
      j->expect_count = j->search_count;
      break;
  }
  return j->degree;
}

int cr_code_bytes(int id) { return jobs[id % MAX_JOBS].nbytes; }
int cr_slot_byte(int id, int k) { return jobs[id % MAX_JOBS].slot[k]; }
int cr_expect_byte(int id, int k) { return jobs[id % MAX_JOBS].expect[k]; }
int cr_lambda(int id, int k) { return jobs[id % MAX_JOBS].lambda[k]; }
int cr_search_ok(int id) { return jobs[id % MAX_JOBS].search_ok; }
int cr_roots(int id) { return jobs[id % MAX_JOBS].nroots; }
int cr_root(int id, int k) { return jobs[id % MAX_JOBS].roots[k]; }
int cr_apply_len(int id) { return jobs[id % MAX_JOBS].napply; }
int cr_apply_pos(int id, int k) { return jobs[id % MAX_JOBS].apply[k]; }
int cr_expect_ok(int id) { return jobs[id % MAX_JOBS].expect_ok; }
int cr_expect_count(int id) { return jobs[id % MAX_JOBS].expect_count; }
int cr_expect_write(int id) { return jobs[id % MAX_JOBS].expect_write; }

// A bit of the clean codeword, to check the encoder's layout once.
int cr_code_bit(int id, int pos) {
  job_t *j = &jobs[id % MAX_JOBS];
  return ilc_code_bit(j->t, j->s_bytes, j->code, pos);
}

#ifdef __cplusplus
}
#endif
