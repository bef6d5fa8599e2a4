// Slot banks with per-bank arbitration between fill ports and word ports.
module ilc_buf_banks
  import ilc_pkg::*;
#(
  parameter int NUM_WP = 5,
  localparam int BANK_ADDR_W = $clog2(SLOTS_PER_BANK * SLOT_WORDS)
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  logic [NUM_CHAN-1:0]    i_fill_valid,
  output logic [NUM_CHAN-1:0]    o_fill_ready,
  input  logic [BANK_W-1:0]      i_fill_bank [NUM_CHAN],
  input  logic [BANK_ADDR_W-1:0] i_fill_addr [NUM_CHAN],
  input  logic [AXI_DW-1:0]      i_fill_data [NUM_CHAN],
  input  logic [NUM_CHAN-1:0]    i_fill_xor,
  input  logic [NUM_WP-1:0]      i_wp_valid,
  output logic [NUM_WP-1:0]      o_wp_ready,
  input  word_req_t              i_wp_req [NUM_WP],
  output logic [NUM_WP-1:0]      o_wp_rvalid,
  output logic [AXI_DW-1:0]      o_wp_rdata [NUM_WP]
);

  localparam int BANK_DEPTH = SLOTS_PER_BANK * SLOT_WORDS;
  localparam int IDX_W = $clog2(SLOTS_PER_BANK);
  localparam int WP_WR = 0;
  localparam int WP_FIX0 = 1;
  localparam int WP_FIX1 = 2;
  localparam int WP_RECOMP0 = 3;
  localparam int WP_RECOMP1 = 4;

  // Round-robin pick among four, starting at the pointer.
  function automatic logic [NUM_CHAN-1:0] rr_pick(logic [NUM_CHAN-1:0] req,
                                                  logic [CHAN_W-1:0] ptr);
    logic [2*NUM_CHAN-1:0] twice;
    logic [NUM_CHAN-1:0]   grant;
    logic                  found;
    twice = {req, req} >> ptr;
    grant = '0;
    found = 1'b0;
    for (int k = 0; k < NUM_CHAN; k++) begin
      if (!found && twice[k]) begin
        grant[CHAN_W'(k) + ptr] = 1'b1;
        found = 1'b1;
      end
    end
    return grant;
  endfunction

  // WORD PORT ADDRESSES
  logic [NUM_WP-1:0][BANK_W-1:0]      wp_bank;
  logic [NUM_WP-1:0][BANK_ADDR_W-1:0] wp_addr;

  always_comb begin
    for (int p = 0; p < NUM_WP; p++) begin
      logic [SLOT_W-1:0] base;
      wp_bank[p] = slot_bank(i_wp_req[p].slot);
      base = SLOT_W'(wp_bank[p]) * SLOT_W'(SLOTS_PER_BANK);
      wp_addr[p] = BANK_ADDR_W'(IDX_W'(i_wp_req[p].slot - base)) * BANK_ADDR_W'(SLOT_WORDS)
                   + BANK_ADDR_W'(i_wp_req[p].word);
    end
  end

  // XOR FILL
  // An XOR fill word is taken as a read of its bank word. The read word comes
  // back two cycles later, is XORed with the fill word and registered, and the
  // sum is written back in the next cycle ahead of every other request of the
  // bank. Only one rebuild member fills at a time, so two write-backs never
  // meet at one bank and none waits. The words of one stream differ, so a
  // read never overtakes the write-back of its own word.
  logic [NUM_CHAN-1:0]                xrd_take;
  logic [NUM_CHAN-1:0]                xa_r;
  logic [NUM_CHAN-1:0]                xb_r;
  logic [NUM_CHAN-1:0]                wb_r;
  logic [NUM_CHAN-1:0][BANK_W-1:0]      xa_bank_r;
  logic [NUM_CHAN-1:0][BANK_W-1:0]      xb_bank_r;
  logic [NUM_CHAN-1:0][BANK_W-1:0]      wb_bank_r;
  logic [NUM_CHAN-1:0][BANK_ADDR_W-1:0] xa_addr_r;
  logic [NUM_CHAN-1:0][BANK_ADDR_W-1:0] xb_addr_r;
  logic [NUM_CHAN-1:0][BANK_ADDR_W-1:0] wb_addr_r;
  logic [NUM_CHAN-1:0][AXI_DW-1:0]      xa_data_r;
  logic [NUM_CHAN-1:0][AXI_DW-1:0]      xb_data_r;
  logic [NUM_CHAN-1:0][AXI_DW-1:0]      wb_data_r;

  // BANKS
  logic [NUM_BANKS-1:0][NUM_CHAN-1:0] wb_grant;
  logic [NUM_BANKS-1:0][NUM_CHAN-1:0] fill_grant;
  logic [NUM_BANKS-1:0][NUM_WP-1:0]   wp_grant;
  logic [AXI_DW-1:0]                  bank_rdata [NUM_BANKS];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [NUM_CHAN-1:0]    wb_req;
    logic [NUM_CHAN-1:0]    fill_req;
    logic [NUM_WP-1:0]      wp_req;
    logic [CHAN_W-1:0]      fill_ptr_r;
    logic                   fix_ptr_r;
    logic                   recomp_ptr_r;
    logic                   fix_pick;
    logic                   recomp_pick;
    logic                   grant_any;
    logic                   en_r;
    logic                   we_r;
    logic [BANK_ADDR_W-1:0] addr_r;
    logic [AXI_DW-1:0]      wdata_r;
    logic                   en_nxt;
    logic                   we_nxt;
    logic [BANK_ADDR_W-1:0] addr_nxt;
    logic [AXI_DW-1:0]      wdata_nxt;

    always_comb begin
      for (int c = 0; c < NUM_CHAN; c++) begin
        wb_req[c] = wb_r[c] && wb_bank_r[c] == BANK_W'(b);
        fill_req[c] = i_fill_valid[c] && i_fill_bank[c] == BANK_W'(b);
      end
      for (int p = 0; p < NUM_WP; p++) begin
        wp_req[p] = i_wp_valid[p] && wp_bank[p] == BANK_W'(b);
      end
    end

    // XOR write-backs first, then fills, correction, recompute and writer.
    assign fix_pick = wp_req[WP_FIX1] && (fix_ptr_r || !wp_req[WP_FIX0]);
    assign recomp_pick = wp_req[WP_RECOMP1] && (recomp_ptr_r || !wp_req[WP_RECOMP0]);

    always_comb begin
      wb_grant[b] = '0;
      fill_grant[b] = '0;
      wp_grant[b] = '0;
      if (wb_req != '0) begin
        wb_grant[b] = wb_req & (~wb_req + 1'b1);
      end else if (fill_req != '0) begin
        fill_grant[b] = rr_pick(fill_req, fill_ptr_r);
      end else if (wp_req[WP_FIX0] || wp_req[WP_FIX1]) begin
        wp_grant[b][fix_pick ? WP_FIX1 : WP_FIX0] = 1'b1;
      end else if (wp_req[WP_RECOMP0] || wp_req[WP_RECOMP1]) begin
        wp_grant[b][recomp_pick ? WP_RECOMP1 : WP_RECOMP0] = 1'b1;
      end else if (wp_req[WP_WR]) begin
        wp_grant[b][WP_WR] = 1'b1;
      end
    end

    assign grant_any = (wb_grant[b] != '0) || (fill_grant[b] != '0) || (wp_grant[b] != '0);

    always_comb begin
      en_nxt = grant_any;
      we_nxt = 1'b1;
      addr_nxt = '0;
      wdata_nxt = '0;
      for (int c = 0; c < NUM_CHAN; c++) begin
        if (wb_grant[b][c]) begin
          addr_nxt = addr_nxt | wb_addr_r[c];
          wdata_nxt = wdata_nxt | wb_data_r[c];
        end
        if (fill_grant[b][c]) begin
          we_nxt = !i_fill_xor[c];
          addr_nxt = addr_nxt | i_fill_addr[c];
          wdata_nxt = wdata_nxt | i_fill_data[c];
        end
      end
      for (int p = 0; p < NUM_WP; p++) begin
        if (wp_grant[b][p]) begin
          we_nxt = i_wp_req[p].we;
          addr_nxt = addr_nxt | wp_addr[p];
          wdata_nxt = wdata_nxt | i_wp_req[p].wdata;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        fill_ptr_r <= '0;
        fix_ptr_r <= 1'b0;
        recomp_ptr_r <= 1'b0;
        en_r <= 1'b0;
        we_r <= 1'b0;
      end else begin
        en_r <= en_nxt;
        we_r <= we_nxt;
        for (int c = 0; c < NUM_CHAN; c++) begin
          if (fill_grant[b][c]) fill_ptr_r <= CHAN_W'(c) + 1'b1;
        end
        if (wp_grant[b][WP_FIX0]) fix_ptr_r <= 1'b1;
        if (wp_grant[b][WP_FIX1]) fix_ptr_r <= 1'b0;
        if (wp_grant[b][WP_RECOMP0]) recomp_ptr_r <= 1'b1;
        if (wp_grant[b][WP_RECOMP1]) recomp_ptr_r <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (grant_any) begin
        addr_r <= addr_nxt;
        wdata_r <= wdata_nxt;
      end
    end

    ilc_ram_1p #(
      .WIDTH (AXI_DW),
      .DEPTH (BANK_DEPTH)
    ) u_ram (
      .i_clk   (i_clk),
      .i_en    (en_r),
      .i_we    (we_r),
      .i_addr  (addr_r),
      .i_wdata (wdata_r),
      .o_rdata (bank_rdata[b])
    );
  end

  // READY
  always_comb begin
    o_fill_ready = '0;
    o_wp_ready = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      o_fill_ready = o_fill_ready | fill_grant[b];
      o_wp_ready = o_wp_ready | wp_grant[b];
    end
  end

  // XOR PIPELINE
  always_comb begin
    for (int c = 0; c < NUM_CHAN; c++) xrd_take[c] = o_fill_ready[c] && i_fill_xor[c];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xa_r <= '0;
      xb_r <= '0;
      wb_r <= '0;
    end else begin
      xa_r <= xrd_take;
      xb_r <= xa_r;
      wb_r <= xb_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CHAN; c++) begin
      xa_bank_r[c] <= i_fill_bank[c];
      xa_addr_r[c] <= i_fill_addr[c];
      xa_data_r[c] <= i_fill_data[c];
      xb_bank_r[c] <= xa_bank_r[c];
      xb_addr_r[c] <= xa_addr_r[c];
      xb_data_r[c] <= xa_data_r[c];
      wb_bank_r[c] <= xb_bank_r[c];
      wb_addr_r[c] <= xb_addr_r[c];
      wb_data_r[c] <= xb_data_r[c] ^ bank_rdata[xb_bank_r[c]];
    end
  end

  // READ RETURN
  // A request taken in cycle t reaches its bank in t + 1, and the bank's
  // output holds the word in t + 2.
  logic [NUM_WP-1:0]              rd_take;
  logic [NUM_WP-1:0]              rd_a_r;
  logic [NUM_WP-1:0]              rd_b_r;
  logic [NUM_WP-1:0][BANK_W-1:0]  rd_bank_a_r;
  logic [NUM_WP-1:0][BANK_W-1:0]  rd_bank_b_r;

  always_comb begin
    for (int p = 0; p < NUM_WP; p++) rd_take[p] = i_wp_valid[p] && o_wp_ready[p] && !i_wp_req[p].we;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_a_r <= '0;
      rd_b_r <= '0;
      rd_bank_a_r <= '0;
      rd_bank_b_r <= '0;
    end else begin
      rd_a_r <= rd_take;
      rd_b_r <= rd_a_r;
      rd_bank_a_r <= wp_bank;
      rd_bank_b_r <= rd_bank_a_r;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_WP; p++) begin
      o_wp_rvalid[p] = rd_b_r[p];
      o_wp_rdata[p] = bank_rdata[rd_bank_b_r[p]];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    if (NUM_WP != WP_RECOMP1 + 1) $fatal(1, "ilc_buf_banks: five word ports expected");
  end

  for (genvar p = 0; p < NUM_WP; p++) begin : g_wp_checks
    a_read_latency: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_take[p] |-> ##2 o_wp_rvalid[p])
      else $error("ilc_buf_banks: read answer not two cycles after acceptance");
    a_no_stray_answer: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wp_rvalid[p] |-> $past(rd_take[p], 2))
      else $error("ilc_buf_banks: read answer without a request");
    a_ready_valid: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wp_ready[p] |-> i_wp_valid[p])
      else $error("ilc_buf_banks: ready without a request");
    a_word_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wp_valid[p] |-> (int'(i_wp_req[p].word) < SLOT_WORDS && int'(i_wp_req[p].slot) < NUM_SLOTS))
      else $error("ilc_buf_banks: word port address out of range");
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_checks
    a_one_grant: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0({wb_grant[b], fill_grant[b], wp_grant[b]}))
      else $error("ilc_buf_banks: two grants at one bank");
  end

  for (genvar c = 0; c < NUM_CHAN; c++) begin : g_xor_checks
    a_wb_taken: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wb_r[c] |-> wb_grant[wb_bank_r[c]][c])
      else $error("ilc_buf_banks: XOR write-back not taken at once");
    a_xor_one_chan: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (xa_r[c] || xb_r[c] || wb_r[c]) |-> ((xa_r | xb_r | wb_r) & ~(NUM_CHAN'(1) << c)) == '0)
      else $error("ilc_buf_banks: XOR fills of two channels at once");
    a_xor_own_word: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      xrd_take[c] |-> !((xa_r[c] && xa_addr_r[c] == i_fill_addr[c] && xa_bank_r[c] == i_fill_bank[c])
                        || (xb_r[c] && xb_addr_r[c] == i_fill_addr[c] && xb_bank_r[c] == i_fill_bank[c])
                        || (wb_r[c] && wb_addr_r[c] == i_fill_addr[c] && wb_bank_r[c] == i_fill_bank[c])))
      else $error("ilc_buf_banks: XOR read of a word still being written back");
  end
`endif

endmodule
