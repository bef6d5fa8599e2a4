// Testbench of ilc_synd_core at a chosen width against the bit-serial reference.
module tb_synd_core;
  import ilc_pkg::*;

  import "DPI-C" function void ref_set_byte(input int ch, input int idx, input int val);
  import "DPI-C" function void ref_syndromes(input int ch, input int nbytes);
  import "DPI-C" function int ref_synd(input int ch, input int s);

  localparam int W = 64;
  localparam int WORD_BYTES = W / 8;
  localparam int MAX_WORDS = 160;

  logic                 clk = 1'b0;
  logic                 rst_n = 1'b0;
  logic                 clear;
  logic                 valid;
  logic [W-1:0]         data;
  logic [SYND_BITS-1:0] synd;
  int                   seed = 1;
  int                   codewords = 40;
  int                   errors = 0;
  longint               cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  ilc_synd_core #(
    .W (W)
  ) u_dut (
    .i_clk   (clk),
    .i_rst_n (rst_n),
    .i_clear (clear),
    .i_valid (valid),
    .i_data  (data),
    .o_synd  (synd)
  );

  initial begin
    wait (cycle > 200000);
    $fatal(1, "watchdog");
  end

  initial begin
    byte unsigned bytes [MAX_WORDS*WORD_BYTES];
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("codewords=%d", codewords));
    void'($urandom(seed));
    clear = 1'b0;
    valid = 1'b0;
    data = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int n = 0; n < codewords; n++) begin
      int n_words;
      int lead;
      n_words = int'($urandom_range(MAX_WORDS, 1));
      lead = int'($urandom_range(2));
      foreach (bytes[i]) bytes[i] = 8'($urandom_range(255));
      for (int i = 0; i < n_words * WORD_BYTES; i++) ref_set_byte(0, i, int'(bytes[i]));
      ref_syndromes(0, n_words * WORD_BYTES);

      // Leading zero words must not change the result.
      for (int w = 0; w < n_words + lead; w++) begin
        @(posedge clk);
        while ($urandom_range(3) == 0) begin
          valid <= 1'b0;
          clear <= $urandom_range(1);
          data <= W'({$urandom(), $urandom()});
          @(posedge clk);
        end
        valid <= 1'b1;
        clear <= (w == 0);
        if (w < lead) begin
          data <= '0;
        end else begin
          for (int k = 0; k < WORD_BYTES; k++) data[W-1-8*k-:8] <= bytes[(w-lead)*WORD_BYTES+k];
        end
      end
      @(posedge clk);
      valid <= 1'b0;
      @(posedge clk);
      for (int i = 0; i < NUM_SYND; i++) begin
        if (synd[GF_M*i+:GF_M] != GF_M'(ref_synd(0, i))) begin
          $error("codeword %0d of %0d words: S%0d %h, expected %h", n, n_words, 2 * i + 1,
                 synd[GF_M*i+:GF_M], ref_synd(0, i));
          errors++;
        end
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
