// Prep pivot scaler against the exact rounded and saturated q, with its sum and difference
module tb_mimo_scale
  import dvr_pkg::*;
  import dvr_mimo_prep_pkg::*;
  import dvr_tb_pkg::*;
#(
    parameter int NUM_ROWS = 4
);

  localparam int FILE_ROWS = 8;
  localparam int USER_W = 16;
  localparam int LATENCY = 2;
  localparam int WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic in_valid = 1'b0;
  logic [MANT_W-1:0] in_mant = '0;
  logic signed [EXPO_W-1:0] in_exp = '0;
  entry_t [NUM_ROWS-1:0] in_column = '0;
  logic [USER_W-1:0] in_user = '0;

  logic out_valid;
  chan_t [NUM_ROWS-1:0] out_q;
  logic signed [NUM_ROWS-1:0][CH_W:0] out_sum;
  logic signed [NUM_ROWS-1:0][CH_W:0] out_diff;
  logic [USER_W-1:0] out_user;

  dvr_mimo_prep_scale #(
      .NUM_ROWS(NUM_ROWS),
      .USER_W  (USER_W)
  ) u_scale (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_mant  (in_mant),
      .in_exp   (in_exp),
      .in_column(in_column),
      .in_user  (in_user),
      .out_valid(out_valid),
      .out_q    (out_q),
      .out_sum  (out_sum),
      .out_diff (out_diff),
      .out_user (out_user)
  );

  typedef struct {
    chan_t [NUM_ROWS-1:0] q;
    int index;
    int cycle;
  } result_t;

  result_t expected[$];
  int cycle = 0;
  int num_inputs = 0;
  int checked = 0;

  dvr_watchdog #(.DEFAULT_CYCLES(WATCHDOG)) u_watchdog (.clk(clk));

  always @(posedge clk) cycle <= cycle + 1;

  // Output checker
  always @(negedge clk) begin
    if (rst_n && out_valid) begin
      result_t want;
      if (expected.size() == 0) test_fail($sformatf("unexpected output at cycle %0d", cycle));
      want = expected.pop_front();
      if (out_user != USER_W'(want.index) || cycle - want.cycle != LATENCY) begin
        test_fail($sformatf("input %0d came out as %0d after %0d cycles", want.index, out_user,
                            cycle - want.cycle));
      end
      for (int k = 0; k < NUM_ROWS; k++) begin
        int sum;
        int diff;
        sum  = int'(want.q[k].re) + int'(want.q[k].im);
        diff = int'(want.q[k].re) - int'(want.q[k].im);
        // An element of a packed array is unsigned, so the sum and difference are cast back
        if (out_q[k] != want.q[k] || int'($signed(out_sum[k])) != sum ||
            int'($signed(out_diff[k])) != diff) begin
          test_fail($sformatf(
              "input %0d row %0d gave q %0d %0d, sum %0d, diff %0d, expected %0d %0d, %0d, %0d",
              want.index, k, int'(out_q[k].re), int'(out_q[k].im), int'($signed(out_sum[k])),
              int'($signed(out_diff[k])), int'(want.q[k].re), int'(want.q[k].im), sum, diff));
        end
      end
      checked++;
    end
  end

  initial begin
    string path;
    int fd;
    int mant;
    int exponent;
    int re;
    int im;
    int q_re;
    int q_im;
    result_t want;

    path = {outdir(), "/scale.txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) test_fail($sformatf("cannot open %s", path));
    void'($urandom(23));

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // The scaler takes a column at most every other cycle
    while ($fscanf(fd, "%d %d", mant, exponent) == 2) begin
      for (int k = 0; k < FILE_ROWS; k++) begin
        if ($fscanf(fd, "%d %d %d %d", re, im, q_re, q_im) != 4) begin
          test_fail($sformatf("short line for input %0d", num_inputs));
        end
        if (k < NUM_ROWS) begin
          in_column[k].re = ENTRY_W'(re);
          in_column[k].im = ENTRY_W'(im);
          want.q[k].re = CH_W'(q_re);
          want.q[k].im = CH_W'(q_im);
        end
      end
      in_valid = 1'b1;
      in_mant = MANT_W'(mant);
      in_exp = EXPO_W'(exponent);
      in_user = USER_W'(num_inputs);
      want.index = num_inputs;
      want.cycle = cycle;
      expected.push_back(want);
      num_inputs++;
      @(negedge clk);
      in_valid = 1'b0;
      in_mant = MANT_W'($urandom);
      in_exp = EXPO_W'($urandom);
      for (int k = 0; k < NUM_ROWS; k++) in_column[k] = {$urandom, $urandom};
      @(negedge clk);
      while ($urandom_range(3) == 0) @(negedge clk);
    end
    $fclose(fd);

    repeat (LATENCY + 4) @(negedge clk);
    $display("%0d columns checked", checked);
    if (num_inputs < 1000 || checked != num_inputs) begin
      test_fail($sformatf("%0d of %0d results seen", checked, num_inputs));
    end
    test_pass();
  end

endmodule
