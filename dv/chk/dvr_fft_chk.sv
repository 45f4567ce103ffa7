// Bound checker for dvr_fft
module dvr_fft_chk
  import dvr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   in_valid,
    input logic                   in_ready,
    input sample_t                in_data,
    input logic                   in_last,
    input burst_tag_t             in_tag,
    input logic       [EXP_W-1:0] in_exponent,

    input logic                       out_valid,
    input logic                       out_ready,
    input bin_t                       out_data,
    input logic       [BIN_IDX_W-1:0] out_index,
    input logic                       out_last,
    input burst_tag_t                 out_tag,
    input logic       [    EXP_W-1:0] out_exponent,
    input logic                       out_overflow,
    input logic                       overflow_event,
    input logic       [  BIN_IDX_W:0] overflow_count,

    input logic       queue_push,
    input logic       queue_pop,
    input logic [2:0] queue_count,
    input logic [5:0] butterfly_clash
);

  localparam int EXP_MAX = 7;
  localparam int QUEUE_DEPTH = 4;
  localparam logic signed [BIN_W-1:0] BIN_MAX = {1'b0, {(BIN_W - 1) {1'b1}}};
  localparam logic signed [BIN_W-1:0] BIN_MIN = {1'b1, {(BIN_W - 1) {1'b0}}};

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic in_fire;
  logic out_fire;
  logic [BIN_IDX_W-1:0] in_count;
  logic [BIN_IDX_W-1:0] out_count;
  logic [BIN_IDX_W-1:0] out_reversed;
  burst_tag_t in_burst_tag;
  logic [EXP_W-1:0] in_burst_exponent;
  burst_tag_t out_burst_tag;
  logic [EXP_W-1:0] out_burst_exponent;
  logic [BIN_IDX_W:0] out_overflows;

  assign in_fire  = in_valid && in_ready;
  assign out_fire = out_valid && out_ready;

  always_comb begin
    for (int bit_index = 0; bit_index < BIN_IDX_W; bit_index++) begin
      out_reversed[bit_index] = out_count[BIN_IDX_W-1-bit_index];
    end
  end

  // Burst and bin positions
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_count <= '0;
      out_count <= '0;
      out_overflows <= '0;
    end else begin
      if (in_fire) in_count <= in_count + 1'b1;
      if (out_fire) begin
        out_count <= out_count + 1'b1;
        out_overflows <= out_last ? '0 : out_overflows + (BIN_IDX_W + 1)'(out_overflow);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_fire && in_count == '0) begin
      in_burst_tag <= in_tag;
      in_burst_exponent <= in_exponent;
    end
    if (out_fire && out_count == '0) begin
      out_burst_tag <= out_tag;
      out_burst_exponent <= out_exponent;
    end
  end

  // Input framing
  in_last_on_64th :
  assert property (in_fire |-> in_last == (in_count == '1));

  in_exponent_range :
  assert property (in_valid |-> in_exponent <= EXP_W'(EXP_MAX));

  in_burst_constant :
  assert property (in_fire && in_count != '0 |-> in_tag == in_burst_tag
                   && in_exponent == in_burst_exponent);

  in_hold :
  assert property (in_valid && !in_ready |=> in_valid && $stable(
      in_data
  ) && $stable(
      in_last
  ) && $stable(
      in_tag
  ) && $stable(
      in_exponent
  ));

  // Output framing
  out_index_reversed :
  assert property (out_valid |-> out_index == out_reversed);

  out_last_on_64th :
  assert property (out_valid |-> out_last == (out_count == '1));

  out_burst_constant :
  assert property (out_valid && out_count != '0 |-> out_tag == out_burst_tag
                   && out_exponent == out_burst_exponent);

  out_hold :
  assert property (out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ) && $stable(
      out_index
  ) && $stable(
      out_last
  ) && $stable(
      out_tag
  ) && $stable(
      out_exponent
  ) && $stable(
      out_overflow
  ));

  // Saturated bins sit on a rail and are counted per burst
  out_overflow_on_rail :
  assert property (out_valid && out_overflow |-> out_data.re == BIN_MAX || out_data.re == BIN_MIN
                   || out_data.im == BIN_MAX || out_data.im == BIN_MIN);

  out_overflow_count :
  assert property (out_valid |-> overflow_count == out_overflows + (BIN_IDX_W + 1)'(out_overflow));

  overflow_event_framing :
  assert property (overflow_event == (out_fire && out_last && overflow_count != '0));

  // The input waits only while the bin output is stalled
  ready_follows_output :
  assert property (in_ready == (!out_valid || out_ready));

  // Internal invariants
  queue_room :
  assert property (queue_push |-> queue_count < 3'(QUEUE_DEPTH) || queue_pop);

  queue_present :
  assert property (queue_pop |-> queue_count != '0);

  butterfly_single_output :
  assert property (butterfly_clash == '0);

endmodule

bind dvr_fft dvr_fft_chk chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(samples.valid),
    .in_ready(samples.ready),
    .in_data(samples.data),
    .in_last(samples.last),
    .in_tag(samples.tag),
    .in_exponent(samples.exponent),
    .out_valid(spectrum.valid),
    .out_ready(spectrum.ready),
    .out_data(spectrum.data),
    .out_index(spectrum.index),
    .out_last(spectrum.last),
    .out_tag(spectrum.tag),
    .out_exponent(spectrum.exponent),
    .out_overflow(spectrum.overflow),
    .overflow_event(overflow_event),
    .overflow_count(overflow_count),
    .queue_push(queue_push),
    .queue_pop(queue_pop),
    .queue_count(queue_count),
    .butterfly_clash({
      butterfly6.pair && butterfly6.drain,
      butterfly5.pair && butterfly5.drain,
      butterfly4.pair && butterfly4.drain,
      butterfly3.pair && butterfly3.drain,
      butterfly2.pair && butterfly2.drain,
      butterfly1.pair && butterfly1.drain
    })
);
