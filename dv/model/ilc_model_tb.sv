// Runs the C reference model through its DPI functions in the simulator.
module ilc_model_tb;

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
  import "DPI-C" function void ilc_m_completion(input int tag, input int status, input int phase,
      input int sq_index, input int count, input int fail, input int meta_dbl, input int bits,
      input int max_bits, input int recovered, output int entry[]);
  import "DPI-C" function void ilc_m_nand_init(input int seed);
  import "DPI-C" function void ilc_m_nand_set_errors(input int chan, input int die, input int row,
      input int mode, input int param);
  import "DPI-C" function void ilc_m_nand_set_sector_errors(input int chan, input int die,
      input int row, input int sector, input int nerr, input int region);
  import "DPI-C" function void ilc_m_nand_read(input int chan, input int die, input int row,
      input int sector, input int len, input byte unsigned stored[], input int ofs0,
      input int ofs1, input int ofs2, input int ofs3, input int read_index,
      output byte unsigned raw[]);
  import "DPI-C" function int ilc_sb_sector(input int t, input int s_bytes, input int kind,
      input int row, input int sector, input byte unsigned raw[], output byte unsigned host[],
      output longint unsigned meta0, output longint unsigned meta1, output int bits,
      output int meta_status);
  import "DPI-C" function int ilc_sb_read(input int chan, input int die, input int row,
      input int sector, input int t, input int s_bytes, input int kind, input byte unsigned image[],
      input int ofs0, input int ofs1, input int ofs2, input int ofs3, input int read_index,
      output byte unsigned raw[], output byte unsigned host[], output longint unsigned meta0,
      output longint unsigned meta1, output int bits, output int meta_status);
  import "DPI-C" function int ilc_sb_is_codeword(input int t, input int s_bytes,
      input byte unsigned image[]);
  import "DPI-C" function longint ilc_sb_job_address(input int segs, input int unsigned seg_addr[],
      input int unsigned seg_len[], input int offset);
  import "DPI-C" function void ilc_m_nand_read_range(input int chan, input int die, input int row,
      input int sector, input int sector_len, input int first, input int len,
      input byte unsigned stored[], input int ofs0, input int ofs1, input int ofs2, input int ofs3,
      input int read_index, output byte unsigned raw[]);
  import "DPI-C" function void ilc_m_nand_set_best_offsets(input int chan, input int die,
      input int row, input int offsets);
  import "DPI-C" function int ilc_m_nand_best_offsets(input int chan, input int die, input int row);
  import "DPI-C" function void ilc_m_nand_set_sector_soft(input int chan, input int die,
      input int row, input int sector, input int stuck, input int weak_bits, input int weak_lo,
      input int weak_hi, input int decoys, input int decoy_lo, input int decoy_hi);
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

  localparam int T_LIST[6] = '{8, 16, 24, 40, 60, 72};

  // Sum of flipped bits over 16 mode 0 reads, taken from the C build. Both
  // simulators must reach it, which shows the NAND model is the same in each.
  localparam int VT_FLIPS = 176;

  int errors;

  function automatic int popcount8(byte unsigned value);
    int count = 0;
    for (int b = 0; b < 8; b++)
      count += value[b];
    return count;
  endfunction

  // CODEC ROUND TRIP
  task automatic check_codec(int t, int s_bytes, int row, int sector);
    int p_bytes = 14 * t / 8;
    int len = s_bytes + p_bytes + 18;
    byte unsigned host[1024], image[1168], raw[1168], code[1150], back[1024];
    int synd[72], positions[72];
    longint unsigned meta0, meta1, fixed;
    int flips, result, check0, bits, meta_status;

    for (int k = 0; k < s_bytes; k++)
      host[k] = 8'(k * 13 + t + sector);
    meta0 = {32'(row), 32'(sector)};
    meta1 = 64'hfedc_ba98_7654_3210 ^ 64'(t);

    ilc_m_sector_image(t, s_bytes, row, sector, host, meta0, meta1, image);

    // exactly t errors at row-0 offsets
    ilc_m_nand_set_errors(1, 2, row, 1, t);
    ilc_m_nand_read(1, 2, row, sector, len, image, 0, 0, 0, 0, 0, raw);
    flips = 0;
    for (int k = 0; k < len; k++)
      flips += popcount8(raw[k] ^ image[k]);
    if (flips != t) begin
      $error("t=%0d S=%0d: %0d flips, expected %0d", t, s_bytes, flips, t);
      errors++;
    end

    for (int k = 0; k < s_bytes + p_bytes; k++)
      code[k] = k < s_bytes ? raw[k] : ~raw[k];
    ilc_m_syndromes(t, s_bytes, code, synd);
    if (synd[0] == 0) begin
      $error("t=%0d S=%0d: S1 is zero with errors present", t, s_bytes);
      errors++;
    end

    result = ilc_m_decode(t, s_bytes, code, positions);
    if (result != t) begin
      $error("t=%0d S=%0d: decode returned %0d", t, s_bytes, result);
      errors++;
    end
    for (int k = 1; k < result; k++)
      if (positions[k] <= positions[k - 1]) begin
        $error("t=%0d S=%0d: positions not ascending", t, s_bytes);
        errors++;
      end
    for (int k = 0; k < s_bytes; k++)
      back[k] = code[k];
    ilc_m_scramble(row, sector, s_bytes, back);
    for (int k = 0; k < s_bytes; k++)
      if (back[k] != host[k]) begin
        $error("t=%0d S=%0d: host byte %0d differs", t, s_bytes, k);
        errors++;
        break;
      end

    // same outcome through the scoreboard helper
    result = ilc_sb_sector(t, s_bytes, 0, row, sector, raw, back, fixed, meta1, bits, meta_status);
    if (result != 0 || bits != t || fixed != meta0) begin
      $error("t=%0d S=%0d: scoreboard sector %0d bits %0d", t, s_bytes, result, bits);
      errors++;
    end

    // metadata check byte as stored
    check0 = ilc_m_secded_check(meta0);
    if (image[s_bytes + p_bytes + 8] != 8'(~check0)) begin
      $error("t=%0d S=%0d: stored check byte", t, s_bytes);
      errors++;
    end
    if (ilc_m_secded_decode(meta0 ^ 64'h3, check0, fixed) != 2 || fixed != (meta0 ^ 64'h3)) begin
      $error("double metadata error not reported");
      errors++;
    end
  endtask

  // NAND MODEL FINGERPRINT
  task automatic check_vt();
    byte unsigned host[512], image[544], raw[544];
    int flips = 0;

    for (int k = 0; k < 512; k++)
      host[k] = 8'(k * 7);
    ilc_m_nand_init(5);
    for (int row = 0; row < 16; row++) begin
      ilc_m_sector_image(8, 512, row, 0, host, 64'(row), 64'h0, image);
      ilc_m_nand_read(0, 0, row, 0, 544, image, 0, 0, 0, 0, row & 1, raw);
      for (int k = 0; k < 544; k++)
        flips += popcount8(raw[k] ^ image[k]);
    end
    $display("vt fingerprint %0d flips", flips);
    if (flips != VT_FLIPS) begin
      $error("vt fingerprint %0d, expected %0d", flips, VT_FLIPS);
      errors++;
    end
  endtask

  // SCOREBOARD HELPERS
  task automatic check_helpers();
    byte unsigned host[512], image[544], raw[544], meta[18], back[512];
    int unsigned seg_addr[16], seg_len[16];
    longint unsigned meta0, meta1;
    int bits, meta_status, result;

    for (int k = 0; k < 512; k++)
      host[k] = 8'(k ^ 8'h5a);
    ilc_m_sector_image(8, 512, 77, 3, host, 64'h1111, 64'h2222, image);
    if (ilc_sb_is_codeword(8, 512, image) != 1) begin
      $error("sector image is not a codeword");
      errors++;
    end

    // metadata double error, partial read of the metadata bytes
    ilc_m_nand_set_errors(3, 7, 77, 4, 0);
    ilc_m_nand_set_sector_errors(3, 7, 77, 3, 5, 3);
    result = ilc_sb_read(3, 7, 77, 3, 8, 512, 0, image, 0, 0, 0, 0, 0, raw, back, meta0, meta1,
                         bits, meta_status);
    if (result != 0 || bits != 5 || meta_status[1:0] != 2'b01 || meta1 != 64'h2222 ||
        back != host) begin
      $error("sb_read result %0d bits %0d meta_status %0h", result, bits, meta_status);
      errors++;
    end
    ilc_m_nand_read_range(3, 7, 77, 3, 544, 526, 18, image, 0, 0, 0, 0, 0, meta);
    for (int k = 0; k < 18; k++)
      if (meta[k] != raw[526 + k]) begin
        $error("read_range byte %0d differs", k);
        errors++;
        break;
      end

    // best offsets round trip
    ilc_m_nand_set_best_offsets(3, 7, 78, 32'hf0e8_d8c8);
    if (ilc_m_nand_best_offsets(3, 7, 78) != 32'hf0e8_d8c8) begin
      $error("best offsets do not read back");
      errors++;
    end

    // job byte 700 is byte 100 of the second segment
    seg_addr[0] = 32'h1000;
    seg_len[0] = 600;
    seg_addr[1] = 32'h8000;
    seg_len[1] = 600;
    if (ilc_sb_job_address(2, seg_addr, seg_len, 700) != 64'h8064 ||
        ilc_sb_job_address(2, seg_addr, seg_len, 1200) != -1) begin
      $error("job address");
      errors++;
    end
  endtask

  // RECOVERY
  // t = 8: six stuck errors in every read, three weak ones right in the first two soft reads
  // only. Every pattern of weak flips decodes at the same distance, so pattern 1 wins.
  byte unsigned rcv_reads[21 * 1168];
  byte unsigned soft_reads[5 * 1168];
  int soft_count[9200];
  int soft_rel[9200];

  task automatic check_recovery();
    byte unsigned host[512], image[544], raw[544], back[512], code[526];
    int levels[6] = '{0, -8, -16, 10, 20, 30};
    int rows[21], positions[78], lrb[6];
    longint unsigned meta0, meta1;
    int needed, stage, source, bits, meta_status, result, winner, distance;
    int mode;

    for (int k = 0; k < 512; k++)
      host[k] = 8'(k * 3 + 1);
    ilc_m_sector_image(8, 512, 90, 2, host, 64'h3333, 64'h4444, image);
    ilc_m_nand_set_sector_soft(2, 3, 90, 2, 6, 3, 5, 25, 0, 0, 0);
    for (int r = 0; r < 6; r++) begin
      ilc_m_nand_read(2, 3, 90, 2, 544, image, levels[r], 0, 0, 0, r, raw);
      for (int k = 0; k < 544; k++) rcv_reads[544 * r + k] = raw[k];
      if (r >= 3) for (int k = 0; k < 544; k++) soft_reads[544 * (r - 3) + k] = raw[k];
    end

    // RETRIES 2, SOFT_BASE 5, three soft reads, CHASE_L 3
    mode = (3 << 7) | (2 << 10) | (5 << 14);
    result = ilc_m_rcv_sector(mode, 4, 90, 2, 6, rcv_reads, rows, needed, stage, source, back,
                              meta0, meta1, bits, meta_status, positions);
    if (result != 0 || stage != 3 || source != 5 || needed != 6 || bits != 9 || back != host ||
        meta0 != 64'h3333 || rows[3] != 5 || rows[5] != 7) begin
      $error("rcv_sector result %0d stage %0d source %0d needed %0d bits %0d", result, stage,
             source, needed, bits);
      errors++;
    end
    for (int k = 0; k < 544; k++) raw[k] = rcv_reads[544 * 5 + k];
    if (ilc_m_flip_distance(8, 512, 90, 2, raw, back) != 9) begin
      $error("flip distance %0d", ilc_m_flip_distance(8, 512, 90, 2, raw, back));
      errors++;
    end

    // The same through the soft store, the list and Chase
    ilc_m_soft_reliability(8, 512, 3, soft_reads, soft_count, soft_rel);
    ilc_m_least_reliable(8, 512, soft_rel, lrb);
    for (int k = 0; k < 526; k++) code[k] = k < 512 ? raw[k] : ~raw[k];
    result = ilc_m_chase(8, 512, code, soft_rel, lrb, 3, winner, distance, positions);
    for (int k = 0; k < 512; k++) back[k] = code[k];
    ilc_m_scramble(90, 2, 512, back);
    if (result != 9 || winner != 1 || distance != 3 + 6 * 3 || back != host || soft_rel[lrb[0]] != 1) begin
      $error("chase result %0d winner %0d distance %0d", result, winner, distance);
      errors++;
    end
  endtask

  // COMPLETION ENTRY
  task automatic check_completion();
    int entry[8];

    ilc_m_completion(16'hbeef, 1, 1, 10'h155, 32, 32'h8000_0001, 32'h2, 300, 9, 32'h4, entry);
    if (entry[0] != 32'h0011_beef || entry[1] != 32'h2000_0155 || entry[2] != 32'h8000_0001 ||
        entry[3] != 2 || entry[4] != 32'h0009_012c || entry[5] != 4 || entry[6] != 0 ||
        entry[7] != 0) begin
      $error("completion entry %p", entry);
      errors++;
    end
  endtask

  initial begin
    errors = 0;
    ilc_m_nand_init(11);
    for (int k = 0; k < 6; k++) begin
      check_codec(T_LIST[k], 512, 24'h123456 + k, k);
      check_codec(T_LIST[k], 1024, 24'h00abcd + k, 15 - k);
    end
    check_vt();
    check_helpers();
    check_completion();
    check_recovery();
    if (errors == 0)
      $display("TEST PASSED");
    else
      $fatal(1, "%0d checks failed", errors);
    $finish;
  end

endmodule
