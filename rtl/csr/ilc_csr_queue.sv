// Register file of the eight queues, with the doorbell, enable and mailbox cap rules.
module ilc_csr_queue
  import ilc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // WRITE PORT
    input logic                i_wr,
    input logic [ QUEUE_W-1:0] i_wr_queue,
    input logic [         3:0] i_wr_index,
    input logic [  CSR_DW-1:0] i_wdata,
    input logic [CSR_DW/8-1:0] i_wstrb,

    // READ PORT
    input  logic [QUEUE_W-1:0] i_rd_queue,
    input  logic [        3:0] i_rd_index,
    output logic [ CSR_DW-1:0] o_rd_value,

    // STATUS IN
    input queue_stat_t                  i_qstat    [NUM_QUEUES],
    input logic        [NUM_QUEUES-1:0] i_q_disable,

    // CONFIGURATION OUT
    output queue_cfg_t                  o_qcfg      [NUM_QUEUES],
    output logic       [NUM_QUEUES-1:0] o_q_start,
    output logic       [NUM_QUEUES-1:0] o_q_abort,
    output logic                        o_mbx_reject
);

  localparam int MBX_SUM_W = 6;
  localparam logic [MBX_SUM_W-1:0] MBX_SUM_MAX = 6'd4;
  localparam logic [31:0] SIZE_MIN = 32'd2;
  localparam logic [31:0] SIZE_MAX = 32'd1024;

  // Register index, offset bits [5:2]
  localparam int R_SQ_BASE = 0;
  localparam int R_SQ_SIZE = 1;
  localparam int R_SQ_TAIL = 2;
  localparam int R_SQ_HEAD = 3;
  localparam int R_CQ_BASE = 4;
  localparam int R_CQ_SIZE = 5;
  localparam int R_CQ_HEAD = 6;
  localparam int R_CQ_TAIL = 7;
  localparam int R_Q_CTRL = 8;
  localparam int R_Q_STATE = 9;
  localparam int R_WEIGHT = 10;
  localparam int R_OUT_LIMIT = 11;
  localparam int R_SHARED_CAP = 12;
  localparam int R_SOFT_CAP = 13;
  localparam int R_MBX_CAP = 14;

  queue_cfg_t                  qcfg_r      [NUM_QUEUES];
  queue_cfg_t                  qcfg_nxt    [NUM_QUEUES];
  logic       [NUM_QUEUES-1:0] q_start_r;
  logic       [NUM_QUEUES-1:0] q_start_nxt;
  logic       [NUM_QUEUES-1:0] q_abort_r;
  logic       [NUM_QUEUES-1:0] q_abort_nxt;
  logic                        mbx_reject;

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] m;
    for (int b = 0; b < 4; b++) begin
      m[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return m;
  endfunction

  function automatic logic [RSIZE_W-1:0] clamp_size(logic [31:0] value);
    if (value < SIZE_MIN) return RSIZE_W'(SIZE_MIN);
    if (value > SIZE_MAX) return RSIZE_W'(SIZE_MAX);
    return value[RSIZE_W-1:0];
  endfunction

  // Current value of a queue register as software reads it
  function automatic logic [31:0] queue_value(queue_cfg_t cfg, queue_stat_t stat, int index);
    case (index)
      R_SQ_BASE:    return {cfg.sq_base[31:5], 5'd0};
      R_SQ_SIZE:    return 32'(cfg.sq_size);
      R_SQ_TAIL:    return 32'(cfg.sq_tail);
      R_SQ_HEAD:    return 32'(stat.sq_head);
      R_CQ_BASE:    return {cfg.cq_base[31:5], 5'd0};
      R_CQ_SIZE:    return 32'(cfg.cq_size);
      R_CQ_HEAD:    return 32'(cfg.cq_head);
      R_CQ_TAIL:    return 32'(stat.cq_tail);
      R_Q_CTRL:     return 32'(cfg.enable);
      R_Q_STATE:    return 32'(stat.state);
      R_WEIGHT:     return 32'(cfg.weight);
      R_OUT_LIMIT:  return 32'(cfg.out_limit);
      R_SHARED_CAP: return 32'(cfg.shared_cap);
      R_SOFT_CAP:   return 32'(cfg.soft_cap);
      R_MBX_CAP:    return 32'(cfg.mbx_cap);
      default:      return '0;
    endcase
  endfunction

  // READ PORT
  assign o_rd_value = queue_value(qcfg_r[i_rd_queue], i_qstat[i_rd_queue], int'(i_rd_index));

  // REGISTER UPDATE
  always_comb begin
    logic [MBX_SUM_W-1:0] others;
    logic [31:0] value;
    logic [31:0] old;
    logic [2:0] mbx_value;
    logic base_ok;
    logic start;

    mbx_reject = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      qcfg_nxt[q] = qcfg_r[q];
      q_start_nxt[q] = 1'b0;
      q_abort_nxt[q] = 1'b0;
      start = 1'b0;
      old = queue_value(qcfg_r[q], i_qstat[q], int'(i_wr_index));
      value = merge(old, i_wdata, i_wstrb);
      mbx_value = i_wstrb[0] ? i_wdata[2:0] : qcfg_r[q].mbx_cap;
      base_ok = i_qstat[q].state == QS_DISABLED && !qcfg_r[q].enable;

      others = '0;
      for (int k = 0; k < NUM_QUEUES; k++) begin
        if (k != q) others = others + MBX_SUM_W'(qcfg_r[k].mbx_cap);
      end

      if (i_wr && int'(i_wr_queue) == q) begin
        case (int'(i_wr_index))
          R_SQ_BASE:    if (base_ok) qcfg_nxt[q].sq_base = {value[31:5], 5'd0};
          R_SQ_SIZE:    if (base_ok) qcfg_nxt[q].sq_size = clamp_size(value);
          R_CQ_BASE:    if (base_ok) qcfg_nxt[q].cq_base = {value[31:5], 5'd0};
          R_CQ_SIZE:    if (base_ok) qcfg_nxt[q].cq_size = clamp_size(value);
          R_SQ_TAIL:    if (value < 32'(qcfg_r[q].sq_size)) qcfg_nxt[q].sq_tail = value[RING_W-1:0];
          R_CQ_HEAD:    if (value < 32'(qcfg_r[q].cq_size)) qcfg_nxt[q].cq_head = value[RING_W-1:0];
          R_Q_CTRL: begin
            // A write with ABORT set clears ENABLE whatever its bit 0, so
            // it never restarts a queue whose jobs still finish.
            if (i_wstrb[0]) begin
              start = !qcfg_r[q].enable && i_wdata[0] && !i_wdata[1];
              qcfg_nxt[q].enable = i_wdata[0] && !i_wdata[1];
              q_abort_nxt[q] = i_wdata[1]
                               && (i_qstat[q].state == QS_ACTIVE || i_qstat[q].state == QS_HALTED);
            end
          end
          R_WEIGHT:     qcfg_nxt[q].weight = value[7:0];
          R_OUT_LIMIT:  qcfg_nxt[q].out_limit = value[6:0];
          R_SHARED_CAP: qcfg_nxt[q].shared_cap = value[5:0];
          R_SOFT_CAP:   qcfg_nxt[q].soft_cap = value[2:0];
          R_MBX_CAP: begin
            if (others + MBX_SUM_W'(mbx_value) > MBX_SUM_MAX) mbx_reject = 1'b1;
            else qcfg_nxt[q].mbx_cap = mbx_value;
          end
          default:      ;
        endcase
      end

      // A start clears the doorbells; a disable from the job queue loses to it
      if (start) begin
        q_start_nxt[q] = 1'b1;
        qcfg_nxt[q].sq_tail = '0;
        qcfg_nxt[q].cq_head = '0;
      end else if (i_q_disable[q]) begin
        qcfg_nxt[q].enable = 1'b0;
      end
    end
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_start_r <= '0;
      q_abort_r <= '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        qcfg_r[q] <= '0;
        qcfg_r[q].sq_size <= RSIZE_W'(SIZE_MIN);
        qcfg_r[q].cq_size <= RSIZE_W'(SIZE_MIN);
        qcfg_r[q].weight <= 8'd1;
        qcfg_r[q].out_limit <= 7'd8;
        qcfg_r[q].shared_cap <= 6'd12;
        qcfg_r[q].soft_cap <= 3'd1;
      end
    end else begin
      q_start_r <= q_start_nxt;
      q_abort_r <= q_abort_nxt;
      for (int q = 0; q < NUM_QUEUES; q++) qcfg_r[q] <= qcfg_nxt[q];
    end
  end

  // OUTPUTS
  assign o_qcfg = qcfg_r;
  assign o_q_start = q_start_r;
  assign o_q_abort = q_abort_r;
  assign o_mbx_reject = mbx_reject;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_mbx_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                              (32'(qcfg_r[0].mbx_cap) + 32'(qcfg_r[1].mbx_cap) + 32'(qcfg_r[2].mbx_cap)
                               + 32'(qcfg_r[3].mbx_cap) + 32'(qcfg_r[4].mbx_cap) + 32'(qcfg_r[5].mbx_cap)
                               + 32'(qcfg_r[6].mbx_cap) + 32'(qcfg_r[7].mbx_cap)) <= 32'(MBX_SUM_MAX))
  else $error("ilc_csr_queue: mailbox caps add up past the limit");
  a_start_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(q_start_r | q_abort_r))
  else $error("ilc_csr_queue: start or abort pulsed for two queues at once");
`endif

endmodule
