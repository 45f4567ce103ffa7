// Shared NCO. A 24-bit phase accumulator steps by the frequency once per set,
// and the cosine and sine of its phase, rounded to 1/1024 of a turn, come two
// cycles after the set. The table holds the first octant only, so a position
// past the octant reads the mirrored one with sine and cosine swapped. A jump
// adds to the phase once, between two sets.
module dvr_fe_nco
  import dvr_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     clear,
    input  logic                     step,
    input  logic                     phase_reset,
    input  logic signed [FREQ_W-1:0] freq,
    input  logic                     jump_valid,
    input  logic signed [FREQ_W-1:0] jump,
    output logic signed [      15:0] cosine,
    output logic signed [      15:0] sine
);

  localparam int INDEX_W = 10;
  localparam int QUARTER_W = INDEX_W - 2;
  localparam logic [FREQ_W-1:0] INDEX_HALF = FREQ_W'(1) << (FREQ_W - INDEX_W - 1);
  localparam logic [QUARTER_W:0] QUARTER = (QUARTER_W + 1)'(1) << QUARTER_W;
  localparam logic [QUARTER_W:0] OCTANT = QUARTER >> 1;

  logic [FREQ_W-1:0] phase;
  logic [FREQ_W-1:0] phase_now;
  logic [INDEX_W-1:0] index;
  logic [1:0] quadrant;
  logic [QUARTER_W:0] offset;
  logic mirror;
  logic [QUARTER_W-1:0] octant_index;
  logic signed [15:0] octant_sine;
  logic signed [15:0] octant_cosine;
  logic signed [15:0] table_up;
  logic signed [15:0] table_down;

  // Phase accumulator
  logic [FREQ_W-1:0] phase_step;
  logic [FREQ_W-1:0] phase_jump;

  assign phase_now  = phase_reset ? '0 : phase;
  assign phase_step = step ? freq : '0;
  assign phase_jump = jump_valid ? jump : '0;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      phase <= '0;
    end else begin
      phase <= phase_now + phase_step + phase_jump;
    end
  end

  // Table index of the set's phase
  always_ff @(posedge clk) begin
    if (step) index <= INDEX_W'((phase_now + INDEX_HALF) >> (FREQ_W - INDEX_W));
  end

  // Quarter-wave lookup and quadrant signs
  assign quadrant = index[INDEX_W-1-:2];
  assign offset = {1'b0, index[QUARTER_W-1:0]};

  // sin and cos of the offset, folded into the first octant
  assign mirror = offset > OCTANT;
  assign octant_index = QUARTER_W'(mirror ? QUARTER - offset : offset);

  dvr_fe_sine_rom u_rom (
      .index (octant_index),
      .sine  (octant_sine),
      .cosine(octant_cosine)
  );

  assign table_up   = mirror ? octant_cosine : octant_sine;
  assign table_down = mirror ? octant_sine : octant_cosine;

  always_ff @(posedge clk) begin
    case (quadrant)
      2'd0: begin
        cosine <= table_down;
        sine   <= table_up;
      end
      2'd1: begin
        cosine <= -table_up;
        sine   <= table_down;
      end
      2'd2: begin
        cosine <= -table_down;
        sine   <= -table_up;
      end
      default: begin
        cosine <= table_up;
        sine   <= -table_down;
      end
    endcase
  end

endmodule
