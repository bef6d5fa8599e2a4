#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ilc_model.h"
#ifndef ILC_NO_DPI
#include "ilc_dpi.h"
#endif

#ifdef __cplusplus
extern "C" {
#endif

// GALOIS FIELD
static uint16_t gf_exp[2 * ILC_GF_N];
static int      gf_log[ILC_GF_N + 1];
static int      gf_ready;

static void gf_init(void)
{
    int value = 1;

    if (gf_ready)
        return;
    for (int i = 0; i < ILC_GF_N; i++) {
        gf_exp[i] = (uint16_t)value;
        gf_exp[i + ILC_GF_N] = (uint16_t)value;
        gf_log[value] = i;
        value <<= 1;
        if (value & (1 << ILC_GF_M))
            value ^= ILC_GF_POLY;
    }
    gf_log[0] = -1;
    gf_ready = 1;
}

static inline int gf_mul(int a, int b)
{
    if (a == 0 || b == 0)
        return 0;
    return gf_exp[gf_log[a] + gf_log[b]];
}

static inline int gf_div(int a, int b)
{
    if (a == 0)
        return 0;
    return gf_exp[(gf_log[a] - gf_log[b] + ILC_GF_N) % ILC_GF_N];
}

// GEOMETRY
int ilc_t_valid(int t)
{
    return t == 8 || t == 16 || t == 24 || t == 40 || t == 60 || t == 72;
}

int ilc_parity_bytes(int t)
{
    return 14 * t / 8;
}

int ilc_sector_bytes(int t, int s_bytes)
{
    return s_bytes + ilc_parity_bytes(t) + ILC_META_BYTES;
}

int ilc_geometry_from_len(int len, int *t, int *s_bytes)
{
    static const int t_list[6] = {8, 16, 24, 40, 60, 72};

    for (int size = 512; size <= 1024; size += 512)
        for (int k = 0; k < 6; k++)
            if (ilc_sector_bytes(t_list[k], size) == len) {
                *t = t_list[k];
                *s_bytes = size;
                return 1;
            }
    return 0;
}

static int check_args(const char *caller, int t, int s_bytes)
{
    if (ilc_t_valid(t) && (s_bytes == 512 || s_bytes == 1024))
        return 1;
    fprintf(stderr, "%s: unsupported t=%d s_bytes=%d\n", caller, t, s_bytes);
    return 0;
}

// CODEWORD BIT ACCESS
// Codeword bytes are data then parity in flash order. Because n is a whole
// number of bytes, x^i sits in byte (n-1-i)/8 at bit i%8.
int ilc_code_bit(int t, int s_bytes, const uint8_t *code, int position)
{
    int n = 8 * (s_bytes + ilc_parity_bytes(t));
    return (code[(n - 1 - position) >> 3] >> (position & 7)) & 1;
}

void ilc_flip_code_bit(int t, int s_bytes, uint8_t *code, int position)
{
    int n = 8 * (s_bytes + ilc_parity_bytes(t));
    code[(n - 1 - position) >> 3] ^= (uint8_t)(1u << (position & 7));
}

// GENERATOR POLYNOMIALS
#define GEN_WORDS 16

typedef struct {
    int      degree;
    uint64_t low[GEN_WORDS];            // coefficients x^0 .. x^(degree-1)
    unsigned char coeff[14 * ILC_T_MAX + 1];
} generator_t;

static generator_t gen_table[ILC_T_MAX + 1];
static int         gen_ready[ILC_T_MAX + 1];

static const generator_t *generator(int t)
{
    static uint16_t product[14 * ILC_T_MAX + 2];
    static unsigned char in_set[ILC_GF_N];
    generator_t *g = &gen_table[t];
    int degree = 0;

    if (gen_ready[t])
        return g;
    gf_init();

    // Conjugate roots of alpha^1, alpha^3, ..., alpha^(2t-1)
    memset(in_set, 0, sizeof(in_set));
    memset(product, 0, sizeof(product));
    product[0] = 1;
    for (int j = 1; j < 2 * t; j += 2) {
        long e = j;
        if (in_set[e])
            continue;
        do {
            in_set[e] = 1;

            // product *= (x + alpha^e)
            int root = gf_exp[e];
            degree++;
            for (int k = degree; k > 0; k--)
                product[k] = (uint16_t)(product[k - 1] ^ gf_mul(product[k], root));
            product[0] = (uint16_t)gf_mul(product[0], root);

            e = (e * 2) % ILC_GF_N;
        } while (!in_set[e]);
    }

    memset(g, 0, sizeof(*g));
    g->degree = degree;
    for (int k = 0; k <= degree; k++) {
        if (product[k] > 1) {
            fprintf(stderr, "generator t=%d: coefficient %d is not binary\n", t, k);
            abort();
        }
        g->coeff[k] = (unsigned char)product[k];
        if (k < degree && product[k])
            g->low[k >> 6] |= 1ull << (k & 63);
    }
    gen_ready[t] = 1;
    return g;
}

int ilc_m_generator(int t, unsigned char *coeff_bits)
{
    if (!ilc_t_valid(t))
        return -1;
    const generator_t *g = generator(t);
    if (coeff_bits)
        memcpy(coeff_bits, g->coeff, (size_t)g->degree + 1);
    return g->degree;
}

// ENCODER
void ilc_bch_parity(int t, int s_bytes, const uint8_t *data, uint8_t *parity)
{
    const generator_t *g;
    uint64_t rem[GEN_WORDS];
    int degree, words, top_word, top_bit;
    int p_bytes = ilc_parity_bytes(t);

    if (!check_args("ilc_bch_parity", t, s_bytes))
        return;
    g = generator(t);
    degree = g->degree;
    words = (degree + 63) / 64;
    top_word = (degree - 1) >> 6;
    top_bit = (degree - 1) & 63;
    memset(rem, 0, sizeof(rem));

    // Divide x^(14t) d(x) by g(x), highest data bit first. At t = 72 the
    // degree is 1001, so seven zero bits follow the data to make up x^(14t).
    for (int step = 0; step < 8 * s_bytes + 14 * t - degree; step++) {
        int in_bit = step < 8 * s_bytes ? (data[step >> 3] >> (7 - (step & 7))) & 1 : 0;
        int feedback = in_bit ^ (int)((rem[top_word] >> top_bit) & 1);

        for (int w = words - 1; w > 0; w--)
            rem[w] = (rem[w] << 1) | (rem[w - 1] >> 63);
        rem[0] <<= 1;
        if (top_bit != 63)
            rem[top_word] &= (1ull << (top_bit + 1)) - 1;
        if (feedback)
            for (int w = 0; w < words; w++)
                rem[w] ^= g->low[w];
    }

    // Parity byte j holds x^(8(P-1-j)+7) .. x^(8(P-1-j))
    for (int j = 0; j < p_bytes; j++) {
        int base = 8 * (p_bytes - 1 - j);
        uint8_t value = 0;
        for (int b = 0; b < 8; b++) {
            int i = base + b;
            if (i < degree && ((rem[i >> 6] >> (i & 63)) & 1))
                value |= (uint8_t)(1u << b);
        }
        parity[j] = value;
    }
}

// SYNDROMES
static void syndromes_upto(int t, int s_bytes, const uint8_t *code, int count, int *synd)
{
    int n = 8 * (s_bytes + ilc_parity_bytes(t));

    gf_init();
    for (int k = 0; k < count; k++)
        synd[k] = 0;
    for (int i = 0; i < n; i++) {
        if (!ilc_code_bit(t, s_bytes, code, i))
            continue;
        for (int k = 0; k < count; k++) {
            long j = 2 * k + 1;
            synd[k] ^= gf_exp[(i * j) % ILC_GF_N];
        }
    }
}

void ilc_syndromes(int t, int s_bytes, const uint8_t *code, int *synd)
{
    if (!check_args("ilc_syndromes", t, s_bytes))
        return;
    syndromes_upto(t, s_bytes, code, ILC_NUM_SYND, synd);
}

// DECODER
static int compare_ints(const void *a, const void *b)
{
    return *(const int *)a - *(const int *)b;
}

// Returns the LFSR length L and the connection polynomial in lambda[0..2t].
static int berlekamp_massey(const int *seq, int length, int *lambda)
{
    int prev[2 * ILC_T_MAX + 2], temp[2 * ILC_T_MAX + 2];
    int size = length + 1;
    int L = 0, shift = 1, last = 1;

    memset(prev, 0, sizeof(prev));
    for (int k = 0; k < size; k++)
        lambda[k] = 0;
    lambda[0] = 1;
    prev[0] = 1;

    for (int r = 0; r < length; r++) {
        int delta = seq[r];
        for (int k = 1; k <= L; k++)
            delta ^= gf_mul(lambda[k], seq[r - k]);

        if (delta == 0) {
            shift++;
            continue;
        }

        int scale = gf_div(delta, last);
        if (2 * L <= r) {
            memcpy(temp, lambda, sizeof(int) * (size_t)size);
            for (int k = shift; k < size; k++)
                lambda[k] ^= gf_mul(scale, prev[k - shift]);
            L = r + 1 - L;
            memcpy(prev, temp, sizeof(int) * (size_t)size);
            last = delta;
            shift = 1;
        } else {
            for (int k = shift; k < size; k++)
                lambda[k] ^= gf_mul(scale, prev[k - shift]);
            shift++;
        }
    }
    return L;
}

// Locator of S_1, S_3, ..., S_(2t-1) and its roots among the n positions,
// ascending. Returns the degree, or -1 when it exceeds t or the root count
// differs from it.
int ilc_locate(int t, int s_bytes, const int *synd, int *positions)
{
    int seq[2 * ILC_T_MAX];
    int lambda[2 * ILC_T_MAX + 2];
    int exps[2 * ILC_T_MAX + 2], steps[2 * ILC_T_MAX + 2];
    int terms = 0, roots = 0, L;
    int n = 8 * (s_bytes + ilc_parity_bytes(t));

    gf_init();
    for (int j = 1; j <= 2 * t; j++)
        seq[j - 1] = (j & 1) ? synd[j >> 1] : gf_mul(seq[j / 2 - 1], seq[j / 2 - 1]);

    L = berlekamp_massey(seq, 2 * t, lambda);
    if (L > t)
        return -1;

    // Chien search: position i is an error when lambda(alpha^-i) = 0
    for (int k = 0; k <= L; k++) {
        if (lambda[k] == 0)
            continue;
        exps[terms] = gf_log[lambda[k]];
        steps[terms] = k;
        terms++;
    }
    for (int i = 0; i < n; i++) {
        int sum = 0;
        for (int m = 0; m < terms; m++) {
            sum ^= gf_exp[exps[m]];
            exps[m] -= steps[m];
            if (exps[m] < 0)
                exps[m] += ILC_GF_N;
        }
        if (sum == 0) {
            if (roots == L) {
                roots++;
                break;
            }
            positions[roots++] = i;
        }
    }
    return roots == L ? L : -1;
}

int ilc_decode(int t, int s_bytes, uint8_t *code, int *positions)
{
    int synd[ILC_NUM_SYND];
    int found[ILC_T_MAX];
    int L, clean = 1;

    if (positions)
        for (int k = 0; k < ILC_T_MAX; k++)
            positions[k] = 0;
    if (!check_args("ilc_decode", t, s_bytes))
        return -1;

    syndromes_upto(t, s_bytes, code, t, synd);
    for (int k = 0; k < t; k++)
        if (synd[k])
            clean = 0;
    if (clean)
        return 0;
    L = ilc_locate(t, s_bytes, synd, found);
    if (L < 0)
        return -1;

    // Accept only when the corrected word is a codeword
    for (int k = 0; k < L; k++)
        ilc_flip_code_bit(t, s_bytes, code, found[k]);
    syndromes_upto(t, s_bytes, code, t, synd);
    for (int k = 0; k < t; k++) {
        if (synd[k] == 0)
            continue;
        for (int m = 0; m < L; m++)
            ilc_flip_code_bit(t, s_bytes, code, found[m]);
        return -1;
    }

    if (positions)
        for (int k = 0; k < L; k++)
            positions[k] = found[k];
    return L;
}

// MAILBOX LOCATOR
// Register length of Berlekamp-Massey over S_1 .. S_2t, the degree the mailbox
// reports, and the locator it leaves in lambda[0..2t].
int ilc_locator_degree(int t, const int *synd, int *lambda)
{
    int seq[2 * ILC_T_MAX];
    int local[2 * ILC_T_MAX + 2];

    gf_init();
    for (int j = 1; j <= 2 * t; j++)
        seq[j - 1] = (j & 1) ? synd[j >> 1] : gf_mul(seq[j / 2 - 1], seq[j / 2 - 1]);
    return berlekamp_massey(seq, 2 * t, lambda ? lambda : local);
}

// Newton's identities of a locator of degree L: lambda_0 is not zero and
// lambda_0 S_j + ... + lambda_L S_(j-L) = 0 for j = L+1 .. 2t. Returns 1 when
// they hold.
int ilc_locator_check(int t, const int *synd, const int *lambda, int degree)
{
    int seq[2 * ILC_T_MAX + 1];

    gf_init();
    if (degree < 0 || degree > t || lambda[0] == 0)
        return 0;
    for (int j = 1; j <= 2 * t; j++)
        seq[j] = (j & 1) ? synd[j >> 1] : gf_mul(seq[j / 2], seq[j / 2]);
    for (int j = degree + 1; j <= 2 * t; j++) {
        int sum = 0;
        for (int i = 0; i <= degree; i++)
            sum ^= gf_mul(lambda[i], seq[j - i]);
        if (sum)
            return 0;
    }
    return 1;
}

// SOFT COMBINING
// Bit x^i of a flash image, with the parity field inverted back.
static int flash_code_bit(int t, int s_bytes, const uint8_t *raw, int position)
{
    int n = 8 * (s_bytes + ilc_parity_bytes(t));
    int byte = (n - 1 - position) >> 3;
    int value = (raw[byte] >> (position & 7)) & 1;
    return byte >= s_bytes ? value ^ 1 : value;
}

void ilc_soft_reliability(int t, int s_bytes, int nreads, const uint8_t *reads, int *count,
                          int *rel)
{
    int len = ilc_sector_bytes(t, s_bytes);
    int n = 8 * (s_bytes + ilc_parity_bytes(t));

    for (int i = 0; i < n; i++) {
        int ones = 0;
        for (int r = 0; r < nreads; r++)
            ones += flash_code_bit(t, s_bytes, reads + (size_t)r * (size_t)len, i);
        if (count)
            count[i] = ones;
        rel[i] = abs(2 * ones - nreads);
    }
}

// Walk from x^(n-1) down so that among equal reliabilities the earlier flash
// position keeps its place ahead of later ones.
void ilc_least_reliable(int t, int s_bytes, const int *rel, int *positions)
{
    int n = 8 * (s_bytes + ilc_parity_bytes(t));
    int held = 0;

    for (int i = n - 1; i >= 0; i--) {
        int slot = held;
        while (slot > 0 && rel[positions[slot - 1]] > rel[i])
            slot--;
        if (slot >= ILC_LRB_COUNT)
            continue;
        for (int k = (held < ILC_LRB_COUNT ? held : ILC_LRB_COUNT - 1); k > slot; k--)
            positions[k] = positions[k - 1];
        positions[slot] = i;
        if (held < ILC_LRB_COUNT)
            held++;
    }
}

// Mailbox classes of a fill: (r - 1) / 2 for stream bit s, which is x^(n-1-s).
void ilc_mbx_classes(int t, int s_bytes, int nreads, const uint8_t *reads, uint8_t *classes)
{
    static int rel[ILC_MAX_CODE_BITS];
    int n = 8 * (s_bytes + ilc_parity_bytes(t));

    ilc_soft_reliability(t, s_bytes, nreads, reads, NULL, rel);
    for (int s = 0; s < n; s++)
        classes[s] = (uint8_t)((rel[n - 1 - s] - 1) / 2);
}

// CHASE
// Candidate of pattern k: syndromes of the centre word plus the columns of the
// flipped positions. Fills the positions that differ from the centre word
// (flips and roots, a position in both dropped) and returns their count, or
// -1 when the candidate fails.
int ilc_chase_candidate(int t, int s_bytes, const int *synd, const int *lrb, int L, int k,
                        int *differ)
{
    int trial[ILC_NUM_SYND];
    int roots[ILC_T_MAX];
    int flips[ILC_LRB_COUNT];
    int nflips = 0, degree, count = 0;
    int gray = k ^ (k >> 1);

    gf_init();
    for (int j = 0; j < t; j++)
        trial[j] = synd[j];
    for (int b = 0; b < L; b++) {
        if (!((gray >> b) & 1))
            continue;
        flips[nflips++] = lrb[b];
        for (int j = 0; j < t; j++)
            trial[j] ^= gf_exp[((long)lrb[b] * (2 * j + 1)) % ILC_GF_N];
    }
    degree = ilc_locate(t, s_bytes, trial, roots);
    if (degree < 0)
        return -1;

    for (int m = 0; m < degree; m++) {
        int both = 0;
        for (int f = 0; f < nflips; f++)
            both |= flips[f] == roots[m];
        if (!both)
            differ[count++] = roots[m];
    }
    for (int f = 0; f < nflips; f++) {
        int both = 0;
        for (int m = 0; m < degree; m++)
            both |= flips[f] == roots[m];
        if (!both)
            differ[count++] = flips[f];
    }
    return count;
}

// Chase-II on a centre word whose hard decode failed. On success the word is
// corrected in place and the count of flipped positions returned, with the
// positions ascending. -1: no pattern succeeded, -2: the winner's recomputed
// syndromes were not zero (word left as it was).
int ilc_chase(int t, int s_bytes, uint8_t *code, const int *rel, const int *lrb, int L,
              int *winner, int *distance, int *positions)
{
    int synd[ILC_NUM_SYND];
    int differ[ILC_T_MAX + ILC_LRB_COUNT], best[ILC_T_MAX + ILC_LRB_COUNT];
    int best_count = -1, best_distance = 0, best_k = 0;

    *winner = 0;
    *distance = 0;
    if (!check_args("ilc_chase", t, s_bytes) || L <= 0)
        return -1;
    if (L > ILC_LRB_COUNT)
        L = ILC_LRB_COUNT;
    syndromes_upto(t, s_bytes, code, t, synd);

    for (int k = 1; k < (1 << L); k++) {
        int count = ilc_chase_candidate(t, s_bytes, synd, lrb, L, k, differ);
        int sum = 0;
        if (count < 0)
            continue;
        for (int m = 0; m < count; m++)
            sum += rel[differ[m]];
        if (best_count >= 0 && sum >= best_distance)
            continue;
        best_count = count;
        best_distance = sum;
        best_k = k;
        memcpy(best, differ, sizeof(int) * (size_t)count);
    }
    if (best_count < 0)
        return -1;

    *winner = best_k;
    *distance = best_distance;
    qsort(best, (size_t)best_count, sizeof(int), compare_ints);
    for (int m = 0; m < best_count; m++) {
        ilc_flip_code_bit(t, s_bytes, code, best[m]);
        if (positions)
            positions[m] = best[m];
    }
    syndromes_upto(t, s_bytes, code, t, synd);
    for (int j = 0; j < t; j++) {
        if (synd[j] == 0)
            continue;
        for (int m = 0; m < best_count; m++)
            ilc_flip_code_bit(t, s_bytes, code, best[m]);
        return -2;
    }
    return best_count;
}

// METADATA SEC-DED
static uint64_t secded_mask[7];
static int      secded_code[64];
static int      secded_ready;

static void secded_init(void)
{
    int bit = 0;

    if (secded_ready)
        return;
    memset(secded_mask, 0, sizeof(secded_mask));
    for (int code = 3; bit < 64; code++) {
        if ((code & (code - 1)) == 0)
            continue;
        secded_code[bit] = code;
        for (int i = 0; i < 7; i++)
            if ((code >> i) & 1)
                secded_mask[i] |= 1ull << bit;
        bit++;
    }
    secded_ready = 1;
}

static int parity64(uint64_t x)
{
    x ^= x >> 32;
    x ^= x >> 16;
    x ^= x >> 8;
    x ^= x >> 4;
    x ^= x >> 2;
    x ^= x >> 1;
    return (int)(x & 1);
}

int ilc_secded_check(uint64_t data)
{
    int check = 0;

    secded_init();
    for (int i = 0; i < 7; i++)
        check |= parity64(data & secded_mask[i]) << i;
    check |= (parity64(data) ^ parity64((uint64_t)check)) << 7;
    return check;
}

// A single error whose syndrome names no code (72 and up, not a power of
// two) leaves the word unchanged and still reports 1.
int ilc_secded_decode(uint64_t data, int check, uint64_t *corrected)
{
    int s = (ilc_secded_check(data) ^ check) & 0x7f;
    int e = parity64(data) ^ parity64((uint64_t)(check & 0xff));

    *corrected = data;
    if (s == 0 && e == 0)
        return 0;
    if (e == 0)
        return 2;
    if (s == 0 || (s & (s - 1)) == 0)
        return 1;
    for (int bit = 0; bit < 64; bit++)
        if (secded_code[bit] == s) {
            *corrected = data ^ (1ull << bit);
            return 1;
        }
    // An odd error count that names no bit is three or more errors.
    return 2;
}

// SCRAMBLER
uint32_t ilc_scramble_seed(int row, int sector)
{
    uint32_t seed = ((((uint32_t)row & 0xffffffu) << 8) | ((uint32_t)sector & 0x1fu)) ^ 0x9E3779B9u;
    return seed ? seed : 1u;
}

void ilc_scramble(int row, int sector, int s_bytes, uint8_t *data)
{
    uint32_t state = ilc_scramble_seed(row, sector);

    for (int byte = 0; byte < s_bytes; byte++) {
        uint8_t key = 0;
        for (int bit = 7; bit >= 0; bit--) {
            uint32_t out = state >> 31;
            state = (state << 1) ^ (out ? 0x00400007u : 0u);
            key |= (uint8_t)(out << bit);
        }
        data[byte] ^= key;
    }
}

// SECTOR IMAGE
void ilc_sector_image(int t, int s_bytes, int row, int sector, const uint8_t *host_data,
                      uint64_t meta0, uint64_t meta1, uint8_t *image)
{
    int p_bytes = ilc_parity_bytes(t);
    uint8_t *meta;

    if (!check_args("ilc_sector_image", t, s_bytes))
        return;
    memcpy(image, host_data, (size_t)s_bytes);
    ilc_scramble(row, sector, s_bytes, image);
    ilc_bch_parity(t, s_bytes, image, image + s_bytes);
    for (int j = 0; j < p_bytes; j++)
        image[s_bytes + j] ^= 0xff;

    meta = image + s_bytes + p_bytes;
    for (int k = 0; k < 8; k++) {
        meta[k] = (uint8_t)(meta0 >> (8 * k));
        meta[9 + k] = (uint8_t)(meta1 >> (8 * k));
    }
    meta[8] = (uint8_t)~ilc_secded_check(meta0);
    meta[17] = (uint8_t)~ilc_secded_check(meta1);
}

// COMPLETION ENTRY
void ilc_completion_rebuilt(int tag, int status, int phase, int sq_index, int count, int fail,
                            int meta_dbl, int bits, int max_bits, int recovered, int rebuilt,
                            uint32_t *entry)
{
    entry[0] = ((uint32_t)tag & 0xffffu) | (((uint32_t)status & 0xfu) << 16) |
               (((uint32_t)phase & 1u) << 20);
    entry[1] = ((uint32_t)sq_index & 0x3ffu) | (((uint32_t)count & 0x3fu) << 24);
    entry[2] = (uint32_t)fail;
    entry[3] = (uint32_t)meta_dbl;
    entry[4] = ((uint32_t)bits & 0xffffu) | (((uint32_t)max_bits & 0xffu) << 16);
    entry[5] = (uint32_t)recovered;
    entry[6] = (uint32_t)rebuilt;
    entry[7] = 0;
}

void ilc_completion(int tag, int status, int phase, int sq_index, int count, int fail,
                    int meta_dbl, int bits, int max_bits, int recovered, uint32_t *entry)
{
    ilc_completion_rebuilt(tag, status, phase, sq_index, count, fail, meta_dbl, bits, max_bits,
                           recovered, 0, entry);
}

#ifndef ILC_NO_DPI
// DPI ARRAY ACCESS
int ilc_dpi_size(const svOpenArrayHandle h)
{
    return svSize(h, 1);
}

static int dpi_index(const svOpenArrayHandle h, int k)
{
    int left = svLeft(h, 1);
    return svRight(h, 1) >= left ? left + k : left - k;
}

void ilc_dpi_get_bytes(const svOpenArrayHandle h, uint8_t *dst, int count)
{
    int size = svSize(h, 1);
    for (int k = 0; k < count; k++)
        dst[k] = k < size ? *(const uint8_t *)svGetArrElemPtr1(h, dpi_index(h, k)) : 0;
}

void ilc_dpi_put_bytes(const svOpenArrayHandle h, const uint8_t *src, int count)
{
    int size = svSize(h, 1);
    for (int k = 0; k < count && k < size; k++)
        *(uint8_t *)svGetArrElemPtr1(h, dpi_index(h, k)) = src[k];
}

void ilc_dpi_put_ints(const svOpenArrayHandle h, const int *src, int count)
{
    int size = svSize(h, 1);
    for (int k = 0; k < count && k < size; k++)
        *(int32_t *)svGetArrElemPtr1(h, dpi_index(h, k)) = src[k];
}

void ilc_dpi_get_ints(const svOpenArrayHandle h, int *dst, int count)
{
    int size = svSize(h, 1);
    for (int k = 0; k < count; k++)
        dst[k] = k < size ? *(const int32_t *)svGetArrElemPtr1(h, dpi_index(h, k)) : 0;
}

// DPI FUNCTIONS
void ilc_m_bch_parity(int t, int s_bytes, const svOpenArrayHandle data, const svOpenArrayHandle parity)
{
    uint8_t in[1024], out[126];

    if (!check_args("ilc_m_bch_parity", t, s_bytes))
        return;
    ilc_dpi_get_bytes(data, in, s_bytes);
    ilc_bch_parity(t, s_bytes, in, out);
    ilc_dpi_put_bytes(parity, out, ilc_parity_bytes(t));
}

void ilc_m_syndromes(int t, int s_bytes, const svOpenArrayHandle code, const svOpenArrayHandle synd)
{
    uint8_t in[1024 + 126];
    int out[ILC_NUM_SYND];

    if (!check_args("ilc_m_syndromes", t, s_bytes))
        return;
    ilc_dpi_get_bytes(code, in, s_bytes + ilc_parity_bytes(t));
    ilc_syndromes(t, s_bytes, in, out);
    ilc_dpi_put_ints(synd, out, ILC_NUM_SYND);
}

int ilc_m_decode(int t, int s_bytes, const svOpenArrayHandle code, const svOpenArrayHandle positions)
{
    uint8_t word[1024 + 126];
    int found[ILC_T_MAX];
    int result;
    int length = s_bytes + ilc_parity_bytes(t);

    if (!check_args("ilc_m_decode", t, s_bytes))
        return -1;
    ilc_dpi_get_bytes(code, word, length);
    result = ilc_decode(t, s_bytes, word, found);
    if (result > 0)
        ilc_dpi_put_bytes(code, word, length);
    ilc_dpi_put_ints(positions, found, ILC_T_MAX);
    return result;
}

int ilc_m_secded_check(uint64_t data)
{
    return ilc_secded_check(data);
}

int ilc_m_secded_decode(uint64_t data, int check, uint64_t *corrected)
{
    return ilc_secded_decode(data, check, corrected);
}

void ilc_m_scramble(int row, int sector, int s_bytes, const svOpenArrayHandle data)
{
    uint8_t buffer[1024];
    int count = s_bytes;

    if (count > 1024)
        count = 1024;
    ilc_dpi_get_bytes(data, buffer, count);
    ilc_scramble(row, sector, count, buffer);
    ilc_dpi_put_bytes(data, buffer, count);
}

void ilc_m_sector_image(int t, int s_bytes, int row, int sector, const svOpenArrayHandle host_data,
                        uint64_t meta0, uint64_t meta1, const svOpenArrayHandle image)
{
    uint8_t host[1024], out[ILC_MAX_SECTOR];

    if (!check_args("ilc_m_sector_image", t, s_bytes))
        return;
    ilc_dpi_get_bytes(host_data, host, s_bytes);
    ilc_sector_image(t, s_bytes, row, sector, host, meta0, meta1, out);
    ilc_dpi_put_bytes(image, out, ilc_sector_bytes(t, s_bytes));
}

void ilc_m_soft_reliability(int t, int s_bytes, int nreads, const svOpenArrayHandle reads,
                            const svOpenArrayHandle count, const svOpenArrayHandle rel)
{
    static uint8_t in[ILC_SOFT_MAX * ILC_MAX_SECTOR];
    static int ones[ILC_MAX_CODE_BITS], out[ILC_MAX_CODE_BITS];
    int n = 8 * (s_bytes + ilc_parity_bytes(t));

    if (!check_args("ilc_m_soft_reliability", t, s_bytes) || nreads < 1 || nreads > ILC_SOFT_MAX)
        return;
    ilc_dpi_get_bytes(reads, in, nreads * ilc_sector_bytes(t, s_bytes));
    ilc_soft_reliability(t, s_bytes, nreads, in, ones, out);
    ilc_dpi_put_ints(count, ones, n);
    ilc_dpi_put_ints(rel, out, n);
}

void ilc_m_least_reliable(int t, int s_bytes, const svOpenArrayHandle rel,
                          const svOpenArrayHandle positions)
{
    static int in[ILC_MAX_CODE_BITS];
    int out[ILC_LRB_COUNT];

    if (!check_args("ilc_m_least_reliable", t, s_bytes))
        return;
    ilc_dpi_get_ints(rel, in, 8 * (s_bytes + ilc_parity_bytes(t)));
    ilc_least_reliable(t, s_bytes, in, out);
    ilc_dpi_put_ints(positions, out, ILC_LRB_COUNT);
}

int ilc_m_chase(int t, int s_bytes, const svOpenArrayHandle code, const svOpenArrayHandle rel,
                const svOpenArrayHandle lrb, int L, int *winner, int *distance,
                const svOpenArrayHandle positions)
{
    static int weights[ILC_MAX_CODE_BITS];
    uint8_t word[1024 + 126];
    int least[ILC_LRB_COUNT], found[ILC_T_MAX + ILC_LRB_COUNT];
    int length = s_bytes + ilc_parity_bytes(t);
    int result;

    *winner = 0;
    *distance = 0;
    if (!check_args("ilc_m_chase", t, s_bytes))
        return -1;
    ilc_dpi_get_bytes(code, word, length);
    ilc_dpi_get_ints(rel, weights, 8 * length);
    ilc_dpi_get_ints(lrb, least, ILC_LRB_COUNT);
    memset(found, 0, sizeof(found));
    result = ilc_chase(t, s_bytes, word, weights, least, L, winner, distance, found);
    if (result >= 0)
        ilc_dpi_put_bytes(code, word, length);
    ilc_dpi_put_ints(positions, found, ILC_T_MAX + ILC_LRB_COUNT);
    return result;
}

void ilc_m_mbx_classes(int t, int s_bytes, int nreads, const svOpenArrayHandle reads,
                       const svOpenArrayHandle classes)
{
    static uint8_t in[ILC_SOFT_MAX * ILC_MAX_SECTOR];
    static uint8_t out[ILC_MAX_CODE_BITS];

    if (!check_args("ilc_m_mbx_classes", t, s_bytes) || nreads < 1 || nreads > ILC_SOFT_MAX)
        return;
    ilc_dpi_get_bytes(reads, in, nreads * ilc_sector_bytes(t, s_bytes));
    ilc_mbx_classes(t, s_bytes, nreads, in, out);
    ilc_dpi_put_bytes(classes, out, 8 * (s_bytes + ilc_parity_bytes(t)));
}

int ilc_m_locator_degree(int t, const svOpenArrayHandle synd)
{
    int in[ILC_NUM_SYND];

    if (!ilc_t_valid(t))
        return -1;
    ilc_dpi_get_ints(synd, in, ILC_NUM_SYND);
    return ilc_locator_degree(t, in, NULL);
}

int ilc_m_locator(int t, const svOpenArrayHandle synd, const svOpenArrayHandle lambda)
{
    int in[ILC_NUM_SYND], coeff[2 * ILC_T_MAX + 1];
    int degree;

    if (!ilc_t_valid(t))
        return -1;
    memset(coeff, 0, sizeof(coeff));
    ilc_dpi_get_ints(synd, in, ILC_NUM_SYND);
    degree = ilc_locator_degree(t, in, coeff);
    ilc_dpi_put_ints(lambda, coeff, ILC_T_MAX + 1);
    return degree;
}

int ilc_m_locator_check(int t, const svOpenArrayHandle synd, const svOpenArrayHandle lambda,
                        int degree)
{
    int in[ILC_NUM_SYND], coeff[ILC_T_MAX + 1];

    if (!ilc_t_valid(t))
        return 0;
    ilc_dpi_get_ints(synd, in, ILC_NUM_SYND);
    ilc_dpi_get_ints(lambda, coeff, ILC_T_MAX + 1);
    return ilc_locator_check(t, in, coeff, degree);
}

void ilc_m_completion(int tag, int status, int phase, int sq_index, int count, int fail,
                      int meta_dbl, int bits, int max_bits, int recovered, const svOpenArrayHandle entry)
{
    uint32_t words[8];
    int values[8];

    ilc_completion(tag, status, phase, sq_index, count, fail, meta_dbl, bits, max_bits,
                   recovered, words);
    for (int k = 0; k < 8; k++)
        values[k] = (int)words[k];
    ilc_dpi_put_ints(entry, values, 8);
}

void ilc_m_completion_rebuilt(int tag, int status, int phase, int sq_index, int count, int fail,
                              int meta_dbl, int bits, int max_bits, int recovered, int rebuilt,
                              const svOpenArrayHandle entry)
{
    uint32_t words[8];
    int values[8];

    ilc_completion_rebuilt(tag, status, phase, sq_index, count, fail, meta_dbl, bits, max_bits,
                           recovered, rebuilt, words);
    for (int k = 0; k < 8; k++)
        values[k] = (int)words[k];
    ilc_dpi_put_ints(entry, values, 8);
}
#endif

#ifdef __cplusplus
}
#endif
