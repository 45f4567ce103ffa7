// Stream 0 bits go to the header unit until a packet's header block ends,
// and to the payload unit after that. A detection marks its tag as in the
// header, the header's last bit or a flush of the tag clears the mark.
module dvr_hdr_route
  import dvr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             reserve_valid,
    input logic [TAG_W-1:0] reserve_tag,
    input logic             flush_valid,
    input logic [TAG_W-1:0] flush_tag,

    dvr_bits_if.dst bits_in,
    dvr_bits_if.src header,
    dvr_bits_if.src payload
);

  logic [MAX_PACKETS-1:0] in_header;
  logic                   to_header;

  assign to_header = in_header[bits_in.tag];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_header <= '0;
    end else begin
      for (int t = 0; t < MAX_PACKETS; t++) begin
        if (reserve_valid && reserve_tag == TAG_W'(t)) begin
          in_header[t] <= 1'b1;
        end else if (flush_valid && flush_tag == TAG_W'(t)) begin
          in_header[t] <= 1'b0;
        end else if (bits_in.valid && bits_in.ready && bits_in.last && to_header &&
                     bits_in.tag == TAG_W'(t)) begin
          in_header[t] <= 1'b0;
        end
      end
    end
  end

  // Header path
  assign header.valid = bits_in.valid && to_header;
  assign header.data = bits_in.data;
  assign header.last = bits_in.last;
  assign header.tag = bits_in.tag;

  // Payload path, which drops bits of tags without parameters
  assign payload.valid = bits_in.valid && !to_header;
  assign payload.data = bits_in.data;
  assign payload.last = bits_in.last;
  assign payload.tag = bits_in.tag;

  assign bits_in.ready = to_header ? header.ready : payload.ready;

endmodule
