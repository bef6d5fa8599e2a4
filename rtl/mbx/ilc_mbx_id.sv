// Identity of the sector a mailbox slot is granted for, from the slot table and the job tags.
module ilc_mbx_id
  import ilc_pkg::*;
  import ilc_mbx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // JOB TAGS
    input logic             i_tag_we,
    input logic [JOB_W-1:0] i_tag_job,
    input logic [     15:0] i_tag,

    // GRANTS
    input logic                   i_grant,
    input logic      [ MBX_W-1:0] i_grant_mslot,
    input logic      [SLOT_W-1:0] i_grant_slot,
    input sect_ctx_t              i_slot_ctx   [NUM_SLOTS],

    output mbx_id_t o_id[NUM_MBX]
);

  localparam int SLOT_SPAN = 1 << SLOT_W;

  logic                    cap1_valid_r;
  logic      [  MBX_W-1:0] cap1_mslot_r;
  logic      [ SLOT_W-1:0] cap1_slot_r;
  logic                    cap2_valid_r;
  logic      [  MBX_W-1:0] cap2_mslot_r;
  logic      [  JOB_W-1:0] ctx_job;
  logic      [ SECT_W-1:0] ctx_sector;
  logic      [ CHAN_W-1:0] ctx_chan;
  logic      [  DIE_W-1:0] ctx_die;
  logic      [PTYPE_W-1:0] ctx_ptype;
  logic      [  ROW_W-1:0] ctx_row;
  logic                    ctx_sect_1k;
  logic                    ctx_soft5;
  tsel_e                   ctx_tsel;
  logic      [       15:0] tag_word;
  sect_ctx_t               slot_ctx_padded                     [SLOT_SPAN];
  /* verilator lint_off UNUSEDSIGNAL */
  sect_ctx_t               ctx;  // queue, rel and rkind unused
  /* verilator lint_on UNUSEDSIGNAL */
  mbx_id_t                 id_r                                [  NUM_MBX];

  // SLOT TABLE
  // Slot codes past the table read as zero.
  for (genvar s = 0; s < SLOT_SPAN; s++) begin : g_slot
    if (s < NUM_SLOTS) begin : g_used
      assign slot_ctx_padded[s] = i_slot_ctx[s];
    end else begin : g_spare
      assign slot_ctx_padded[s] = '0;
    end
  end

  // CAPTURE
  // The slot table is read the cycle after the grant and the tag table the
  // cycle after that, long before the slot can be READY.
  assign ctx = slot_ctx_padded[cap1_slot_r];
  assign ctx_job = ctx.job;
  assign ctx_sector = ctx.sector;
  assign ctx_chan = ctx.chan;
  assign ctx_die = ctx.die;
  assign ctx_ptype = ctx.ptype;
  assign ctx_row = ctx.row;
  assign ctx_sect_1k = ctx.mode.sect_1k;
  assign ctx_soft5 = ctx.mode.soft5;
  assign ctx_tsel = ctx.mode.tsel;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap1_valid_r <= 1'b0;
      cap2_valid_r <= 1'b0;
    end else begin
      cap1_valid_r <= i_grant;
      cap2_valid_r <= cap1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    cap1_mslot_r <= i_grant_mslot;
    cap1_slot_r  <= i_grant_slot;
    cap2_mslot_r <= cap1_mslot_r;
  end

  ilc_ram_1r1w #(
      .WIDTH(16),
      .DEPTH(NUM_JOBS)
  ) u_tags (
      .i_clk  (i_clk),
      .i_we   (i_tag_we),
      .i_waddr(i_tag_job),
      .i_wdata(i_tag),
      .i_re   (cap1_valid_r),
      .i_raddr(ctx_job),
      .o_rdata(tag_word)
  );

  // IDENTITY RECORDS
  always_ff @(posedge i_clk) begin
    for (int m = 0; m < NUM_MBX; m++) begin
      if (cap1_valid_r && cap1_mslot_r == MBX_W'(m)) begin
        id_r[m].sector <= ctx_sector;
        id_r[m].chan <= ctx_chan;
        id_r[m].die <= ctx_die;
        id_r[m].ptype <= ctx_ptype;
        id_r[m].row <= ctx_row;
        id_r[m].sect_1k <= ctx_sect_1k;
        id_r[m].soft5 <= ctx_soft5;
        id_r[m].t <= 7'(t_of(ctx_tsel));
        id_r[m].n <= code_len(ctx_sect_1k, ctx_tsel);
      end
      if (cap2_valid_r && cap2_mslot_r == MBX_W'(m)) id_r[m].tag <= tag_word;
    end
  end

  assign o_id = id_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_capture_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cap1_valid_r |-> (cap1_slot_r < SLOT_W'(NUM_SLOTS)))
  else $error("ilc_mbx_id: captured buffer slot %0d past the table", cap1_slot_r);
`endif

endmodule
