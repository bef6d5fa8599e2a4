// Soft store: two single-port RAMs per soft slot, a port per soft lane and one for Chase.
module ilc_buf_soft
  import ilc_pkg::*;
(
  input  logic                      i_clk,
  input  logic                      i_rst_n,
  input  logic [NUM_CHAN-1:0]       i_sp_valid,
  output logic [NUM_CHAN-1:0]       o_sp_ready,
  input  soft_req_t                 i_sp_req [NUM_CHAN],
  output logic [NUM_CHAN-1:0]       o_sp_rvalid,
  output logic [SOFT_WORD_BITS-1:0] o_sp_rdata [NUM_CHAN],
  input  logic                      i_cr_valid,
  output logic                      o_cr_ready,
  input  soft_req_t                 i_cr_req,
  output logic                      o_cr_rvalid,
  output logic [SOFT_WORD_BITS-1:0] o_cr_rdata
);

  localparam int NUM_PORTS = NUM_CHAN + 1;  // lanes, then Chase
  localparam int PORT_CR = NUM_CHAN;
  localparam int HALVES = 2;
  localparam int HALF_DEPTH = 64;
  localparam int HALF_W = $clog2(HALF_DEPTH);
  localparam int NUM_RAMS = NUM_SOFT_SLOTS * HALVES;
  localparam int RAM_W = $clog2(NUM_RAMS);

  // Words 0 to 63 of a soft slot are in its low RAM, the rest in its high RAM.
  function automatic logic [RAM_W-1:0] ram_of(logic [SOFT_W-1:0] soft_slot,
                                              logic [SOFT_ADDR_W-1:0] word);
    return {soft_slot, word[HALF_W]};
  endfunction

  // PORTS
  // Lanes never wait. Chase waits while a lane uses its soft slot.
  logic [NUM_PORTS-1:0]  port_valid;
  soft_req_t             port_req [NUM_PORTS];
  logic [NUM_PORTS-1:0]  port_take;
  logic                  cr_clash;

  always_comb begin
    for (int c = 0; c < NUM_CHAN; c++) begin
      port_valid[c] = i_sp_valid[c];
      port_req[c] = i_sp_req[c];
    end
    port_valid[PORT_CR] = i_cr_valid;
    port_req[PORT_CR] = i_cr_req;
  end

  always_comb begin
    cr_clash = 1'b0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (i_sp_valid[c] && i_sp_req[c].soft_slot == i_cr_req.soft_slot) cr_clash = 1'b1;
    end
  end

  assign o_sp_ready = {NUM_CHAN{1'b1}};
  assign o_cr_ready = !cr_clash;
  assign port_take = port_valid & {o_cr_ready, o_sp_ready};

  // REQUEST REGISTERS
  // Every taken request is registered at its port and steered to its RAM in
  // the next cycle. At most one port names a RAM in that cycle.
  logic [NUM_PORTS-1:0]  req_valid_r;
  soft_req_t             req_r [NUM_PORTS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= '0;
    end else begin
      req_valid_r <= port_take;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_take[p]) req_r[p] <= port_req[p];
    end
  end

  // RAMS
  logic [NUM_RAMS-1:0][NUM_PORTS-1:0] ram_sel;
  logic [SOFT_WORD_BITS-1:0]          ram_rdata [NUM_RAMS];

  for (genvar r = 0; r < NUM_RAMS; r++) begin : g_ram
    logic                      en;
    logic                      we;
    logic [HALF_W-1:0]         addr;
    logic [SOFT_WORD_BITS-1:0] wdata;

    always_comb begin
      en = 1'b0;
      we = 1'b0;
      addr = '0;
      wdata = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        ram_sel[r][p] = req_valid_r[p] && ram_of(req_r[p].soft_slot, req_r[p].word) == RAM_W'(r);
        if (ram_sel[r][p]) begin
          en = 1'b1;
          we = we | req_r[p].we;
          addr = addr | req_r[p].word[HALF_W-1:0];
          wdata = wdata | req_r[p].wdata;
        end
      end
    end

    ilc_ram_1p #(
      .WIDTH (SOFT_WORD_BITS),
      .DEPTH (HALF_DEPTH)
    ) u_ram (
      .i_clk   (i_clk),
      .i_en    (en),
      .i_we    (we),
      .i_addr  (addr),
      .i_wdata (wdata),
      .o_rdata (ram_rdata[r])
    );
  end

  // READ RETURN
  logic [NUM_PORTS-1:0]             rd_b_r;
  logic [NUM_PORTS-1:0][RAM_W-1:0]  rd_ram_b_r;
  logic [SOFT_WORD_BITS-1:0]        port_rdata [NUM_PORTS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_b_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) rd_b_r[p] <= req_valid_r[p] && !req_r[p].we;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (req_valid_r[p]) rd_ram_b_r[p] <= ram_of(req_r[p].soft_slot, req_r[p].word);
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) port_rdata[p] = ram_rdata[rd_ram_b_r[p]];
  end

  always_comb begin
    for (int c = 0; c < NUM_CHAN; c++) begin
      o_sp_rvalid[c] = rd_b_r[c];
      o_sp_rdata[c] = port_rdata[c];
    end
  end

  assign o_cr_rvalid = rd_b_r[PORT_CR];
  assign o_cr_rdata = port_rdata[PORT_CR];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    if (HALVES * HALF_DEPTH < SOFT_WORDS) begin
      $fatal(1, "ilc_buf_soft: two RAMs do not hold a soft slot");
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_checks
    a_word_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      port_valid[p] |-> (int'(port_req[p].word) < SOFT_WORDS))
      else $error("ilc_buf_soft: port %0d word %0d outside the soft slot", p, port_req[p].word);
    a_read_latency: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (port_take[p] && !port_req[p].we) |-> ##2 rd_b_r[p])
      else $error("ilc_buf_soft: port %0d read not answered two cycles after acceptance", p);
    for (genvar o = 0; o < p; o++) begin : g_pair
      if (p < PORT_CR) begin : g_lanes
        a_lane_slots: assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (port_valid[p] && port_valid[o]) |-> (port_req[p].soft_slot != port_req[o].soft_slot))
          else $error("ilc_buf_soft: lanes %0d and %0d address one soft slot", o, p);
      end
    end
  end

  for (genvar r = 0; r < NUM_RAMS; r++) begin : g_ram_checks
    a_one_port: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0(ram_sel[r]))
      else $error("ilc_buf_soft: two ports at soft RAM %0d", r);
  end

  a_cr_read_only: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cr_valid |-> !i_cr_req.we)
    else $error("ilc_buf_soft: write on the Chase port");
`endif

endmodule
