// Pilot channel store of the tracker and the expected pilots per chain
module dvr_track_pilots
  import dvr_pkg::*;
#(
    parameter  int NUM_CHAINS  = MAX_CHAINS,
    parameter  int NUM_STREAMS = MAX_STREAMS,
    localparam int EXP_CH_W    = CH_W + 2,
    localparam int CHAIN_IDX_W = (NUM_CHAINS > 1) ? $clog2(NUM_CHAINS) : 1
) (
    input logic clk,
    input logic rst_n,

    dvr_chmat_if.dst pilot_chan,

    // T1 of a tag
    input logic             clear_valid,
    input logic [TAG_W-1:0] clear_tag,

    output logic             legacy_valid,
    output logic [TAG_W-1:0] legacy_tag,
    output logic             mimo_valid,
    output logic [TAG_W-1:0] mimo_tag,

    // Expected pilot of one pilot index and chain on one symbol
    input  logic                          use_mimo,
    input  logic        [            1:0] pilot,
    input  logic        [CHAIN_IDX_W-1:0] chain,
    input  logic        [            6:0] symbol_mod,
    input  logic        [            1:0] symbol_low,
    output logic signed [   EXP_CH_W-1:0] expected_re,
    output logic signed [   EXP_CH_W-1:0] expected_im
);

  localparam int PILOTS = NUM_PILOT_SC;

  // Negative entries of the cover P, bit j of row s
  localparam logic [3:0] COVER_NEG[MAX_STREAMS] = '{4'b0000, 4'b1010, 4'b1100, 4'b0110};

  // Scrambler output from the all-ones state, bit n is b_n
  function automatic logic [126:0] polarity_table();
    logic [6:0] state;
    logic [126:0] bits;
    logic feedback;
    state = '1;
    for (int n = 0; n < 127; n++) begin
      feedback = state[6] ^ state[3];
      state = {state[5:0], feedback};
      bits[n] = feedback;
    end
    return bits;
  endfunction

  localparam logic [126:0] POLARITY = polarity_table();

  // Stores
  chan_t legacy_store[PILOTS][NUM_CHAINS];
  chan_t mimo_store[PILOTS][NUM_STREAMS][NUM_CHAINS];
  logic [STREAM_W-1:0] mimo_nss_m1;

  logic filling;
  logic fill_mimo;
  logic [TAG_W-1:0] fill_tag;
  logic [2:0] fill_count;

  logic take;
  logic [1:0] take_pilot;
  logic to_mimo;

  assign pilot_chan.ready = 1'b1;
  assign take = pilot_chan.valid && pilot_chan.pilot;
  assign take_pilot = pilot_chan.subcarrier[1:0];

  // A set opens on a tag without a legacy set, or goes to the MIMO bank
  always_comb begin
    if (filling && fill_tag == pilot_chan.tag) to_mimo = fill_mimo;
    else to_mimo = legacy_valid && legacy_tag == pilot_chan.tag;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filling <= 1'b0;
      fill_mimo <= 1'b0;
      fill_tag <= '0;
      fill_count <= '0;
      legacy_valid <= 1'b0;
      legacy_tag <= '0;
      mimo_valid <= 1'b0;
      mimo_tag <= '0;
    end else begin
      if (take) begin
        fill_mimo <= to_mimo;
        fill_tag  <= pilot_chan.tag;
        if (filling && fill_tag == pilot_chan.tag && fill_count != 3'(PILOTS - 1)) begin
          fill_count <= fill_count + 1'b1;
        end else if (filling && fill_tag == pilot_chan.tag) begin
          filling <= 1'b0;
          fill_count <= '0;
          if (fill_mimo) begin
            mimo_valid <= 1'b1;
            mimo_tag   <= pilot_chan.tag;
          end else begin
            legacy_valid <= 1'b1;
            legacy_tag   <= pilot_chan.tag;
          end
        end else begin
          filling <= 1'b1;
          fill_count <= 3'd1;
          if (to_mimo) mimo_valid <= 1'b0;
          else legacy_valid <= 1'b0;
        end
      end

      if (clear_valid) begin
        if (legacy_tag == clear_tag) legacy_valid <= 1'b0;
        if (mimo_tag == clear_tag) mimo_valid <= 1'b0;
        if (fill_tag == clear_tag) begin
          filling <= 1'b0;
          fill_count <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      if (to_mimo) begin
        for (int s = 0; s < NUM_STREAMS; s++) begin
          for (int c = 0; c < NUM_CHAINS; c++)
          mimo_store[take_pilot][s][c] <= pilot_chan.data[s][c];
        end
        mimo_nss_m1 <= pilot_chan.nss_m1;
      end else begin
        for (int c = 0; c < NUM_CHAINS; c++) legacy_store[take_pilot][c] <= pilot_chan.data[0][c];
      end
    end
  end

  // Pilot values c_n P[s][(p + n) mod 4], stream 0 only on the legacy set
  logic polarity_neg;
  logic [1:0] column;
  logic [NUM_STREAMS-1:0] stream_neg;
  logic [NUM_STREAMS-1:0] stream_used;

  always_comb begin
    polarity_neg = POLARITY[symbol_mod];
    column = pilot + symbol_low;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      stream_neg[s]  = polarity_neg ^ COVER_NEG[s][column];
      stream_used[s] = use_mimo ? (STREAM_W'(s) <= mimo_nss_m1) : (s == 0);
    end
  end

  // Sum over streams
  always_comb begin
    chan_t term;
    expected_re = '0;
    expected_im = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      term = use_mimo ? mimo_store[pilot][s][chain] : legacy_store[pilot][chain];
      if (stream_used[s]) begin
        if (stream_neg[s]) begin
          expected_re = expected_re - EXP_CH_W'(term.re);
          expected_im = expected_im - EXP_CH_W'(term.im);
        end else begin
          expected_re = expected_re + EXP_CH_W'(term.re);
          expected_im = expected_im + EXP_CH_W'(term.im);
        end
      end
    end
  end

endmodule
