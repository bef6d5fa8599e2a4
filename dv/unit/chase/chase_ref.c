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
#define T_MAX 72
#define L_MAX 6
#define PATTERNS (1 << L_MAX)
#define MAX_BYTES (1024 + 126)
#define MAX_BITS (8 * MAX_BYTES)
#define MAX_SECT 16
#define MAX_SET (T_MAX + L_MAX)

// Sector kinds, matched by the testbench
enum {
  S_NORMAL = 0,   // more than t errors, some of them on test positions
  S_NOWIN = 1,    // far more than t errors, none on a test position
  S_TIE = 2,      // at most t - L errors off the test positions, every pattern decodes at one distance
  S_WEAK = 3      // errors only on weak positions and their neighbours
};

// FIELD
static int gf_exp[2 * GF_N];
static int gf_log[GF_N + 1];
static int gf_ready;

static void gf_init(void) {
  int x = 1;
  if (gf_ready) return;
  for (int i = 0; i < GF_N; i++) {
    gf_exp[i] = x;
    gf_exp[i + GF_N] = x;
    gf_log[x] = i;
    x <<= 1;
    if (x & (1 << GF_M)) x ^= GF_POLY;
  }
  gf_log[0] = -1;
  gf_ready = 1;
}

static int mul(int a, int b) {
  if (a == 0 || b == 0) return 0;
  return gf_exp[gf_log[a] + gf_log[b]];
}

static int divide(int a, int b) {
  if (a == 0) return 0;
  return gf_exp[(gf_log[a] - gf_log[b] + GF_N) % GF_N];
}

static int alpha_pow(long e) {
  e %= GF_N;
  if (e < 0) e += GF_N;
  return gf_exp[e];
}

// RANDOM
static uint64_t rng_state = 1;

void cr_seed(int seed) { rng_state = 0x9E3779B97F4A7C15ull * (uint64_t)(seed + 1); }

static uint32_t rng(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return (uint32_t)(rng_state >> 16);
}

static int below(int n) { return (int)(rng() % (uint32_t)n); }

// SECTORS
typedef struct {
  int t, s_bytes, n, len, reads;
  uint8_t code[MAX_BYTES];     // centre read, data then parity
  uint8_t image[MAX_BYTES];    // slot as the apply port leaves it
  uint8_t count[MAX_BITS];     // soft count by stream index j = n - 1 - pos
  int lrb_pos[L_MAX], lrb_rel[L_MAX];
  int synd[T_MAX];
  int errors;
  // Decodes of every pattern
  int cand[PATTERNS][T_MAX];
  int dec_ok[PATTERNS];
  int nroots[PATTERNS];
  int roots[PATTERNS][T_MAX];
  int dist[PATTERNS];
  // Reference outcome
  int win, win_dist, nset, set[MAX_SET], exp_ok, tie, coincide;
} sect_t;

static sect_t sect[MAX_SECT];

static int bit_of(const sect_t *s, const uint8_t *code, int pos) {
  return (code[(s->n - 1 - pos) >> 3] >> (pos & 7)) & 1;
}

static void flip(const sect_t *s, uint8_t *code, int pos) {
  code[(s->n - 1 - pos) >> 3] ^= (uint8_t)(1u << (pos & 7));
}

// Odd syndromes S(2i+1), i < t, of a word.
static void syndromes(const sect_t *s, const uint8_t *code, int *synd) {
  for (int i = 0; i < s->t; i++) synd[i] = 0;
  for (int pos = 0; pos < s->n; pos++) {
    if (!bit_of(s, code, pos)) continue;
    for (int i = 0; i < s->t; i++) synd[i] ^= alpha_pow((long)(2 * i + 1) * pos);
  }
}

// Berlekamp-Massey on S1..S2t, then a search over the n positions. The
// decode succeeds when the register length is at most t and exactly that
// many positions are roots.
static int decode(const sect_t *s, const int *odd, int *roots, int *nroots) {
  int t = s->t;
  int seq[2 * T_MAX];
  int lambda[2 * T_MAX + 2], prev[2 * T_MAX + 2], temp[2 * T_MAX + 2];
  int len = 0, shift = 1, last = 1, found = 0;

  for (int j = 1; j <= 2 * t; j++) seq[j - 1] = (j & 1) ? odd[j >> 1] : mul(seq[j / 2 - 1], seq[j / 2 - 1]);
  memset(lambda, 0, sizeof(lambda));
  memset(prev, 0, sizeof(prev));
  lambda[0] = 1;
  prev[0] = 1;
  for (int r = 0; r < 2 * t; r++) {
    int delta = seq[r];
    for (int k = 1; k <= len; k++) delta ^= mul(lambda[k], seq[r - k]);
    if (delta == 0) {
      shift++;
      continue;
    }
    int scale = divide(delta, last);
    memcpy(temp, lambda, sizeof(lambda));
    for (int k = shift; k <= 2 * t + 1; k++) lambda[k] ^= mul(scale, prev[k - shift]);
    if (2 * len <= r) {
      len = r + 1 - len;
      memcpy(prev, temp, sizeof(prev));
      last = delta;
      shift = 1;
    } else {
      shift++;
    }
  }
  *nroots = 0;
  if (len > t) return 0;
  for (int pos = 0; pos < s->n; pos++) {
    int sum = 0;
    for (int k = 0; k <= len; k++) {
      if (lambda[k]) sum ^= mul(lambda[k], alpha_pow(-(long)k * pos));
    }
    if (sum == 0) {
      if (found < T_MAX) roots[found] = pos;
      found++;
    }
  }
  if (found != len) return 0;
  *nroots = found;
  return 1;
}

static int reliability(const sect_t *s, int pos) {
  int c = s->count[s->n - 1 - pos];
  int r = 2 * c - s->reads;
  return r < 0 ? -r : r;
}

// Counts that give reliability r and agree with the centre read's bit.
static int count_for(const sect_t *s, int pos, int r) {
  int v = bit_of(s, s->code, pos);
  int low = (s->reads - r) / 2;
  int high = (s->reads + r) / 2;
  if (low == 0 && v) return high;
  if (high == s->reads && !v) return low;
  return below(2) ? high : low;
}

static int in_list(const int *list, int count, int value) {
  for (int k = 0; k < count; k++)
    if (list[k] == value) return 1;
  return 0;
}

// Builds a sector: codeword, soft counts, least reliable positions, centre
// errors by kind. Returns the number of centre errors.
int cr_make(int id, int t, int s_bytes, int len, int soft5, int kind) {
  sect_t *s = &sect[id];
  uint8_t data[1024];
  int weak[16], weak_r[16], nweak, errs[T_MAX + 16], nerr = 0;
  int order[16];

  gf_init();
  memset(s, 0, sizeof(*s));
  s->t = t;
  s->s_bytes = s_bytes;
  s->n = 8 * (s_bytes + ilc_parity_bytes(t));
  s->len = len;
  s->reads = soft5 ? 5 : 3;

  // Codeword from the team's encoder
  for (int k = 0; k < s_bytes; k++) data[k] = (uint8_t)rng();
  memcpy(s->code, data, (size_t)s_bytes);
  ilc_bch_parity(t, s_bytes, data, s->code + s_bytes);

  // Weak positions: reliability 1, or 1 and 3 with five reads. Every other
  // position reads the same every time.
  nweak = 6 + below(5);
  for (int k = 0; k < nweak; k++) {
    int p;
    do p = below(s->n); while (in_list(weak, k, p));
    weak[k] = p;
    weak_r[k] = (s->reads == 5 && below(3) == 0) ? 3 : 1;
  }

  // Least reliable positions: smallest r, then the higher position
  for (int k = 0; k < nweak; k++) order[k] = k;
  for (int a = 0; a < nweak; a++) {
    for (int b = a + 1; b < nweak; b++) {
      int ra = weak_r[order[a]], rb = weak_r[order[b]];
      if (rb < ra || (rb == ra && weak[order[b]] > weak[order[a]])) {
        int x = order[a];
        order[a] = order[b];
        order[b] = x;
      }
    }
  }
  for (int b = 0; b < L_MAX; b++) {
    s->lrb_pos[b] = weak[order[b]];
    s->lrb_rel[b] = weak_r[order[b]];
  }

  // Centre errors
  if (kind == S_NORMAL || kind == S_WEAK) {
    int on = 1 + below(len);
    int over = 1 + below(on);
    while (nerr < on) {
      int p = s->lrb_pos[below(len)];
      if (!in_list(errs, nerr, p)) errs[nerr++] = p;
    }
    while (nerr < t + over) {
      int p = (kind == S_WEAK && below(2)) ? weak[below(nweak)] + 1 - 2 * below(2) : below(s->n);
      if (p < 0 || p >= s->n || in_list(errs, nerr, p) || in_list(s->lrb_pos, len, p)) continue;
      errs[nerr++] = p;
    }
  } else if (kind == S_NOWIN) {
    int total = t + len + 2 + below(3);
    while (nerr < total) {
      int p = below(s->n);
      if (in_list(weak, nweak, p) || in_list(errs, nerr, p)) continue;
      errs[nerr++] = p;
    }
  } else {
    int total = 1 + below(t - len > 1 ? t - len : 1);
    // Sometimes one error sits on a test position other than the first, so
    // a pattern with a cancelled flip and a smaller k ties with one without.
    if (len > 1 && below(2)) errs[nerr++] = s->lrb_pos[1 + below(len - 1)];
    while (nerr < total) {
      int p = below(s->n);
      if (in_list(weak, nweak, p) || in_list(errs, nerr, p)) continue;
      errs[nerr++] = p;
    }
  }
  for (int k = 0; k < nerr; k++) flip(s, s->code, errs[k]);
  s->errors = nerr;
  memcpy(s->image, s->code, sizeof(s->code));

  // Soft counts that agree with the centre read
  for (int pos = 0; pos < s->n; pos++) s->count[s->n - 1 - pos] = (uint8_t)count_for(s, pos, s->reads);
  for (int k = 0; k < nweak; k++) s->count[s->n - 1 - weak[k]] = (uint8_t)count_for(s, weak[k], weak_r[k]);
  for (int b = 0; b < L_MAX; b++) {
    if (reliability(s, s->lrb_pos[b]) != s->lrb_rel[b]) {
      fprintf(stderr, "cr_make: reliability of %d is %d, not %d\n", s->lrb_pos[b], reliability(s, s->lrb_pos[b]),
              s->lrb_rel[b]);
      abort();
    }
  }
  syndromes(s, s->code, s->synd);
  return nerr;
}

// REFERENCE CHASE
// Every pattern is decoded from the centre syndromes plus its columns.
void cr_chase(int id) {
  sect_t *s = &sect[id];
  int top = 1 << s->len;
  int in_f[MAX_SET], nset = 0;

  s->win = 0;
  s->tie = 0;
  s->coincide = 0;
  for (int k = 1; k < top; k++) {
    int g = k ^ (k >> 1);
    int flips[L_MAX], nflips = 0;
    for (int i = 0; i < s->t; i++) s->cand[k][i] = s->synd[i];
    for (int b = 0; b < s->len; b++) {
      if (!((g >> b) & 1)) continue;
      flips[nflips++] = s->lrb_pos[b];
      for (int i = 0; i < s->t; i++) s->cand[k][i] ^= alpha_pow((long)(2 * i + 1) * s->lrb_pos[b]);
    }
    s->dec_ok[k] = decode(s, s->cand[k], s->roots[k], &s->nroots[k]);
    if (!s->dec_ok[k]) continue;
    s->dist[k] = 0;
    for (int b = 0; b < s->len; b++) {
      if (((g >> b) & 1) && !in_list(s->roots[k], s->nroots[k], s->lrb_pos[b])) s->dist[k] += s->lrb_rel[b];
    }
    for (int r = 0; r < s->nroots[k]; r++) {
      if (!in_list(flips, nflips, s->roots[k][r])) s->dist[k] += reliability(s, s->roots[k][r]);
    }
    if (s->win == 0 || s->dist[k] < s->win_dist) {
      s->win = k;
      s->win_dist = s->dist[k];
    }
  }
  for (int k = 1; k < top; k++) {
    if (s->win && k != s->win && s->dec_ok[k] && s->dist[k] == s->win_dist) s->tie = 1;
  }

  // Winner's positions: its flips XOR its roots
  s->nset = 0;
  s->exp_ok = 0;
  if (s->win == 0) return;
  {
    int g = s->win ^ (s->win >> 1);
    int w = s->win;
    for (int b = 0; b < s->len; b++) {
      if (!((g >> b) & 1)) continue;
      if (in_list(s->roots[w], s->nroots[w], s->lrb_pos[b])) s->coincide = 1;
      else in_f[nset++] = s->lrb_pos[b];
    }
    for (int r = 0; r < s->nroots[w]; r++) {
      int p = s->roots[w][r];
      int flipped = 0;
      for (int b = 0; b < s->len; b++)
        if (((g >> b) & 1) && s->lrb_pos[b] == p) flipped = 1;
      if (!flipped) in_f[nset++] = p;
    }
  }
  memcpy(s->set, in_f, sizeof(int) * (size_t)nset);
  s->nset = nset;
  {
    uint8_t word[MAX_BYTES];
    int synd[T_MAX];
    memcpy(word, s->code, sizeof(word));
    for (int k = 0; k < nset; k++) flip(s, word, s->set[k]);
    syndromes(s, word, synd);
    s->exp_ok = 1;
    for (int i = 0; i < s->t; i++)
      if (synd[i]) s->exp_ok = 0;
  }
}

// ACCESS
int cr_n(int id) { return sect[id].n; }
int cr_synd(int id, int i) { return i < sect[id].t ? sect[id].synd[i] : 0; }
int cr_lrb_pos(int id, int b) { return sect[id].lrb_pos[b]; }
int cr_lrb_rel(int id, int b) { return sect[id].lrb_rel[b]; }
int cr_count(int id, int j) { return j < sect[id].n ? sect[id].count[j] : 0; }
int cr_cand_synd(int id, int k, int i) { return i < sect[id].t ? sect[id].cand[k][i] : 0; }
int cr_dec_ok(int id, int k) { return sect[id].dec_ok[k]; }
int cr_dec_roots(int id, int k) { return sect[id].nroots[k]; }
int cr_dec_root(int id, int k, int r) { return sect[id].roots[k][r]; }
int cr_win(int id) { return sect[id].win; }
int cr_win_dist(int id) { return sect[id].win_dist; }
int cr_nset(int id) { return sect[id].nset; }
int cr_set(int id, int k) { return sect[id].set[k]; }
int cr_exp_ok(int id) { return sect[id].exp_ok; }
int cr_tie(int id) { return sect[id].tie; }
int cr_coincide(int id) { return sect[id].coincide; }

int cr_code_byte(int id, int k) { return sect[id].code[k]; }

int cr_expect_byte(int id, int k) {
  sect_t *s = &sect[id];
  int value = s->code[k];
  for (int m = 0; m < s->nset; m++) {
    int pos = s->set[m];
    if (((s->n - 1 - pos) >> 3) == k) value ^= 1 << (pos & 7);
  }
  return value;
}

// APPLY PORT MODEL
void cr_image_flip(int id, int pos) {
  if (pos < sect[id].n) flip(&sect[id], sect[id].image, pos);
}

int cr_image_ok(int id) {
  int synd[T_MAX];
  syndromes(&sect[id], sect[id].image, synd);
  for (int i = 0; i < sect[id].t; i++)
    if (synd[i]) return 0;
  return 1;
}

#ifdef __cplusplus
}
#endif
