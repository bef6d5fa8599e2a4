// Chien engine: root search, in-place correction and syndrome recompute.
module ilc_chien
  import ilc_pkg::*;
  import ilc_chien_pkg::*;
#(
  parameter int TMAX = ilc_pkg::T_MAX  // largest t the engine serves
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,

  input  logic                   i_start,
  output logic                   o_ready,
  input  chien_op_e              i_op,
  input  logic [SLOT_W-1:0]      i_slot,
  input  logic [TAG_W-1:0]       i_tag,
  input  mode_t                  i_mode,
  // A build below T_MAX reads only the coefficients up to TMAX.
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [LAMBDA_BITS-1:0] i_lambda,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [6:0]             i_degree,

  input  logic                   i_pos_valid,
  output logic                   o_pos_ready,
  input  logic [GF_M-1:0]        i_pos,
  input  logic                   i_pos_last,

  output logic                   o_root_valid,
  output logic [GF_M-1:0]        o_root_pos,
  output logic [TAG_W-1:0]       o_root_tag,
  output logic                   o_root_last,

  output logic                   o_res_valid,
  input  logic                   i_res_ready,
  output chien_op_e              o_res_op,
  output logic [SLOT_W-1:0]      o_res_slot,
  output logic [TAG_W-1:0]       o_res_tag,
  output logic                   o_res_ok,
  output logic [7:0]             o_res_count,

  output logic                   o_fix_valid,
  input  logic                   i_fix_ready,
  output word_req_t              o_fix_req,
  input  logic                   i_fix_rvalid,
  input  logic [AXI_DW-1:0]      i_fix_rdata,

  output logic                   o_rc_valid,
  input  logic                   i_rc_ready,
  output word_req_t              o_rc_req,
  input  logic                   i_rc_rvalid,
  input  logic [AXI_DW-1:0]      i_rc_rdata,

  output logic                   o_scan_busy
);

  localparam int JOB_DEPTH = 2;
  localparam int RES_DEPTH = 2;

  typedef enum logic [1:0] {
    FE_IDLE,
    FE_SEARCH,
    FE_POS
  } fe_state_e;

  // FRONT END
  fe_state_e           state_r;
  chien_op_e           op_r;
  logic [SLOT_W-1:0]   slot_r;
  logic [TAG_W-1:0]    tag_r;
  mode_t               mode_r;
  logic [GF_M-1:0]     bits_r;
  logic                over_t_r;  // degree above t, the search can only fail
  logic [RCOUNT_W-1:0] left_r;    // roots still expected
  logic [RCOUNT_W-1:0] found_r;
  logic [STORE_W-1:0]  entries_r;
  logic [STORE_W:0]    wr_ptr_r;
  logic [STORE_W:0]    base_ptr_r;
  logic [STORE_W:0]    rd_ptr;
  logic [STORE_W:0]    store_used;
  logic                store_room_r;
  logic                start;
  logic                job_full;
  logic                sres_full;

  // The room flag lags the pointers by a cycle, so it keeps one entry spare.
  assign store_used = wr_ptr_r - rd_ptr;
  assign o_ready = (state_r == FE_IDLE) && store_room_r && !job_full && !sres_full;
  assign start = i_start && o_ready;

  // Search decision on each block
  logic                search_valid;
  logic [BLOCK_W-1:0]  search_block;
  logic                search_last;
  logic [LANES-1:0]    search_roots;
  logic [LANE_W:0]     search_count;
  logic                search_busy;
  logic [RCOUNT_W-1:0] block_count;
  logic [RCOUNT_W-1:0] found_nxt;
  logic                hit;
  logic                over;
  logic                search_end;
  logic                search_ok;
  logic                keeps_roots;
  logic                store_we;

  assign block_count = RCOUNT_W'(search_count);
  assign found_nxt = found_r + block_count;
  assign hit = (block_count == left_r);
  assign over = (block_count > left_r);
  assign search_end = search_valid && (hit || over || search_last);
  assign search_ok = hit && !over_t_r;
  assign keeps_roots = (op_r == CH_CORRECT) || (op_r == CH_LIST) || (op_r == CH_FLIP);
  assign store_we = search_valid && keeps_roots && !over_t_r && !over && (block_count != '0);

  // Positions of an apply job
  logic                pos_take;
  logic                pos_keep;
  logic                pos_end;

  assign o_pos_ready = (state_r == FE_POS);
  assign pos_take = i_pos_valid && o_pos_ready;
  assign pos_keep = pos_take && (i_pos < bits_r) && (found_r != RCOUNT_W'(MAX_APPLY));
  assign pos_end = pos_take && i_pos_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= FE_IDLE;
    end else begin
      case (state_r)
        FE_IDLE:   if (start) state_r <= (i_op == CH_APPLY) ? FE_POS : FE_SEARCH;
        FE_SEARCH: if (search_end) state_r <= FE_IDLE;
        FE_POS:    if (pos_end) state_r <= FE_IDLE;
        default:   state_r <= FE_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_r <= CH_CORRECT;
      over_t_r <= 1'b0;
    end else if (start) begin
      op_r <= i_op;
      over_t_r <= (i_degree > t_value(i_mode.tsel));
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      slot_r <= i_slot;
      tag_r <= i_tag;
      mode_r <= i_mode;
      bits_r <= code_bits(i_mode);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      left_r <= '0;
      found_r <= '0;
      entries_r <= '0;
      wr_ptr_r <= '0;
      base_ptr_r <= '0;
      store_room_r <= 1'b0;
    end else begin
      store_room_r <= (store_used < (STORE_W + 1)'(STORE_DEPTH - MAX_APPLY));
      if (start) begin
        left_r <= RCOUNT_W'(i_degree);
        found_r <= '0;
        entries_r <= '0;
        base_ptr_r <= wr_ptr_r;
      end else if (search_valid) begin
        left_r <= left_r - block_count;
        found_r <= found_nxt;
      end else if (pos_keep) begin
        found_r <= found_r + RCOUNT_W'(1);
      end
      if (store_we || pos_keep) begin
        entries_r <= entries_r + STORE_W'(1);
      end
      // A failed search gives its entries back.
      if (search_end && !search_ok) begin
        wr_ptr_r <= base_ptr_r;
      end else if (store_we || pos_keep) begin
        wr_ptr_r <= wr_ptr_r + (STORE_W + 1)'(1);
      end
    end
  end

  ilc_chien_search #(
    .TMAX(TMAX)
  ) u_search (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_load      (start),
    .i_start     (start && (i_op != CH_APPLY)),
    .i_lambda    (i_lambda[GF_M*(TMAX+1)-1:0]),
    .i_last_block(last_block(i_mode)),
    .i_last_lanes(last_lanes(i_mode)),
    .i_stop      (search_end),
    .o_busy      (search_busy),
    .o_valid     (search_valid),
    .o_block     (search_block),
    .o_last      (search_last),
    .o_roots     (search_roots),
    .o_count     (search_count)
  );

  assign o_scan_busy = search_busy;

  // ROOT STORE
  entry_t             store_wdata;
  logic               store_re;
  logic [STORE_W-1:0] store_raddr;
  entry_t             store_rdata;

  always_comb begin
    if (state_r == FE_POS) begin
      store_wdata.block = i_pos[GF_M-1:LANE_W];
      store_wdata.roots = LANES'(1) << i_pos[LANE_W-1:0];
    end else begin
      store_wdata.block = search_block;
      store_wdata.roots = search_roots;
    end
  end

  ilc_ram_1r1w #(
    .WIDTH($bits(entry_t)),
    .DEPTH(STORE_DEPTH)
  ) u_store (
    .i_clk  (i_clk),
    .i_we   (store_we || pos_keep),
    .i_waddr(wr_ptr_r[STORE_W-1:0]),
    .i_wdata(store_wdata),
    .i_re   (store_re),
    .i_raddr(store_raddr),
    .o_rdata(store_rdata)
  );

  // JOB HAND-OFF
  fix_job_t job_in;
  fix_job_t job_head;
  logic     job_push;
  logic     job_empty;
  logic     job_ready;

  assign job_push = (search_end && search_ok && keeps_roots) || pos_end;
  assign job_in.op = op_r;
  assign job_in.slot = slot_r;
  assign job_in.tag = tag_r;
  assign job_in.mode = mode_r;
  assign job_in.entries = entries_r + STORE_W'(store_we || pos_keep);
  assign job_in.count = (state_r == FE_POS) ? found_r + RCOUNT_W'(pos_keep) : found_nxt;

  ilc_fifo #(
    .WIDTH($bits(fix_job_t)),
    .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (job_push),
    .i_data (job_in),
    .o_full (job_full),
    .i_pop  (!job_empty && job_ready),
    .o_data (job_head),
    .o_empty(job_empty),
    /* verilator lint_off PINCONNECTEMPTY */
    .o_count()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // CORRECTION
  logic    done_valid;
  logic    done_ready;
  rc_job_t done_job;

  ilc_chien_fix u_fix (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_job_valid   (!job_empty),
    .o_job_ready   (job_ready),
    .i_job         (job_head),
    .o_store_re    (store_re),
    .o_store_raddr (store_raddr),
    .i_store_rdata (store_rdata),
    .o_store_rd_ptr(rd_ptr),
    .o_root_valid  (o_root_valid),
    .o_root_pos    (o_root_pos),
    .o_root_tag    (o_root_tag),
    .o_root_last   (o_root_last),
    .o_fix_valid   (o_fix_valid),
    .i_fix_ready   (i_fix_ready),
    .o_fix_req     (o_fix_req),
    .i_fix_rvalid  (i_fix_rvalid),
    .i_fix_rdata   (i_fix_rdata),
    .o_done_valid  (done_valid),
    .i_done_ready  (done_ready),
    .o_done        (done_job)
  );

  // RECOMPUTE
  rc_job_t    rc_head;
  logic       rc_empty;
  logic       rc_full;
  logic       rc_ready;
  logic       bres_valid;
  logic       bres_ready;
  chien_res_t bres;

  assign done_ready = !rc_full;

  ilc_fifo #(
    .WIDTH($bits(rc_job_t)),
    .DEPTH(JOB_DEPTH)
  ) u_rc_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (done_valid && done_ready),
    .i_data (done_job),
    .o_full (rc_full),
    .i_pop  (!rc_empty && rc_ready),
    .o_data (rc_head),
    .o_empty(rc_empty),
    /* verilator lint_off PINCONNECTEMPTY */
    .o_count()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  ilc_chien_rc #(
    .TMAX(TMAX)
  ) u_rc (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_job_valid(!rc_empty),
    .o_job_ready(rc_ready),
    .i_job      (rc_head),
    .o_rc_valid (o_rc_valid),
    .i_rc_ready (i_rc_ready),
    .o_rc_req   (o_rc_req),
    .i_rc_rvalid(i_rc_rvalid),
    .i_rc_rdata (i_rc_rdata),
    .o_res_valid(bres_valid),
    .i_res_ready(bres_ready),
    .o_res      (bres)
  );

  // RESULTS
  // Search-only and failed jobs answer at once, so results of one engine
  // can overtake earlier corrections.
  chien_res_t sres_in;
  chien_res_t sres_head;
  logic       sres_push;
  logic       sres_empty;
  logic       sres_pop;
  logic       res_valid_r;
  chien_res_t res_r;
  logic       prefer_search_r;
  logic       out_free;
  logic       take_search;

  assign sres_push = search_end && !(search_ok && keeps_roots);
  assign sres_in.op = op_r;
  assign sres_in.slot = slot_r;
  assign sres_in.tag = tag_r;
  assign sres_in.ok = search_ok;
  assign sres_in.count = found_nxt;

  ilc_fifo #(
    .WIDTH($bits(chien_res_t)),
    .DEPTH(RES_DEPTH)
  ) u_sres_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (sres_push),
    .i_data (sres_in),
    .o_full (sres_full),
    .i_pop  (sres_pop),
    .o_data (sres_head),
    .o_empty(sres_empty),
    /* verilator lint_off PINCONNECTEMPTY */
    .o_count()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  assign out_free = !res_valid_r || i_res_ready;
  assign take_search = !sres_empty && (prefer_search_r || !bres_valid);
  assign sres_pop = out_free && take_search;
  assign bres_ready = out_free && !take_search;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_valid_r <= 1'b0;
      prefer_search_r <= 1'b0;
    end else if (out_free) begin
      res_valid_r <= !sres_empty || bres_valid;
      if (!sres_empty && bres_valid) prefer_search_r <= !take_search;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_free) res_r <= take_search ? sres_head : bres;
  end

  assign o_res_valid = res_valid_r;
  assign o_res_op = res_r.op;
  assign o_res_slot = res_r.slot;
  assign o_res_tag = res_r.tag;
  assign o_res_ok = res_r.ok;
  assign o_res_count = res_r.count;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    if (TMAX < 1 || TMAX > T_MAX) $fatal(1, "ilc_chien: TMAX must be 1 to %0d", T_MAX);
  end

  a_tsel_size: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (start && (i_op != CH_APPLY)) |-> (int'(t_value(i_mode.tsel)) <= TMAX))
    else $error("ilc_chien: t above the engine's TMAX");
  a_store_room: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      store_used <= (STORE_W + 1)'(STORE_DEPTH))
    else $error("ilc_chien: root store overflow");
  a_job_room: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_push |-> !job_full)
    else $error("ilc_chien: job queue overflow");
  a_sres_room: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sres_push |-> !sres_full)
    else $error("ilc_chien: result queue overflow");
  a_search_entries: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == FE_SEARCH) |-> (int'(entries_r) <= TMAX))
    else $error("ilc_chien: more than t blocks of roots kept");
  a_res_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_res_valid && !i_res_ready) |=>
      (o_res_valid && $stable({o_res_op, o_res_slot, o_res_tag, o_res_ok, o_res_count})))
    else $error("ilc_chien: result changed before it was taken");
  a_pos_state: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      search_valid |-> (state_r == FE_SEARCH))
    else $error("ilc_chien: search result outside a search");
  a_apply_limit: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pos_take && (i_pos < bits_r) |-> pos_keep)
    else $error("ilc_chien: more than %0d positions in one apply", MAX_APPLY);
`endif

endmodule
