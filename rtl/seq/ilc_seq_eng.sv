// Microcode engine of one channel sequencer: fetch, decode and the step register.
module ilc_seq_eng
  import ilc_pkg::*;
(
  input  logic                     i_clk,
  input  logic                     i_rst_n,
  input  logic                     i_flush,

  // MICROCODE STORE
  input  logic                     i_ucode_we,
  input  logic [UADDR_W-1:0]       i_ucode_addr,
  input  logic [31:0]              i_ucode_wdata,

  // PROGRAM CONTROL
  input  logic                     i_start,
  input  logic [UADDR_W-1:0]       i_start_pc,
  input  logic [DIE_W-1:0]         i_die,
  input  logic [15:0]              i_col,
  input  logic [ROW_W-1:0]         i_row,
  input  retry_row_t               i_ofs,
  input  logic [SECLEN_W-1:0]      i_len,
  output logic                     o_run,
  output logic                     o_end,
  output logic                     o_susp,
  output logic [UADDR_W-1:0]       o_susp_pc,
  output logic                     o_dout_at,
  output logic                     o_dout_free,
  input  logic                     i_dout_issue,
  input  logic                     i_dout_skip,
  input  logic                     i_dout_once,   // DOUT sends one sector, then moves on
  input  logic                     i_stop,

  // STEP PORT
  output logic                     o_step_valid,
  input  logic                     i_step_ready,
  output phy_step_t                o_step,
  output logic                     o_take,
  output logic [DIES_PER_CHAN-1:0] o_quiet
);

  // FETCH STATE
  logic               run_r;
  logic               ir_valid_r;
  logic [UADDR_W-1:0] pc_r;        // next word to fetch
  logic [31:0]        ram_rdata;
  logic [UCODE_DEPTH-1:0] written_r;
  logic               word_ok_r;
  logic               fresh_r;     // ir comes from the store this cycle
  logic [31:0]        ir_hold_r;
  logic [31:0]        ram_word;
  /* verilator lint_off UNUSEDSIGNAL */
  uinstr_t            ir;
  /* verilator lint_on UNUSEDSIGNAL */

  // STEP REGISTER
  logic               out_valid_r;
  phy_step_t          out_r;
  phy_step_t          step;
  logic               last_open_r;
  logic [DIE_W-1:0]   last_ce_r;

  // DECODE
  logic               active;
  logic               is_step;
  logic               out_free;
  logic               step_load;
  logic               consume;
  logic               finish;
  logic               fetch;
  logic [7:0]         operand;

  ilc_ram_1r1w #(
    .WIDTH (32),
    .DEPTH (UCODE_DEPTH)
  ) u_store (
    .i_clk   (i_clk),
    .i_we    (i_ucode_we),
    .i_waddr (i_ucode_addr),
    .i_wdata (i_ucode_wdata),
    .i_re    (run_r),
    .i_raddr (pc_r),
    .o_rdata (ram_rdata)
  );

  // The store reads as END after reset; words not written since then are
  // masked, because the RAM has no reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
    end else if (i_ucode_we) begin
      written_r[i_ucode_addr] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (run_r) word_ok_r <= written_r[pc_r];
  end

  // INSTRUCTION REGISTER
  // The store reads the word at pc_r in every running cycle, with a registered
  // address and enable, so no decode or scheduling reaches the read mux. A
  // word that is not consumed is kept in ir_hold_r while the store moves on.
  assign ram_word = word_ok_r ? ram_rdata : '0;
  assign ir = fresh_r ? uinstr_t'(ram_word) : uinstr_t'(ir_hold_r);

  always_ff @(posedge i_clk) begin
    ir_hold_r <= ir;
  end

  // DECODE
  assign active = run_r && ir_valid_r && !i_flush;
  assign is_step = ir.op == UOP_CMD || ir.op == UOP_ADDR || ir.op == UOP_DIN || ir.op == UOP_WAIT;
  assign o_take = o_step_valid && i_step_ready;
  assign out_free = !out_valid_r || o_take;
  assign step_load = active && is_step && out_free;
  assign o_susp = active && ir.op == UOP_WAIT_RDY;
  assign o_dout_at = active && ir.op == UOP_DOUT;
  assign o_dout_free = o_dout_at && out_free;
  assign o_end = active && !is_step && ir.op != UOP_WAIT_RDY && ir.op != UOP_DOUT;
  assign o_susp_pc = pc_r;
  assign o_run = run_r;

  assign consume = step_load || (o_dout_at && i_dout_skip)
                   || (o_dout_free && i_dout_issue && i_dout_once);
  assign finish = o_end || o_susp || (o_dout_at && i_stop);
  assign fetch = run_r && !i_flush && !finish && (!ir_valid_r || consume);

  // OPERANDS
  always_comb begin
    case (ir.src)
      USRC_IMM:    operand = ir.imm[7:0];
      USRC_COL_LO: operand = i_col[7:0];
      USRC_COL_HI: operand = i_col[15:8];
      USRC_ROW0:   operand = i_row[7:0];
      USRC_ROW1:   operand = i_row[15:8];
      USRC_ROW2:   operand = i_row[23:16];
      USRC_OFS0:   operand = i_ofs.ofs0;
      USRC_OFS1:   operand = i_ofs.ofs1;
      USRC_OFS2:   operand = i_ofs.ofs2;
      USRC_OFS3:   operand = i_ofs.ofs3;
      default:     operand = '0;
    endcase
  end

  always_comb begin
    step.ce = i_die;
    step.op = STEP_DOUT;
    step.arg = 16'(i_len);
    case (ir.op)
      UOP_CMD: begin
        step.op = STEP_CMD;
        step.arg = {8'd0, operand};
      end
      UOP_ADDR: begin
        step.op = STEP_ADDR;
        step.arg = {8'd0, operand};
      end
      UOP_DIN: begin
        step.op = STEP_DIN;
        step.arg = {8'd0, operand};
      end
      UOP_WAIT: begin
        step.op = STEP_WAIT;
        step.arg = ir.imm;
      end
      UOP_END, UOP_WAIT_RDY, UOP_DOUT: ;
      default: ;
    endcase
  end

  // PROGRAM STATE
  // A start only loads the address, and the first word is fetched in the
  // next cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      run_r <= 1'b0;
      ir_valid_r <= 1'b0;
      pc_r <= '0;
    end else if (i_start) begin
      run_r <= 1'b1;
      ir_valid_r <= 1'b0;
      pc_r <= i_start_pc;
    end else if (finish) begin
      run_r <= 1'b0;
      ir_valid_r <= 1'b0;
    end else if (fetch) begin
      ir_valid_r <= 1'b1;
      pc_r <= pc_r + UADDR_W'(1'b1);
    end else if (consume) begin
      ir_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= 1'b0;
    end else begin
      fresh_r <= fetch;
    end
  end

  // STEP REGISTER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      out_valid_r <= 1'b0;
    end else if (step_load || (o_dout_free && i_dout_issue)) begin
      out_valid_r <= 1'b1;
    end else if (o_take) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (step_load || (o_dout_free && i_dout_issue)) out_r <= step;
  end

  assign o_step_valid = out_valid_r && i_rst_n && !i_flush;
  assign o_step = out_r;

  // STEP COMPLETION
  // Ready high means every step taken before this cycle is done on the bus,
  // and the die has dropped R/B# by then if the step started an operation.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      last_open_r <= 1'b0;
      last_ce_r <= '0;
    end else if (i_step_ready) begin
      last_open_r <= o_take;
      if (o_take) last_ce_r <= out_r.ce;
    end
  end

  always_comb begin
    for (int d = 0; d < DIES_PER_CHAN; d++) begin
      o_quiet[d] = !(out_valid_r && int'(out_r.ce) == d) && !(last_open_r && int'(last_ce_r) == d);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_step_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                                  o_step_valid && !i_step_ready |=> o_step_valid && $stable(o_step))
    else $error("ilc_seq_eng: step changed before it was taken");
  a_start_idle: assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !run_r)
    else $error("ilc_seq_eng: start while a program runs");
  a_issue_at_dout: assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                    i_dout_issue |-> o_dout_free)
    else $error("ilc_seq_eng: data-out issued without a free step register");
  a_one_dout_action: assert property (@(posedge i_clk) disable iff (!i_rst_n)
                                      $onehot0({i_dout_issue, i_dout_skip, i_stop}))
    else $error("ilc_seq_eng: conflicting data-out actions");
`endif

endmodule
