// Soft reads of four lanes counted into the soft store, with the least reliable positions per slot.
module ilc_soft
  import ilc_pkg::*;
  import ilc_soft_pkg::*;
(
  input  logic                      i_clk,
  input  logic                      i_rst_n,
  input  logic [NUM_CHAN-1:0]       i_chan_rst,
  input  stream_t                   i_strm [NUM_CHAN],
  input  sect_ctx_t                 i_strm_ctx [NUM_CHAN],
  input  soft_tag_t                 i_strm_soft [NUM_CHAN],
  output logic [NUM_CHAN-1:0]       o_sp_valid,
  input  logic [NUM_CHAN-1:0]       i_sp_ready,
  output soft_req_t                 o_sp_req [NUM_CHAN],
  input  logic [NUM_CHAN-1:0]       i_sp_rvalid,
  input  logic [SOFT_WORD_BITS-1:0] i_sp_rdata [NUM_CHAN],
  output lrb_t                      o_lrb [NUM_SOFT_SLOTS]
);

  // LANES
  // A lane in channel reset is held in reset, and its outputs are masked in
  // the cycle the reset is first seen.
  logic [NUM_CHAN-1:0]  lane_rst_n;
  logic [NUM_CHAN-1:0]  lane_sp_valid;
  logic [NUM_CHAN-1:0]  lane_clear;
  logic [SOFT_W-1:0]    lane_clear_slot [NUM_CHAN];
  logic [NUM_CHAN-1:0]  lane_done;
  lrb_wr_t              lane_lrb [NUM_CHAN];
  logic [NUM_CHAN-1:0]  lane_busy;
  logic [SOFT_W-1:0]    lane_busy_slot [NUM_CHAN];

  for (genvar c = 0; c < NUM_CHAN; c++) begin : g_lane
    assign lane_rst_n[c] = i_rst_n && !i_chan_rst[c];

    ilc_soft_lane u_lane (
      .i_clk         (i_clk),
      .i_rst_n       (lane_rst_n[c]),
      .i_strm        (i_strm[c]),
      .i_strm_ctx    (i_strm_ctx[c]),
      .i_strm_soft   (i_strm_soft[c]),
      .o_sp_valid    (lane_sp_valid[c]),
      .o_sp_req      (o_sp_req[c]),
      .i_sp_rvalid   (i_sp_rvalid[c]),
      .i_sp_rdata    (i_sp_rdata[c]),
      .o_clear_valid (lane_clear[c]),
      .o_clear_slot  (lane_clear_slot[c]),
      .o_lrb_valid   (lane_done[c]),
      .o_lrb         (lane_lrb[c]),
      .o_busy        (lane_busy[c]),
      .o_busy_slot   (lane_busy_slot[c])
    );
  end

  assign o_sp_valid = lane_sp_valid & lane_rst_n;

  // LEAST RELIABLE POSITIONS
  logic [NUM_SOFT_SLOTS-1:0]             slot_clear;
  logic [NUM_SOFT_SLOTS-1:0]             slot_write;
  lrb_wr_t                               slot_wdata [NUM_SOFT_SLOTS];
  logic [NUM_SOFT_SLOTS-1:0]             lrb_valid_r;
  logic [L_MAX-1:0][POS_W-1:0]           lrb_pos_r [NUM_SOFT_SLOTS];
  logic [L_MAX-1:0][REL_W-1:0]           lrb_rel_r [NUM_SOFT_SLOTS];

  always_comb begin
    for (int s = 0; s < NUM_SOFT_SLOTS; s++) begin
      slot_clear[s] = 1'b0;
      slot_write[s] = 1'b0;
      slot_wdata[s] = '0;
      for (int c = 0; c < NUM_CHAN; c++) begin
        if (lane_rst_n[c] && lane_clear[c] && lane_clear_slot[c] == SOFT_W'(s)) begin
          slot_clear[s] = 1'b1;
        end
        if (lane_rst_n[c] && lane_done[c] && lane_lrb[c].soft_slot == SOFT_W'(s)) begin
          slot_write[s] = 1'b1;
          slot_wdata[s] = slot_wdata[s] | lane_lrb[c];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lrb_valid_r <= '0;
    end else begin
      for (int s = 0; s < NUM_SOFT_SLOTS; s++) begin
        if (slot_clear[s]) begin
          lrb_valid_r[s] <= 1'b0;
        end else if (slot_write[s]) begin
          lrb_valid_r[s] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_SOFT_SLOTS; s++) begin
      if (slot_write[s]) begin
        lrb_pos_r[s] <= slot_wdata[s].pos;
        lrb_rel_r[s] <= slot_wdata[s].rel;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SOFT_SLOTS; s++) begin
      o_lrb[s].valid = lrb_valid_r[s];
      o_lrb[s].pos = lrb_pos_r[s];
      o_lrb[s].rel = lrb_rel_r[s];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar c = 0; c < NUM_CHAN; c++) begin : g_lane_checks
    a_sp_ready: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sp_valid[c] |-> i_sp_ready[c])
      else $error("ilc_soft: lane %0d requests while its soft store port is not ready", c);
    for (genvar d = 0; d < c; d++) begin : g_pair
      a_one_lane_per_slot: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (lane_rst_n[c] && lane_rst_n[d] && lane_busy[c] && lane_busy[d])
        |-> (lane_busy_slot[c] != lane_busy_slot[d]))
        else $error("ilc_soft: lanes %0d and %0d work on soft slot %0d at once", d, c,
                    lane_busy_slot[c]);
    end
  end

  for (genvar s = 0; s < NUM_SOFT_SLOTS; s++) begin : g_slot_checks
    a_one_writer: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(slot_clear[s] && slot_write[s]))
      else $error("ilc_soft: soft slot %0d starts a set while another one ends", s);
  end
`endif

endmodule
