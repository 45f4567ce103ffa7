// Flop queue of tagged entries that a flush kills in place. A flush marks
// every queued entry of its tag dead, and an entry pushed in the flush cycle
// is born dead. Dead entries keep their place, so the entries of other tags
// stay in order, and the reader pops a dead head without using it.
module dvr_tag_queue
  import dvr_pkg::*;
#(
    parameter int WIDTH = 16,
    parameter int DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    input logic             push,
    input logic [TAG_W-1:0] push_tag,
    input logic [WIDTH-1:0] push_data,
    input logic             pop,

    input logic             flush_valid,
    input logic [TAG_W-1:0] flush_tag,

    output logic             empty,
    output logic             full,
    output logic [TAG_W-1:0] head_tag,
    output logic [WIDTH-1:0] head_data,
    output logic             head_dead
);

  localparam int INDEX_W = $clog2(DEPTH);

  if (DEPTH != 1 << INDEX_W) begin : g_depth_check
    $error("dvr_tag_queue: DEPTH must be a power of two");
  end

  logic [TAG_W-1:0] tags[DEPTH];
  logic [WIDTH-1:0] entries[DEPTH];
  logic [DEPTH-1:0] dead;
  logic [INDEX_W:0] write_ptr;
  logic [INDEX_W:0] read_ptr;
  logic [INDEX_W-1:0] write_index;
  logic [INDEX_W-1:0] read_index;

  assign write_index = write_ptr[INDEX_W-1:0];
  assign read_index  = read_ptr[INDEX_W-1:0];

  // Pointers and dead flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      dead      <= '0;
    end else begin
      if (flush_valid) begin
        for (int e = 0; e < DEPTH; e++) begin
          if (tags[e] == flush_tag) dead[e] <= 1'b1;
        end
      end
      if (push) begin
        write_ptr <= write_ptr + 1'b1;
        dead[write_index] <= flush_valid && flush_tag == push_tag;
      end
      if (pop) read_ptr <= read_ptr + 1'b1;
    end
  end

  // Storage
  always_ff @(posedge clk) begin
    if (push) begin
      tags[write_index]    <= push_tag;
      entries[write_index] <= push_data;
    end
  end

  assign empty = write_ptr == read_ptr;
  assign full = write_ptr == {~read_ptr[INDEX_W], read_index};
  assign head_tag = tags[read_index];
  assign head_data = entries[read_index];
  assign head_dead = dead[read_index];

endmodule
