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
    report_vt();
    if (failures) {
        printf("%d checks failed\n", failures);
        return 1;
    }
    printf("TEST PASSED\n");
    return 0;
}
