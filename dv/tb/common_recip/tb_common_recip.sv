// Reciprocal and reciprocal square root against NumPy within an ulp bound
module tb_common_recip #(
    parameter int IN_W    = 16,
    parameter int IN_FRAC = 0,
    parameter int MANT_W  = 16
);

  localparam int EXPONENT_W = 8;
  localparam int USER_W = 20;
  localparam int RECIP_LATENCY = 7;
  localparam int RSQRT_LATENCY = 9;
  localparam int WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic in_valid = 1'b0;
  logic [IN_W-1:0] in_data = '0;
  logic [USER_W-1:0] in_user = '0;

  logic recip_valid;
  logic [MANT_W-1:0] recip_mant;
  logic signed [EXPONENT_W-1:0] recip_exp;
  logic recip_zero;
  logic [USER_W-1:0] recip_user;

  logic rsqrt_valid;
  logic [MANT_W-1:0] rsqrt_mant;
  logic signed [EXPONENT_W-1:0] rsqrt_exp;
  logic rsqrt_zero;
  logic [USER_W-1:0] rsqrt_user;

  dvr_recip #(
      .IN_W      (IN_W),
      .IN_FRAC   (IN_FRAC),
      .MANT_W    (MANT_W),
      .EXPONENT_W(EXPONENT_W),
      .USER_W    (USER_W)
  ) u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (in_data),
      .in_user  (in_user),
      .out_valid(recip_valid),
      .out_mant (recip_mant),
      .out_exp  (recip_exp),
      .out_zero (recip_zero),
      .out_user (recip_user)
  );

  dvr_rsqrt #(
      .IN_W      (IN_W),
      .IN_FRAC   (IN_FRAC),
      .MANT_W    (MANT_W),
      .EXPONENT_W(EXPONENT_W),
      .USER_W    (USER_W)
  ) u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (in_data),
      .in_user  (in_user),
      .out_valid(rsqrt_valid),
      .out_mant (rsqrt_mant),
      .out_exp  (rsqrt_exp),
      .out_zero (rsqrt_zero),
      .out_user (rsqrt_user)
  );

  typedef struct {
    bit  zero;
    real mant;
    int  exponent;
    int  index;
    int  cycle;
  } result_t;

  result_t recip_expected[$];
  result_t rsqrt_expected[$];
  real ulp_tol;
  real worst_recip = 0.0;
  real worst_rsqrt = 0.0;
  int cycle = 0;
  int num_inputs = 0;
  int recip_checked = 0;
  int rsqrt_checked = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // Error in units of the last place of the exact mantissa
  function automatic real ulp_error(logic [MANT_W-1:0] mant, int exponent, real want_mant,
                                    int want_exp);
    real got;
    got = real'(mant) / (2.0 ** (MANT_W - 1)) * (2.0 ** (exponent - want_exp));
    got = got - want_mant;
    if (got < 0.0) got = -got;
    return got * (2.0 ** (MANT_W - 1));
  endfunction

  task automatic check(string name, result_t want, logic zero, logic [MANT_W-1:0] mant,
                       logic signed [EXPONENT_W-1:0] exponent, logic [USER_W-1:0] user, int latency,
                       ref real worst);
    real err = 0.0;
    if (!want.zero) begin
      err = ulp_error(mant, int'(exponent), want.mant, want.exponent);
      if (err > worst) worst = err;
    end
    if (zero != want.zero || err > ulp_tol || user != USER_W'(want.index) ||
        cycle - want.cycle != latency) begin
      $display(
          "TEST FAILED: %s input %0d gave %0d * 2^%0d (zero %0d) after %0d cycles, expected %f * 2^%0d, error %f ulp",
          name, want.index, mant, exponent, zero, cycle - want.cycle, want.mant, want.exponent,
          err);
      $fatal(1);
    end
  endtask

  // Output checkers
  always @(negedge clk) begin
    if (rst_n && recip_valid) begin
      if (recip_expected.size() == 0) begin
        $display("TEST FAILED: unexpected reciprocal at cycle %0d", cycle);
        $fatal(1);
      end
      check("recip", recip_expected.pop_front(), recip_zero, recip_mant, recip_exp, recip_user,
            RECIP_LATENCY, worst_recip);
      recip_checked++;
    end
    if (rst_n && rsqrt_valid) begin
      if (rsqrt_expected.size() == 0) begin
        $display("TEST FAILED: unexpected rsqrt at cycle %0d", cycle);
        $fatal(1);
      end
      check("rsqrt", rsqrt_expected.pop_front(), rsqrt_zero, rsqrt_mant, rsqrt_exp, rsqrt_user,
            RSQRT_LATENCY, worst_rsqrt);
      rsqrt_checked++;
    end
  end

  initial begin
    string outdir;
    string path;
    int fd;
    longint x;
    real r_mant, s_mant;
    int r_exp, s_exp;

    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    fd = $fopen({outdir, "/recip_tol.txt"}, "r");
    if (fd == 0 || $fscanf(fd, "%f", ulp_tol) != 1) begin
      $display("TEST FAILED: cannot read the tolerance file");
      $fatal(1);
    end
    $fclose(fd);
    path = $sformatf("%s/recip_%0d_%0d_%0d.txt", outdir, IN_W, IN_FRAC, MANT_W);
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s", path);
      $fatal(1);
    end
    void'($urandom(17));

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    while ($fscanf(
        fd, "%d %f %d %f %d", x, r_mant, r_exp, s_mant, s_exp
    ) == 5) begin
      while ($urandom_range(
          7
      ) == 0) begin
        in_valid = 1'b0;
        @(negedge clk);
      end
      in_valid = 1'b1;
      in_data  = IN_W'(x);
      in_user  = USER_W'(num_inputs);
      recip_expected.push_back('{zero: x == 0, mant: r_mant, exponent: r_exp, index: num_inputs,
                               cycle: cycle});
      rsqrt_expected.push_back('{zero: x == 0, mant: s_mant, exponent: s_exp, index: num_inputs,
                               cycle: cycle});
      num_inputs++;
      @(negedge clk);
    end
    in_valid = 1'b0;
    $fclose(fd);

    repeat (RSQRT_LATENCY + 4) @(negedge clk);
    $display("%0d inputs, worst error %f ulp for 1/x and %f ulp for 1/sqrt(x)", num_inputs,
             worst_recip, worst_rsqrt);
    if (num_inputs < 1000 || recip_checked != num_inputs || rsqrt_checked != num_inputs) begin
      $display("TEST FAILED: %0d and %0d of %0d results seen", recip_checked, rsqrt_checked,
               num_inputs);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
