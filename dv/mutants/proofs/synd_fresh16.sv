// Gold and mutant syndrome units from one reset, with outputs and state compared.
module miter
  import ilc_pkg::*;
(
  input logic      clk,
  input logic      rst_n,
  input stream_t   strm,
  input sect_ctx_t ctx,
  input xor_tag_t  strm_xor,
  input logic      snap_ready,
  input logic      meta_ready
);

  // UNITS
  logic                 g_snap_valid, m_snap_valid, g_meta_valid, m_meta_valid;
  logic [SLOT_W-1:0]    g_snap_slot, m_snap_slot, g_pass_slot, m_pass_slot;
  logic [SYND_BITS-1:0] g_snap_synd, m_snap_synd;
  meta_wr_t             g_meta, m_meta;
  logic                 g_pass_valid, m_pass_valid, g_res_valid, m_res_valid;
  synd_res_t            g_res, m_res;
  logic                 g_msynd_valid, m_msynd_valid;
  xor_synd_t            g_msynd, m_msynd;

  ilc_synd gold (
    .i_clk(clk), .i_rst_n(rst_n), .i_strm(strm), .i_strm_ctx(ctx), .i_strm_xor(strm_xor),
    .o_snap_valid(g_snap_valid), .i_snap_ready(snap_ready), .o_snap_slot(g_snap_slot),
    .o_snap_synd(g_snap_synd), .o_meta_valid(g_meta_valid), .i_meta_ready(meta_ready),
    .o_meta(g_meta), .o_pass_valid(g_pass_valid), .o_pass_slot(g_pass_slot),
    .o_res_valid(g_res_valid), .o_res(g_res),
    .o_msynd_valid(g_msynd_valid), .o_msynd(g_msynd)
  );

  ilc_synd_mut gate (
    .i_clk(clk), .i_rst_n(rst_n), .i_strm(strm), .i_strm_ctx(ctx), .i_strm_xor(strm_xor),
    .o_snap_valid(m_snap_valid), .i_snap_ready(snap_ready), .o_snap_slot(m_snap_slot),
    .o_snap_synd(m_snap_synd), .o_meta_valid(m_meta_valid), .i_meta_ready(meta_ready),
    .o_meta(m_meta), .o_pass_valid(m_pass_valid), .o_pass_slot(m_pass_slot),
    .o_res_valid(m_res_valid), .o_res(m_res),
    .o_msynd_valid(m_msynd_valid), .o_msynd(m_msynd)
  );

  // MATCHING STATE
  logic same_outputs;
  logic same_regs;
  logic same_loose;
  logic core_zero;
  logic fresh_ok;
  logic clear_ok;
  logic coded_a_ok;
  logic coded_b_ok;
  logic put_ok;

  assign same_outputs = (g_snap_valid == m_snap_valid) && (g_snap_slot == m_snap_slot)
                        && (g_snap_synd == m_snap_synd) && (g_meta_valid == m_meta_valid)
                        && (g_meta == m_meta) && (g_pass_valid == m_pass_valid)
                        && (g_pass_slot == m_pass_slot) && (g_res_valid == m_res_valid)
                        && (g_res == m_res) && (g_msynd_valid == m_msynd_valid)
                        && (g_msynd == m_msynd);

  assign same_regs = (gold.strm_r == gate.strm_r) && (gold.xtag_r == gate.xtag_r)
                     && (gold.put_r == gate.put_r)
                     && (gold.take_r == gate.take_r)
                     && (gold.meta_base_r == gate.meta_base_r) && (gold.tsel_r == gate.tsel_r)
                     && (gold.rkind_r == gate.rkind_r)
                     && (gold.pass_ok_r == gate.pass_ok_r) && (gold.cur_r == gate.cur_r)
                     && (gold.word_valid_r == gate.word_valid_r) && (gold.word_r == gate.word_r)
                     && (gold.u_core.synd_r == gate.u_core.synd_r)
                     && (gold.meta_raw_r == gate.meta_raw_r)
                     && (gold.end_a_r == gate.end_a_r) && (gold.end_b_r == gate.end_b_r)
                     && (gold.info_a_r.slot == gate.info_a_r.slot)
                     && (gold.info_a_r.rkind == gate.info_a_r.rkind)
                     && (gold.info_a_r.tsel == gate.info_a_r.tsel)
                     && (gold.info_a_r.pass_ok == gate.info_a_r.pass_ok)
                     && (gold.info_a_r.xtag == gate.info_a_r.xtag)
                     && (gold.info_b_r.slot == gate.info_b_r.slot)
                     && (gold.info_b_r.rkind == gate.info_b_r.rkind)
                     && (gold.info_b_r.tsel == gate.info_b_r.tsel)
                     && (gold.info_b_r.pass_ok == gate.info_b_r.pass_ok)
                     && (gold.info_b_r.xtag == gate.info_b_r.xtag)
                     && (gold.meta_b_r == gate.meta_b_r)
                     && (gold.snap_full_r == gate.snap_full_r)
                     && (gold.snap_slot_r == gate.snap_slot_r)
                     && (gold.snap_synd_r == gate.snap_synd_r)
                     && (gold.u_tail.mem_r[0] == gate.u_tail.mem_r[0])
                     && (gold.u_tail.mem_r[1] == gate.u_tail.mem_r[1])
                     && (gold.u_tail.wr_ptr_r == gate.u_tail.wr_ptr_r)
                     && (gold.u_tail.rd_ptr_r == gate.u_tail.rd_ptr_r)
                     && (gold.u_tail.count_r == gate.u_tail.count_r)
                     && (gold.meta_done_r == gate.meta_done_r)
                     && (gold.snap_queued_r == gate.snap_queued_r)
                     && (gold.res_valid_r == gate.res_valid_r)
                     && (gold.msynd_valid_r == gate.msynd_valid_r)
                     && (gold.res_num_r == gate.res_num_r)
                     && (gold.pass_valid_r == gate.pass_valid_r)
                     && (gold.res_slot_r == gate.res_slot_r)
                     && (gold.res_rkind_r == gate.res_rkind_r)
                     && (gold.res_zero_r == gate.res_zero_r)
                     && (gold.res_dbl_r == gate.res_dbl_r);

  assign same_loose = (gold.fresh_r == gate.fresh_r) && (gold.word_clear_r == gate.word_clear_r)
                      && (gold.info_a_r.coded == gate.info_a_r.coded)
                      && (gold.info_b_r.coded == gate.info_b_r.coded);

  // LEMMA
  // After reset the gold fresh_r is set and the mutant one clear, until the first beat with
  // sof, emit or eof. The flags that follow from it can differ only while the core
  // accumulator is still zero, where a clear changes nothing and the syndromes are clean.
  assign core_zero = (gold.u_core.synd_r == '0);
  // The packer's placement is registered with its beat, so it is empty without one.
  assign put_ok = (gold.put_r == '0) || gold.strm_r.valid;
  assign fresh_ok = (gold.fresh_r == gate.fresh_r)
                    || (gold.fresh_r && core_zero && !gold.word_valid_r);
  assign clear_ok = (gold.word_clear_r == gate.word_clear_r)
                    || (gold.word_clear_r && (core_zero || !gold.word_valid_r));
  assign coded_a_ok = (gold.info_a_r.coded == gate.info_a_r.coded)
                      || (!gold.info_a_r.coded && (!gold.end_a_r || (core_zero && !gold.word_valid_r)));
  assign coded_b_ok = (gold.info_b_r.coded == gate.info_b_r.coded)
                      || (!gold.info_b_r.coded && (!gold.end_b_r || core_zero));

  // SHARED PARITY LOGIC
  // The mutant core accumulators and corrected metadata register are loaded from the gold
  // copy's next values, which the proof script wires in after elaboration. This avoids
  // asking the solver to match two large XOR networks, and is sound while the checks
  // below hold, because each pair then applies one function to equal inputs.
  (* keep *) logic [SYND_BITS-1:0] core_next;
  logic                 core_acc_ok;
  (* keep *) meta_t     meta_next;
  logic [NUM_SYND-1:0]  acc_same;

  assign core_next = !rst_n ? '0 : gate.u_core.i_valid ? gold.u_core.synd_nxt : gate.u_core.synd_r;

  assign meta_next = gate.end_a_r ? gold.meta_fix : gate.meta_b_r;

  for (genvar i = 0; i < NUM_SYND; i++) begin : g_acc
    assign acc_same[i] = (gold.u_core.g_synd[i].acc == gate.u_core.g_synd[i].acc);
  end

  assign core_acc_ok = !gate.u_core.i_valid
                       || ((acc_same == '1) && (gold.u_core.i_data == gate.u_core.i_data));

  // PROPERTIES
  // Both units power up in one state, which includes the flops without reset.
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) begin
      assume (!rst_n);
      assume (same_regs && same_loose);
    end else begin
      a_outputs: assert (same_outputs);
      a_regs: assert (same_regs);
      a_fresh: assert (fresh_ok);
      a_clear: assert (clear_ok);
      a_coded_a: assert (coded_a_ok);
      a_coded_b: assert (coded_b_ok);
      a_core_acc: assert (core_acc_ok);
      a_put: assert (put_ok);
    end
  end

endmodule
