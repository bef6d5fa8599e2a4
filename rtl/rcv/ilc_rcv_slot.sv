// Slot table of the recovery controller: owner, discard flag and recovery records of every slot.
module ilc_rcv_slot
  import ilc_pkg::*;
  import ilc_rcv_pkg::*;
(
  input  logic                      i_clk,
  input  logic                      i_rst_n,

  // QUEUE AND CHANNEL STATE
  input  logic [NUM_QUEUES-1:0]     i_q_aborting,
  input  logic [NUM_CHAN-1:0]       i_chan_rst,
  input  sect_ctx_t                 i_slot_ctx [NUM_SLOTS],

  // ARRIVALS AND WRITER FREES
  input  logic [NUM_CHAN-1:0]       i_res_valid,
  input  synd_res_t                 i_res [NUM_CHAN],
  input  logic                      i_wr_free_valid,
  input  logic [SLOT_W-1:0]         i_wr_free_slot,

  // MOVES OUT OF THE LISTS
  input  logic [NUM_SLOTS-1:0]      i_to_wait,
  input  logic [NUM_SLOTS-1:0]      i_to_decode,
  input  logic [NUM_SLOTS-1:0]      i_to_chase,
  input  logic [NUM_SLOTS-1:0]      i_to_xor,
  input  logic [NUM_SLOTS-1:0]      i_to_seq,
  input  logic [NUM_SLOTS-1:0]      i_to_writer,

  // LIST STAGE
  input  logic                      i_p3_valid,
  input  logic [SLOT_W-1:0]         i_p3_slot,
  input  rstate_e                   i_p3_state,
  input  logic                      i_p3_end,
  input  logic                      i_p3_step_we,
  input  step_e                     i_p3_step,
  input  logic                      i_p3_row_we,
  input  logic [ROWSEL_W-1:0]       i_p3_row,
  input  logic                      i_p3_soft_set,
  input  logic [SOFT_W-1:0]         i_p3_soft_slot,
  input  logic                      i_p3_release,
  input  logic                      i_p3_rec_we,
  input  logic [7:0]                i_p3_bits,
  input  logic                      i_p3_rec_rcv,
  input  logic                      i_p3_rec_xor,
  input  logic                      i_p3_mbx_we,
  input  logic                      i_p3_mbx,

  // SLOT TABLE
  output rstate_e                   o_state [NUM_SLOTS],
  output logic [NUM_SLOTS-1:0]      o_discard,
  output logic [NUM_SLOTS-1:0]      o_dbl,
  output step_e                     o_step [NUM_SLOTS],
  output logic [ROWSEL_W-1:0]       o_row [NUM_SLOTS],
  output logic [NUM_SLOTS-1:0]      o_soft,
  output logic [SOFT_W-1:0]         o_soft_slot [NUM_SLOTS],
  output logic [NUM_SLOTS-1:0]      o_mbx,
  output logic [7:0]                o_rec_bits [NUM_SLOTS],
  output logic [NUM_SLOTS-1:0]      o_rec_rcv,
  output logic [NUM_SLOTS-1:0]      o_rec_xor
);

  rstate_e              state_r [NUM_SLOTS];
  rstate_e              state_nxt [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] discard_r;
  logic [NUM_SLOTS-1:0] discard_nxt;
  logic [NUM_SLOTS-1:0] dbl_r;
  logic [7:0]           rec_bits_r [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] rec_rcv_r;                      // delivered after more than hard decode
  logic [NUM_SLOTS-1:0] rec_xor_r;                      // delivered by a rebuild
  step_e                step_r [NUM_SLOTS];
  logic [ROWSEL_W-1:0]  row_r [NUM_SLOTS];               // retry row of the last read
  logic [NUM_SLOTS-1:0] soft_r;                         // holds a soft slot
  logic [SOFT_W-1:0]    soft_slot_r [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] mbx_r;                          // holds a mailbox slot, fill not yet handed over

  // SLOT RECORDS
  always_ff @(posedge i_clk) begin
    if (i_p3_step_we) step_r[i_p3_slot] <= i_p3_step;
    if (i_p3_row_we) row_r[i_p3_slot] <= i_p3_row;
    if (i_p3_soft_set) soft_slot_r[i_p3_slot] <= i_p3_soft_slot;
    if (i_p3_rec_we) begin
      rec_bits_r[i_p3_slot] <= i_p3_bits;
      rec_rcv_r[i_p3_slot] <= i_p3_rec_rcv;
      rec_xor_r[i_p3_slot] <= i_p3_rec_xor;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      soft_r <= '0;
    end else if (i_p3_soft_set) begin
      soft_r[i_p3_slot] <= 1'b1;
    end else if (i_p3_release) begin
      soft_r[i_p3_slot] <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mbx_r <= '0;
    end else if (i_p3_mbx_we) begin
      mbx_r[i_p3_slot] <= i_p3_mbx;
    end
  end

  // OWNER AND DISCARD FLAG
  // A grant overrides a cancelled drop of the same head. Only ends and
  // writer frees make a slot free, so the discard flags do not wait for the
  // pops. An arrival reads its own slot's mode rather than the pass decision,
  // which keeps the slot-table mux off the state flops.
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      logic arrive;
      logic freed;
      logic cond;
      arrive = 1'b0;
      state_nxt[s] = state_r[s];
      for (int c = 0; c < NUM_CHAN; c++) begin
        if (i_res_valid[c] && i_res[c].slot == SLOT_W'(s)) begin
          arrive = 1'b1;
          state_nxt[s] = (i_res[c].zero && (i_res[c].rkind == RK_NORMAL)
                          && (i_slot_ctx[s].mode.kind != KIND_SCRUB)) ? RS_WRITER : RS_WAIT;
        end
      end
      if (i_to_wait[s]) state_nxt[s] = RS_WAIT;
      if (i_to_decode[s]) state_nxt[s] = RS_DECODE;
      if (i_to_chase[s]) state_nxt[s] = RS_CHASE;
      if (i_to_xor[s]) state_nxt[s] = RS_XOR;
      if (i_to_seq[s]) state_nxt[s] = RS_SEQ;
      if (i_to_writer[s]) state_nxt[s] = RS_WRITER;
      if (i_p3_valid && i_p3_slot == SLOT_W'(s)) state_nxt[s] = i_p3_state;
      if (i_wr_free_valid && i_wr_free_slot == SLOT_W'(s)) state_nxt[s] = RS_FREE;

      freed = (i_p3_end && i_p3_slot == SLOT_W'(s))
              || (i_wr_free_valid && i_wr_free_slot == SLOT_W'(s));
      cond = i_q_aborting[i_slot_ctx[s].queue] || i_chan_rst[i_slot_ctx[s].chan];
      discard_nxt[s] = (discard_r[s] || ((state_r[s] != RS_FREE || arrive) && cond)) && !freed;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discard_r <= '0;
      for (int s = 0; s < NUM_SLOTS; s++) state_r[s] <= RS_FREE;
    end else begin
      discard_r <= discard_nxt;
      state_r <= state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (i_res_valid[c]) dbl_r[i_res[c].slot] <= i_res[c].meta_dbl;
    end
  end

  assign o_state = state_r;
  assign o_discard = discard_r;
  assign o_dbl = dbl_r;
  assign o_step = step_r;
  assign o_row = row_r;
  assign o_soft = soft_r;
  assign o_soft_slot = soft_slot_r;
  assign o_mbx = mbx_r;
  assign o_rec_bits = rec_bits_r;
  assign o_rec_rcv = rec_rcv_r;
  assign o_rec_xor = rec_xor_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar c = 0; c < NUM_CHAN; c++) begin : g_chk_res
    a_res_normal_free: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_res_valid[c] && i_res[c].rkind == RK_NORMAL) |-> (state_r[i_res[c].slot] == RS_FREE))
      else $error("ilc_rcv_slot: first result for slot %0d that is not free", i_res[c].slot);
    a_res_reread: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_res_valid[c] && i_res[c].rkind != RK_NORMAL)
      |-> (state_r[i_res[c].slot] == RS_SEQ && i_res[c].rkind != RK_SOFT
           && soft_r[i_res[c].slot] == (i_res[c].rkind == RK_CENTRE)))
      else $error("ilc_rcv_slot: re-read result for slot %0d that the sequencer does not hold", i_res[c].slot);
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_chk_slot
    a_discard_busy: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      discard_r[s] |-> (state_r[s] != RS_FREE))
      else $error("ilc_rcv_slot: discard flag on free slot %0d", s);
    a_soft_free: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r[s] == RS_FREE || state_r[s] == RS_WRITER) |-> !soft_r[s])
      else $error("ilc_rcv_slot: slot %0d holds a soft slot after it left recovery", s);
    a_mbx_flag_place: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mbx_r[s] |-> (state_r[s] inside {RS_LIST, RS_WAIT, RS_SEQ}))
      else $error("ilc_rcv_slot: mailbox flag on slot %0d in state %0d", s, state_r[s]);
  end

  a_wr_free_owned: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_free_valid |-> (state_r[i_wr_free_slot] == RS_WRITER))
    else $error("ilc_rcv_slot: writer freed slot %0d that it does not own", i_wr_free_slot);
`endif

endmodule
