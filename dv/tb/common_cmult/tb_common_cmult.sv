// Complex multiplier against exact NumPy products
module tb_common_cmult #(
    parameter int A_W   = 16,
    parameter int B_W   = 16,
    parameter int OUT_W = 16,
    parameter int SHIFT = 15
);

  localparam int LATENCY = 4;
  localparam int USER_W = 16;
  localparam int WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic                     in_valid = 1'b0;
  logic                     in_conj = 1'b0;
  logic signed [   A_W-1:0] in_a_re = '0;
  logic signed [   A_W-1:0] in_a_im = '0;
  logic signed [   B_W-1:0] in_b_re = '0;
  logic signed [   B_W-1:0] in_b_im = '0;
  logic        [USER_W-1:0] in_user = '0;
  logic                     out_valid;
  logic signed [ OUT_W-1:0] out_re;
  logic signed [ OUT_W-1:0] out_im;
  logic        [USER_W-1:0] out_user;

  dvr_cmult #(
      .A_W   (A_W),
      .B_W   (B_W),
      .OUT_W (OUT_W),
      .SHIFT (SHIFT),
      .USER_W(USER_W)
  ) u_cmult (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_conj  (in_conj),
      .in_a_re  (in_a_re),
      .in_a_im  (in_a_im),
      .in_b_re  (in_b_re),
      .in_b_im  (in_b_im),
      .in_user  (in_user),
      .out_valid(out_valid),
      .out_re   (out_re),
      .out_im   (out_im),
      .out_user (out_user)
  );

  typedef struct {
    longint re;
    longint im;
    int index;
    int cycle;
  } result_t;

  result_t expected[$];
  int cycle = 0;
  int num_vectors = 0;
  int checked = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // Output checker
  always @(negedge clk) begin
    if (rst_n && out_valid) begin
      result_t want;
      if (expected.size() == 0) begin
        $display("TEST FAILED: unexpected output at cycle %0d", cycle);
        $fatal(1);
      end
      want = expected.pop_front();
      if (longint'(out_re) != want.re || longint'(out_im) != want.im ||
          out_user != USER_W'(want.index) || cycle - want.cycle != LATENCY) begin
        $display(
            "TEST FAILED: vector %0d gave (%0d, %0d) tag %0d after %0d cycles, expected (%0d, %0d)",
            want.index, out_re, out_im, out_user, cycle - want.cycle, want.re, want.im);
        $fatal(1);
      end
      checked++;
    end
  end

  initial begin
    string outdir;
    string path;
    int fd;
    int conj;
    longint a_re, a_im, b_re, b_im, e_re, e_im;

    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    path = $sformatf("%s/cmult_%0d_%0d_%0d_%0d.txt", outdir, A_W, B_W, OUT_W, SHIFT);
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s", path);
      $fatal(1);
    end
    void'($urandom(11));

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    while ($fscanf(
        fd, "%d %d %d %d %d %d %d", conj, a_re, a_im, b_re, b_im, e_re, e_im
    ) == 7) begin
      // Random input gaps
      while ($urandom_range(
          3
      ) == 0) begin
        in_valid = 1'b0;
        @(negedge clk);
      end
      in_valid = 1'b1;
      in_conj  = conj[0];
      in_a_re  = A_W'(a_re);
      in_a_im  = A_W'(a_im);
      in_b_re  = B_W'(b_re);
      in_b_im  = B_W'(b_im);
      in_user  = USER_W'(num_vectors);
      expected.push_back('{re: e_re, im: e_im, index: num_vectors, cycle: cycle});
      num_vectors++;
      @(negedge clk);
    end
    in_valid = 1'b0;
    $fclose(fd);

    repeat (LATENCY + 4) @(negedge clk);
    $display("%0d vectors, %0d checked", num_vectors, checked);
    if (num_vectors < 1000 || checked != num_vectors || expected.size() != 0) begin
      $display("TEST FAILED: %0d of %0d results seen", checked, num_vectors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
