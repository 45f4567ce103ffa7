// CORDIC in both modes against NumPy with error bounds and an integer model
module tb_common_cordic;

  import dvr_pkg::*;

  localparam int DATA_W = 16;
  localparam int ITER = 18;
  localparam int LATENCY = ITER + 4;
  localparam int USER_W = 16;
  localparam int WATCHDOG = 200000;
  localparam real TURN = 2.0 ** PHASE_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic                      in_valid = 1'b0;
  logic                      in_vector = 1'b0;
  logic signed [ DATA_W-1:0] in_x = '0;
  logic signed [ DATA_W-1:0] in_y = '0;
  logic        [PHASE_W-1:0] in_phase = '0;
  logic        [ USER_W-1:0] in_user = '0;
  logic                      out_valid;
  logic                      out_vector;
  logic signed [   DATA_W:0] out_x;
  logic signed [   DATA_W:0] out_y;
  logic        [PHASE_W-1:0] out_phase;
  logic        [ USER_W-1:0] out_user;

  dvr_cordic #(
      .DATA_W(DATA_W),
      .ITER  (ITER),
      .USER_W(USER_W)
  ) u_cordic (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_vector (in_vector),
      .in_x      (in_x),
      .in_y      (in_y),
      .in_phase  (in_phase),
      .in_user   (in_user),
      .out_valid (out_valid),
      .out_vector(out_vector),
      .out_x     (out_x),
      .out_y     (out_y),
      .out_phase (out_phase),
      .out_user  (out_user)
  );

  typedef struct {
    bit  vector;
    real x;
    real y;
    real phase;
    real phase_tol;
    int  exact_x;
    int  exact_y;
    int  exact_phase;
    int  index;
    int  cycle;
  } result_t;

  result_t expected[$];
  real xy_tol;
  real worst_xy = 0.0;
  real worst_phase = 0.0;
  real worst_phase_big = 0.0;
  int cycle = 0;
  int num_vectors = 0;
  int checked = 0;
  int mismatches = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  function automatic real abs_real(real v);
    return (v < 0.0) ? -v : v;
  endfunction

  // Output checker
  always @(negedge clk) begin
    if (rst_n && out_valid) begin
      result_t want;
      real err_x, err_y, err_phase;
      if (expected.size() == 0) begin
        $display("TEST FAILED: unexpected output at cycle %0d", cycle);
        $fatal(1);
      end
      want = expected.pop_front();
      err_x = abs_real(real'(out_x) - want.x);
      err_y = abs_real(real'(out_y) - want.y);
      err_phase = real'(out_phase) - want.phase;
      while (err_phase > TURN / 2) err_phase -= TURN;
      while (err_phase < -TURN / 2) err_phase += TURN;
      err_phase = abs_real(err_phase);
      if (err_x > worst_xy) worst_xy = err_x;
      if (err_y > worst_xy) worst_xy = err_y;
      if (err_phase / want.phase_tol > worst_phase) worst_phase = err_phase / want.phase_tol;
      if (want.vector && want.x >= 16384.0 && err_phase > worst_phase_big)
        worst_phase_big = err_phase;
      if (err_x > xy_tol || err_y > xy_tol || err_phase > want.phase_tol ||
          out_vector != want.vector || out_user != USER_W'(want.index) ||
          cycle - want.cycle != LATENCY) begin
        $display(
            "TEST FAILED: vector %0d mode %0d gave (%0d, %0d, %0d) after %0d cycles, expected (%f, %f, %f) within %f and %f",
            want.index, want.vector, out_x, out_y, out_phase, cycle - want.cycle, want.x, want.y,
            want.phase, xy_tol, want.phase_tol);
        $fatal(1);
      end
      if (out_x != want.exact_x || out_y != want.exact_y || out_phase != want.exact_phase) begin
        $display(
            "TEST FAILED: vector %0d mode %0d gave (%0d, %0d, %0d), integer model (%0d, %0d, %0d)",
            want.index, want.vector, out_x, out_y, out_phase, want.exact_x, want.exact_y,
            want.exact_phase);
        mismatches++;
        if (mismatches >= 10) $fatal(1);
      end
      checked++;
    end
  end

  initial begin
    string outdir;
    int fd;
    int mode, x, y, phase;
    int exact_x, exact_y, exact_phase;
    real exp_x, exp_y, exp_phase, tol_phase;

    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    fd = $fopen({outdir, "/cordic_tol.txt"}, "r");
    if (fd == 0 || $fscanf(fd, "%f", xy_tol) != 1) begin
      $display("TEST FAILED: cannot read the tolerance file");
      $fatal(1);
    end
    $fclose(fd);
    fd = $fopen({outdir, "/cordic.txt"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open the stimulus file");
      $fatal(1);
    end
    void'($urandom(13));

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    while ($fscanf(
        fd,
        "%d %d %d %d %f %f %f %f %d %d %d",
        mode,
        x,
        y,
        phase,
        exp_x,
        exp_y,
        exp_phase,
        tol_phase,
        exact_x,
        exact_y,
        exact_phase
    ) == 11) begin
      while ($urandom_range(
          4
      ) == 0) begin
        in_valid = 1'b0;
        @(negedge clk);
      end
      in_valid  = 1'b1;
      in_vector = mode[0];
      in_x      = DATA_W'(x);
      in_y      = DATA_W'(y);
      in_phase  = PHASE_W'(phase);
      in_user   = USER_W'(num_vectors);
      expected.push_back('{vector: mode[0], x: exp_x, y: exp_y, phase: exp_phase,
                         phase_tol: tol_phase, exact_x: exact_x, exact_y: exact_y,
                         exact_phase: exact_phase, index: num_vectors, cycle: cycle});
      num_vectors++;
      @(negedge clk);
    end
    in_valid = 1'b0;
    $fclose(fd);

    repeat (LATENCY + 4) @(negedge clk);
    $display("%0d vectors, %0d checked", num_vectors, checked);
    $display("worst x/y error %f LSB, worst angle error %f of its bound, %f LSB for |v| >= 16384",
             worst_xy, worst_phase, worst_phase_big);
    if (mismatches != 0) begin
      $display("TEST FAILED: %0d results differ from the integer model", mismatches);
      $fatal(1);
    end
    if (num_vectors < 1000 || checked != num_vectors || expected.size() != 0) begin
      $display("TEST FAILED: %0d of %0d results seen", checked, num_vectors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
