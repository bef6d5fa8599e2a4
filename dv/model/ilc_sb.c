#include <string.h>

#include "ilc_model.h"
#ifndef ILC_NO_DPI
#include "ilc_dpi.h"
#endif

#ifdef __cplusplus
extern "C" {
#endif

enum { KIND_NORMAL = 0, KIND_SCRUB = 1, KIND_META = 2 };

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
