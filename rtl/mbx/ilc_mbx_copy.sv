// Copy of a soft slot's read counts into a mailbox slot's reliability map.
module ilc_mbx_copy
  import ilc_pkg::*;
  import ilc_mbx_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input logic [NUM_MBX-1:0] i_soft5,

    // COPY REQUESTS
    input logic              i_fill,
    input logic [ MBX_W-1:0] i_fill_mslot,
    input logic [SOFT_W-1:0] i_fill_soft,

    // SOFT STORE READS
    output logic                           o_cr_valid,
    input  logic                           i_cr_ready,
    output soft_req_t                      o_cr_req,
    input  logic                           i_cr_rvalid,
    input  logic      [SOFT_WORD_BITS-1:0] i_cr_rdata,

    // MAP WRITES
    output logic                o_map_we,
    output logic [  MAP_AW-1:0] o_map_waddr,
    output logic [MAP_BITS-1:0] o_map_wdata,

    // COPY DONE
    output logic             o_done,
    output logic [MBX_W-1:0] o_done_mslot
);

  localparam int LAST_WORD = SOFT_WORDS - 1;

  // PENDING COPIES
  logic [NUM_MBX-1:0] pend_r;
  logic [ SOFT_W-1:0] pend_soft_r [NUM_MBX];
  logic               start;
  logic [  MBX_W-1:0] start_mslot;

  always_comb begin
    start_mslot = '0;
    for (int m = NUM_MBX - 1; m >= 0; m--) begin
      if (pend_r[m]) start_mslot = MBX_W'(m);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= '0;
    end else begin
      for (int m = 0; m < NUM_MBX; m++) begin
        if (i_fill && i_fill_mslot == MBX_W'(m)) pend_r[m] <= 1'b1;
        else if (start && start_mslot == MBX_W'(m)) pend_r[m] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fill) pend_soft_r[i_fill_mslot] <= i_fill_soft;
  end

  // READ ISSUE
  logic                   busy_r;
  logic [      MBX_W-1:0] mslot_r;
  logic [     SOFT_W-1:0] soft_r;
  logic [SOFT_ADDR_W-1:0] word_r;
  logic                   take;
  logic                   take_last;

  assign start = !busy_r && (pend_r != '0);
  assign take = busy_r && i_cr_ready;
  assign take_last = take && (word_r == SOFT_ADDR_W'(LAST_WORD));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else begin
      if (start) busy_r <= 1'b1;
      else if (take_last) busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      mslot_r <= start_mslot;
      soft_r  <= pend_soft_r[start_mslot];
      word_r  <= '0;
    end else if (take) begin
      word_r <= word_r + SOFT_ADDR_W'(1);
    end
  end

  always_comb begin
    o_cr_req = '0;
    o_cr_req.soft_slot = soft_r;
    o_cr_req.word = word_r;
  end

  assign o_cr_valid = busy_r && i_rst_n;

  // READS IN FLIGHT
  logic [            1:0] fly_valid_r;
  logic [      MBX_W-1:0] fly_mslot_r [2];
  logic [SOFT_ADDR_W-1:0] fly_word_r  [2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fly_valid_r <= '0;
    else fly_valid_r <= {fly_valid_r[0], take};
  end

  always_ff @(posedge i_clk) begin
    fly_mslot_r[0] <= mslot_r;
    fly_word_r[0]  <= word_r;
    fly_mslot_r[1] <= fly_mslot_r[0];
    fly_word_r[1]  <= fly_word_r[0];
  end

  // CLASS CONVERSION
  logic                soft5;
  logic [MAP_BITS-1:0] classes;
  logic                wr_valid_r;
  logic                wr_last_r;
  logic [   MBX_W-1:0] wr_mslot_r;
  logic [  MAP_AW-1:0] wr_addr_r;
  logic [MAP_BITS-1:0] wr_data_r;

  assign soft5 = i_soft5[fly_mslot_r[1]];

  always_comb begin
    for (int k = 0; k < MAP_POS; k++) begin
      classes[2*k+:2] = rel_class(i_cr_rdata[3*k+:3], soft5);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wr_valid_r <= 1'b0;
    else wr_valid_r <= fly_valid_r[1];
  end

  always_ff @(posedge i_clk) begin
    wr_last_r  <= (fly_word_r[1] == SOFT_ADDR_W'(LAST_WORD));
    wr_mslot_r <= fly_mslot_r[1];
    wr_addr_r  <= {fly_mslot_r[1], PIDX_W'(fly_word_r[1])};
    wr_data_r  <= classes;
  end

  assign o_map_we = wr_valid_r;
  assign o_map_waddr = wr_addr_r;
  assign o_map_wdata = wr_data_r;
  assign o_done = wr_valid_r && wr_last_r;
  assign o_done_mslot = wr_mslot_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_answer_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cr_rvalid == fly_valid_r[1])
  else $error("ilc_mbx_copy: soft store answer not two cycles after its read");
  a_fill_twice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill |-> !pend_r[i_fill_mslot] && !(busy_r && mslot_r == i_fill_mslot))
  else $error("ilc_mbx_copy: second fill of mailbox slot %0d during its copy", i_fill_mslot);
  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_cr_valid && !i_cr_ready) |=> (o_cr_valid && $stable(
      o_cr_req
  )))
  else $error("ilc_mbx_copy: read request changed before it was taken");
  a_word_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cr_valid |-> (int'(word_r) < SOFT_WORDS))
  else $error("ilc_mbx_copy: soft word %0d out of range", word_r);
`endif

endmodule
