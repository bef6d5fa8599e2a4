#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ilc_model.h"

static const int t_list[6] = {8, 16, 24, 40, 60, 72};
static int failures;
static uint64_t rng_state = 0x1234567887654321ull;

static uint64_t rng(void)
{
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
}

static void check(int ok, const char *what, int a, int b)
{
    if (ok)
        return;
    failures++;
    if (failures <= 20)
        printf("FAIL %s (%d, %d)\n", what, a, b);
}

static int compare_ints(const void *a, const void *b)
{
    return *(const int *)a - *(const int *)b;
}

// GENERATOR DEGREES
static void test_generator(void)
{
    unsigned char coeff[14 * ILC_T_MAX + 1];

    for (int k = 0; k < 6; k++) {
        int t = t_list[k];
        int degree = ilc_m_generator(t, coeff);
        check(degree == (t == 72 ? 1001 : 14 * t), "generator degree", t, degree);
        check(coeff[0] == 1 && coeff[degree] == 1, "generator end coefficients", t, degree);
    }
}

// SCRAMBLER KNOWN ANSWER
static void test_scrambler(void)
{
    static const uint8_t expect[8] = {0x8C, 0x20, 0x27, 0xB6, 0x49, 0x72, 0xAA, 0xA9};
    uint8_t data[512];

    memset(data, 0, sizeof(data));
    ilc_scramble(0x123456, 5, 512, data);
    for (int k = 0; k < 8; k++)
        check(data[k] == expect[k], "scrambler keystream byte", k, data[k]);

    ilc_scramble(0x123456, 5, 512, data);
    for (int k = 0; k < 512; k++)
        check(data[k] == 0, "scrambler involution", k, data[k]);
}

// SEC-DED
static void test_secded(void)
{
    for (int trial = 0; trial < 2000; trial++) {
        uint64_t data = rng(), fixed;
        int check_byte = ilc_secded_check(data);
        int a = (int)(rng() % 72), b = (int)(rng() % 71);
        if (b >= a)
            b++;

        check(ilc_secded_decode(data, check_byte, &fixed) == 0 && fixed == data, "clean word", trial, 0);

        // single error at bit a of the 72 (data 0..63, check 64..71)
        uint64_t bad = a < 64 ? data ^ (1ull << a) : data;
        int bad_check = a < 64 ? check_byte : check_byte ^ (1 << (a - 64));
        int result = ilc_secded_decode(bad, bad_check, &fixed);
        check(result == 1 && fixed == data, "single error", trial, a);

        // double error at bits a and b
        if (b < 64)
            bad ^= 1ull << b;
        else
            bad_check ^= 1 << (b - 64);
        result = ilc_secded_decode(bad, bad_check, &fixed);
        check(result == 2 && fixed == bad, "double error", a, b);
    }

    // d[0] has code 3, d[63] code 71
    check(ilc_secded_check(1) == (0x03 | 0x80 * 1), "check of d[0]", ilc_secded_check(1), 0);
    check((ilc_secded_check(1ull << 63) & 0x7f) == 71, "check of d[63]", ilc_secded_check(1ull << 63), 0);
}

// ENCODE, SYNDROMES, DECODE
static void test_bch(void)
{
    static uint8_t code[1024 + 126], sent[1024 + 126];
    int synd[ILC_NUM_SYND], positions[ILC_T_MAX], errors[ILC_T_MAX + 4];

    for (int k = 0; k < 6; k++) {
        for (int s_bytes = 512; s_bytes <= 1024; s_bytes += 512) {
            int t = t_list[k];
            int p_bytes = ilc_parity_bytes(t);
            int n = 8 * (s_bytes + p_bytes);

            for (int trial = 0; trial < 20; trial++) {
                for (int j = 0; j < s_bytes; j++)
                    code[j] = (uint8_t)rng();
                ilc_bch_parity(t, s_bytes, code, code + s_bytes);
                if (t == 72)
                    check((code[s_bytes] & 0xfe) == 0, "t=72 top parity bits", s_bytes, code[s_bytes]);

                ilc_syndromes(t, s_bytes, code, synd);
                for (int j = 0; j < t; j++)
                    check(synd[j] == 0, "codeword syndrome", t, 2 * j + 1);
                memcpy(sent, code, (size_t)(s_bytes + p_bytes));

                // up to t errors, the last trials over t
                int count = trial < 16 ? (int)(rng() % (unsigned)(t + 1)) : t + 1 + trial - 16;
                if (trial == 0)
                    count = t;
                for (int e = 0; e < count; e++) {
                    int position, again;
                    do {
                        position = (int)(rng() % (unsigned)n);
                        again = 0;
                        for (int m = 0; m < e; m++)
                            again |= errors[m] == position;
                    } while (again);
                    errors[e] = position;
                    ilc_flip_code_bit(t, s_bytes, code, position);
                }
                qsort(errors, (size_t)count, sizeof(int), compare_ints);

                int result = ilc_decode(t, s_bytes, code, positions);
                if (count <= t) {
                    check(result == count, "decode count", t, result);
                    check(memcmp(code, sent, (size_t)(s_bytes + p_bytes)) == 0, "decoded word", t, count);
                    for (int e = 0; e < count && result == count; e++)
                        check(positions[e] == errors[e], "error position", t, e);
                } else if (result >= 0) {
                    ilc_syndromes(t, s_bytes, code, synd);
                    for (int j = 0; j < t; j++)
                        check(synd[j] == 0, "miscorrection is a codeword", t, count);
                }
            }
        }
    }
}

// SECTOR IMAGE
static void test_image(void)
{
    static uint8_t host[1024], image[ILC_MAX_SECTOR], code[1024 + 126];
    int synd[ILC_NUM_SYND];
    uint64_t meta0 = 0x0123456789abcdefull, meta1 = 0xfedcba9876543210ull, word;

    for (int j = 0; j < 512; j++)
        host[j] = (uint8_t)rng();
    ilc_sector_image(24, 512, 0x123456, 5, host, meta0, meta1, image);
    memcpy(code, image, 512 + 42);
    for (int j = 512; j < 512 + 42; j++)
        code[j] ^= 0xff;
    ilc_syndromes(24, 512, code, synd);
    for (int j = 0; j < 24; j++)
        check(synd[j] == 0, "image syndrome", j, synd[j]);

    memcpy(&word, image + 554, 8);
    check(word == meta0 && image[562] == (uint8_t)~ilc_secded_check(meta0), "image meta0", 0, 0);
    memcpy(&word, image + 563, 8);
    check(word == meta1 && image[571] == (uint8_t)~ilc_secded_check(meta1), "image meta1", 0, 0);

    ilc_scramble(0x123456, 5, 512, code);
    check(memcmp(code, host, 512) == 0, "image descrambles", 0, 0);
}

// NAND MODEL
static int count_diff(const uint8_t *a, const uint8_t *b, int len)
{
    int count = 0;
    for (int j = 0; j < len; j++)
        count += __builtin_popcount((unsigned)(a[j] ^ b[j]));
    return count;
}

static void test_nand(void)
{
    static uint8_t stored[ILC_MAX_SECTOR], raw[ILC_MAX_SECTOR], again[ILC_MAX_SECTOR];
    int zero[4] = {0, 0, 0, 0}, best[4] = {-24, -24, -24, -24};
    int len = ilc_sector_bytes(40, 1024);

    for (int j = 0; j < len; j++)
        stored[j] = (uint8_t)rng();
    ilc_nand_init(7);

    // exact counts
    ilc_nand_set_errors(0, 1, 100, 1, 30);
    ilc_nand_read_range(0, 1, 100, 3, len, 0, len, stored, zero, 0, raw);
    check(count_diff(raw, stored, len) == 30, "mode 1 count at row 0", count_diff(raw, stored, len), 30);
    ilc_nand_read_range(0, 1, 100, 3, len, 0, len, stored, best, 0, raw);
    check(count_diff(raw, stored, len) == 0, "mode 1 count at best", count_diff(raw, stored, len), 0);

    ilc_nand_set_sector_errors(0, 1, 100, 4, 41, 1);
    ilc_nand_read_range(0, 1, 100, 4, len, 0, len, stored, zero, 0, raw);
    check(count_diff(raw, stored, len) == 41, "sector count", count_diff(raw, stored, len), 41);
    check(count_diff(raw, stored, 1024) == 0, "parity-only region", count_diff(raw, stored, 1024), 0);

    ilc_nand_set_sector_errors(0, 1, 100, 5, 2, 2);
    ilc_nand_read_range(0, 1, 100, 5, len, 0, len, stored, zero, 0, raw);
    check((raw[0] ^ stored[0]) == 0x80 && (raw[1093] ^ stored[1093]) == 0x01, "codeword ends", 0, 0);

    ilc_nand_set_sector_errors(0, 1, 100, 6, 0, 3);
    ilc_nand_read_range(0, 1, 100, 6, len, 0, len, stored, zero, 0, raw);
    check(count_diff(raw + 1094, stored + 1094, 9) == 2 && count_diff(raw, stored, len) == 2,
          "meta double", count_diff(raw, stored, len), 2);

    // repeatable, and read noise changes only a few bits
    ilc_nand_read_range(1, 2, 777, 0, len, 0, len, stored, zero, 0, raw);
    ilc_nand_read_range(1, 2, 777, 0, len, 0, len, stored, zero, 0, again);
    check(memcmp(raw, again, (size_t)len) == 0, "same read index repeats", 0, 0);

    ilc_nand_set_errors(2, 0, 5, 3, 0);
    ilc_nand_read_range(2, 0, 5, 0, len, 0, len, stored, zero, 0, raw);
    check(count_diff(raw, again, 0) == 0 && raw[0] == 0 && raw[len - 1] == 0, "mode 3 zeros", 0, 0);

    // soft sector read noise: the level moves per read, by at most two steps
    {
        int level[4] = {30, 0, 0, 0}, seen[5] = {0, 0, 0, 0, 0};
        ilc_nand_set_errors(3, 1, 9, 4, 0);
        ilc_nand_set_sector_soft(3, 1, 9, 2, 5, 12, 31, 100, 0, 0, 0);
        ilc_nand_set_sector_soft(3, 1, 9, 3, 5, 12, 33, 100, 0, 0, 0);
        for (int r = 0; r < 64; r++) {
            int shift = ilc_nand_read_shift(3, 1, 9, r);
            int errors;
            check(shift >= -2 && shift <= 2, "read shift range", r, shift);
            seen[shift + 2]++;
            ilc_nand_read_range(3, 1, 9, 2, len, 0, len, stored, level, r, raw);
            errors = count_diff(raw, stored, len);
            check(errors == (shift >= 1 ? 5 : 17), "weak bits follow the read shift", r, errors);
            ilc_nand_read_range(3, 1, 9, 3, len, 0, len, stored, level, r, raw);
            errors = count_diff(raw, stored, len);
            check(errors == 17, "window three steps away ignores the shift", r, errors);
        }
        check(seen[0] && seen[1] && seen[2] && seen[3] && seen[4], "every read shift seen", seen[0],
              seen[4]);
    }

    // weak metadata cells change between reads, data and parity do not
    {
        int changed = 0;
        ilc_nand_set_sector_meta(3, 1, 9, 4, 3);
        ilc_nand_read_range(3, 1, 9, 4, len, 0, len, stored, zero, 0, again);
        for (int r = 0; r < 32; r++) {
            ilc_nand_read_range(3, 1, 9, 4, len, 0, len, stored, zero, r, raw);
            check(count_diff(raw, stored, len - 18) == 0, "metadata noise stays in metadata", r,
                  count_diff(raw, stored, len - 18));
            check(count_diff(raw, stored, len) <= 3, "metadata noise count", r,
                  count_diff(raw, stored, len));
            changed += count_diff(raw, again, len) != 0;
        }
        check(changed > 4 && changed < 32, "metadata differs between reads", changed, 0);
    }
}

// SOFT COMBINING AND LEAST RELIABLE POSITIONS
static void test_soft(void)
{
    static uint8_t reads[ILC_SOFT_MAX * ILC_MAX_SECTOR];
    static int count[ILC_MAX_CODE_BITS], rel[ILC_MAX_CODE_BITS];
    int t = 16, s_bytes = 512;
    int len = ilc_sector_bytes(t, s_bytes), n = 8 * (s_bytes + ilc_parity_bytes(t));

    for (int nreads = 3; nreads <= 5; nreads += 2) {
        for (int j = 0; j < nreads * len; j++)
            reads[j] = (uint8_t)rng();
        ilc_soft_reliability(t, s_bytes, nreads, reads, count, rel);

        // x^i is bit i%8 of byte (n-1-i)/8, parity bytes inverted
        for (int i = 0; i < n; i += 37) {
            int ones = 0, byte = (n - 1 - i) / 8;
            for (int r = 0; r < nreads; r++)
                ones += ((reads[r * len + byte] ^ (byte >= s_bytes ? 0xff : 0)) >> (i % 8)) & 1;
            check(count[i] == ones, "soft count", i, count[i]);
            check(rel[i] == abs(2 * ones - nreads) && (rel[i] & 1), "soft reliability", i, rel[i]);
        }

        // Least reliable: smallest r, ties to the higher index
        for (int trial = 0; trial < 50; trial++) {
            int lrb[ILC_LRB_COUNT], expect[ILC_LRB_COUNT], taken = 0;
            for (int i = 0; i < n; i++)
                rel[i] = 1 + 2 * (int)(rng() % (unsigned)((nreads + 1) / 2));
            if (trial & 1)
                for (int i = 0; i < n; i++)
                    rel[i] = rel[i] == 1 && rng() % 64 ? 3 : rel[i];
            for (int r = 1; r <= nreads && taken < ILC_LRB_COUNT; r += 2)
                for (int i = n - 1; i >= 0 && taken < ILC_LRB_COUNT; i--)
                    if (rel[i] == r)
                        expect[taken++] = i;
            ilc_least_reliable(t, s_bytes, rel, lrb);
            for (int k = 0; k < ILC_LRB_COUNT; k++)
                check(lrb[k] == expect[k], "least reliable position", k, lrb[k]);
        }
    }
}

// CHASE
// The reference flips each pattern into a copy of the word and decodes it
// from its own syndromes, which checks the column update of the model.
static int chase_reference(int t, int s_bytes, const uint8_t *centre, const int *rel,
                           const int *lrb, int L, int *winner, int *distance, uint8_t *out)
{
    static uint8_t trial[1024 + 126];
    int synd[ILC_NUM_SYND], roots[ILC_T_MAX];
    int length = s_bytes + ilc_parity_bytes(t), n = 8 * length;
    int best = -1, best_distance = 0;

    for (int k = 1; k < (1 << L); k++) {
        int gray = k ^ (k >> 1), degree, sum = 0;
        memcpy(trial, centre, (size_t)length);
        for (int b = 0; b < L; b++)
            if ((gray >> b) & 1)
                ilc_flip_code_bit(t, s_bytes, trial, lrb[b]);
        ilc_syndromes(t, s_bytes, trial, synd);
        degree = ilc_locate(t, s_bytes, synd, roots);
        if (degree < 0)
            continue;
        for (int m = 0; m < degree; m++)
            ilc_flip_code_bit(t, s_bytes, trial, roots[m]);
        for (int i = 0; i < n; i++)
            if (ilc_code_bit(t, s_bytes, trial, i) != ilc_code_bit(t, s_bytes, centre, i))
                sum += rel[i];
        if (best >= 0 && sum >= best_distance)
            continue;
        best = k;
        best_distance = sum;
        memcpy(out, trial, (size_t)length);
    }
    *winner = best < 0 ? 0 : best;
    *distance = best_distance;
    if (best < 0)
        return -1;
    ilc_syndromes(t, s_bytes, out, synd);
    for (int j = 0; j < t; j++)
        if (synd[j])
            return -2;
    return 0;
}

static void test_chase(void)
{
    static uint8_t sent[1024 + 126], centre[1024 + 126], word[1024 + 126], expect[1024 + 126];
    static int rel[ILC_MAX_CODE_BITS];
    int recovered = 0, failed = 0, runs = 0;

    for (int trial = 0; trial < 72; trial++) {
        int t = t_list[trial % 6], s_bytes = trial % 12 < 6 ? 512 : 1024;
        int L = 1 + (trial / 12) % 6, nreads = trial & 1 ? 5 : 3;
        int length = s_bytes + ilc_parity_bytes(t), n = 8 * length;
        int weak = 1 + (int)(rng() % (unsigned)L), stuck = t + 1 - weak + (trial % 5 == 4);
        int lrb[ILC_LRB_COUNT], positions[ILC_T_MAX + ILC_LRB_COUNT];
        int winner, distance, ref_winner, ref_distance, result, ref;

        for (int j = 0; j < s_bytes; j++)
            sent[j] = (uint8_t)rng();
        ilc_bch_parity(t, s_bytes, sent, sent + s_bytes);
        memcpy(centre, sent, (size_t)length);
        for (int i = 0; i < n; i++)
            rel[i] = nreads == 5 && rng() % 64 == 0 ? 3 : nreads;

        // Weak errors and decoys share the least reliable list, the rest are stuck
        for (int e = 0; e < stuck + weak; e++) {
            int position;
            do
                position = (int)(rng() % (unsigned)n);
            while (ilc_code_bit(t, s_bytes, centre, position) != ilc_code_bit(t, s_bytes, sent, position));
            ilc_flip_code_bit(t, s_bytes, centre, position);
            rel[position] = e < weak ? 1 : nreads;
        }
        for (int d = 0; d < L - weak; d++) {
            int position = (int)(rng() % (unsigned)n);
            if (ilc_code_bit(t, s_bytes, centre, position) == ilc_code_bit(t, s_bytes, sent, position))
                rel[position] = 1;
        }
        ilc_least_reliable(t, s_bytes, rel, lrb);

        memcpy(word, centre, (size_t)length);
        result = ilc_chase(t, s_bytes, word, rel, lrb, L, &winner, &distance, positions);
        ref = chase_reference(t, s_bytes, centre, rel, lrb, L, &ref_winner, &ref_distance, expect);
        runs++;
        check((result >= 0) == (ref == 0), "chase outcome", trial, result);
        check(winner == ref_winner && distance == ref_distance, "chase winner", winner, ref_winner);
        if (result >= 0) {
            int flips = 0;
            check(memcmp(word, expect, (size_t)length) == 0, "chase word", trial, result);
            for (int i = 0; i < n; i++)
                flips += ilc_code_bit(t, s_bytes, word, i) != ilc_code_bit(t, s_bytes, centre, i);
            check(flips == result && result <= t + L, "chase flip count", flips, result);
            for (int m = 1; m < result; m++)
                check(positions[m] > positions[m - 1], "chase positions ascending", m, positions[m]);
            recovered += memcmp(word, sent, (size_t)length) == 0;
        } else {
            check(memcmp(word, centre, (size_t)length) == 0, "chase leaves a failed word", trial, 0);
            failed++;
        }
    }
    check(recovered >= runs / 2, "chase recovers most planted cases", recovered, runs);
    printf("chase: %d cases, %d recovered the sent word, %d failed\n", runs, recovered, failed);
}

// RECOVERY FLOW OF ONE SECTOR
static int make_rcv_mode(int tsel, int soft5, int chase_l, int retries, int soft_base)
{
    return (tsel << 1) | (soft5 << 6) | (chase_l << 7) | (retries << 10) | (soft_base << 14);
}

// Reads of a sector at the given OFS0 levels (other offsets zero).
static void read_levels(int chan, int die, int row, int sector, int len, const uint8_t *stored,
                        int nreads, const int *levels, uint8_t *reads)
{
    for (int r = 0; r < nreads; r++) {
        int ofs[4] = {levels[r], 0, 0, 0};
        ilc_nand_read_range(chan, die, row, sector, len, 0, len, stored, ofs, r, reads + r * len);
    }
}

static void test_rcv(void)
{
    static uint8_t host[1024], image[ILC_MAX_SECTOR], out[1024];
    static uint8_t reads[ILC_RCV_MAX_READS * ILC_MAX_SECTOR];
    int rows[ILC_RCV_MAX_READS], positions[ILC_T_MAX + ILC_LRB_COUNT];
    int needed, stage, source, bits, meta_status, result;
    uint64_t meta0, meta1;
    int t = 24, tsel = 2, len = ilc_sector_bytes(t, 512);

    ilc_nand_init(11);
    for (int j = 0; j < 512; j++)
        host[j] = (uint8_t)rng();
    ilc_sector_image(t, 512, 0x321, 4, host, 0x1111, 0x2222, image);

    // Retry row k decodes first: rows 1..k-1 stay over t at their distance
    for (int k = 1; k <= 6; k++) {
        int levels[16];
        int row = 0x400 + k;
        ilc_sector_image(t, 512, row, 4, host, 0x1111, 0x2222, image);
        ilc_nand_set_errors(0, 0, row, 1, 8 * t);
        ilc_nand_set_best_offsets(0, 0, row, (uint32_t)(-8 * k) & 0xff);
        for (int r = 0; r <= 8; r++)
            levels[r] = -8 * r;
        read_levels(0, 0, row, 4, len, image, 9, levels, reads);
        result = ilc_rcv_sector_core(make_rcv_mode(tsel, 0, 0, 8, 0), 4, row, 4, 9, reads, rows,
                                     &needed, &stage, &source, out, &meta0, &meta1, &bits,
                                     &meta_status, positions);
        check(result == 0 && stage == 1 && source == k && needed == k + 1, "retry row decodes", k,
              source);
        check(memcmp(out, host, 512) == 0 && meta0 == 0x1111 && meta1 == 0x2222, "retry data", k, 0);
        check(rows[0] == 0 && rows[k] == k && rows[9] == -1, "retry rows", k, rows[k]);
        result = ilc_rcv_sector_core(make_rcv_mode(tsel, 0, 0, 8, 0), 4, row, 4, k, reads, rows,
                                     &needed, &stage, &source, out, &meta0, &meta1, &bits,
                                     &meta_status, positions);
        check(result == 2 && needed == k + 1, "retry stopped early", k, needed);
    }

    // Soft reads at OFS0 10, 20, 30 (and 40, 50); weak bits right below 25
    for (int soft5 = 0; soft5 <= 1; soft5++) {
        int nsoft = soft5 ? 5 : 3;
        for (int L = 0; L <= 6; L++) {
            int levels[ILC_RCV_MAX_READS] = {0, -8, -16};
            int weak = L == 0 ? 1 : L, row = 0x500 + 8 * L + soft5;
            int total = 3 + nsoft;
            for (int r = 0; r < nsoft; r++)
                levels[3 + r] = 10 * (r + 1);
            ilc_sector_image(t, 512, row, 4, host, 0x1111, 0x2222, image);
            ilc_nand_set_sector_soft(0, 1, row, 4, t + 1 - weak, weak, 5, 10 * nsoft - 5, 0, 0, 0);
            read_levels(0, 1, row, 4, len, image, total, levels, reads);
            for (int share = 0; share <= 4; share += 4) {
                int expect_ok = L > 0 && share > 0;
                result = ilc_rcv_sector_core(make_rcv_mode(tsel, soft5, L, 2, 5), share, row, 4,
                                             total, reads, rows, &needed, &stage, &source, out,
                                             &meta0, &meta1, &bits, &meta_status, positions);
                check(needed == total && rows[3] == 5 && rows[2 + nsoft] == 4 + nsoft, "soft rows",
                      L, needed);
                check(result == !expect_ok && stage == (expect_ok ? 3 : 2), "chase stage", L, stage);
                if (expect_ok)
                    check(memcmp(out, host, 512) == 0 && bits == t + 1 && source == total - 1,
                          "chase delivers", L, bits);
            }
        }
    }

    // The centre read decodes on its own
    {
        int levels[ILC_RCV_MAX_READS] = {0, 10, 20, 30};
        int row = 0x600;
        ilc_sector_image(t, 512, row, 4, host, 0x1111, 0x2222, image);
        ilc_nand_set_sector_soft(0, 2, row, 4, t - 3, 6, 25, 40, 3, 5, 15);
        read_levels(0, 2, row, 4, len, image, 4, levels, reads);
        result = ilc_rcv_sector_core(make_rcv_mode(tsel, 0, 6, 0, 1), 4, row, 4, 4, reads, rows,
                                     &needed, &stage, &source, out, &meta0, &meta1, &bits,
                                     &meta_status, positions);
        check(result == 0 && stage == 2 && source == 3 && bits == t - 3, "centre read decodes",
              stage, bits);
        check(rows[1] == 1 && rows[3] == 3 && needed == 4, "soft rows from base 1", rows[1], needed);
    }

    // Soft rows wrap at 16
    result = ilc_rcv_sector_core(make_rcv_mode(tsel, 1, 1, 1, 14), 4, 0x600, 4, 1, reads, rows,
                                 &needed, &stage, &source, out, &meta0, &meta1, &bits,
                                 &meta_status, positions);
    check(result == 2 && rows[2] == 14 && rows[4] == 0 && rows[6] == 2, "soft rows wrap", rows[4],
          rows[6]);
}

// MAILBOX STEP
// Codeword bits (x^i) in which a flash read differs from the stored image.
static int true_errors(int t, int s_bytes, const uint8_t *image, const uint8_t *raw, int *positions)
{
    int n = 8 * (s_bytes + ilc_parity_bytes(t)), count = 0;

    for (int i = 0; i < n; i++)
        if (ilc_code_bit(t, s_bytes, image, i) != ilc_code_bit(t, s_bytes, raw, i))
            positions[count++] = i;
    return count;
}

static void test_mbx(void)
{
    static uint8_t host[1024], image[ILC_MAX_SECTOR], out[1024], classes[ILC_MAX_CODE_BITS];
    static uint8_t reads[ILC_MBX_MAX_READS * ILC_MAX_SECTOR], clean_reads[ILC_MBX_MAX_READS * ILC_MAX_SECTOR];
    int rows[ILC_MBX_MAX_READS], positions[ILC_T_MAX + ILC_LRB_COUNT], lrb[ILC_LRB_COUNT];
    int apply[ILC_MBX_POS_MAX + 2], synd[ILC_NUM_SYND], lambda[2 * ILC_T_MAX + 1];
    int needed, stage, source, bits, meta_status, result, count;
    uint64_t meta0, meta1;
    int t = 24, tsel = 2, len = ilc_sector_bytes(t, 512), n = 8 * (512 + ilc_parity_bytes(t));
    int row = 0x700, stuck = t + 2 + 14, weak = 3;
    int levels[9] = {0, -8, -16, 10, 20, 30, 10, 20, 30};
    int mode = make_rcv_mode(tsel, 0, 2, 2, 5) | (1 << 18);

    ilc_nand_init(12);
    for (int j = 0; j < 512; j++)
        host[j] = (uint8_t)rng();
    ilc_sector_image(t, 512, row, 4, host, 0x3333, 0x4444, image);
    ilc_nand_set_sector_soft(0, 3, row, 4, stuck, weak, 5, 25, 0, 0, 0);
    read_levels(0, 3, row, 4, len, image, 9, levels, reads);
    for (int k = 0; k < ILC_MBX_MAX_READS * ILC_MAX_SECTOR; k++)
        clean_reads[k] = reads[k];
    for (int k = 6; k < 9; k++)
        memcpy(clean_reads + k * len, image, (size_t)len);

    // Stored image with parity inverted back, as the codeword
    {
        static uint8_t sent[1024 + 126], fill[1024 + 126];
        memcpy(sent, image, 512 + (size_t)ilc_parity_bytes(t));
        memcpy(fill, reads + 8 * len, 512 + (size_t)ilc_parity_bytes(t));
        for (int k = 512; k < 512 + ilc_parity_bytes(t); k++) {
            sent[k] ^= 0xff;
            fill[k] ^= 0xff;
        }
        count = true_errors(t, 512, sent, fill, apply);
        check(count == stuck + weak, "mailbox true error count", count, stuck + weak);

        // Fill syndromes, locator degree and Newton's identities
        ilc_syndromes(t, 512, fill, synd);
        int degree = ilc_locator_degree(t, synd, lambda);
        check(degree >= t && (degree > t || ilc_locator_check(t, synd, lambda, degree)),
              "mailbox locator past t errors", degree, t);
        for (int k = 0; k < 5; k++)
            ilc_flip_code_bit(t, 512, sent, apply[k]);
        ilc_syndromes(t, 512, sent, synd);
        degree = ilc_locator_degree(t, synd, lambda);
        check(degree == 5 && ilc_locator_check(t, synd, lambda, degree), "mailbox locator of five",
              degree, 5);
        for (int k = 0; k <= degree; k++)
            lambda[k] = lambda[k] ? 0 : 1;
        check(!ilc_locator_check(t, synd, lambda, degree), "mailbox locator damaged", degree, 0);
    }

    // Classes of the fill: stuck bits class 1 (r = 3), weak bits class 0
    ilc_mbx_classes(t, 512, 3, reads + 6 * len, classes);
    {
        int low = 0, high = 0;
        for (int s = 0; s < n; s++) {
            low += classes[s] == 0;
            high += classes[s] == 1;
        }
        check(low == weak && high == n - weak, "mailbox classes", low, high);
        for (int k = 0; k < count; k++)
            check(classes[n - 1 - apply[k]] <= 1, "mailbox class of an error", k, classes[n - 1 - apply[k]]);
    }

    // True positions are accepted, COUNT is BITS
    result = ilc_rcv_sector_mbx_core(mode, 4, 1, ILC_MBX_APPLY, count, apply, row, 4, 9, reads, rows,
                                     &needed, &stage, &source, out, &meta0, &meta1, &bits,
                                     &meta_status, positions, lrb);
    check(result == 0 && stage == 4 && source == 8 && needed == 9 && bits == count,
          "mailbox apply delivers", result, bits);
    check(memcmp(out, host, 512) == 0 && meta0 == 0x3333 && meta1 == 0x4444, "mailbox data", 0, 0);
    check(rows[6] == 5 && rows[8] == 7 && rows[9] == -1, "mailbox fill rows", rows[6], rows[8]);
    check(lrb[0] >= 0, "mailbox least reliable positions", lrb[0], 0);

    // A pair of repeats flips twice and still counts
    apply[count] = apply[0];
    apply[count + 1] = apply[0];
    result = ilc_rcv_sector_mbx_core(mode, 4, 1, ILC_MBX_APPLY, count + 2, apply, row, 4, 9, reads,
                                     rows, &needed, &stage, &source, out, &meta0, &meta1, &bits,
                                     &meta_status, positions, lrb);
    check(result == 0 && bits == count + 2, "mailbox repeated position", result, bits);

    // One position short, one too many, release, count 0, timeout
    result = ilc_rcv_sector_mbx_core(mode, 4, 1, ILC_MBX_APPLY, count - 1, apply, row, 4, 9, reads,
                                     rows, &needed, &stage, &source, out, &meta0, &meta1, &bits,
                                     &meta_status, positions, lrb);
    check(result == 1 && stage == 4 && bits == 0, "mailbox wrong positions", result, bits);
    apply[count] = apply[0] == 0 ? 1 : 0;
    result = ilc_rcv_sector_mbx_core(mode, 4, 1, ILC_MBX_APPLY, count + 1, apply, row, 4, 9, reads,
                                     rows, &needed, &stage, &source, out, &meta0, &meta1, &bits,
                                     &meta_status, positions, lrb);
    check(result == 1, "mailbox extra position", result, 0);
    result = ilc_rcv_sector_mbx_core(mode, 4, 1, ILC_MBX_RELEASE, count, apply, row, 4, 9, reads,
                                     rows, &needed, &stage, &source, out, &meta0, &meta1, &bits,
                                     &meta_status, positions, lrb);
    check(result == 1, "mailbox release", result, 0);
    result = ilc_rcv_sector_mbx_core(mode, 4, 1, ILC_MBX_APPLY, 0, apply, row, 4, 9, reads, rows,
                                     &needed, &stage, &source, out, &meta0, &meta1, &bits,
                                     &meta_status, positions, lrb);
    check(result == 1, "mailbox count 0", result, 0);
    result = ilc_rcv_sector_mbx_core(mode, 4, 1, ILC_MBX_TIMEOUT, count, apply, row, 4, 9, reads,
                                     rows, &needed, &stage, &source, out, &meta0, &meta1, &bits,
                                     &meta_status, positions, lrb);
    check(result == 3 && stage == 4, "mailbox timeout", result, stage);

    // No slot for a cap of 0, no mailbox without MBX_EN, fill reads missing
    result = ilc_rcv_sector_mbx_core(mode, 4, 0, ILC_MBX_APPLY, count, apply, row, 4, 6, reads, rows,
                                     &needed, &stage, &source, out, &meta0, &meta1, &bits,
                                     &meta_status, positions, lrb);
    check(result == 1 && stage == 4 && needed == 6, "mailbox cap 0", result, needed);
    result = ilc_rcv_sector_mbx_core(mode & ~(1 << 18), 4, 1, ILC_MBX_APPLY, count, apply, row, 4, 9,
                                     reads, rows, &needed, &stage, &source, out, &meta0, &meta1,
                                     &bits, &meta_status, positions, lrb);
    check(result == 1 && stage == 3 && needed == 6 && rows[6] == -1, "mailbox off", result, stage);
    result = ilc_rcv_sector_mbx_core(mode, 4, 1, ILC_MBX_APPLY, count, apply, row, 4, 8, reads, rows,
                                     &needed, &stage, &source, out, &meta0, &meta1, &bits,
                                     &meta_status, positions, lrb);
    check(result == 2 && needed == 9, "mailbox fill stopped early", result, needed);
    result = ilc_rcv_sector_core(mode, 4, row, 4, 9, reads, rows, &needed, &stage, &source, out,
                                 &meta0, &meta1, &bits, &meta_status, positions);
    check(result == 1 && stage == 4 && needed == 6, "flow without an answer", result, stage);

    // A clean fill centre read is delivered with no flips, whatever the answer
    result = ilc_rcv_sector_mbx_core(mode, 4, 1, ILC_MBX_TIMEOUT, 0, apply, row, 4, 9, clean_reads,
                                     rows, &needed, &stage, &source, out, &meta0, &meta1, &bits,
                                     &meta_status, positions, lrb);
    check(result == 0 && stage == 4 && bits == 0 && source == 8 && memcmp(out, host, 512) == 0,
          "mailbox clean fill", result, bits);
}

// CROSS-DIE XOR REBUILD
#define XOR_TRIALS 10

typedef struct {
    int size;
    int dies[8];                          // 8c + d
    uint8_t host[8][1024];
    uint64_t meta0[8], meta1[8];
    uint8_t image[8][ILC_MAX_SECTOR];
} stripe_t;

// Random dies for one group shape: 0 two dies anywhere, 1 one die per
// channel, 2 two dies on every channel, 3 three dies anywhere.
static void pick_dies(int shape, int *dies, int *size)
{
    uint32_t used = 0;

    *size = shape == 0 ? 2 : shape == 3 ? 3 : shape == 1 ? 4 : 8;
    for (int k = 0; k < *size; k++) {
        int die;
        do {
            int chan = shape == 1 ? k : shape == 2 ? k / 2 : (int)(rng() % 4);
            die = 8 * chan + (int)(rng() % 8);
        } while ((used >> die) & 1);
        used |= 1u << die;
        dies[k] = die;
    }
}

// Stored images of a stripe: every member but the parity one holds its own
// data, and the parity member holds what the NAND model gives it.
static void write_stripe(stripe_t *stripe, int t, int s_bytes, int row, int sector, int parity)
{
    static uint8_t others[7 * ILC_MAX_SECTOR];
    int len = ilc_sector_bytes(t, s_bytes), count = 0;

    for (int m = 0; m < stripe->size; m++) {
        if (m == parity)
            continue;
        for (int j = 0; j < s_bytes; j++)
            stripe->host[m][j] = (uint8_t)rng();
        stripe->meta0[m] = rng();
        stripe->meta1[m] = rng();
        ilc_sector_image(t, s_bytes, row, sector, stripe->host[m], stripe->meta0[m],
                         stripe->meta1[m], stripe->image[m]);
        memcpy(others + count * len, stripe->image[m], (size_t)len);
        count++;
    }
    ilc_xor_stripe(t, s_bytes, count, others, stripe->image[parity]);
    memcpy(stripe->host[parity], stripe->image[parity], (size_t)s_bytes);
    ilc_scramble(row, sector, s_bytes, stripe->host[parity]);
    memcpy(&stripe->meta0[parity], stripe->image[parity] + len - 18, 8);
    memcpy(&stripe->meta1[parity], stripe->image[parity] + len - 9, 8);
}

// One zero-offset read of every member but the target, in group order.
static void read_members(const stripe_t *stripe, int t, int s_bytes, int row, int sector,
                         int target, int read_index, uint8_t *reads)
{
    int zero[4] = {0, 0, 0, 0};
    int len = ilc_sector_bytes(t, s_bytes), count = 0;

    for (int m = 0; m < stripe->size; m++) {
        if (m == target)
            continue;
        ilc_nand_read_range(stripe->dies[m] / 8, stripe->dies[m] % 8, row, sector, len, 0, len,
                            stripe->image[m], zero, read_index, reads + count * len);
        count++;
    }
}

static void test_xor_groups(void)
{
    int list[32];

    ilc_nand_init(21);
    check(ilc_nand_xor_group(1, 3) == -1 && ilc_nand_xor_members(1, 3, list) == 0,
          "no group after init", 0, 0);
    ilc_nand_set_xor_group(2, 0x00000f0fu);
    ilc_nand_set_xor_group(1, 0x0000ff00u);
    ilc_nand_set_xor_group(3, 0x80000001u);
    ilc_nand_set_xor_parity(1, 1, 7);
    check(ilc_nand_xor_group(1, 2) == 1 && ilc_nand_xor_group(0, 2) == 2 &&
          ilc_nand_xor_group(0, 0) == 2 && ilc_nand_xor_group(3, 7) == 3,
          "lowest group wins", ilc_nand_xor_group(1, 2), ilc_nand_xor_group(0, 0));
    check(ilc_nand_xor_members(1, 0, list) == 7 && list[0] == 9 && list[6] == 15,
          "members of group 1", list[0], list[6]);
    check(ilc_nand_xor_members(0, 1, list) == 3 && list[0] == 0 && list[2] == 3,
          "group 2 loses the dies of group 1", list[0], list[2]);
    check(ilc_nand_xor_members(3, 7, list) == 0, "a lone die has no members", 0, 0);
    check(ilc_nand_xor_parity(1, 7) && !ilc_nand_xor_parity(1, 6) && !ilc_nand_xor_parity(0, 0),
          "parity member", 0, 0);
    ilc_nand_set_xor_parity(1, -1, -1);
    check(!ilc_nand_xor_parity(1, 7), "parity member cleared", 0, 0);
    ilc_nand_init(21);
    check(ilc_nand_xor_group(1, 2) == -1, "init clears groups", 0, 0);
}

static void test_xor_rebuild(void)
{
    static stripe_t stripe;
    static uint8_t reads[7 * ILC_MAX_SECTOR], rebuilt[ILC_MAX_SECTOR], host[1024];
    static const char *shape_name[4] = {"two dies", "four channels", "eight dies", "three dies"};
    uint64_t meta0, meta1;
    int bits, meta_status, failed, result;
    int cases = 0, beyond = 0, miscorrected = 0, single = 0;

    ilc_nand_init(22);
    for (int shape = 0; shape < 4; shape++) {
        for (int trial = 0; trial < XOR_TRIALS; trial++) {
            int t = t_list[rng() % 6], s_bytes = (rng() & 1) ? 1024 : 512;
            int len = ilc_sector_bytes(t, s_bytes), p_bytes = ilc_parity_bytes(t);
            int row = (int)(rng() & 0xffffff), sector = (int)(rng() % (s_bytes == 512 ? 32 : 16));
            int group = (int)(rng() % 4), parity, target, members[32], size, total = 0;
            uint32_t mask = 0;

            pick_dies(shape, stripe.dies, &size);
            stripe.size = size;
            for (int m = 0; m < size; m++)
                mask |= 1u << stripe.dies[m];
            for (int g = 0; g < 4; g++)
                ilc_nand_set_xor_group(g, g == group ? mask : 0);
            parity = (int)(rng() % (unsigned)size);
            target = (int)(rng() % (unsigned)size);
            ilc_nand_set_xor_parity(group, stripe.dies[parity] / 8, stripe.dies[parity] % 8);
            write_stripe(&stripe, t, s_bytes, row, sector, parity);

            // Group as the NAND model sees it, every member a codeword
            check(ilc_nand_xor_members(stripe.dies[target] / 8, stripe.dies[target] % 8, members) ==
                  size - 1, "member count", shape, size);
            check(ilc_nand_xor_parity(stripe.dies[parity] / 8, stripe.dies[parity] % 8),
                  "parity member named", shape, parity);
            for (int m = 0; m < size; m++) {
                uint64_t word0, word1;
                int count, status;
                result = ilc_sb_sector_core(t, s_bytes, 0, row, sector, stripe.image[m], host,
                                            &word0, &word1, &count, &status);
                check(result == 0 && count == 0 && status == 0, "stripe member is a codeword",
                      shape, m);
            }

            // Errors up to t in every other member
            for (int m = 0; m < size; m++) {
                int nerr = m == target ? 3 * t : (int)(rng() % (unsigned)(t + 1));
                ilc_nand_set_sector_errors(stripe.dies[m] / 8, stripe.dies[m] % 8, row, sector,
                                           nerr, 0);
                ilc_nand_set_sector_meta(stripe.dies[m] / 8, stripe.dies[m] % 8, row, sector, 1);
                if (m != target)
                    total += nerr;
            }
            read_members(&stripe, t, s_bytes, row, sector, target, trial, reads);
            result = ilc_xor_rebuild_core(t, s_bytes, row, sector, size - 1, reads, rebuilt, host,
                                          &meta0, &meta1, &bits, &meta_status, &failed);
            check(result == 0 && failed == -1, shape_name[shape], t, target);
            check(memcmp(rebuilt, stripe.image[target], (size_t)len) == 0,
                  "rebuilt image equals the stored one", shape, target);
            check(memcmp(host, stripe.host[target], (size_t)s_bytes) == 0 &&
                  meta0 == stripe.meta0[target] && meta1 == stripe.meta1[target],
                  "rebuilt data and metadata", shape, target);
            check(bits == total && (meta_status & 3) == 0, "member flips summed", bits, total);
            single += (meta_status & 12) != 0;
            cases++;

            // One other member beyond t fails the rebuild
            {
                int bad = (target + 1 + (int)(rng() % (unsigned)(size - 1))) % size;
                int index = bad < target ? bad : bad - 1;
                int alone;
                ilc_nand_set_sector_errors(stripe.dies[bad] / 8, stripe.dies[bad] % 8, row, sector,
                                           t + 1 + (int)(rng() % 8), 0);
                read_members(&stripe, t, s_bytes, row, sector, target, trial, reads);
                {
                    uint8_t code[1024 + 126];
                    int positions[ILC_T_MAX];
                    memcpy(code, reads + index * len, (size_t)(s_bytes + p_bytes));
                    for (int k = 0; k < p_bytes; k++)
                        code[s_bytes + k] ^= 0xff;
                    alone = ilc_decode(t, s_bytes, code, positions);
                }
                result = ilc_xor_rebuild_core(t, s_bytes, row, sector, size - 1, reads, rebuilt,
                                              host, &meta0, &meta1, &bits, &meta_status, &failed);
                if (alone < 0) {
                    check(result == 1 && failed == index, "member beyond t fails", index, failed);
                    beyond++;
                } else {
                    check(result == 0 && memcmp(rebuilt, stripe.image[target], (size_t)len) != 0,
                          "miscorrected member rebuilds a wrong word", index, result);
                    miscorrected++;
                }
                ilc_nand_set_sector_errors(stripe.dies[bad] / 8, stripe.dies[bad] % 8, row, sector,
                                           0, 0);
            }

            // A double metadata error in a member marks the status, data stays good
            {
                int bad = (target + 1) % size;
                ilc_nand_set_sector_errors(stripe.dies[bad] / 8, stripe.dies[bad] % 8, row, sector,
                                           (int)(rng() % (unsigned)(t + 1)), 3);
                ilc_nand_set_sector_meta(stripe.dies[bad] / 8, stripe.dies[bad] % 8, row, sector, 0);
                read_members(&stripe, t, s_bytes, row, sector, target, trial, reads);
                result = ilc_xor_rebuild_core(t, s_bytes, row, sector, size - 1, reads, rebuilt,
                                              host, &meta0, &meta1, &bits, &meta_status, &failed);
                check(result == 0 && (meta_status & 1), "member metadata double error",
                      result, meta_status);
                check(memcmp(host, stripe.host[target], (size_t)s_bytes) == 0 &&
                      meta1 == stripe.meta1[target], "data good with a metadata double error",
                      shape, bad);
            }
        }
    }

    // Threshold-voltage errors: the rebuild succeeds exactly when every member decodes
    {
        int agree = 0, ok = 0, t = 24, s_bytes = 512, len = ilc_sector_bytes(t, s_bytes);
        ilc_nand_init(23);
        ilc_nand_set_vt_mix(40, 0);
        for (int trial = 0; trial < 8; trial++) {
            int row = 0x1000 + trial, sector = trial, expect = 0;
            uint32_t mask = 0;
            pick_dies(1, stripe.dies, &stripe.size);
            for (int m = 0; m < 4; m++)
                mask |= 1u << stripe.dies[m];
            ilc_nand_set_xor_group(0, mask);
            write_stripe(&stripe, t, s_bytes, row, sector, 3);
            read_members(&stripe, t, s_bytes, row, sector, 0, 0, reads);
            for (int m = 0; m < 3; m++) {
                uint64_t word0, word1;
                int count, status;
                expect |= ilc_sb_sector_core(t, s_bytes, 0, row, sector, reads + m * len, host,
                                             &word0, &word1, &count, &status);
            }
            result = ilc_xor_rebuild_core(t, s_bytes, row, sector, 3, reads, rebuilt, host, &meta0,
                                          &meta1, &bits, &meta_status, &failed);
            agree += result == expect;
            if (result == 0) {
                ok++;
                check(memcmp(host, stripe.host[0], (size_t)s_bytes) == 0,
                      "threshold-voltage rebuild data", trial, 0);
            }
        }
        check(agree == 8 && ok > 0, "threshold-voltage rebuild outcome", agree, ok);
        ilc_nand_set_vt_mix(20, 10);
    }
    check(single > cases / 4, "member metadata single errors corrected", single, cases);
    printf("xor rebuild: %d stripes over four shapes (%d with a metadata correction), %d members "
           "beyond t failed, %d miscorrected\n", cases, single, beyond, miscorrected);
}

// Recovery flow into the rebuild: when it runs, and what it delivers.
static void test_xor_flow(void)
{
    static stripe_t stripe;
    static uint8_t reads[ILC_MBX_MAX_READS * ILC_MAX_SECTOR], members[7 * ILC_MAX_SECTOR];
    static uint8_t out[1024];
    int rows[ILC_MBX_MAX_READS], positions[ILC_T_MAX + ILC_LRB_COUNT], lrb[ILC_LRB_COUNT];
    int apply[1] = {0};
    int needed, stage, source, bits, meta_status, result;
    uint64_t meta0, meta1;
    int t = 16, tsel = 1, len = ilc_sector_bytes(t, 512);
    int row = 0x2345, sector = 3, zero[4] = {0, 0, 0, 0};
    int hard = make_rcv_mode(tsel, 0, 0, 0, 0) | ILC_MODE_XOR_EN;
    int soft = make_rcv_mode(tsel, 0, 2, 1, 5) | (1 << 18) | ILC_MODE_XOR_EN;

    ilc_nand_init(24);
    stripe.size = 4;
    for (int m = 0; m < 4; m++)
        stripe.dies[m] = 8 * m + 2;
    ilc_nand_set_xor_group(0, 0x04040404u);
    ilc_nand_set_xor_parity(0, 2, 2);
    write_stripe(&stripe, t, 512, row, sector, 2);
    for (int m = 1; m < 4; m++)
        ilc_nand_set_sector_errors(m, 2, row, sector, t - m, 0);
    ilc_nand_set_sector_errors(0, 2, row, sector, 4 * t, 0);
    for (int r = 0; r < ILC_MBX_MAX_READS; r++)
        ilc_nand_read_range(0, 2, row, sector, len, 0, len, stripe.image[0], zero, r,
                            reads + r * len);
    read_members(&stripe, t, 512, row, sector, 0, 0, members);

#define XOR_FLOW(mode_word, cap, answer, share, discard, size, nreads, nmembers)                   \
    ilc_rcv_sector_xor_core(mode_word, 4, cap, answer, 1, apply, share, discard, size, row, sector, \
                            nreads, reads, nmembers, members, rows, &needed, &stage, &source, out, \
                            &meta0, &meta1, &bits, &meta_status, positions, lrb)

    // Hard decode fails, no mailbox: rebuilt
    result = XOR_FLOW(hard, 0, ILC_MBX_RELEASE, 4, 0, 4, 1, 3);
    check(result == 0 && stage == 5 && source == -1 && bits == 0 && meta_status == 0,
          "rebuild after hard decode counts no bits", result, bits);
    check(memcmp(out, stripe.host[0], 512) == 0 && meta0 == stripe.meta0[0] &&
          meta1 == stripe.meta1[0], "rebuild flow data", 0, 0);

    // Each condition of the join
    result = XOR_FLOW(hard & ~ILC_MODE_XOR_EN, 0, ILC_MBX_RELEASE, 4, 0, 4, 1, 3);
    check(result == 1 && stage == 0, "no rebuild without XOR_EN", result, stage);
    result = XOR_FLOW(hard, 0, ILC_MBX_RELEASE, 0, 0, 4, 1, 3);
    check(result == 1 && stage == 0, "no rebuild with XOR_SHARE 0", result, stage);
    result = XOR_FLOW(hard, 0, ILC_MBX_RELEASE, 4, 1, 4, 1, 3);
    check(result == 1 && stage == 0, "no rebuild of a discarded sector", result, stage);
    result = XOR_FLOW(hard, 0, ILC_MBX_RELEASE, 4, 0, 0, 1, 3);
    check(result == 1 && stage == 0, "no rebuild outside a group", result, stage);
    result = XOR_FLOW(hard, 0, ILC_MBX_RELEASE, 4, 0, 1, 1, 3);
    check(result == 1 && stage == 0, "no rebuild in a group of one", result, stage);
    result = XOR_FLOW(hard | (1 << 4), 0, ILC_MBX_RELEASE, 4, 0, 4, 1, 3);
    check(result == 1 && stage == 0, "no rebuild of a scrub", result, stage);
    result = XOR_FLOW(hard | (3 << 4), 0, ILC_MBX_RELEASE, 4, 0, 4, 1, 3);
    check(result == 0 && stage == 5, "kind 3 acts as a normal read", result, stage);
    result = XOR_FLOW(hard, 0, ILC_MBX_RELEASE, 4, 0, 4, 1, 2);
    check(result == 2 && stage == 5, "member reads short", result, stage);

    // After retry, soft reads, Chase and the mailbox
    result = XOR_FLOW(soft, 1, ILC_MBX_RELEASE, 4, 0, 4, 8, 3);
    check(result == 0 && stage == 5 && needed == 8 && memcmp(out, stripe.host[0], 512) == 0,
          "rebuild after a mailbox release", result, needed);
    result = XOR_FLOW(soft, 0, ILC_MBX_APPLY, 4, 0, 4, 5, 3);
    check(result == 0 && stage == 5 && needed == 5, "rebuild after a mailbox cap of 0", result,
          needed);
    result = XOR_FLOW(soft & ~(1 << 18), 1, ILC_MBX_APPLY, 4, 0, 4, 5, 3);
    check(result == 0 && stage == 5, "rebuild after Chase without a mailbox", result, stage);
    result = XOR_FLOW(soft, 1, ILC_MBX_TIMEOUT, 4, 0, 4, 8, 3);
    check(result == 3 && stage == 4, "a mailbox timeout is not rebuilt", result, stage);
    result = XOR_FLOW(soft, 1, ILC_MBX_RELEASE, 4, 0, 4, 7, 3);
    check(result == 2 && stage == 4 && needed == 8, "fill reads short before the rebuild", result,
          needed);

    // A member beyond t ends uncorrectable in the rebuild step
    ilc_nand_set_sector_errors(3, 2, row, sector, 3 * t, 0);
    read_members(&stripe, t, 512, row, sector, 0, 0, members);
    result = XOR_FLOW(hard, 0, ILC_MBX_RELEASE, 4, 0, 4, 1, 3);
    check(result == 1 && stage == 5 && bits == 0, "member failure in the flow", result, stage);

    // A sector that decodes never reaches the rebuild
    ilc_nand_set_sector_errors(0, 2, row, sector, t, 0);
    ilc_nand_read_range(0, 2, row, sector, len, 0, len, stripe.image[0], zero, 0, reads);
    result = XOR_FLOW(hard, 0, ILC_MBX_RELEASE, 4, 0, 4, 1, 3);
    check(result == 0 && stage == 0 && bits == t, "decoded sector skips the rebuild", result, stage);
#undef XOR_FLOW

    // Completion of a job with a rebuilt sector
    {
        uint32_t entry[8], plain[8];
        ilc_completion_rebuilt(7, 0, 1, 12, 3, 0, 4, 9, 5, 5, 4, entry);
        ilc_completion(7, 0, 1, 12, 3, 0, 4, 9, 5, 5, plain);
        check(entry[5] == 5 && entry[6] == 4 && entry[7] == 0 && plain[6] == 0 &&
              memcmp(entry, plain, 6 * sizeof(uint32_t)) == 0, "completion REBUILT word",
              (int)entry[6], (int)plain[6]);
    }
}

// VT MODEL SUMMARY
static void report_vt(void)
{
    static uint8_t stored[ILC_MAX_SECTOR], raw[ILC_MAX_SECTOR];
    int len = ilc_sector_bytes(8, 512);
    int histogram[6] = {0};
    long total = 0;

    for (int j = 0; j < len; j++)
        stored[j] = (uint8_t)rng();
    ilc_nand_init(3);
    for (int row = 0; row < 200; row++) {
        uint32_t packed = ilc_nand_best_offsets(0, 0, row);
        int best[4], zero[4] = {0, 0, 0, 0};
        for (int k = 0; k < 4; k++)
            best[k] = (int8_t)(packed >> (8 * k));
        ilc_nand_read_range(0, 0, row, 0, len, 0, len, stored, zero, 0, raw);
        int at_zero = count_diff(raw, stored, len);
        ilc_nand_read_range(0, 0, row, 0, len, 0, len, stored, best, 0, raw);
        int at_best = count_diff(raw, stored, len);
        total += at_zero;
        histogram[at_zero == 0 ? 0 : at_zero <= 8 ? 1 : at_zero <= 72 ? 2 : 3]++;
        check(at_best <= 8, "vt page at its best offsets", row, at_best);
    }
    printf("vt model, 200 pages of 544 bytes at offset 0: clean %d, 1-8 %d, 9-72 %d, over 72 %d, mean %.1f\n",
           histogram[0], histogram[1], histogram[2], histogram[3], (double)total / 200);
}

int main(void)
{
    test_generator();
    test_scrambler();
    test_secded();
    test_bch();
    test_image();
    test_nand();
    test_soft();
    test_chase();
    test_rcv();
    test_mbx();
    test_xor_groups();
    test_xor_rebuild();
    test_xor_flow();
    report_vt();
    if (failures) {
        printf("%d checks failed\n", failures);
        return 1;
    }
    printf("TEST PASSED\n");
    return 0;
}
