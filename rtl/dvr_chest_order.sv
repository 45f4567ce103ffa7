// Read order of the smoothing pass. We visit the neighbourhood of each pilot
// first and then every used subcarrier in ascending order, so the pilots can
// be smoothed before the data. A step produces a beat when the window centre,
// half the kernel behind the newest entry, is one we want to hand on.
module dvr_chest_order
  import dvr_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 load,
    input  logic                 five_taps,
    input  logic                 advance,
    output logic [          5:0] place,
    output logic [BIN_IDX_W-1:0] bin,
    output logic                 present,
    output logic                 produce,
    output logic                 restart,
    output logic [          5:0] beat,
    output logic                 final_step
);

  localparam logic [5:0] LAST_PLACE = 6'(NUM_USED_SC - 1);
  localparam logic [5:0] ZERO_K_PLACE = 6'd26;

  // Ascending places of the pilots k = -21, -7, 7, 21
  localparam logic [5:0] PILOT_PLACE[NUM_PILOT_SC] = '{6'd5, 6'd19, 6'd32, 6'd46};

  function automatic logic is_pilot(input logic [5:0] position);
    return position == PILOT_PLACE[0] || position == PILOT_PLACE[1] ||
        position == PILOT_PLACE[2] || position == PILOT_PLACE[3];
  endfunction

  logic [5:0] half;
  logic [5:0] centre;
  logic [1:0] pilot;
  logic data_phase;
  logic [5:0] data_beat;
  logic pilot_end;

  assign half = five_taps ? 6'd2 : 6'd1;
  assign centre = place - half;
  assign pilot_end = place == PILOT_PLACE[pilot] + half;

  always_ff @(posedge clk) begin
    if (!rst_n || load) begin
      place <= PILOT_PLACE[0] - half;
      pilot <= '0;
      data_phase <= 1'b0;
      data_beat <= 6'(NUM_PILOT_SC);
    end else if (advance) begin
      if (data_phase) begin
        place <= place + 1'b1;
        if (produce) data_beat <= data_beat + 1'b1;
      end else if (!pilot_end) begin
        place <= place + 1'b1;
      end else if (pilot != 2'(NUM_PILOT_SC - 1)) begin
        pilot <= pilot + 1'b1;
        place <= PILOT_PLACE[pilot+1'b1] - half;
      end else begin
        data_phase <= 1'b1;
        place <= '0;
      end
    end
  end

  // Places past the last subcarrier only push the window along
  assign present = place <= LAST_PLACE;
  assign bin = place < ZERO_K_PLACE ? BIN_IDX_W'(place + 6'd38) : BIN_IDX_W'(place - 6'd25);
  assign produce = data_phase ? place >= half && !is_pilot(centre) : pilot_end;
  assign restart = data_phase && place == '0;
  assign beat = data_phase ? data_beat : 6'(pilot);
  assign final_step = data_phase && place == LAST_PLACE + half;

endmodule
