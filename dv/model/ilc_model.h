#ifndef ILC_MODEL_H
#define ILC_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// FIELD AND CODE SIZES
#define ILC_GF_M      14
#define ILC_GF_N      16383
#define ILC_GF_POLY   0x4443
#define ILC_T_MAX     72
#define ILC_NUM_SYND  72
#define ILC_META_BYTES 18
#define ILC_MAX_SECTOR (1024 + 126 + 18)
#define ILC_MAX_CODE_BITS (8 * (1024 + 126))
#define ILC_LRB_COUNT 6
#define ILC_SOFT_MAX  5
#define ILC_RCV_MAX_READS (1 + 15 + ILC_SOFT_MAX)
#define ILC_MBX_MAX_READS (ILC_RCV_MAX_READS + ILC_SOFT_MAX)
#define ILC_MBX_POS_MAX 128
#define ILC_XOR_GROUPS 4
#define ILC_XOR_DIES  32
#define ILC_MODE_XOR_EN (1 << 19)

// GEOMETRY
int ilc_t_valid(int t);
int ilc_parity_bytes(int t);
int ilc_sector_bytes(int t, int s_bytes);
int ilc_geometry_from_len(int len, int *t, int *s_bytes);

// BCH
int  ilc_m_generator(int t, unsigned char *coeff_bits);
void ilc_bch_parity(int t, int s_bytes, const uint8_t *data, uint8_t *parity);
void ilc_syndromes(int t, int s_bytes, const uint8_t *code, int *synd);
int  ilc_decode(int t, int s_bytes, uint8_t *code, int *positions);
int  ilc_code_bit(int t, int s_bytes, const uint8_t *code, int position);
void ilc_flip_code_bit(int t, int s_bytes, uint8_t *code, int position);
int  ilc_locate(int t, int s_bytes, const int *synd, int *positions);
int  ilc_locator_degree(int t, const int *synd, int *lambda);
int  ilc_locator_check(int t, const int *synd, const int *lambda, int degree);

// SOFT READS AND CHASE
void ilc_soft_reliability(int t, int s_bytes, int nreads, const uint8_t *reads, int *count,
                          int *rel);
void ilc_least_reliable(int t, int s_bytes, const int *rel, int *positions);
int  ilc_chase_candidate(int t, int s_bytes, const int *synd, const int *lrb, int L, int k,
                         int *differ);
int  ilc_chase(int t, int s_bytes, uint8_t *code, const int *rel, const int *lrb, int L,
               int *winner, int *distance, int *positions);
void ilc_mbx_classes(int t, int s_bytes, int nreads, const uint8_t *reads, uint8_t *classes);

// MAILBOX ANSWERS
enum { ILC_MBX_APPLY = 0, ILC_MBX_RELEASE = 1, ILC_MBX_TIMEOUT = 2 };

// METADATA, SCRAMBLER, SECTOR IMAGE
int  ilc_secded_check(uint64_t data);
int  ilc_secded_decode(uint64_t data, int check, uint64_t *corrected);
uint32_t ilc_scramble_seed(int row, int sector);
void ilc_scramble(int row, int sector, int s_bytes, uint8_t *data);
void ilc_sector_image(int t, int s_bytes, int row, int sector, const uint8_t *host_data,
                      uint64_t meta0, uint64_t meta1, uint8_t *image);
void ilc_completion(int tag, int status, int phase, int sq_index, int count, int fail,
                    int meta_dbl, int bits, int max_bits, int recovered, uint32_t *entry);
void ilc_completion_rebuilt(int tag, int status, int phase, int sq_index, int count, int fail,
                            int meta_dbl, int bits, int max_bits, int recovered, int rebuilt,
                            uint32_t *entry);

// NAND ARRAY
void ilc_nand_init(int seed);
void ilc_nand_set_vt_mix(int worn_percent, int retained_percent);
void ilc_nand_set_errors(int chan, int die, int row, int mode, int param);
void ilc_nand_set_sector_errors(int chan, int die, int row, int sector, int nerr, int region);
void ilc_nand_set_sector_soft(int chan, int die, int row, int sector, int stuck, int weak,
                               int weak_lo, int weak_hi, int decoys, int decoy_lo, int decoy_hi);
void ilc_nand_set_sector_meta(int chan, int die, int row, int sector, int weak);
int ilc_nand_read_shift(int chan, int die, int row, int read_index);
void ilc_nand_set_best_offsets(int chan, int die, int row, uint32_t offsets);
uint32_t ilc_nand_best_offsets(int chan, int die, int row);
void ilc_nand_read_range(int chan, int die, int row, int sector, int sector_len, int first,
                         int len, const uint8_t *stored, const int *offsets, int read_index,
                         uint8_t *raw);
void ilc_nand_set_xor_group(int group, uint32_t mask);
void ilc_nand_set_xor_parity(int group, int chan, int die);
int  ilc_nand_xor_group(int chan, int die);
int  ilc_nand_xor_members(int chan, int die, int *members);
int  ilc_nand_xor_parity(int chan, int die);
void ilc_xor_stripe(int t, int s_bytes, int count, const uint8_t *images, uint8_t *parity);

// SCOREBOARD
int ilc_sb_sector_core(int t, int s_bytes, int kind, int row, int sector, const uint8_t *raw,
                       uint8_t *host, uint64_t *meta0, uint64_t *meta1, int *bits,
                       int *meta_status);
int ilc_sb_read_core(int chan, int die, int row, int sector, int t, int s_bytes, int kind,
                     const uint8_t *image, const int *offsets, int read_index, uint8_t *raw,
                     uint8_t *host, uint64_t *meta0, uint64_t *meta1, int *bits, int *meta_status);
int ilc_rcv_sector_core(int mode, int chase_share, int row, int sector, int nreads,
                        const uint8_t *reads, int *rows, int *needed, int *stage, int *source,
                        uint8_t *host, uint64_t *meta0, uint64_t *meta1, int *bits,
                        int *meta_status, int *positions);
int ilc_rcv_sector_mbx_core(int mode, int chase_share, int mbx_cap, int answer, int count,
                            const int *apply, int row, int sector, int nreads,
                            const uint8_t *reads, int *rows, int *needed, int *stage, int *source,
                            uint8_t *host, uint64_t *meta0, uint64_t *meta1, int *bits,
                            int *meta_status, int *positions, int *lrb);
int ilc_xor_rebuild_core(int t, int s_bytes, int row, int sector, int members,
                         const uint8_t *reads, uint8_t *image, uint8_t *host, uint64_t *meta0,
                         uint64_t *meta1, int *bits, int *meta_status, int *failed);
int ilc_rcv_sector_xor_core(int mode, int chase_share, int mbx_cap, int answer, int count,
                            const int *apply, int xor_share, int discard, int group_size,
                            int row, int sector, int nreads, const uint8_t *reads, int nmembers,
                            const uint8_t *member_reads, int *rows, int *needed, int *stage,
                            int *source, uint8_t *host, uint64_t *meta0, uint64_t *meta1,
                            int *bits, int *meta_status, int *positions, int *lrb);
int ilc_sb_flip_distance_core(int t, int s_bytes, int row, int sector, const uint8_t *raw,
                              const uint8_t *host);
int64_t ilc_sb_job_address_core(int segs, const uint32_t *seg_addr, const uint32_t *seg_len,
                                int offset);

#ifdef __cplusplus
}
#endif

#endif
