// Firmware register window of the four mailbox slots and the stores behind it.
module ilc_mbx_regs
  import ilc_pkg::*;
  import ilc_mbx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // REGISTER PORT
    input  logic                  i_reg_valid,
    input  mbx_reg_t              i_reg,
    output logic                  o_reg_rvalid,
    output logic     [CSR_DW-1:0] o_reg_rdata,

    // SLOT STATUS
    input mb_state_e                 i_state      [NUM_MBX],
    input logic      [MBX_GEN_W-1:0] i_gen        [NUM_MBX],
    input logic      [  QUEUE_W-1:0] i_queue      [NUM_MBX],
    input mbx_id_t                   i_id         [NUM_MBX],
    input loc_sum_t                  i_loc        [NUM_MBX],
    input logic      [  NUM_MBX-1:0] i_leaving,               // timeout or discard this cycle
    input logic                      i_grant,
    input logic      [    MBX_W-1:0] i_grant_mslot,

    // COMMANDS
    output logic             o_cmd_release,
    output logic             o_cmd_apply,
    output logic [MBX_W-1:0] o_cmd_mslot,
    output logic [CNT_W-1:0] o_cmd_count,

    // STORE WRITES
    input logic                   i_synd_we,
    input logic [      MBX_W-1:0] i_synd_mslot,
    input logic [  SYND_BITS-1:0] i_synd,
    input logic                   i_lambda_we,
    input logic [      MBX_W-1:0] i_lambda_mslot,
    input logic [LAMBDA_BITS-1:0] i_lambda,
    input logic                   i_map_we,
    input logic [     MAP_AW-1:0] i_map_waddr,
    input logic [   MAP_BITS-1:0] i_map_wdata,

    // POSITION READS FOR APPLY
    input  logic              i_pos_req,
    input  logic [POS_AW-1:0] i_pos_raddr,
    output logic              o_pos_gnt,
    output logic [ POS_W-1:0] o_pos_rdata
);

  typedef enum logic [2:0] {
    SRC_ZERO   = 3'd0,
    SRC_FLOP   = 3'd1,
    SRC_SYND   = 3'd2,
    SRC_LAMBDA = 3'd3,
    SRC_POS    = 3'd4,
    SRC_REL    = 3'd5
  } src_e;

  logic      [MBX_GEN_W-1:0] sel_r                                               [NUM_MBX];
  logic      [          2:0] err_r                                               [NUM_MBX];
  logic      [          2:0] err_set;
  logic      [          2:0] err_read;

  // ACCESS DECODE
  logic      [    MBX_W-1:0] mslot;
  logic      [    IDX_W-1:0] index;
  logic                      rd;
  logic                      wr;
  logic                      is_synd;
  logic                      is_lambda;
  logic                      is_pos;
  logic                      is_rel;
  logic                      is_ident;  // MB_TAG, MB_ADDR, MB_ROW, MB_LOC
  logic                      is_data;
  logic                      in_range;
  logic      [          6:0] elem;
  logic      [   PIDX_W-1:0] pos_idx;
  logic      [          6:0] rel_word;
  logic      [          2:0] rel_group;
  mb_state_e                 state;
  logic      [MBX_GEN_W-1:0] gen;
  mbx_id_t                   id;
  logic                      read_ok;
  logic                      write_ok;

  // Every access is decoded from a registered copy of the request, which
  // keeps the register block's decode off the stores and flags. A write
  // then acts one cycle after it arrives, so it is checked against the slot
  // state of its arrival cycle (ready_seen_r, live_seen_r), and an accepted
  // command wins over a timeout or discard in the cycle it acts.
  logic                      rq_valid_r;
  logic      [    MBX_W-1:0] rq_mslot_r;
  logic      [    IDX_W-1:0] rq_index_r;
  logic                      wq_valid_r;
  logic      [    MBX_W-1:0] wq_mslot_r;
  logic      [    IDX_W-1:0] wq_index_r;
  logic      [   CSR_DW-1:0] wq_data_r;
  logic      [    MBX_W-1:0] w_mslot;
  logic      [    IDX_W-1:0] w_index;
  logic      [   CSR_DW-1:0] w_data;
  logic      [MBX_GEN_W-1:0] w_gen;
  logic                      w_is_pos;
  logic                      w_is_data;
  logic      [   PIDX_W-1:0] w_pos_idx;
  logic      [  NUM_MBX-1:0] ready_seen_r;  // READY in the write's arrival cycle
  logic      [  NUM_MBX-1:0] live_seen_r;  // and not leaving in it
  logic      [  NUM_MBX-1:0] cmd_taken;

  // Reads and writes keep separate copies, so the read decode does not
  // share its drivers with the position flags.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rq_valid_r <= 1'b0;
      wq_valid_r <= 1'b0;
    end else begin
      rq_valid_r <= i_reg_valid && !i_reg.we;
      wq_valid_r <= i_reg_valid && i_reg.we;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_reg_valid && !i_reg.we) begin
      rq_mslot_r <= i_reg.mslot;
      rq_index_r <= i_reg.index;
    end
    if (i_reg_valid && i_reg.we) begin
      wq_mslot_r <= i_reg.mslot;
      wq_index_r <= i_reg.index;
      wq_data_r  <= i_reg.wdata;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < NUM_MBX; m++) begin
      ready_seen_r[m] <= (i_state[m] == MB_READY) && !cmd_taken[m];
      live_seen_r[m]  <= (i_state[m] == MB_READY) && !i_leaving[m] && !cmd_taken[m];
    end
  end

  assign mslot = rq_mslot_r;
  assign index = rq_index_r;
  assign rd = rq_valid_r && i_rst_n;
  assign wr = wq_valid_r && i_rst_n;
  assign state = i_state[mslot];
  assign gen = i_gen[mslot];
  assign id = i_id[mslot];

  assign w_mslot = wq_mslot_r;
  assign w_index = wq_index_r;
  assign w_data = wq_data_r;
  assign w_gen = i_gen[w_mslot];
  assign w_is_pos = (int'(w_index) >= IX_POS) && (int'(w_index) < IX_POS + MBX_POS_MAX);
  assign w_pos_idx = PIDX_W'(w_index);

  assign is_ident = (index == IX_TAG) || (index == IX_ADDR) || (index == IX_ROW) || (index == IX_LOC);
  assign is_synd = (int'(index) >= IX_SYND) && (int'(index) < IX_LAMBDA);
  assign is_lambda = (int'(index) >= IX_LAMBDA) && (int'(index) < IX_POS);
  assign is_pos = (int'(index) >= IX_POS) && (int'(index) < IX_POS + MBX_POS_MAX);
  assign is_rel = (int'(index) >= IX_REL);
  assign elem = 7'(index - IDX_W'(is_lambda ? IX_LAMBDA : IX_SYND));
  assign pos_idx = PIDX_W'(index);
  assign rel_word = index[9:3];
  assign rel_group = index[2:0];

  always_comb begin
    in_range = is_ident || is_pos;
    if (is_synd) in_range = int'(elem) < SYND_REG_MAX;
    if (is_lambda) in_range = int'(elem) < LAMBDA_REG_MAX;
    if (is_rel) in_range = (int'(rel_word) < SOFT_WORDS) && (int'(rel_group) < REL_GROUPS);
  end

  assign is_data  = (is_ident || is_synd || is_lambda || is_pos || is_rel) && in_range;
  assign read_ok  = (state == MB_READY || state == MB_APPLYING) && (sel_r[mslot] == gen);
  assign write_ok = ready_seen_r[w_mslot] && (sel_r[w_mslot] == w_gen);

  // Data registers as seen by a write, with the ranges of the read decode
  always_comb begin
    logic [IDX_W-1:0] offset;
    offset = '0;
    w_is_data = 1'b0;
    if ((w_index == IX_TAG) || (w_index == IX_ADDR) || (w_index == IX_ROW) || (w_index == IX_LOC) || w_is_pos) begin
      w_is_data = 1'b1;
    end else if ((int'(w_index) >= IX_SYND) && (int'(w_index) < IX_LAMBDA)) begin
      offset = w_index - IDX_W'(IX_SYND);
      w_is_data = int'(offset) < SYND_REG_MAX;
    end else if ((int'(w_index) >= IX_LAMBDA) && (int'(w_index) < IX_POS)) begin
      offset = w_index - IDX_W'(IX_LAMBDA);
      w_is_data = int'(offset) < LAMBDA_REG_MAX;
    end else if (int'(w_index) >= IX_REL) begin
      w_is_data = (int'(w_index[9:3]) < SOFT_WORDS) && (int'(w_index[2:0]) < REL_GROUPS);
    end
  end

  // SELECT AND ERROR REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int m = 0; m < NUM_MBX; m++) begin
        sel_r[m] <= '0;
        err_r[m] <= '0;
      end
    end else begin
      for (int m = 0; m < NUM_MBX; m++) begin
        logic [2:0] clear;
        clear = (wr && w_mslot == MBX_W'(m) && w_index == IX_ERR) ? w_data[2:0] : 3'b000;
        err_r[m] <= (err_r[m] & ~clear) | ((w_mslot == MBX_W'(m)) ? err_set : 3'b000) |
            ((mslot == MBX_W'(m)) ? err_read : 3'b000);
        if (wr && w_mslot == MBX_W'(m) && w_index == IX_SELECT) sel_r[m] <= w_data[MBX_GEN_W-1:0];
      end
    end
  end

  // POSITION FLAGS
  // Entries written since the grant, and entries at or above n, so the
  // apply check needs no search of the position store.
  logic [MBX_POS_MAX-1:0] written_r [NUM_MBX];
  logic [MBX_POS_MAX-1:0] bad_r     [NUM_MBX];
  logic                   pos_write;
  logic                   pos_bad;

  assign pos_write = wr && w_is_pos && write_ok;
  assign pos_bad   = w_data[POS_W-1:0] >= i_id[w_mslot].n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int m = 0; m < NUM_MBX; m++) begin
        written_r[m] <= '0;
        bad_r[m] <= '0;
      end
    end else begin
      for (int m = 0; m < NUM_MBX; m++) begin
        if (i_grant && i_grant_mslot == MBX_W'(m)) begin
          written_r[m] <= '0;
          bad_r[m] <= '0;
        end else if (pos_write && w_mslot == MBX_W'(m)) begin
          written_r[m][w_pos_idx] <= 1'b1;
          bad_r[m][w_pos_idx] <= pos_bad;
        end
      end
    end
  end

  // COMMANDS
  logic                   cmd;
  logic                   cmd_apply;
  logic                   cmd_release;
  logic [            7:0] cmd_count;
  logic                   cmd_live;
  logic [MBX_POS_MAX-1:0] count_mask;
  logic                   list_bad;

  assign cmd = wr && (w_index == IX_CMD);
  assign cmd_apply = w_data[CMD_APPLY];
  assign cmd_release = w_data[CMD_RELEASE];
  assign cmd_count = w_data[15:8];
  assign cmd_live = live_seen_r[w_mslot] && (w_data[MBX_GEN_W-1:0] == w_gen);

  always_comb begin
    for (int i = 0; i < MBX_POS_MAX; i++) count_mask[i] = cmd_count > 8'(i);
  end

  assign list_bad = (int'(cmd_count) > MBX_POS_MAX) || ((bad_r[w_mslot] & count_mask) != '0);

  always_comb begin
    o_cmd_release = 1'b0;
    o_cmd_apply = 1'b0;
    err_set = '0;
    if (cmd && (cmd_apply || cmd_release)) begin
      if (!cmd_live) err_set[ERR_CMD] = 1'b1;
      else if (cmd_release || cmd_count == '0) o_cmd_release = 1'b1;
      else if (list_bad) err_set[ERR_LIST] = 1'b1;
      else o_cmd_apply = 1'b1;
    end
    if (wr && w_is_data && !write_ok) err_set[ERR_DATA] = 1'b1;
    err_read = '0;
    if (rd && is_data && !read_ok) err_read[ERR_DATA] = 1'b1;
  end

  assign o_cmd_mslot = w_mslot;
  assign o_cmd_count = CNT_W'(cmd_count);

  always_comb begin
    for (int m = 0; m < NUM_MBX; m++) begin
      cmd_taken[m] = (o_cmd_apply || o_cmd_release) && (w_mslot == MBX_W'(m));
    end
  end

  // STORES
  logic [  SYND_BITS-1:0] synd_word;
  logic [LAMBDA_BITS-1:0] lambda_word;
  logic [      POS_W-1:0] pos_word;
  logic [   MAP_BITS-1:0] map_word;
  logic                   pos_reg_read;

  assign pos_reg_read = rd && is_pos;
  assign o_pos_gnt = !pos_reg_read;

  // The syndrome and locator stores read every cycle, to keep the request
  // decode off the enables of their thousand-odd output flops.
  ilc_ram_1r1w #(
      .WIDTH(SYND_BITS),
      .DEPTH(NUM_MBX)
  ) u_synd (
      .i_clk  (i_clk),
      .i_we   (i_synd_we),
      .i_waddr(i_synd_mslot),
      .i_wdata(i_synd),
      .i_re   (1'b1),
      .i_raddr(mslot),
      .o_rdata(synd_word)
  );

  ilc_ram_1r1w #(
      .WIDTH(LAMBDA_BITS),
      .DEPTH(NUM_MBX)
  ) u_lambda (
      .i_clk  (i_clk),
      .i_we   (i_lambda_we),
      .i_waddr(i_lambda_mslot),
      .i_wdata(i_lambda),
      .i_re   (1'b1),
      .i_raddr(mslot),
      .o_rdata(lambda_word)
  );

  ilc_ram_1r1w #(
      .WIDTH(POS_W),
      .DEPTH(POS_DEPTH)
  ) u_pos (
      .i_clk  (i_clk),
      .i_we   (pos_write),
      .i_waddr({w_mslot, w_pos_idx}),
      .i_wdata(w_data[POS_W-1:0]),
      .i_re   (pos_reg_read || i_pos_req),
      .i_raddr(pos_reg_read ? {mslot, pos_idx} : i_pos_raddr),
      .o_rdata(pos_word)
  );

  ilc_ram_1r1w #(
      .WIDTH(MAP_BITS),
      .DEPTH(MAP_DEPTH)
  ) u_map (
      .i_clk  (i_clk),
      .i_we   (i_map_we),
      .i_waddr(i_map_waddr),
      .i_wdata(i_map_wdata),
      .i_re   (rd && is_rel && in_range),
      .i_raddr({mslot, rel_word}),
      .o_rdata(map_word)
  );

  // Unwritten entries read zero, for firmware and for the apply stream alike.
  logic apply_written_r;

  always_ff @(posedge i_clk) begin
    apply_written_r <= written_r[i_pos_raddr[POS_AW-1:PIDX_W]][i_pos_raddr[PIDX_W-1:0]];
  end

  assign o_pos_rdata = pos_word & {POS_W{apply_written_r}};

  // READ STAGE 1
  logic [CSR_DW-1:0] flop_data;
  logic [     N_W:0] rel_left;

  always_comb begin
    flop_data = '0;
    case (index)
      IX_STATUS: begin
        flop_data[1:0]  = state;
        flop_data[15:8] = gen;
      end
      IX_SELECT: flop_data[MBX_GEN_W-1:0] = sel_r[mslot];
      IX_ERR: flop_data[2:0] = err_r[mslot];
      IX_TAG: begin
        flop_data[15:0]  = id.tag;
        flop_data[26:24] = i_queue[mslot];
      end
      IX_ADDR: begin
        flop_data[4:0]   = id.sector;
        flop_data[9:8]   = id.chan;
        flop_data[14:12] = id.die;
        flop_data[17:16] = id.ptype;
      end
      IX_ROW: flop_data[23:0] = id.row;
      IX_LOC: begin
        flop_data[6:0] = i_loc[mslot].degree;
        flop_data[7] = i_loc[mslot].fail;
        flop_data[14:8] = id.t;
        flop_data[16] = id.sect_1k;
        flop_data[19:17] = id.soft5 ? 3'd5 : 3'd3;
      end
      default: flop_data = '0;
    endcase
  end

  // Stream bits at or above n read zero: n - (80 k + 16 j) bits of this word
  // are kept. The count is registered and turned into a mask in stage 2.
  assign rel_left = {1'b0, id.n} - ((N_W + 1)'({rel_word, 6'b0}) + (N_W + 1)'({rel_word, 4'b0}) +
                                     (N_W + 1)'({rel_group, 4'b0}));

  logic              s1_valid_r;
  src_e              s1_src_r;
  logic [CSR_DW-1:0] s1_flop_r;
  logic [       6:0] s1_elem_r;
  logic [       2:0] s1_group_r;
  logic [     N_W:0] s1_left_r;
  logic              s1_pos_written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s1_valid_r <= 1'b0;
    else s1_valid_r <= rd;
  end

  always_ff @(posedge i_clk) begin
    if (rd) begin
      s1_src_r <= SRC_ZERO;
      if (!is_data) s1_src_r <= SRC_FLOP;
      else if (read_ok) begin
        if (is_ident) s1_src_r <= SRC_FLOP;
        else if (is_synd && elem < id.t) s1_src_r <= SRC_SYND;
        else if (is_lambda) s1_src_r <= SRC_LAMBDA;
        else if (is_pos) s1_src_r <= SRC_POS;
        else if (is_rel) s1_src_r <= SRC_REL;
      end
      s1_flop_r <= flop_data;
      s1_elem_r <= elem;
      s1_group_r <= rel_group;
      s1_left_r <= rel_left;
      s1_pos_written_r <= written_r[mslot][pos_idx];
    end
  end

  // READ STAGE 2
  logic [CSR_DW-1:0] s2_data;
  logic [      15:0] s2_keep;

  always_comb begin
    for (int b = 0; b < 16; b++) s2_keep[b] = !s1_left_r[N_W] && (s1_left_r > (N_W + 1)'(b));
  end
  logic              s2_valid_r;
  logic [CSR_DW-1:0] s2_data_r;

  always_comb begin
    s2_data = '0;
    case (s1_src_r)
      SRC_FLOP: s2_data = s1_flop_r;
      SRC_SYND: begin
        for (int j = 0; j < SYND_REG_MAX; j++) begin
          if (s1_elem_r == 7'(j)) s2_data[GF_M-1:0] = synd_word[GF_M*j+:GF_M];
        end
      end
      SRC_LAMBDA: begin
        for (int j = 0; j < LAMBDA_REG_MAX; j++) begin
          if (s1_elem_r == 7'(j)) s2_data[GF_M-1:0] = lambda_word[GF_M*j+:GF_M];
        end
      end
      SRC_POS:  s2_data[POS_W-1:0] = s1_pos_written_r ? pos_word : '0;
      SRC_REL: begin
        for (int g = 0; g < REL_GROUPS; g++) begin
          if (s1_group_r == 3'(g)) s2_data = map_word[32*g+:32];
        end
        for (int b = 0; b < 16; b++) begin
          if (!s2_keep[b]) s2_data[2*b+:2] = 2'b00;
        end
      end
      default:  s2_data = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s2_valid_r <= 1'b0;
    else s2_valid_r <= s1_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) s2_data_r <= s2_data;
  end

  assign o_reg_rvalid = s2_valid_r && i_rst_n;
  assign o_reg_rdata  = s2_data_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_cmd_release && o_cmd_apply))
  else $error("ilc_mbx_regs: command both applies and releases");
  a_apply_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_cmd_apply || o_cmd_release) |-> (i_state[w_mslot] == MB_READY))
  else $error("ilc_mbx_regs: command accepted outside READY");
  a_pos_write_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pos_write |-> (i_state[w_mslot] == MB_READY || i_state[w_mslot] == MB_FREE))
  else $error("ilc_mbx_regs: position written outside READY or the cycle after it");
  a_apply_read_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_pos_req && o_pos_gnt) |-> (i_state[i_pos_raddr[POS_AW-1:PIDX_W]] == MB_APPLYING))
  else $error("ilc_mbx_regs: apply stream reads a slot that is not applying");
  a_store_write_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_synd_we || i_lambda_we) |->
      (i_state[i_synd_we ? i_synd_mslot : i_lambda_mslot] == MB_FILL))
  else $error("ilc_mbx_regs: locator store written outside FILL");
  a_map_write_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_map_we |-> (i_state[i_map_waddr[MAP_AW-1:PIDX_W]] == MB_FILL))
  else $error("ilc_mbx_regs: map written outside FILL");
`endif

endmodule
