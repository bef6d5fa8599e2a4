// Bit-serial reference for the syndrome unit: BCH encoder, syndromes and SEC-DED check bytes.
#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define GF_M 14
#define GF_N ((1 << GF_M) - 1)
#define GF_POLY 0x4443
#define NUM_SYND 72
#define MAX_BYTES 1200
#define NUM_CH 4
#define MAX_DEG 1010

static int gf_exp[2 * GF_N];
static int gf_log[GF_N + 1];
static int gf_ready;

static uint8_t buf[NUM_CH][MAX_BYTES];
static int synd[NUM_CH][NUM_SYND];

// Generator polynomials over GF(2), coefficient i at index i, cached per t.
static uint8_t gen[NUM_SYND + 1][MAX_DEG + 1];
static int gen_deg[NUM_SYND + 1];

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
  gf_ready = 1;
}

static int gf_mul(int a, int b) {
  if (a == 0 || b == 0) return 0;
  return gf_exp[gf_log[a] + gf_log[b]];
}

// Minimal polynomial of alpha^j as GF(2) coefficients; returns its degree.
static int min_poly(int j, uint8_t *out) {
  int coef[GF_M + 1];
  int deg = 0;
  int e = j % GF_N;
  memset(coef, 0, sizeof coef);
  coef[0] = 1;
  do {
    int root = gf_exp[e];
    // multiply by (x + root)
    for (int i = deg + 1; i >= 1; i--) coef[i] = coef[i - 1] ^ gf_mul(coef[i], root);
    coef[0] = gf_mul(coef[0], root);
    deg++;
    e = (2 * e) % GF_N;
  } while (e != j % GF_N);
  for (int i = 0; i <= deg; i++) out[i] = (uint8_t)(coef[i] & 1);
  return deg;
}

static int in_coset(int j, int k) {
  int e = k % GF_N;
  do {
    if (e == j % GF_N) return 1;
    e = (2 * e) % GF_N;
  } while (e != k % GF_N);
  return 0;
}

static void gen_build(int t) {
  uint8_t m[GF_M + 1];
  uint8_t tmp[MAX_DEG + 1];
  if (gen_deg[t]) return;
  memset(gen[t], 0, sizeof gen[t]);
  gen[t][0] = 1;
  gen_deg[t] = 0;
  for (int j = 1; j <= 2 * t - 1; j += 2) {
    int seen = 0;
    for (int k = 1; k < j; k += 2) {
      if (in_coset(j, k)) seen = 1;
    }
    if (seen) continue;
    int md = min_poly(j, m);
    memset(tmp, 0, sizeof tmp);
    for (int a = 0; a <= gen_deg[t]; a++) {
      if (!gen[t][a]) continue;
      for (int b = 0; b <= md; b++) tmp[a + b] ^= m[b];
    }
    gen_deg[t] += md;
    memcpy(gen[t], tmp, sizeof tmp);
  }
}

void ref_set_byte(int ch, int idx, int val) { buf[ch][idx] = (uint8_t)val; }

int ref_get_byte(int ch, int idx) { return buf[ch][idx]; }

int ref_gen_degree(int t) {
  gf_init();
  gen_build(t);
  return gen_deg[t];
}

// Systematic encoding: parity bytes after the S data bytes.
void ref_encode(int ch, int t, int sbytes) {
  uint8_t rem[MAX_DEG];
  int deg;
  int pbits = GF_M * t;
  gf_init();
  gen_build(t);
  deg = gen_deg[t];
  memset(rem, 0, sizeof rem);
  // The extra zero bits multiply by x^(14t - deg) when the degree is short.
  for (int i = 0; i < 8 * sbytes + pbits - deg; i++) {
    int bit = i < 8 * sbytes ? (buf[ch][i / 8] >> (7 - i % 8)) & 1 : 0;
    int fb = bit ^ rem[deg - 1];
    for (int k = deg - 1; k > 0; k--) rem[k] = rem[k - 1] ^ (fb & gen[t][k]);
    rem[0] = (uint8_t)(fb & gen[t][0]);
  }
  for (int k = 0; k < pbits / 8; k++) buf[ch][sbytes + k] = 0;
  for (int i = 0; i < pbits; i++) {
    int power = pbits - 1 - i;
    int bit = power < deg ? rem[power] : 0;
    if (bit) buf[ch][sbytes + i / 8] |= (uint8_t)(1 << (7 - i % 8));
  }
}

// S_j = c(alpha^j) by Horner's rule, one bit at a time.
void ref_syndromes(int ch, int nbytes) {
  gf_init();
  for (int s = 0; s < NUM_SYND; s++) {
    int aj = gf_exp[(2 * s + 1) % GF_N];
    int acc = 0;
    for (int i = 0; i < 8 * nbytes; i++) {
      int bit = (buf[ch][i / 8] >> (7 - i % 8)) & 1;
      acc = gf_mul(acc, aj) ^ bit;
    }
    synd[ch][s] = acc;
  }
}

int ref_synd(int ch, int s) { return synd[ch][s]; }

// SEC-DED check byte of a 64-bit word given as two halves.
int ref_check(int lo, int hi) {
  uint64_t d = ((uint64_t)(uint32_t)hi << 32) | (uint32_t)lo;
  int c = 0;
  int n = 0;
  int all = 0;
  for (int code = 3; n < 64; code++) {
    if ((code & (code - 1)) == 0) continue;
    if ((d >> n) & 1) {
      c ^= code;
      all ^= 1;
    }
    n++;
  }
  c &= 0x7f;
  for (int b = 0; b < 7; b++) all ^= (c >> b) & 1;
  return c | (all << 7);
}

#ifdef __cplusplus
}
#endif
