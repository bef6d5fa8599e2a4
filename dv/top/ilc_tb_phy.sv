// Channel PHY model driving the eight dies of one channel.
module ilc_tb_phy #(
  parameter int CHAN = 0
) (
  input  logic        clk,
  input  logic        rst_n,
  input  logic        step_valid,
  output logic        step_ready,
  input  logic [2:0]  step_op,
  input  logic [2:0]  step_ce,
  input  logic [15:0] step_arg,
  output logic [7:0]  rb_n,
  output logic        rd_valid,
  output logic [2:0]  rd_nbytes,
  output logic [31:0] rd_data
);

  import ilc_tb_env_pkg::*;
  import ilc_tb_nand_pkg::*;

  localparam int OP_CMD = 0;
  localparam int OP_ADDR = 1;
  localparam int OP_DIN = 2;
  localparam int OP_WAIT = 3;
  localparam int OP_DOUT = 4;

  int remaining;
  int beat;
  int bytes_left;
  logic [2:0] cur_op;
  logic [2:0] cur_ce;
  logic [15:0] cur_arg;
  phy_stats st;
  bit trace = $test$plusargs("phy_trace");
  bit peak = $test$plusargs("phy_peak");        // every beat 4 bytes, the port's peak
  longint unsigned now;

  function automatic int dout_beats(int nbytes);
    int n;
    int k;
    n = 0;
    k = 0;
    while (nbytes > 0) begin
      nbytes -= peak ? 4 : ((k % 3 == 2) ? 2 : 3);
      k++;
      n++;
    end
    return n;
  endfunction

  function automatic int step_cycles(logic [2:0] op, logic [15:0] arg);
    case (op)
      OP_CMD, OP_ADDR, OP_DIN: return 4;
      OP_WAIT: return arg == 0 ? 1 : int'(arg);
      OP_DOUT: return dout_beats(int'(arg));
      default: return 1;
    endcase
  endfunction

  initial begin
    step_ready = 1'b0;
    rb_n = '1;
    rd_valid = 1'b0;
    rd_nbytes = '0;
    rd_data = '0;
  end

  always @(posedge clk) begin
    st = phys[CHAN];
    now = now + 1;
    st.now = now;
    if (!rst_n) begin
      if (remaining > 0 && cur_op == OP_DOUT) dies[CHAN][cur_ce].close_read();
      remaining = 0;
      step_ready <= 1'b0;
      rd_valid <= 1'b0;
    end else begin
      // TAKE A STEP
      if (step_valid === 1'b1 && step_ready) begin
        if ($isunknown({step_op, step_ce, step_arg}))
          tb_error($sformatf("phy %0d: unknown step fields %b %b %h", CHAN, step_op, step_ce, step_arg));
        if (trace) $display("%0d: phy %0d step op %0d ce %0d arg %04h", now, CHAN, step_op, step_ce,
                            step_arg);
        cur_op = step_op;
        cur_ce = step_ce;
        cur_arg = step_arg;
        st.steps++;
        remaining = step_cycles(step_op, step_arg);
        beat = 0;
        bytes_left = int'(step_arg);
        if (step_op > 3'd4) tb_error($sformatf("phy %0d: step op %0d", CHAN, step_op));
        if (step_op == 3'(OP_DOUT)) begin
          if (step_arg == 0 || step_arg > 16'd1168) begin
            tb_error($sformatf("phy %0d: data-out of %0d bytes", CHAN, step_arg));
            st.overruns++;
          end
          void'(dies[CHAN][step_ce].dout_check(now));
        end
      end else if ($isunknown(step_valid)) begin
        tb_error($sformatf("phy %0d: step valid unknown", CHAN));
      end

      // ONE BUS CYCLE
      if (remaining > 0) begin
        step_ready <= 1'b0;
        if (cur_op == 3'(OP_DOUT)) begin
          int n;
          logic [31:0] word;
          bit done;
          bit over;
          n = peak ? 4 : ((beat % 3 == 2) ? 2 : 3);
          if (n > bytes_left) n = bytes_left;
          word = $urandom;
          for (int k = 0; k < n; k++) begin
            word[8*k +: 8] = dies[CHAN][cur_ce].dout_byte(now, done, over);
            if (over) begin
              if (st.overruns == 0) tb_error($sformatf("phy %0d: data-out past the page end on die %0d", CHAN, cur_ce));
              st.overruns++;
            end
            if (done && dies[CHAN][cur_ce].current.first == 0) st.sector_ends.push_back(now);
          end
          bytes_left -= n;
          beat++;
          rd_valid <= 1'b1;
          rd_nbytes <= 3'(n);
          rd_data <= word;
          if (st.measuring) st.data_cycles++;
        end else begin
          rd_valid <= 1'b0;
          rd_nbytes <= 3'($urandom);
          rd_data <= $urandom;
        end
        if (remaining == 1) begin
          case (cur_op)
            3'(OP_CMD): dies[CHAN][cur_ce].command(cur_arg[7:0], now);
            3'(OP_ADDR): dies[CHAN][cur_ce].address(cur_arg[7:0], now);
            3'(OP_DIN): dies[CHAN][cur_ce].data_in(cur_arg[7:0], now);
            3'(OP_DOUT): dies[CHAN][cur_ce].close_read();
            default: ;
          endcase
        end
        remaining--;
      end else begin
        step_ready <= 1'b1;
        rd_valid <= 1'b0;
      end
    end

    if (st.measuring) st.window_cycles++;
    for (int d = 0; d < 8; d++) rb_n[d] <= !dies[CHAN][d].busy(now);
  end

endmodule
