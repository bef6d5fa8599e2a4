// DPI imports of the C reference model.
package ilc_tb_dpi_pkg;

  // BCH AND SECTOR IMAGE
  import "DPI-C" function void ilc_m_bch_parity(input int t, input int s_bytes,
      input byte unsigned data[], output byte unsigned parity[]);
  import "DPI-C" function void ilc_m_syndromes(input int t, input int s_bytes,
      input byte unsigned code[], output int synd[]);
  import "DPI-C" function int ilc_m_decode(input int t, input int s_bytes,
      inout byte unsigned code[], output int positions[]);
  import "DPI-C" function int ilc_m_secded_check(input longint unsigned data);
  import "DPI-C" function int ilc_m_secded_decode(input longint unsigned data, input int check,
      output longint unsigned corrected);
  import "DPI-C" function void ilc_m_scramble(input int row, input int sector, input int s_bytes,
      inout byte unsigned data[]);
  import "DPI-C" function void ilc_m_sector_image(input int t, input int s_bytes, input int row,
      input int sector, input byte unsigned host_data[], input longint unsigned meta0,
      input longint unsigned meta1, output byte unsigned image[]);

  // COMPLETION ENTRY
  import "DPI-C" function void ilc_m_completion(input int tag, input int status, input int phase,
      input int sq_index, input int count, input int fail, input int meta_dbl, input int bits,
      input int max_bits, input int recovered, output int entry[]);
  import "DPI-C" function void ilc_m_completion_rebuilt(input int tag, input int status,
      input int phase, input int sq_index, input int count, input int fail, input int meta_dbl,
      input int bits, input int max_bits, input int recovered, input int rebuilt,
      output int entry[]);

  // NAND ARRAY
  import "DPI-C" function void ilc_m_nand_init(input int seed);
  import "DPI-C" function void ilc_m_nand_set_errors(input int chan, input int die, input int row,
      input int mode, input int param);
  import "DPI-C" function void ilc_m_nand_set_sector_errors(input int chan, input int die,
      input int row, input int sector, input int nerr, input int region);
  import "DPI-C" function void ilc_m_nand_read(input int chan, input int die, input int row,
      input int sector, input int len, input byte unsigned stored[], input int ofs0,
      input int ofs1, input int ofs2, input int ofs3, input int read_index,
      output byte unsigned raw[]);
  import "DPI-C" function void ilc_m_nand_set_best_offsets(input int chan, input int die,
      input int row, input int offsets);
  import "DPI-C" function int ilc_m_nand_best_offsets(input int chan, input int die, input int row);
  import "DPI-C" function void ilc_m_nand_set_sector_soft(input int chan, input int die,
      input int row, input int sector, input int stuck, input int weak_bits, input int weak_lo,
      input int weak_hi, input int decoys, input int decoy_lo, input int decoy_hi);
  import "DPI-C" function void ilc_m_nand_set_sector_meta(input int chan, input int die,
      input int row, input int sector, input int weak_bits);
  import "DPI-C" function int ilc_m_nand_read_shift(input int chan, input int die, input int row,
      input int read_index);

  // XOR GROUPS
  import "DPI-C" function void ilc_m_nand_set_xor_group(input int group, input int mask);
  import "DPI-C" function void ilc_m_nand_set_xor_parity(input int group, input int chan,
      input int die);
  import "DPI-C" function int ilc_m_nand_xor_members(input int chan, input int die,
      output int members[]);
  import "DPI-C" function int ilc_m_nand_xor_parity(input int chan, input int die);
  import "DPI-C" function void ilc_m_xor_stripe(input int t, input int s_bytes, input int count,
      input byte unsigned images[], output byte unsigned parity[]);
  import "DPI-C" function int ilc_m_xor_rebuild(input int t, input int s_bytes, input int row,
      input int sector, input int members, input byte unsigned reads[], output byte unsigned image[],
      output byte unsigned host[], output longint unsigned meta0, output longint unsigned meta1,
      output int bits, output int meta_status, output int failed);
  import "DPI-C" function int ilc_m_rcv_sector_xor(input int mode, input int chase_share,
      input int mbx_cap, input int answer, input int count, input int apply[], input int xor_share,
      input int discard, input int group_size, input int row, input int sector, input int nreads,
      input byte unsigned reads[], input int nmembers, input byte unsigned member_reads[],
      output int rows[], output int needed, output int stage, output int source,
      output byte unsigned host[], output longint unsigned meta0, output longint unsigned meta1,
      output int bits, output int meta_status, output int positions[], output int lrb[]);

  // RECOVERY
  import "DPI-C" function void ilc_m_soft_reliability(input int t, input int s_bytes,
      input int nreads, input byte unsigned reads[], output int count[], output int rel[]);
  import "DPI-C" function void ilc_m_least_reliable(input int t, input int s_bytes,
      input int rel[], output int positions[]);
  import "DPI-C" function int ilc_m_chase(input int t, input int s_bytes, inout byte unsigned code[],
      input int rel[], input int lrb[], input int chase_l, output int winner, output int distance,
      output int positions[]);
  import "DPI-C" function int ilc_m_rcv_sector(input int mode, input int chase_share,
      input int row, input int sector, input int nreads, input byte unsigned reads[],
      output int rows[], output int needed, output int stage, output int source,
      output byte unsigned host[], output longint unsigned meta0, output longint unsigned meta1,
      output int bits, output int meta_status, output int positions[]);
  import "DPI-C" function int ilc_m_flip_distance(input int t, input int s_bytes, input int row,
      input int sector, input byte unsigned raw[], input byte unsigned host[]);

endpackage
