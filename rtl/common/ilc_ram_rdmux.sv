// Combinational word read of a flop RAM array, defined at every address.
module ilc_ram_rdmux #(
  parameter int WIDTH = 128,
  parameter int DEPTH = 256,
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic [WIDTH-1:0]  i_mem [DEPTH],
  input  logic [ADDR_W-1:0] i_addr,
  output logic [WIDTH-1:0]  o_rdata
);

  if (DEPTH == 1 << ADDR_W) begin : g_full
    assign o_rdata = i_mem[i_addr];
  end else begin : g_rows
    // Rows hold the largest power of two of words that divides DEPTH. The
    // address picks a word in every row and then a row, and the rows past
    // DEPTH read as zero, so every address reads a defined word without a
    // compare. A zero-padded copy of the whole array would give the same
    // mux but slow the simulators, which copy every word each cycle.
    localparam int ROW_WORDS = DEPTH & -DEPTH;
    localparam int ROW_W     = $clog2(ROW_WORDS);
    localparam int ROWS      = DEPTH / ROW_WORDS;
    localparam int ROW_SEL_W = ADDR_W - ROW_W;

    logic [WIDTH-1:0] row_word [1 << ROW_SEL_W];

    for (genvar r = 0; r < 1 << ROW_SEL_W; r++) begin : g_row
      if (r >= ROWS) begin : g_spare
        assign row_word[r] = '0;
      end else if (ROW_W == 0) begin : g_one
        assign row_word[r] = i_mem[r];
      end else begin : g_used
        assign row_word[r] = i_mem[{ROW_SEL_W'(r), i_addr[ROW_W-1:0]}];
      end
    end

    assign o_rdata = row_word[i_addr[ADDR_W-1-:ROW_SEL_W]];
  end

endmodule
