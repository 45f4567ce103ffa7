// Ring read-out with prefetch, drives the AXI4-Stream output registers.
// Reads are issued ahead on credit, so the two-cycle ring latency is hidden and
// a beat leaves on every cycle in which the host is ready.
module dvr_outbuf_stream #(
    parameter int ADDR_W = 11,
    parameter int BEAT_W = 38
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              ring_write,
    output logic              ram_rd_en,
    output logic [ADDR_W-1:0] ram_rd_addr,
    input  logic [BEAT_W-1:0] ram_rd_data,
    output logic              out_valid,
    input  logic              out_ready,
    output logic [BEAT_W-1:0] out_beat
);

  localparam int READ_LAT = 2;
  localparam int PREFETCH_DEPTH = 4;
  localparam int CREDIT_W = $clog2(PREFETCH_DEPTH + 1);
  localparam int UNREAD_W = ADDR_W + 1;

  logic [UNREAD_W-1:0] unread;
  logic [ADDR_W-1:0] rd_ptr;
  logic [CREDIT_W-1:0] credit_used;
  logic [CREDIT_W-1:0] credit_kept;
  logic [READ_LAT-1:0] reading;
  logic arrive;
  logic load;

  logic prefetch_valid;
  logic [BEAT_W-1:0] prefetch_beat;

  // Read issue
  // Credits count reads from issue until the beat moves to the output
  // register, so the prefetch FIFO can never overflow.
  assign load = prefetch_valid && (!out_valid || out_ready);
  assign credit_kept = credit_used - CREDIT_W'(load);
  assign ram_rd_en = (unread != '0) && (credit_kept < CREDIT_W'(PREFETCH_DEPTH));
  assign ram_rd_addr = rd_ptr;
  assign arrive = reading[READ_LAT-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unread <= '0;
      rd_ptr <= '0;
      credit_used <= '0;
      reading <= '0;
    end else begin
      unread <= unread + UNREAD_W'(ring_write) - UNREAD_W'(ram_rd_en);
      if (ram_rd_en) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      credit_used <= credit_kept + CREDIT_W'(ram_rd_en);
      reading <= READ_LAT'({reading, ram_rd_en});
    end
  end

  // Prefetch
  dvr_fifo #(
      .WIDTH  (BEAT_W),
      .DEPTH  (PREFETCH_DEPTH),
      .USE_RAM(1'b0)
  ) u_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (arrive),
      /* verilator lint_off PINCONNECTEMPTY */  // room is tracked by the read credits
      .in_ready (),
      .in_data  (ram_rd_data),
      .out_valid(prefetch_valid),
      .out_ready(load),
      .out_data (prefetch_beat),
      .full     (),
      .empty    (),
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Output registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_beat  <= '0;
    end else if (load) begin
      out_valid <= 1'b1;
      out_beat  <= prefetch_beat;
    end else if (out_ready) begin
      out_valid <= 1'b0;
    end
  end

endmodule
