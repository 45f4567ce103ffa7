// Column store of the prep QR. The columns of a subcarrier wait here between
// its steps, in one bank or, with more than two streams, in two. The read
// data are registered once more with their tags, so the pivot reaches the
// scaler and a column its lane two cycles after the read.
module dvr_mimo_prep_qr_store (
    input logic                     clk,
    input logic                     rst_n,
          dvr_mimo_prep_link_if.dst in_link,
          dvr_mimo_prep_qr_if.store qr
);

  localparam int BANKS = qr.BANKS;
  localparam int DEPTH = qr.DEPTH;
  localparam int ADDR_W = qr.ADDR_W;

  typedef in_link.word_t word_t;
  typedef qr.tag_t tag_t;
  typedef qr.column_t column_t;

  logic  in_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // row fields, flags and norm of a column word
  word_t in_word;
  /* verilator lint_on UNUSEDSIGNAL */

  assign in_valid = in_link.valid;
  assign in_word  = in_link.word;

  // Store banks. Writes come from the input, in basic mode from the updated
  // columns, and never from both in one cycle.
  logic [BANKS-1:0] wr_en;
  logic [ADDR_W-1:0] wr_addr[BANKS];
  column_t wr_data[BANKS];
  column_t rd_data[BANKS];

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      wr_en[b]   = 1'b0;
      wr_addr[b] = qr.in_base + ADDR_W'(in_word.stream);
      wr_data[b] = in_word.body.column.entry;
      if (in_valid && (b == 0 || in_word.side.beamformed)) wr_en[b] = 1'b1;
      if (qr.upd_write && int'(qr.upd_bank) == b) begin
        wr_en[b]   = 1'b1;
        wr_addr[b] = qr.upd_addr;
        wr_data[b] = qr.upd_column;
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    dvr_ram_2p #(
        .WIDTH  ($bits(column_t)),
        .DEPTH  (DEPTH),
        .OUT_REG(1'b0)
    ) u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .wr_en(wr_en[b]),
        .wr_addr(wr_addr[b]),
        .wr_data(wr_data[b]),
        .rd_en(qr.rd_en[b]),
        .rd_addr(qr.rd_addr[b]),
        .rd_data(rd_data[b])
    );
  end

  // Read data registered, the pivot for the scaler, columns for the lanes
  tag_t rd_tag_q[BANKS];
  logic [BANKS-1:0] rd_pivot_q;

  always_ff @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      if (!rst_n) begin
        rd_tag_q[b].valid <= 1'b0;
        rd_pivot_q[b] <= 1'b0;
        qr.x0_tag[b].valid <= 1'b0;
      end else begin
        rd_tag_q[b]   <= qr.rd_tag[b];
        rd_pivot_q[b] <= qr.rd_pivot[b];
        qr.x0_tag[b]  <= rd_tag_q[b];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      if (rd_tag_q[b].valid) qr.x0_column[b] <= rd_data[b];
      if (rd_pivot_q[b]) qr.pivot_column <= rd_data[b];
    end
  end

endmodule
