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

// THRESHOLD-VOLTAGE PARAMETERS
// Voltages are in offset steps, scaled by 256 inside the read.
#define LEVEL_HALF_GAP    40    // level means sit at -40 (erased, 1) and +40 (programmed, 0)
#define PROGRAM_SIGMA_MIN 8     // per-page spread, 8 to 10
#define READ_SIGMA        2     // read-to-read noise
#define JITTER            4     // per-level drift jitter, -4 to +4
#define DRIFT_WORN        (-16)
#define DRIFT_RETAINED    (-28)
#define SHARE_WORN        20    // default percent of pages
#define SHARE_RETAINED    10
#define MODE1_BEST        (-24) // default best offset of a mode 1 page

enum {
    MODE_VT = 0,
    MODE_COUNT = 1,
    MODE_CLEAN = 2,
    MODE_ZERO = 3,
    MODE_LISTED = 4
};

enum {
    REGION_ANY = 0,
    REGION_PARITY = 1,
    REGION_ENDS = 2,
    REGION_META_DOUBLE = 3,
    REGION_SOFT = 4
};

typedef struct {
    int chan, die, row;
    int mode, param;
    int has_best;
    int best[4];
} page_entry_t;

typedef struct {
    int chan, die, row, sector;
    int nerr, region;
    int weak, weak_lo, weak_hi;
    int decoys, decoy_lo, decoy_hi;
    int meta_weak;
} sector_entry_t;

static uint64_t        nand_seed = 1;
static int             share_worn = SHARE_WORN;
static int             share_retained = SHARE_RETAINED;
static page_entry_t   *pages;
static int             page_count, page_room;
static sector_entry_t *sectors;
static int             sector_count, sector_room;
static uint32_t        xor_mask[ILC_XOR_GROUPS];
static int             xor_parity[ILC_XOR_GROUPS];  // 8c + d, or -1

// HASHING
static uint64_t mix(uint64_t x)
{
    x += 0x9E3779B97F4A7C15ull;
    x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
    x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
    return x ^ (x >> 31);
}

static uint64_t hash2(uint64_t a, uint64_t b)
{
    return mix(mix(a) ^ b);
}

static uint64_t page_key(int chan, int die, int row)
{
    uint64_t key = ((uint64_t)(chan & 0xff) << 40) | ((uint64_t)(die & 0xff) << 32) |
                   (uint32_t)row;
    return hash2(nand_seed, key);
}

// Sum of twelve uniform bytes minus its mean: mean 0, standard deviation 256.
static int gaussish(uint64_t first, uint64_t second)
{
    int sum = 0;
    for (int k = 0; k < 6; k++) {
        sum += (int)((first >> (8 * k + 16)) & 0xff);
        sum += (int)((second >> (8 * k + 16)) & 0xff);
    }
    return sum - 1530;
}

// TABLES
void ilc_nand_init(int seed)
{
    nand_seed = (uint64_t)(uint32_t)seed;
    share_worn = SHARE_WORN;
    share_retained = SHARE_RETAINED;
    page_count = 0;
    sector_count = 0;
    for (int g = 0; g < ILC_XOR_GROUPS; g++) {
        xor_mask[g] = 0;
        xor_parity[g] = -1;
    }
}

static page_entry_t *find_page(int chan, int die, int row, int create)
{
    for (int k = 0; k < page_count; k++)
        if (pages[k].chan == chan && pages[k].die == die && pages[k].row == row)
            return &pages[k];
    if (!create)
        return NULL;
    if (page_count == page_room) {
        page_room = page_room ? 2 * page_room : 64;
        pages = (page_entry_t *)realloc(pages, sizeof(page_entry_t) * (size_t)page_room);
    }
    page_entry_t *page = &pages[page_count++];
    memset(page, 0, sizeof(*page));
    page->chan = chan;
    page->die = die;
    page->row = row;
    page->mode = MODE_VT;
    return page;
}

static sector_entry_t *find_sector(int chan, int die, int row, int sector, int create)
{
    for (int k = 0; k < sector_count; k++)
        if (sectors[k].chan == chan && sectors[k].die == die && sectors[k].row == row &&
            sectors[k].sector == sector)
            return &sectors[k];
    if (!create)
        return NULL;
    if (sector_count == sector_room) {
        sector_room = sector_room ? 2 * sector_room : 64;
        sectors = (sector_entry_t *)realloc(sectors, sizeof(sector_entry_t) * (size_t)sector_room);
    }
    sector_entry_t *entry = &sectors[sector_count++];
    memset(entry, 0, sizeof(*entry));
    entry->chan = chan;
    entry->die = die;
    entry->row = row;
    entry->sector = sector;
    return entry;
}

void ilc_nand_set_vt_mix(int worn_percent, int retained_percent)
{
    share_worn = worn_percent;
    share_retained = retained_percent;
}

void ilc_nand_set_errors(int chan, int die, int row, int mode, int param)
{
    page_entry_t *page = find_page(chan, die, row, 1);
    page->mode = mode;
    page->param = param;
}

void ilc_nand_set_sector_errors(int chan, int die, int row, int sector, int nerr, int region)
{
    sector_entry_t *entry = find_sector(chan, die, row, sector, 1);
    entry->nerr = nerr;
    entry->region = region;
}

void ilc_nand_set_sector_soft(int chan, int die, int row, int sector, int stuck, int weak,
                               int weak_lo, int weak_hi, int decoys, int decoy_lo, int decoy_hi)
{
    sector_entry_t *entry = find_sector(chan, die, row, sector, 1);
    entry->nerr = stuck;
    entry->region = REGION_SOFT;
    entry->weak = weak;
    entry->weak_lo = weak_lo;
    entry->weak_hi = weak_hi;
    entry->decoys = decoys;
    entry->decoy_lo = decoy_lo;
    entry->decoy_hi = decoy_hi;
}

void ilc_nand_set_sector_meta(int chan, int die, int row, int sector, int weak)
{
    sector_entry_t *entry = find_sector(chan, die, row, sector, 1);
    entry->meta_weak = weak;
}

void ilc_nand_set_best_offsets(int chan, int die, int row, uint32_t offsets)
{
    page_entry_t *page = find_page(chan, die, row, 1);
    page->has_best = 1;
    for (int k = 0; k < 4; k++)
        page->best[k] = (int8_t)(offsets >> (8 * k));
}

// PAGE DRIFT
// Mode 0 pages drift by a seeded amount per level, which is also the best
// read offset of that level.
static void page_drift(int chan, int die, int row, int *drift, int *sigma)
{
    uint64_t h = hash2(page_key(chan, die, row), 0x5041474555ull);
    int share = (int)(h % 100);
    int base = 0;

    if (share < share_retained)
        base = DRIFT_RETAINED;
    else if (share < share_retained + share_worn)
        base = DRIFT_WORN;
    for (int k = 0; k < 4; k++)
        drift[k] = base + (int)((h >> (8 + 8 * k)) % (2 * JITTER + 1)) - JITTER;
    *sigma = PROGRAM_SIGMA_MIN + (int)((h >> 48) % 3);
}

static void page_best(const page_entry_t *page, int chan, int die, int row, int *best)
{
    int sigma;

    if (page && page->has_best) {
        memcpy(best, page->best, sizeof(int) * 4);
    } else if (page && page->mode == MODE_COUNT) {
        for (int k = 0; k < 4; k++)
            best[k] = MODE1_BEST;
    } else {
        page_drift(chan, die, row, best, &sigma);
    }
}

uint32_t ilc_nand_best_offsets(int chan, int die, int row)
{
    int best[4];
    uint32_t packed = 0;

    page_best(find_page(chan, die, row, 0), chan, die, row, best);
    for (int k = 0; k < 4; k++)
        packed |= ((uint32_t)best[k] & 0xffu) << (8 * k);
    return packed;
}

// ERROR PLACEMENT
// Draws distinct bit indexes (flash order, bit 0 is bit 7 of byte 0) from
// [low, high). The sequence is fixed per sector, so a smaller count gives a
// subset of the bits of a larger one.
static int draw_bits(uint64_t key, int low, int high, int count, uint8_t *taken, int *out)
{
    int span = high - low;
    int drawn = 0;

    if (span <= 0)
        return 0;
    if (count > span)
        count = span;
    for (uint64_t k = 0; drawn < count; k++) {
        int bit = low + (int)(hash2(key, k) % (uint64_t)span);
        if (taken[bit])
            continue;
        taken[bit] = 1;
        out[drawn++] = bit;
    }
    return drawn;
}

static void flip_bit(uint8_t *raw, int bit)
{
    raw[bit >> 3] ^= (uint8_t)(0x80u >> (bit & 7));
}

static void apply_listed(uint64_t key, int nerr, int region, int s_bytes, int p_bytes,
                         int sector_len, uint8_t *raw)
{
    static uint8_t taken[8 * ILC_MAX_SECTOR];
    static int     bits[8 * ILC_MAX_SECTOR];
    int code_bits = 8 * (s_bytes + p_bytes);
    int count;

    memset(taken, 0, sizeof(taken));
    if (nerr < 0)
        nerr = 0;

    switch (region) {
    case REGION_PARITY:
        count = draw_bits(key, 8 * s_bytes, code_bits, nerr, taken, bits);
        for (int k = 0; k < count; k++)
            flip_bit(raw, bits[k]);
        break;

    case REGION_ENDS:
        if (nerr >= 1) {
            flip_bit(raw, 0);
            taken[0] = 1;
        }
        if (nerr >= 2) {
            flip_bit(raw, code_bits - 1);
            taken[code_bits - 1] = 1;
        }
        count = draw_bits(key, 0, code_bits, nerr - 2, taken, bits);
        for (int k = 0; k < count; k++)
            flip_bit(raw, bits[k]);
        break;

    case REGION_META_DOUBLE:
        count = draw_bits(key, 0, code_bits, nerr, taken, bits);
        for (int k = 0; k < count; k++)
            flip_bit(raw, bits[k]);
        if (sector_len >= s_bytes + p_bytes + 9) {
            count = draw_bits(hash2(key, 0x4d455441ull), code_bits, code_bits + 72, 2, taken, bits);
            for (int k = 0; k < count; k++)
                flip_bit(raw, bits[k]);
        }
        break;

    default:
        count = draw_bits(key, 0, code_bits, nerr, taken, bits);
        for (int k = 0; k < count; k++)
            flip_bit(raw, bits[k]);
        break;
    }
}

// Level shift of one read of a page, in offset steps: 0 in half the reads, +-1
// in three sixteenths each and +-2 in one sixteenth each.
int ilc_nand_read_shift(int chan, int die, int row, int read_index)
{
    static const int shift[16] = {-2, -1, -1, -1, 0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 2};
    uint64_t h = hash2(page_key(chan, die, row), 0x5348494654ull + ((uint64_t)(uint32_t)read_index << 8));

    return shift[h & 15];
}

// Soft sector: stuck bits are wrong in every read, weak bits in every read
// whose level lies outside [weak_lo, weak_hi), decoys only in reads whose
// level lies inside [decoy_lo, decoy_hi). The level is OFS0 plus the read's
// shift, so a window edge within two steps of OFS0 makes the bits change
// from one read of the same row to the next. The three sets are disjoint and
// fixed per sector.
static void apply_soft(uint64_t key, const sector_entry_t *entry, int level, int s_bytes,
                       int p_bytes, uint8_t *raw)
{
    static uint8_t taken[8 * ILC_MAX_SECTOR];
    static int     bits[8 * ILC_MAX_SECTOR];
    int code_bits = 8 * (s_bytes + p_bytes);
    int count;

    memset(taken, 0, sizeof(taken));
    count = draw_bits(key, 0, code_bits, entry->nerr < 0 ? 0 : entry->nerr, taken, bits);
    for (int k = 0; k < count; k++)
        flip_bit(raw, bits[k]);
    count = draw_bits(hash2(key, 0x5745414bull), 0, code_bits, entry->weak, taken, bits);
    if (level < entry->weak_lo || level >= entry->weak_hi)
        for (int k = 0; k < count; k++)
            flip_bit(raw, bits[k]);
    count = draw_bits(hash2(key, 0x4445434full), 0, code_bits, entry->decoys, taken, bits);
    if (level >= entry->decoy_lo && level < entry->decoy_hi)
        for (int k = 0; k < count; k++)
            flip_bit(raw, bits[k]);
}

// Weak metadata cells: fixed bits of the 18 metadata bytes, each wrong in
// about half the reads, drawn per read.
static void apply_meta_weak(uint64_t key, int weak, int read_index, int s_bytes, int p_bytes,
                            int sector_len, uint8_t *raw)
{
    static uint8_t taken[8 * ILC_MAX_SECTOR];
    static int     bits[8 * ILC_MAX_SECTOR];
    int base = 8 * (s_bytes + p_bytes);
    int count;

    if (weak <= 0 || sector_len < s_bytes + p_bytes + 18)
        return;
    memset(taken, 0, sizeof(taken));
    count = draw_bits(hash2(key, 0x4d5745414bull), base, base + 144, weak, taken, bits);
    for (int k = 0; k < count; k++)
        if (hash2(key, ((uint64_t)(uint32_t)read_index << 16) + (uint64_t)bits[k]) & 1)
            flip_bit(raw, bits[k]);
}

// Mode 1: the count scales with the distance of the offsets from the best
// ones, relative to the distance of the row-0 offsets, taken as zero.
static int counted_errors(const page_entry_t *page, int chan, int die, int row, const int *offsets)
{
    int best[4];
    int distance = 0, reference = 0;

    page_best(page, chan, die, row, best);
    for (int k = 0; k < 4; k++) {
        distance += abs(offsets[k] - best[k]);
        reference += abs(best[k]);
    }
    if (reference == 0)
        return page->param;
    return (int)(((long)page->param * distance + reference / 2) / reference);
}

static void apply_vt(int chan, int die, int row, int sector, const int *offsets, int read_index,
                     const uint8_t *stored, int sector_len, uint8_t *raw)
{
    int drift[4], sigma;
    uint64_t cell_key = hash2(page_key(chan, die, row), 0x43454c4c00ull + (uint64_t)sector);
    uint64_t read_key = hash2(cell_key, 0x52454144ull + ((uint64_t)(uint32_t)read_index << 8));

    page_drift(chan, die, row, drift, &sigma);
    for (int bit = 0; bit < 8 * sector_len; bit++) {
        uint64_t a = hash2(cell_key, 2 * (uint64_t)bit);
        uint64_t b = hash2(cell_key, 2 * (uint64_t)bit + 1);
        int level = (int)(a & 3);
        int value = (stored[bit >> 3] >> (7 - (bit & 7))) & 1;
        long vt = 256L * ((value ? -LEVEL_HALF_GAP : LEVEL_HALF_GAP) + drift[level]) +
                  (long)gaussish(a, b) * sigma;
        long threshold = 256L * offsets[level];

        // Read noise only matters near the threshold, so skip its hashes elsewhere
        if (labs(vt - threshold) < 256L * 7 * READ_SIGMA) {
            uint64_t c = hash2(read_key, 2 * (uint64_t)bit);
            uint64_t d = hash2(read_key, 2 * (uint64_t)bit + 1);
            vt += (long)gaussish(c, d) * READ_SIGMA;
        }
        if ((vt < threshold ? 1 : 0) != value)
            flip_bit(raw, bit);
    }
}

// XOR GROUPS
void ilc_nand_set_xor_group(int group, uint32_t mask)
{
    if (group >= 0 && group < ILC_XOR_GROUPS)
        xor_mask[group] = mask;
}

void ilc_nand_set_xor_parity(int group, int chan, int die)
{
    if (group < 0 || group >= ILC_XOR_GROUPS)
        return;
    xor_parity[group] = chan < 0 || die < 0 ? -1 : 8 * (chan & 3) + (die & 7);
}

// A die belongs to the lowest group whose mask has its bit, so a later group
// loses every die that an earlier one also names.
static uint32_t xor_members_of(int group)
{
    uint32_t taken = 0;

    for (int g = 0; g < group; g++)
        taken |= xor_mask[g];
    return xor_mask[group] & ~taken;
}

int ilc_nand_xor_group(int chan, int die)
{
    int bit = 8 * (chan & 3) + (die & 7);

    if (chan < 0 || chan > 3 || die < 0 || die > 7)
        return -1;
    for (int g = 0; g < ILC_XOR_GROUPS; g++)
        if ((xor_mask[g] >> bit) & 1)
            return g;
    return -1;
}

int ilc_nand_xor_members(int chan, int die, int *members)
{
    int group = ilc_nand_xor_group(chan, die);
    int self = 8 * chan + die, count = 0;
    uint32_t mask;

    if (group < 0)
        return 0;
    mask = xor_members_of(group);
    for (int bit = 0; bit < 32; bit++)
        if (((mask >> bit) & 1) && bit != self) {
            if (members)
                members[count] = bit;
            count++;
        }
    return count;
}

int ilc_nand_xor_parity(int chan, int die)
{
    int group = ilc_nand_xor_group(chan, die);

    return group >= 0 && xor_parity[group] == 8 * chan + die &&
           ilc_nand_xor_members(chan, die, NULL) > 0;
}

// The stripe holds in codewords, with parity and check bytes uninverted. The
// XOR of an even number of flash images cancels their inversion, so it is
// put back once.
void ilc_xor_stripe(int t, int s_bytes, int count, const uint8_t *images, uint8_t *parity)
{
    int len = ilc_sector_bytes(t, s_bytes);
    int p_bytes = ilc_parity_bytes(t);

    memset(parity, 0, (size_t)len);
    for (int m = 0; m < count; m++)
        for (int k = 0; k < len; k++)
            parity[k] ^= images[(size_t)m * (size_t)len + (size_t)k];
    if (count % 2 == 0) {
        for (int k = 0; k < p_bytes; k++)
            parity[s_bytes + k] ^= 0xff;
        parity[s_bytes + p_bytes + 8] ^= 0xff;
        parity[s_bytes + p_bytes + 17] ^= 0xff;
    }
}

// SECTOR READ
void ilc_nand_read_range(int chan, int die, int row, int sector, int sector_len, int first,
                         int len, const uint8_t *stored, const int *offsets, int read_index,
                         uint8_t *raw)
{
    static uint8_t image[ILC_MAX_SECTOR];
    const page_entry_t *page = find_page(chan, die, row, 0);
    const sector_entry_t *listed = find_sector(chan, die, row, sector, 0);
    int mode = page ? page->mode : MODE_VT;
    int t = 0, s_bytes = sector_len, p_bytes = 0;
    int ofs[4];
    uint64_t key = hash2(page_key(chan, die, row), 0x534543ull + (uint64_t)sector);

    if (sector_len > ILC_MAX_SECTOR)
        sector_len = ILC_MAX_SECTOR;
    if (first < 0)
        first = 0;
    if (first + len > sector_len)
        len = sector_len - first;
    if (len <= 0)
        return;
    if (ilc_geometry_from_len(sector_len, &t, &s_bytes))
        p_bytes = ilc_parity_bytes(t);
    for (int k = 0; k < 4; k++)
        ofs[k] = (int8_t)(offsets[k] & 0xff);

    memcpy(image, stored, (size_t)sector_len);
    if (listed && listed->region == REGION_SOFT) {
        apply_soft(key, listed, ofs[0] + ilc_nand_read_shift(chan, die, row, read_index), s_bytes,
                   p_bytes, image);
    } else if (listed) {
        apply_listed(key, listed->nerr < 0 && page ? page->param : listed->nerr, listed->region,
                     s_bytes, p_bytes, sector_len, image);
    } else {
        switch (mode) {
        case MODE_COUNT:
            apply_listed(key, counted_errors(page, chan, die, row, ofs), REGION_ANY, s_bytes,
                         p_bytes, sector_len, image);
            break;
        case MODE_ZERO:
            memset(image, 0, (size_t)sector_len);
            break;
        case MODE_CLEAN:
        case MODE_LISTED:
            break;
        default:
            apply_vt(chan, die, row, sector, ofs, read_index, stored, sector_len, image);
            break;
        }
    }
    if (listed)
        apply_meta_weak(key, listed->meta_weak, read_index, s_bytes, p_bytes, sector_len, image);
    memcpy(raw, image + first, (size_t)len);
}

#ifndef ILC_NO_DPI
// DPI FUNCTIONS
void ilc_m_nand_init(int seed)
{
    ilc_nand_init(seed);
}

void ilc_m_nand_set_vt_mix(int worn_percent, int retained_percent)
{
    ilc_nand_set_vt_mix(worn_percent, retained_percent);
}

void ilc_m_nand_set_errors(int chan, int die, int row, int mode, int param)
{
    ilc_nand_set_errors(chan, die, row, mode, param);
}

void ilc_m_nand_set_sector_errors(int chan, int die, int row, int sector, int nerr, int region)
{
    ilc_nand_set_sector_errors(chan, die, row, sector, nerr, region);
}

void ilc_m_nand_set_sector_soft(int chan, int die, int row, int sector, int stuck, int weak,
                                 int weak_lo, int weak_hi, int decoys, int decoy_lo, int decoy_hi)
{
    ilc_nand_set_sector_soft(chan, die, row, sector, stuck, weak, weak_lo, weak_hi, decoys,
                             decoy_lo, decoy_hi);
}

void ilc_m_nand_set_sector_meta(int chan, int die, int row, int sector, int weak)
{
    ilc_nand_set_sector_meta(chan, die, row, sector, weak);
}

int ilc_m_nand_read_shift(int chan, int die, int row, int read_index)
{
    return ilc_nand_read_shift(chan, die, row, read_index);
}

void ilc_m_nand_set_best_offsets(int chan, int die, int row, int offsets)
{
    ilc_nand_set_best_offsets(chan, die, row, (uint32_t)offsets);
}

int ilc_m_nand_best_offsets(int chan, int die, int row)
{
    return (int)ilc_nand_best_offsets(chan, die, row);
}

void ilc_m_nand_read(int chan, int die, int row, int sector, int len, const svOpenArrayHandle stored,
                     int ofs0, int ofs1, int ofs2, int ofs3, int read_index,
                     const svOpenArrayHandle raw)
{
    uint8_t in[ILC_MAX_SECTOR], out[ILC_MAX_SECTOR];
    int offsets[4] = {ofs0, ofs1, ofs2, ofs3};

    if (len > ILC_MAX_SECTOR)
        len = ILC_MAX_SECTOR;
    ilc_dpi_get_bytes(stored, in, len);
    ilc_nand_read_range(chan, die, row, sector, len, 0, len, in, offsets, read_index, out);
    ilc_dpi_put_bytes(raw, out, len);
}

void ilc_m_nand_read_range(int chan, int die, int row, int sector, int sector_len, int first,
                           int len, const svOpenArrayHandle stored, int ofs0, int ofs1, int ofs2,
                           int ofs3, int read_index, const svOpenArrayHandle raw)
{
    uint8_t in[ILC_MAX_SECTOR], out[ILC_MAX_SECTOR];
    int offsets[4] = {ofs0, ofs1, ofs2, ofs3};

    if (sector_len > ILC_MAX_SECTOR)
        sector_len = ILC_MAX_SECTOR;
    if (len > ILC_MAX_SECTOR)
        len = ILC_MAX_SECTOR;
    ilc_dpi_get_bytes(stored, in, sector_len);
    ilc_nand_read_range(chan, die, row, sector, sector_len, first, len, in, offsets, read_index, out);
    ilc_dpi_put_bytes(raw, out, len);
}

void ilc_m_nand_set_xor_group(int group, int mask)
{
    ilc_nand_set_xor_group(group, (uint32_t)mask);
}

void ilc_m_nand_set_xor_parity(int group, int chan, int die)
{
    ilc_nand_set_xor_parity(group, chan, die);
}

int ilc_m_nand_xor_group(int chan, int die)
{
    return ilc_nand_xor_group(chan, die);
}

int ilc_m_nand_xor_members(int chan, int die, const svOpenArrayHandle members)
{
    int list[32];
    int count = ilc_nand_xor_members(chan, die, list);

    ilc_dpi_put_ints(members, list, count);
    return count;
}

int ilc_m_nand_xor_parity(int chan, int die)
{
    return ilc_nand_xor_parity(chan, die);
}

void ilc_m_xor_stripe(int t, int s_bytes, int count, const svOpenArrayHandle images,
                      const svOpenArrayHandle parity)
{
    static uint8_t in[(ILC_XOR_DIES - 1) * ILC_MAX_SECTOR];
    uint8_t out[ILC_MAX_SECTOR];
    int len;

    if (!ilc_t_valid(t) || (s_bytes != 512 && s_bytes != 1024) || count < 1 ||
        count > ILC_XOR_DIES - 1)
        return;
    len = ilc_sector_bytes(t, s_bytes);
    ilc_dpi_get_bytes(images, in, count * len);
    ilc_xor_stripe(t, s_bytes, count, in, out);
    ilc_dpi_put_bytes(parity, out, len);
}
#endif

#ifdef __cplusplus
}
#endif
