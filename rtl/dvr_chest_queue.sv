// Output queue of the channel estimator, whole beats in a circular buffer.
// A beat pushed in one cycle can leave on the next.
module dvr_chest_queue #(
    parameter  int WIDTH   = 16,
    parameter  int DEPTH   = 5,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               flush,
    input  logic               in_valid,
    output logic               in_ready,
    input  logic [  WIDTH-1:0] in_data,
    output logic               out_valid,
    input  logic               out_ready,
    output logic [  WIDTH-1:0] out_data,
    output logic               empty,
    output logic [COUNT_W-1:0] count
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);

  logic [WIDTH-1:0] entries[DEPTH];
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic push;
  logic pop;

  assign in_ready = count != COUNT_W'(DEPTH);
  assign out_valid = count != '0;
  assign empty = count == '0;
  assign out_data = entries[read_ptr];
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      write_ptr <= '0;
      read_ptr <= '0;
      count <= '0;
    end else begin
      if (push) write_ptr <= write_ptr == LAST_PTR ? '0 : write_ptr + 1'b1;
      if (pop) read_ptr <= read_ptr == LAST_PTR ? '0 : read_ptr + 1'b1;
      count <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) entries[write_ptr] <= in_data;
  end

endmodule
