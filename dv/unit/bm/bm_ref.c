// Reference for the BM testbench: GF(2^14) by log tables, syndromes from error positions, textbook BM.
#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define GF_M 14
#define GF_N ((1 << GF_M) - 1)
#define GF_POLY 0x4443
#define MAX_ERR 256
#define MAX_SYND 144
#define MAX_COEF 160

static int exp_tab[2 * GF_N];
static int log_tab[GF_N + 1];
static int tables_ready;

static int err_pos[MAX_ERR];
static int num_err;
static int synd[MAX_SYND + 1];
static int conn[MAX_COEF];
static int hw[MAX_COEF];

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

static int inv(int a) { return exp_tab[(GF_N - log_tab[a]) % GF_N]; }

static int alpha_pow(long e) {
  e %= GF_N;
  if (e < 0) e += GF_N;
  return exp_tab[e];
}

void ref_clear(void) {
  if (!tables_ready) make_tables();
  num_err = 0;
  memset(synd, 0, sizeof synd);
  memset(hw, 0, sizeof hw);
}

// Returns 0 when the position is already in the list.
int ref_add_error(int pos) {
  for (int i = 0; i < num_err; i++) {
    if (err_pos[i] == pos) return 0;
  }
  err_pos[num_err++] = pos;
  for (int j = 1; j <= MAX_SYND; j++) synd[j] ^= alpha_pow((long)j * pos);
  return 1;
}

// Loads S(2i+1) directly and makes the even ones by squaring.
void ref_set_odd(int i, int value) {
  if (!tables_ready) make_tables();
  synd[2 * i + 1] = value;
  for (int j = 2; j <= MAX_SYND; j += 2) synd[j] = mul(synd[j / 2], synd[j / 2]);
}

int ref_odd(int i) { return synd[2 * i + 1]; }

// Massey's algorithm over S1..S2t, with inverses; returns L.
int ref_bm(int t) {
  int prev[MAX_COEF], tmp[MAX_COEF];
  int len = 0, shift = 1, last_d = 1;
  memset(conn, 0, sizeof conn);
  memset(prev, 0, sizeof prev);
  conn[0] = 1;
  prev[0] = 1;
  for (int k = 0; k < 2 * t; k++) {
    int d = synd[k + 1];
    for (int j = 1; j <= len && j <= k; j++) d ^= mul(conn[j], synd[k + 1 - j]);
    if (d == 0) {
      shift++;
      continue;
    }
    int coef = mul(d, inv(last_d));
    memcpy(tmp, conn, sizeof tmp);
    for (int j = 0; j + shift < MAX_COEF; j++) conn[j + shift] ^= mul(coef, prev[j]);
    if (2 * len <= k) {
      len = k + 1 - len;
      memcpy(prev, tmp, sizeof prev);
      last_d = d;
      shift = 1;
    } else {
      shift++;
    }
  }
  return len;
}

int ref_coef(int j) { return conn[j]; }

void ref_set_hw(int j, int value) { hw[j] = value; }

// The hardware locator evaluated at alpha^(-pos).
int ref_hw_eval(int pos) {
  int acc = 0;
  for (int j = 0; j < MAX_COEF; j++) acc ^= mul(hw[j], alpha_pow(-(long)j * pos));
  return acc;
}

int ref_mul(int a, int b) {
  if (!tables_ready) make_tables();
  return mul(a, b);
}

#ifdef __cplusplus
}
#endif
