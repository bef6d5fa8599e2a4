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

endpackage
