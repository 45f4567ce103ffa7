// Energy of T1's first half per chain and the legacy FFT exponent chosen from it
module dvr_fft_win_level
  import dvr_pkg::*;
#(
    parameter  int NUM_CHAINS = MAX_CHAINS,
    localparam int ADDR_W     = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic                     start,
    input  logic    [    ADDR_W-1:0] base,
    input  sample_t [NUM_CHAINS-1:0] rd_data,
    output logic                     rd_en,
    output logic    [    ADDR_W-1:0] rd_addr,
    output logic                     done,
    output logic    [     EXP_W-1:0] exponent
);

  localparam int SPAN_W = BIN_IDX_W - 1;
  localparam int COUNT_W = SPAN_W + 1;
  localparam int SQUARE_W = 2 * SAMPLE_W;
  localparam int ENERGY_W = SQUARE_W + SPAN_W + 1;
  localparam int NUM_STEPS = 3;

  // Exponent e is the number of these steps, 13 x 2^(21 + 2e), that the
  // largest half-T1 energy exceeds. This keeps the rms bin at or below
  // 8192 x 2^e. Half of T1 is enough for a 6 dB decision and saves 32 cycles
  // in front of the first burst.
  localparam logic [ENERGY_W-1:0] STEP[NUM_STEPS] = '{
      ENERGY_W'(13 * (64'd1 << 21)),
      ENERGY_W'(13 * (64'd1 << 23)),
      ENERGY_W'(13 * (64'd1 << 25))
  };

  logic [COUNT_W-1:0] issued;
  logic [1:0] read_pipe;
  logic [1:0] last_pipe;
  logic square_valid;
  logic square_last;
  logic max_go;
  logic compare_go;
  logic signed [SQUARE_W:0] re_wide[NUM_CHAINS];
  logic signed [SQUARE_W:0] im_wide[NUM_CHAINS];
  logic [NUM_CHAINS-1:0][SQUARE_W:0] square;
  logic [NUM_CHAINS-1:0][ENERGY_W-1:0] energy;
  logic [ENERGY_W-1:0] largest;
  logic [ENERGY_W-1:0] level;

  // Read issue
  assign rd_en   = start || !issued[COUNT_W-1];
  assign rd_addr = base + ADDR_W'(issued[SPAN_W-1:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued <= {1'b1, {SPAN_W{1'b0}}};
    end else if (start) begin
      issued <= COUNT_W'(1);
    end else if (rd_en) begin
      issued <= issued + 1'b1;
    end
  end

  // Read latency tracking
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pipe <= '0;
      last_pipe <= '0;
      square_valid <= 1'b0;
      square_last <= 1'b0;
      max_go <= 1'b0;
      compare_go <= 1'b0;
      done <= 1'b0;
    end else begin
      read_pipe <= {read_pipe[0], rd_en};
      last_pipe <= {last_pipe[0], rd_en && (issued[SPAN_W-1:0] == '1)};
      square_valid <= read_pipe[1];
      square_last <= last_pipe[1];
      max_go <= square_valid && square_last;
      compare_go <= max_go;
      done <= compare_go;
    end
  end

  // Squares and sums per chain
  always_comb begin
    for (int c = 0; c < NUM_CHAINS; c++) begin
      re_wide[c] = (SQUARE_W + 1)'(rd_data[c].re);
      im_wide[c] = (SQUARE_W + 1)'(rd_data[c].im);
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (read_pipe[1]) begin
        square[c] <= re_wide[c] * re_wide[c] + im_wide[c] * im_wide[c];
      end
      if (start) begin
        energy[c] <= '0;
      end else if (square_valid) begin
        energy[c] <= energy[c] + ENERGY_W'(square[c]);
      end
    end
  end

  // Largest chain, then exponent
  always_comb begin
    largest = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (energy[c] > largest) largest = energy[c];
    end
  end

  always_ff @(posedge clk) begin
    if (max_go) begin
      level <= largest;
    end
    if (compare_go) begin
      exponent <= '0;
      for (int e = 0; e < NUM_STEPS; e++) begin
        if (level > STEP[e]) exponent <= EXP_W'(e + 1);
      end
    end
  end

endmodule
