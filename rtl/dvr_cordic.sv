// Pipelined CORDIC, one sample per cycle, mode chosen per sample. Vectoring
// (in_vector = 1) turns (x, y) onto the positive x axis and returns the
// magnitude and the angle atan2(y, x); rotation turns (x, y) by in_phase. A
// half-turn pre-rotation brings every input into the convergence range, one
// micro-rotation per stage follows, and a constant multiply removes the gain.
module dvr_cordic
  import dvr_pkg::*;
#(
    parameter int DATA_W = 16,
    parameter int ITER   = 18,
    parameter int USER_W = 1
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    input  logic                      in_vector,
    input  logic signed [ DATA_W-1:0] in_x,
    input  logic signed [ DATA_W-1:0] in_y,
    input  logic        [PHASE_W-1:0] in_phase,
    input  logic        [ USER_W-1:0] in_user,
    output logic                      out_valid,
    output logic                      out_vector,
    output logic signed [   DATA_W:0] out_x,
    output logic signed [   DATA_W:0] out_y,
    output logic        [PHASE_W-1:0] out_phase,
    output logic        [ USER_W-1:0] out_user
);

  localparam int LATENCY = ITER + 4;
  localparam int GUARD = 5;
  localparam int XY_W = DATA_W + 2 + GUARD;
  localparam int Z_GUARD = 6;
  localparam int Z_W = PHASE_W + Z_GUARD;
  localparam int GAIN_FRAC = 16;
  localparam int PROD_W = XY_W + GAIN_FRAC + 1;
  localparam int OUT_W = DATA_W + 1;

  // 1/K for ITER of 12 or more, scaled by 2^GAIN_FRAC
  localparam logic signed [GAIN_FRAC:0] GAIN = 17'sd39797;

  // atan(2^-i) with 2^24 for a full turn
  localparam int TABLE_SIZE = 24;
  localparam int TABLE_W = 24;
  localparam int ATAN_TABLE[TABLE_SIZE] = '{
      2097152,
      1238021,
      654136,
      332050,
      166669,
      83416,
      41718,
      20860,
      10430,
      5215,
      2608,
      1304,
      652,
      326,
      163,
      81,
      41,
      20,
      10,
      5,
      3,
      1,
      1,
      0
  };

  localparam logic [Z_W-1:0] HALF_TURN = Z_W'(1) << (Z_W - 1);

  logic [LATENCY-1:0] valid_pipe;
  logic [USER_W-1:0] user_pipe[LATENCY];
  logic [LATENCY-1:0] vector_pipe;

  logic signed [DATA_W-1:0] x_in;
  logic signed [DATA_W-1:0] y_in;
  logic [PHASE_W-1:0] phase_in;

  logic signed [XY_W-1:0] x_stage[ITER+1];
  logic signed [XY_W-1:0] y_stage[ITER+1];
  logic [Z_W-1:0] z_stage[ITER+1];

  logic signed [XY_W-1:0] x_wide;
  logic signed [XY_W-1:0] y_wide;
  logic flip;

  logic signed [PROD_W-1:0] x_scaled;
  logic signed [PROD_W-1:0] y_scaled;
  logic [Z_W-1:0] z_final;

  // Valid, mode and side data
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= LATENCY'({valid_pipe, in_valid});
    end
  end

  always_ff @(posedge clk) begin
    vector_pipe  <= LATENCY'({vector_pipe, in_vector});
    user_pipe[0] <= in_user;
    for (int i = 1; i < LATENCY; i++) begin
      user_pipe[i] <= user_pipe[i-1];
    end
  end

  // Input registers
  always_ff @(posedge clk) begin
    x_in <= in_x;
    y_in <= in_y;
    phase_in <= in_phase;
  end

  // Half-turn pre-rotation
  assign x_wide = XY_W'(x_in) <<< GUARD;
  assign y_wide = XY_W'(y_in) <<< GUARD;
  assign flip   = vector_pipe[0] ? x_in[DATA_W-1] : (phase_in[PHASE_W-1] != phase_in[PHASE_W-2]);

  always_ff @(posedge clk) begin
    x_stage[0] <= flip ? -x_wide : x_wide;
    y_stage[0] <= flip ? -y_wide : y_wide;
    if (vector_pipe[0]) begin
      z_stage[0] <= flip ? HALF_TURN : '0;
    end else begin
      z_stage[0] <= {phase_in, {Z_GUARD{1'b0}}} ^ (flip ? HALF_TURN : '0);
    end
  end

  // Micro-rotations
  for (genvar i = 0; i < ITER; i++) begin : g_iter
    localparam logic [Z_W-1:0] ATAN_STEP =
        Z_W'((ATAN_TABLE[i] + (1 << (TABLE_W - Z_W - 1))) >> (TABLE_W - Z_W));

    logic turn_up;

    // Vectoring drives y to zero, rotation drives z to zero
    assign turn_up = vector_pipe[i+1] ? y_stage[i][XY_W-1] : !z_stage[i][Z_W-1];

    always_ff @(posedge clk) begin
      if (turn_up) begin
        x_stage[i+1] <= x_stage[i] - (y_stage[i] >>> i);
        y_stage[i+1] <= y_stage[i] + (x_stage[i] >>> i);
        z_stage[i+1] <= z_stage[i] - ATAN_STEP;
      end else begin
        x_stage[i+1] <= x_stage[i] + (y_stage[i] >>> i);
        y_stage[i+1] <= y_stage[i] - (x_stage[i] >>> i);
        z_stage[i+1] <= z_stage[i] + ATAN_STEP;
      end
    end
  end

  // Gain compensation
  always_ff @(posedge clk) begin
    x_scaled <= x_stage[ITER] * GAIN;
    y_scaled <= y_stage[ITER] * GAIN;
    z_final  <= z_stage[ITER];
  end

  // Round to the output formats
  localparam int DROP = GAIN_FRAC + GUARD;
  localparam logic signed [PROD_W-1:0] XY_HALF = PROD_W'(1) <<< (DROP - 1);
  localparam logic [Z_W-1:0] Z_HALF = Z_W'(1) << (Z_GUARD - 1);

  always_ff @(posedge clk) begin
    out_x <= OUT_W'((x_scaled + XY_HALF) >>> DROP);
    out_y <= OUT_W'((y_scaled + XY_HALF) >>> DROP);
    out_phase <= PHASE_W'((z_final + Z_HALF) >> Z_GUARD);
  end

  assign out_valid  = valid_pipe[LATENCY-1];
  assign out_vector = vector_pipe[LATENCY-1];
  assign out_user   = user_pipe[LATENCY-1];

endmodule
