// Berlekamp-Massey engine against a textbook reference, every t, back-to-back starts.
module tb_bm;
  import ilc_pkg::*;

  import "DPI-C" function void ref_clear();
  import "DPI-C" function int ref_add_error(input int pos);
  import "DPI-C" function void ref_set_odd(input int i, input int value);
  import "DPI-C" function int ref_odd(input int i);
  import "DPI-C" function int ref_bm(input int t);
  import "DPI-C" function int ref_coef(input int j);
  import "DPI-C" function void ref_set_hw(input int j, input int value);
  import "DPI-C" function int ref_hw_eval(input int pos);
  import "DPI-C" function int ref_mul(input int a, input int b);

  localparam int NCOEF = T_MAX + 1;
  localparam int WATCHDOG = 2_000_000;

  logic                   clk;
  logic                   rst_n;
  logic                   start;
  tsel_e                  tsel;
  logic [SYND_BITS-1:0]   synd;
  logic                   idle;
  logic                   done;
  logic                   fail;
  logic [LAMBDA_BITS-1:0] lambda;
  logic [6:0]             degree;

  ilc_bm u_dut (
    .i_clk    (clk),
    .i_rst_n  (rst_n),
    .i_start  (start),
    .i_tsel   (tsel),
    .i_synd   (synd),
    .o_idle   (idle),
    .o_done   (done),
    .o_fail   (fail),
    .o_lambda (lambda),
    .o_degree (degree)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned seed;
  int          trials;
  int          errors;

  function automatic void fail_msg(string msg);
    errors++;
    $error("%s", msg);
  endfunction
  int          cycles;

  // Job in flight
  int          job_t;
  int          job_nerr;
  int          job_len;
  int          job_pos [$];
  int          job_coef [NCOEF];
  bit          job_random;
  bit          busy;
  int          checked;
  int          roots_checked;

  // TESTS
  typedef struct {
    tsel_e tsel;
    int    nerr;
    bit    random_synd;
  } job_t_s;
  job_t_s jobs [$];

  function automatic int code_len(tsel_e ts, bit sect_1k);
    return (sect_1k ? 8192 : 4096) + 14 * t_of(ts);
  endfunction

  // Loads the reference with the next job and returns its syndromes.
  task automatic prepare(input job_t_s job, output logic [SYND_BITS-1:0] s);
    int n;
    int t;
    t = t_of(job.tsel);
    ref_clear();
    job_pos.delete();
    if (job.random_synd) begin
      for (int i = 0; i < NUM_SYND; i++) ref_set_odd(i, int'($urandom() & 32'h3fff));
    end else begin
      n = code_len(job.tsel, 1'($urandom()));
      while (job_pos.size() < job.nerr) begin
        int p;
        p = int'($urandom() % n);
        if (ref_add_error(p) != 0) job_pos.push_back(p);
      end
    end
    for (int i = 0; i < NUM_SYND; i++) s[i*GF_M+:GF_M] = GF_M'(ref_odd(i));
    job_t = t;
    job_nerr = job.nerr;
    job_random = job.random_synd;
    job_len = ref_bm(t);
    for (int j = 0; j < NCOEF; j++) job_coef[j] = ref_coef(j);
  endtask

  task automatic check_result();
    int l0;
    bit exp_fail;
    exp_fail = job_len > job_t;
    if (fail !== exp_fail) begin
      fail_msg($sformatf("t=%0d nerr=%0d: fail=%0b, reference L=%0d", job_t, job_nerr, fail, job_len));
      return;
    end
    if (job_len <= T_MAX && degree !== 7'(job_len)) begin
      fail_msg($sformatf("t=%0d nerr=%0d: degree %0d, reference L=%0d", job_t, job_nerr, degree, job_len));
    end
    if (exp_fail) return;
    l0 = int'(lambda[GF_M-1:0]);
    if (l0 == 0) fail_msg($sformatf("t=%0d nerr=%0d: Lambda_0 is zero", job_t, job_nerr));
    for (int j = 0; j < NCOEF; j++) begin
      int hwc;
      hwc = int'(lambda[j*GF_M+:GF_M]);
      if (hwc != ref_mul(l0, job_coef[j])) begin
        fail_msg($sformatf("t=%0d nerr=%0d: Lambda_%0d = %04h, expected %04h x %04h", job_t, job_nerr, j, hwc, l0,
               job_coef[j]));
        break;
      end
    end
    if (!job_random && job_nerr <= job_t) begin
      if (int'(degree) != job_nerr) fail_msg($sformatf("t=%0d nerr=%0d: degree %0d", job_t, job_nerr, degree));
      for (int j = 0; j < NCOEF; j++) ref_set_hw(j, int'(lambda[j*GF_M+:GF_M]));
      foreach (job_pos[k]) begin
        if (ref_hw_eval(job_pos[k]) != 0) fail_msg($sformatf("t=%0d nerr=%0d: position %0d is not a root", job_t, job_nerr, job_pos[k]));
      end
      roots_checked++;
    end
    checked++;
  endtask

  initial begin
    static tsel_e all_tsel [6] = '{TSEL_8, TSEL_16, TSEL_24, TSEL_40, TSEL_60, TSEL_72};
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("trials=%d", trials)) trials = 1;
    void'($urandom(seed));
    foreach (all_tsel[k]) begin
      for (int e = 0; e <= t_of(all_tsel[k]) + 3; e++) begin
        for (int r = 0; r < trials; r++) jobs.push_back('{all_tsel[k], e, 1'b0});
      end
      for (int r = 0; r < 4 * trials; r++) jobs.push_back('{all_tsel[k], 0, 1'b1});
    end
    jobs.shuffle();

    rst_n = 1'b0;
    start = 1'b0;
    tsel = TSEL_8;
    synd = '0;
    busy = 1'b0;
    checked = 0;
    errors = 0;
    roots_checked = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    while (jobs.size() > 0 || busy) begin
      @(negedge clk);
      start = 1'b0;
      if (done) begin
        if (!busy) fail_msg($sformatf("done without a job"));
        check_result();
        busy = 1'b0;
      end
      // Starts land in the done cycle most of the time, else after a short gap.
      if (!busy && idle && jobs.size() > 0 && ($urandom() % 4 != 0 || done)) begin
        job_t_s j;
        j = jobs.pop_front();
        prepare(j, synd);
        tsel = j.tsel;
        start = 1'b1;
        busy = 1'b1;
      end
    end
    repeat (4) @(negedge clk);
    $display("jobs checked %0d, root checks %0d, cycles %0d", checked, roots_checked, cycles);
    if (errors == 0 && checked > 0) $display("TEST PASSED");
    $finish;
  end

  // WATCHDOG
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG);
  end
  initial cycles = 0;

endmodule
