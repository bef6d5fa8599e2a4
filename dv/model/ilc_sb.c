#include <stdlib.h>
#include <string.h>

#include "ilc_model.h"
#ifndef ILC_NO_DPI
#include "ilc_dpi.h"
#endif

#ifdef __cplusplus
extern "C" {
#endif

enum { KIND_NORMAL = 0, KIND_SCRUB = 1, KIND_META = 2 };

// Correction strength and data bytes of a mode word
static void mode_sector(int mode, int *t, int *s_bytes)
{
    static const int t_list[6] = {8, 16, 24, 40, 60, 72};
    int tsel = (mode >> 1) & 7;

    *t = t_list[tsel > 5 ? 5 : tsel];
    *s_bytes = (mode & 1) ? 1024 : 512;
}

// SECTOR OUTCOME
// Hard decode of one sector as read from flash (L bytes, parity and check
// bytes still inverted). Returns 0 when the sector is delivered, 1 when BCH
// cannot correct it. meta_status bits: 0 and 1 a double error in word 0 or
// 1, 2 and 3 a single error corrected in word 0 or 1.
int ilc_sb_sector_core(int t, int s_bytes, int kind, int row, int sector, const uint8_t *raw,
                       uint8_t *host, uint64_t *meta0, uint64_t *meta1, int *bits,
                       int *meta_status)
{
    uint8_t code[1024 + 126];
    int positions[ILC_T_MAX];
    int p_bytes = ilc_parity_bytes(t);
    const uint8_t *meta = raw + s_bytes + p_bytes;
    uint64_t word[2];
    int outcome = 0;

    *bits = 0;
    *meta_status = 0;
    if (!ilc_t_valid(t) || (s_bytes != 512 && s_bytes != 1024))
        return 1;

    // Metadata words
    for (int w = 0; w < 2; w++) {
        uint64_t read = 0;
        for (int k = 7; k >= 0; k--)
            read = (read << 8) | meta[9 * w + k];
        int result = ilc_secded_decode(read, (uint8_t)~meta[9 * w + 8], &word[w]);
        if (result == 2)
            *meta_status |= 1 << w;
        else if (result == 1)
            *meta_status |= 4 << w;
    }
    *meta0 = word[0];
    *meta1 = word[1];
    if (kind == KIND_META)
        return 0;

    // BCH, then descramble
    memcpy(code, raw, (size_t)(s_bytes + p_bytes));
    for (int k = 0; k < p_bytes; k++)
        code[s_bytes + k] ^= 0xff;
    int corrected = ilc_decode(t, s_bytes, code, positions);
    if (corrected < 0)
        outcome = 1;
    else
        *bits = corrected;
    if (host) {
        memcpy(host, kind == KIND_SCRUB ? raw : code, (size_t)s_bytes);
        ilc_scramble(row, sector, s_bytes, host);
    }
    return outcome;
}

// Same, with the read itself done by the NAND model.
int ilc_sb_read_core(int chan, int die, int row, int sector, int t, int s_bytes, int kind,
                     const uint8_t *image, const int *offsets, int read_index, uint8_t *raw,
                     uint8_t *host, uint64_t *meta0, uint64_t *meta1, int *bits, int *meta_status)
{
    int len = ilc_sector_bytes(t, s_bytes);

    ilc_nand_read_range(chan, die, row, sector, len, 0, len, image, offsets, read_index, raw);
    return ilc_sb_sector_core(t, s_bytes, kind, row, sector, raw, host, meta0, meta1, bits,
                              meta_status);
}

// RECOVERY OF ONE SECTOR
enum { STAGE_FIRST = 0, STAGE_RETRY = 1, STAGE_SOFT = 2, STAGE_CHASE = 3, STAGE_MBX = 4, STAGE_XOR = 5 };

// Hard decode of one flash image with the flipped positions, for the flow below.
static int hard_read(int t, int s_bytes, int row, int sector, const uint8_t *raw, uint8_t *host,
                     uint64_t *meta0, uint64_t *meta1, int *bits, int *meta_status,
                     int *positions)
{
    uint8_t code[1024 + 126];
    int p_bytes = ilc_parity_bytes(t);
    int corrected;

    ilc_sb_sector_core(t, s_bytes, KIND_META, row, sector, raw, NULL, meta0, meta1, bits,
                       meta_status);
    memcpy(code, raw, (size_t)(s_bytes + p_bytes));
    for (int k = 0; k < p_bytes; k++)
        code[s_bytes + k] ^= 0xff;
    corrected = ilc_decode(t, s_bytes, code, positions);
    *bits = corrected < 0 ? 0 : corrected;
    memcpy(host, code, (size_t)s_bytes);
    ilc_scramble(row, sector, s_bytes, host);
    return corrected < 0;
}

// Outcome of a normal-read sector from the reads the block made of it, in
// order: the first read, retry rows 1..R, N soft reads, then the N fill reads
// of the mailbox. rows[] gets the retry-table row of every read the flow can
// ask for and needed the number it asks for with these bytes. Returns 0
// delivered, 1 failed, 2 when fewer reads were given than the flow needs, 3
// when the mailbox slot timed out. stage is the last step run and source the
// read delivered. mbx_cap is the queue's MBX_CAP when the sector reached the
// mailbox. The firmware answer is an apply of count positions (x^i indexes),
// a release or a timeout, and counts only once the fill centre read fails.
int ilc_rcv_sector_mbx_core(int mode, int chase_share, int mbx_cap, int answer, int count,
                            const int *apply, int row, int sector, int nreads,
                            const uint8_t *reads, int *rows, int *needed, int *stage, int *source,
                            uint8_t *host, uint64_t *meta0, uint64_t *meta1, int *bits,
                            int *meta_status, int *positions, int *lrb)
{
    static uint8_t code[1024 + 126];
    static int rel[ILC_MAX_CODE_BITS];
    int kind = ((mode >> 4) & 3) == 3 ? KIND_NORMAL : (mode >> 4) & 3;
    int soft_reads = ((mode >> 6) & 1) ? 5 : 3;
    int chase_l = (mode >> 7) & 7;
    int retries = (mode >> 10) & 15;
    int soft_base = (mode >> 14) & 15;
    int mbx_en = (mode >> 18) & 1;
    int t, s_bytes, len, p_bytes, n;
    int synd[ILC_NUM_SYND];
    int total, first_soft, centre, winner, distance, result, clean;

    mode_sector(mode, &t, &s_bytes);
    len = ilc_sector_bytes(t, s_bytes);
    p_bytes = ilc_parity_bytes(t);
    n = 8 * (s_bytes + p_bytes);

    if (chase_l > 6)
        chase_l = 6;
    if (kind != KIND_NORMAL) {
        retries = 0;
        soft_base = 0;
    }
    total = 1 + retries + (soft_base ? soft_reads : 0);
    for (int k = 0; k < ILC_MBX_MAX_READS; k++)
        rows[k] = -1;
    rows[0] = 0;
    for (int k = 1; k <= retries; k++)
        rows[k] = k;
    for (int k = 0; soft_base && k < soft_reads; k++) {
        rows[1 + retries + k] = (soft_base + k) % 16;
        if (mbx_en)
            rows[total + k] = (soft_base + k) % 16;
    }
    for (int k = 0; lrb && k < ILC_LRB_COUNT; k++)
        lrb[k] = -1;
    *stage = STAGE_FIRST;
    *source = -1;
    *needed = 1;
    *bits = 0;
    *meta_status = 0;
    *meta0 = 0;
    *meta1 = 0;
    memset(host, 0, (size_t)s_bytes);

    // First read and retry rows
    for (int k = 0; k <= retries; k++) {
        *needed = k + 1;
        *stage = k == 0 ? STAGE_FIRST : STAGE_RETRY;
        if (k >= nreads)
            return 2;
        if (hard_read(t, s_bytes, row, sector, reads + (size_t)k * (size_t)len, host, meta0, meta1,
                      bits, meta_status, positions) == 0) {
            *source = k;
            return 0;
        }
    }
    if (!soft_base)
        return 1;

    // Soft reads, the last one the centre read
    first_soft = 1 + retries;
    centre = total - 1;
    *needed = total;
    *stage = STAGE_SOFT;
    if (nreads < total)
        return 2;
    *source = centre;
    if (hard_read(t, s_bytes, row, sector, reads + (size_t)centre * (size_t)len, host, meta0, meta1,
                  bits, meta_status, positions) == 0)
        return 0;
    ilc_soft_reliability(t, s_bytes, soft_reads, reads + (size_t)first_soft * (size_t)len, NULL,
                         rel);
    if (lrb)
        ilc_least_reliable(t, s_bytes, rel, lrb);

    // Chase on the centre read
    if (chase_l > 0 && chase_share > 0) {
        int least[ILC_LRB_COUNT];
        *stage = STAGE_CHASE;
        ilc_least_reliable(t, s_bytes, rel, least);
        memcpy(code, reads + (size_t)centre * (size_t)len, (size_t)(s_bytes + p_bytes));
        for (int k = 0; k < p_bytes; k++)
            code[s_bytes + k] ^= 0xff;
        result = ilc_chase(t, s_bytes, code, rel, least, chase_l, &winner, &distance, positions);
        if (result >= 0) {
            *bits = result;
            memcpy(host, code, (size_t)s_bytes);
            ilc_scramble(row, sector, s_bytes, host);
            return 0;
        }
    }
    *source = -1;
    *bits = 0;
    if (!mbx_en)
        return 1;

    // Mailbox: the sector waits for a slot, then repeats its soft reads
    *stage = STAGE_MBX;
    if (mbx_cap <= 0)
        return 1;
    *needed = total + soft_reads;
    if (nreads < *needed)
        return 2;
    centre = total + soft_reads - 1;
    memcpy(code, reads + (size_t)centre * (size_t)len, (size_t)(s_bytes + p_bytes));
    for (int k = 0; k < p_bytes; k++)
        code[s_bytes + k] ^= 0xff;
    ilc_sb_sector_core(t, s_bytes, KIND_META, row, sector, reads + (size_t)centre * (size_t)len,
                       NULL, meta0, meta1, bits, meta_status);
    *bits = 0;
    ilc_syndromes(t, s_bytes, code, synd);
    clean = 1;
    for (int j = 0; j < t; j++)
        clean &= synd[j] == 0;
    if (!clean) {
        if (answer == ILC_MBX_TIMEOUT)
            return 3;
        if (answer != ILC_MBX_APPLY || count <= 0 || count > ILC_MBX_POS_MAX)
            return 1;
        for (int k = 0; k < count; k++)
            if (apply[k] < 0 || apply[k] >= n)
                return 1;
        for (int k = 0; k < count; k++)
            ilc_flip_code_bit(t, s_bytes, code, apply[k]);
        ilc_syndromes(t, s_bytes, code, synd);
        for (int j = 0; j < t; j++)
            if (synd[j])
                return 1;
        *bits = count;
    }
    *source = centre;
    memcpy(host, code, (size_t)s_bytes);
    ilc_scramble(row, sector, s_bytes, host);
    return 0;
}

// The flow without a mailbox answer, for modes and callers from before the
// mailbox: a sector that reaches it ends there.
int ilc_rcv_sector_core(int mode, int chase_share, int row, int sector, int nreads,
                        const uint8_t *reads, int *rows, int *needed, int *stage, int *source,
                        uint8_t *host, uint64_t *meta0, uint64_t *meta1, int *bits,
                        int *meta_status, int *positions)
{
    int all_rows[ILC_MBX_MAX_READS];
    int result;

    result = ilc_rcv_sector_mbx_core(mode, chase_share, 0, ILC_MBX_RELEASE, 0, NULL, row, sector,
                                     nreads, reads, all_rows, needed, stage, source, host, meta0,
                                     meta1, bits, meta_status, positions, NULL);
    memcpy(rows, all_rows, sizeof(int) * ILC_RCV_MAX_READS);
    return result;
}

// CROSS-DIE XOR REBUILD
// Rebuild of one sector from one read of every other member of its group,
// each L bytes as read from flash. Every member gets a hard decode alone, and
// the corrected codewords and metadata words are XORed. Returns 0 when the
// XOR recomputes to zero syndromes and 1 when a member fails its decode
// (failed is its index) or the XOR is not a codeword (failed is -1). image,
// when given, receives the rebuilt sector as flash holds it. bits is the sum
// of the members' corrections and meta_status the OR of their metadata
// results, so a member's double error marks the rebuilt sector.
int ilc_xor_rebuild_core(int t, int s_bytes, int row, int sector, int members,
                         const uint8_t *reads, uint8_t *image, uint8_t *host, uint64_t *meta0,
                         uint64_t *meta1, int *bits, int *meta_status, int *failed)
{
    uint8_t code[1024 + 126], sum[1024 + 126];
    int positions[ILC_T_MAX], synd[ILC_NUM_SYND];
    uint64_t word[2] = {0, 0};
    int check[2] = {0, 0};
    int p_bytes, code_bytes, len;

    *bits = 0;
    *meta_status = 0;
    *failed = -1;
    *meta0 = 0;
    *meta1 = 0;
    if (!ilc_t_valid(t) || (s_bytes != 512 && s_bytes != 1024) || members < 1)
        return 1;
    p_bytes = ilc_parity_bytes(t);
    code_bytes = s_bytes + p_bytes;
    len = ilc_sector_bytes(t, s_bytes);
    memset(sum, 0, (size_t)code_bytes);

    for (int m = 0; m < members; m++) {
        const uint8_t *raw = reads + (size_t)m * (size_t)len;
        const uint8_t *meta = raw + code_bytes;
        int corrected;

        // Metadata words, a double error passed on as read
        for (int w = 0; w < 2; w++) {
            uint64_t read = 0, fixed;
            int read_check = (uint8_t)~meta[9 * w + 8];
            for (int k = 7; k >= 0; k--)
                read = (read << 8) | meta[9 * w + k];
            int result = ilc_secded_decode(read, read_check, &fixed);
            if (result == 2) {
                *meta_status |= 1 << w;
                word[w] ^= read;
                check[w] ^= read_check;
            } else {
                if (result == 1)
                    *meta_status |= 4 << w;
                word[w] ^= fixed;
                check[w] ^= ilc_secded_check(fixed);
            }
        }

        // Hard decode only
        memcpy(code, raw, (size_t)code_bytes);
        for (int k = 0; k < p_bytes; k++)
            code[s_bytes + k] ^= 0xff;
        corrected = ilc_decode(t, s_bytes, code, positions);
        if (corrected < 0) {
            *failed = m;
            *bits = 0;
            return 1;
        }
        *bits += corrected;
        for (int k = 0; k < code_bytes; k++)
            sum[k] ^= code[k];
    }

    // Recompute check
    ilc_syndromes(t, s_bytes, sum, synd);
    for (int j = 0; j < t; j++)
        if (synd[j]) {
            *bits = 0;
            return 1;
        }

    *meta0 = word[0];
    *meta1 = word[1];
    if (image) {
        memcpy(image, sum, (size_t)code_bytes);
        for (int k = 0; k < p_bytes; k++)
            image[s_bytes + k] ^= 0xff;
        for (int w = 0; w < 2; w++) {
            for (int k = 0; k < 8; k++)
                image[code_bytes + 9 * w + k] = (uint8_t)(word[w] >> (8 * k));
            image[code_bytes + 9 * w + 8] = (uint8_t)~check[w];
        }
    }
    if (host) {
        memcpy(host, sum, (size_t)s_bytes);
        ilc_scramble(row, sector, s_bytes, host);
    }
    return 0;
}

// The flow continued past the mailbox into the rebuild. A sector that the
// flow above leaves uncorrectable is rebuilt when its normal-read mode has
// XOR_EN, its group has two or more dies, xor_share is not zero and it has no
// discard. member_reads holds nmembers reads, one of each other member in
// group order, and fewer than group_size - 1 of them return 2. stage 5 marks
// a sector that reached the rebuild, and a delivered one is the rebuilt case,
// which counts zero bits.
int ilc_rcv_sector_xor_core(int mode, int chase_share, int mbx_cap, int answer, int count,
                            const int *apply, int xor_share, int discard, int group_size,
                            int row, int sector, int nreads, const uint8_t *reads, int nmembers,
                            const uint8_t *member_reads, int *rows, int *needed, int *stage,
                            int *source, uint8_t *host, uint64_t *meta0, uint64_t *meta1,
                            int *bits, int *meta_status, int *positions, int *lrb)
{
    int kind = ((mode >> 4) & 3) == 3 ? KIND_NORMAL : (mode >> 4) & 3;
    int t, s_bytes, failed, result;

    mode_sector(mode, &t, &s_bytes);
    result = ilc_rcv_sector_mbx_core(mode, chase_share, mbx_cap, answer, count, apply, row, sector,
                                     nreads, reads, rows, needed, stage, source, host, meta0,
                                     meta1, bits, meta_status, positions, lrb);
    if (result != 1 || kind != KIND_NORMAL || !(mode & ILC_MODE_XOR_EN) ||
        group_size < 2 || xor_share == 0 || discard)
        return result;

    *stage = STAGE_XOR;
    *source = -1;
    *bits = 0;
    *meta_status = 0;
    *meta0 = 0;
    *meta1 = 0;
    memset(host, 0, (size_t)s_bytes);
    if (nmembers < group_size - 1)
        return 2;
    result = ilc_xor_rebuild_core(t, s_bytes, row, sector, group_size - 1, member_reads, NULL, host,
                                  meta0, meta1, bits, meta_status, &failed);
    *bits = 0;
    return result;
}

// Bits in which the codeword of delivered host data differs from a flash
// read of the sector (data and parity).
int ilc_sb_flip_distance_core(int t, int s_bytes, int row, int sector, const uint8_t *raw,
                              const uint8_t *host)
{
    uint8_t code[1024 + 126];
    int p_bytes = ilc_parity_bytes(t);
    int count = 0;

    memcpy(code, host, (size_t)s_bytes);
    ilc_scramble(row, sector, s_bytes, code);
    ilc_bch_parity(t, s_bytes, code, code + s_bytes);
    for (int k = 0; k < s_bytes + p_bytes; k++) {
        uint8_t flash = k < s_bytes ? raw[k] : (uint8_t)~raw[k];
        unsigned diff = (unsigned)(code[k] ^ flash);
        while (diff) {
            count += (int)(diff & 1);
            diff >>= 1;
        }
    }
    return count;
}

// HOST ADDRESS
// Address of byte `offset` of a job's data in its segment list, or -1 past
// the end of the segments.
int64_t ilc_sb_job_address_core(int segs, const uint32_t *seg_addr, const uint32_t *seg_len,
                                int offset)
{
    int64_t remaining = offset;

    for (int k = 0; k < segs; k++) {
        int64_t length = seg_len[k] & 0xffffffu;
        if (remaining < length)
            return (int64_t)seg_addr[k] + remaining;
        remaining -= length;
    }
    return -1;
}

#ifndef ILC_NO_DPI
// DPI FUNCTIONS
int ilc_sb_sector(int t, int s_bytes, int kind, int row, int sector, const svOpenArrayHandle raw,
                  const svOpenArrayHandle host, uint64_t *meta0, uint64_t *meta1, int *bits,
                  int *meta_status)
{
    uint8_t in[ILC_MAX_SECTOR], out[1024];
    int len = ilc_sector_bytes(t, s_bytes);
    int result;

    memset(out, 0, sizeof(out));
    if (len > ILC_MAX_SECTOR)
        len = ILC_MAX_SECTOR;
    ilc_dpi_get_bytes(raw, in, len);
    result = ilc_sb_sector_core(t, s_bytes, kind, row, sector, in, out, meta0, meta1, bits,
                                meta_status);
    if (kind != KIND_META)
        ilc_dpi_put_bytes(host, out, s_bytes);
    return result;
}

int ilc_sb_read(int chan, int die, int row, int sector, int t, int s_bytes, int kind,
                const svOpenArrayHandle image, int ofs0, int ofs1, int ofs2, int ofs3,
                int read_index, const svOpenArrayHandle raw, const svOpenArrayHandle host,
                uint64_t *meta0, uint64_t *meta1, int *bits, int *meta_status)
{
    uint8_t stored[ILC_MAX_SECTOR], read[ILC_MAX_SECTOR], out[1024];
    int offsets[4] = {ofs0, ofs1, ofs2, ofs3};
    int len = ilc_sector_bytes(t, s_bytes);
    int result;

    memset(out, 0, sizeof(out));
    if (len > ILC_MAX_SECTOR)
        len = ILC_MAX_SECTOR;
    ilc_dpi_get_bytes(image, stored, len);
    result = ilc_sb_read_core(chan, die, row, sector, t, s_bytes, kind, stored, offsets,
                              read_index, read, out, meta0, meta1, bits, meta_status);
    ilc_dpi_put_bytes(raw, read, len);
    if (kind != KIND_META)
        ilc_dpi_put_bytes(host, out, s_bytes);
    return result;
}

int ilc_sb_is_codeword(int t, int s_bytes, const svOpenArrayHandle image)
{
    uint8_t code[1024 + 126];
    int synd[ILC_NUM_SYND];
    int p_bytes = ilc_parity_bytes(t);

    if (!ilc_t_valid(t) || (s_bytes != 512 && s_bytes != 1024))
        return 0;
    ilc_dpi_get_bytes(image, code, s_bytes + p_bytes);
    for (int k = 0; k < p_bytes; k++)
        code[s_bytes + k] ^= 0xff;
    ilc_syndromes(t, s_bytes, code, synd);
    for (int k = 0; k < t; k++)
        if (synd[k])
            return 0;
    return 1;
}

int ilc_m_rcv_sector(int mode, int chase_share, int row, int sector, int nreads,
                     const svOpenArrayHandle reads, const svOpenArrayHandle rows, int *needed,
                     int *stage, int *source, const svOpenArrayHandle host, uint64_t *meta0,
                     uint64_t *meta1, int *bits, int *meta_status,
                     const svOpenArrayHandle positions)
{
    static uint8_t in[ILC_RCV_MAX_READS * ILC_MAX_SECTOR];
    uint8_t out[1024];
    int row_list[ILC_RCV_MAX_READS], found[ILC_T_MAX + ILC_LRB_COUNT];
    int t, s_bytes, result;

    mode_sector(mode, &t, &s_bytes);
    if (nreads > ILC_RCV_MAX_READS)
        nreads = ILC_RCV_MAX_READS;
    if (nreads < 0)
        nreads = 0;
    memset(found, 0, sizeof(found));
    ilc_dpi_get_bytes(reads, in, nreads * ilc_sector_bytes(t, s_bytes));
    result = ilc_rcv_sector_core(mode, chase_share, row, sector, nreads, in, row_list, needed, stage,
                                 source, out, meta0, meta1, bits, meta_status, found);
    ilc_dpi_put_ints(rows, row_list, ILC_RCV_MAX_READS);
    ilc_dpi_put_bytes(host, out, s_bytes);
    ilc_dpi_put_ints(positions, found, ILC_T_MAX + ILC_LRB_COUNT);
    return result;
}

int ilc_m_rcv_sector_mbx(int mode, int chase_share, int mbx_cap, int answer, int count,
                         const svOpenArrayHandle apply, int row, int sector, int nreads,
                         const svOpenArrayHandle reads, const svOpenArrayHandle rows, int *needed,
                         int *stage, int *source, const svOpenArrayHandle host, uint64_t *meta0,
                         uint64_t *meta1, int *bits, int *meta_status,
                         const svOpenArrayHandle positions, const svOpenArrayHandle lrb)
{
    static uint8_t in[ILC_MBX_MAX_READS * ILC_MAX_SECTOR];
    uint8_t out[1024];
    int row_list[ILC_MBX_MAX_READS], found[ILC_T_MAX + ILC_LRB_COUNT];
    int list[ILC_MBX_POS_MAX], least[ILC_LRB_COUNT];
    int t, s_bytes, result;

    mode_sector(mode, &t, &s_bytes);
    if (nreads > ILC_MBX_MAX_READS)
        nreads = ILC_MBX_MAX_READS;
    if (nreads < 0)
        nreads = 0;
    memset(found, 0, sizeof(found));
    ilc_dpi_get_ints(apply, list, ILC_MBX_POS_MAX);
    ilc_dpi_get_bytes(reads, in, nreads * ilc_sector_bytes(t, s_bytes));
    result = ilc_rcv_sector_mbx_core(mode, chase_share, mbx_cap, answer,
                                     count > ILC_MBX_POS_MAX ? ILC_MBX_POS_MAX + 1 : count, list,
                                     row, sector, nreads, in, row_list, needed, stage, source, out,
                                     meta0, meta1, bits, meta_status, found, least);
    ilc_dpi_put_ints(rows, row_list, ILC_MBX_MAX_READS);
    ilc_dpi_put_bytes(host, out, s_bytes);
    ilc_dpi_put_ints(positions, found, ILC_T_MAX + ILC_LRB_COUNT);
    ilc_dpi_put_ints(lrb, least, ILC_LRB_COUNT);
    return result;
}

int ilc_m_xor_rebuild(int t, int s_bytes, int row, int sector, int members,
                      const svOpenArrayHandle reads, const svOpenArrayHandle image,
                      const svOpenArrayHandle host, uint64_t *meta0, uint64_t *meta1, int *bits,
                      int *meta_status, int *failed)
{
    static uint8_t in[(ILC_XOR_DIES - 1) * ILC_MAX_SECTOR];
    uint8_t rebuilt[ILC_MAX_SECTOR], out[1024];
    int result;

    memset(rebuilt, 0, sizeof(rebuilt));
    memset(out, 0, sizeof(out));
    if (!ilc_t_valid(t) || (s_bytes != 512 && s_bytes != 1024) || members < 1 ||
        members > ILC_XOR_DIES - 1) {
        *failed = -1;
        return 1;
    }
    ilc_dpi_get_bytes(reads, in, members * ilc_sector_bytes(t, s_bytes));
    result = ilc_xor_rebuild_core(t, s_bytes, row, sector, members, in, rebuilt, out, meta0, meta1,
                                  bits, meta_status, failed);
    ilc_dpi_put_bytes(image, rebuilt, ilc_sector_bytes(t, s_bytes));
    ilc_dpi_put_bytes(host, out, s_bytes);
    return result;
}

int ilc_m_rcv_sector_xor(int mode, int chase_share, int mbx_cap, int answer, int count,
                         const svOpenArrayHandle apply, int xor_share, int discard, int group_size,
                         int row, int sector, int nreads, const svOpenArrayHandle reads,
                         int nmembers, const svOpenArrayHandle member_reads,
                         const svOpenArrayHandle rows, int *needed, int *stage, int *source,
                         const svOpenArrayHandle host, uint64_t *meta0, uint64_t *meta1, int *bits,
                         int *meta_status, const svOpenArrayHandle positions,
                         const svOpenArrayHandle lrb)
{
    static uint8_t in[ILC_MBX_MAX_READS * ILC_MAX_SECTOR];
    static uint8_t members[(ILC_XOR_DIES - 1) * ILC_MAX_SECTOR];
    uint8_t out[1024];
    int row_list[ILC_MBX_MAX_READS], found[ILC_T_MAX + ILC_LRB_COUNT];
    int list[ILC_MBX_POS_MAX], least[ILC_LRB_COUNT];
    int t, s_bytes, len, result;

    mode_sector(mode, &t, &s_bytes);
    len = ilc_sector_bytes(t, s_bytes);
    if (nreads > ILC_MBX_MAX_READS)
        nreads = ILC_MBX_MAX_READS;
    if (nreads < 0)
        nreads = 0;
    if (nmembers > ILC_XOR_DIES - 1)
        nmembers = ILC_XOR_DIES - 1;
    if (nmembers < 0)
        nmembers = 0;
    memset(found, 0, sizeof(found));
    ilc_dpi_get_ints(apply, list, ILC_MBX_POS_MAX);
    ilc_dpi_get_bytes(reads, in, nreads * len);
    ilc_dpi_get_bytes(member_reads, members, nmembers * len);
    result = ilc_rcv_sector_xor_core(mode, chase_share, mbx_cap, answer,
                                     count > ILC_MBX_POS_MAX ? ILC_MBX_POS_MAX + 1 : count, list,
                                     xor_share, discard, group_size, row, sector, nreads, in,
                                     nmembers, members, row_list, needed, stage, source, out,
                                     meta0, meta1, bits, meta_status, found, least);
    ilc_dpi_put_ints(rows, row_list, ILC_MBX_MAX_READS);
    ilc_dpi_put_bytes(host, out, s_bytes);
    ilc_dpi_put_ints(positions, found, ILC_T_MAX + ILC_LRB_COUNT);
    ilc_dpi_put_ints(lrb, least, ILC_LRB_COUNT);
    return result;
}

int ilc_m_flip_distance(int t, int s_bytes, int row, int sector, const svOpenArrayHandle raw,
                        const svOpenArrayHandle host)
{
    uint8_t read[ILC_MAX_SECTOR], data[1024];

    if (!ilc_t_valid(t) || (s_bytes != 512 && s_bytes != 1024))
        return -1;
    ilc_dpi_get_bytes(raw, read, ilc_sector_bytes(t, s_bytes));
    ilc_dpi_get_bytes(host, data, s_bytes);
    return ilc_sb_flip_distance_core(t, s_bytes, row, sector, read, data);
}

long long ilc_sb_job_address(int segs, const svOpenArrayHandle seg_addr,
                             const svOpenArrayHandle seg_len, int offset)
{
    uint32_t addr[16], length[16];

    if (segs > 16)
        segs = 16;
    for (int k = 0; k < segs; k++) {
        addr[k] = *(const uint32_t *)svGetArrElemPtr1(seg_addr, svLeft(seg_addr, 1) +
                  (svRight(seg_addr, 1) >= svLeft(seg_addr, 1) ? k : -k));
        length[k] = *(const uint32_t *)svGetArrElemPtr1(seg_len, svLeft(seg_len, 1) +
                    (svRight(seg_len, 1) >= svLeft(seg_len, 1) ? k : -k));
    }
    return (long long)ilc_sb_job_address_core(segs, addr, length, offset);
}
#endif

#ifdef __cplusplus
}
#endif
