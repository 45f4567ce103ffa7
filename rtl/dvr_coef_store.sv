// Coefficient store between prep and the detector, with the written-row count
module dvr_coef_store #(
    parameter int NUM_STREAMS = dvr_pkg::MAX_STREAMS
) (
    input logic             clk,
    input logic             rst_n,
          dvr_coef_if.store coef
);

  localparam int DEPTH = dvr_pkg::NUM_DATA_SC * NUM_STREAMS;
  localparam int ADDR_W = $clog2(DEPTH);
  typedef coef.coef_row_t row_t;

  localparam int WIDTH = $bits(row_t);

  logic [1:0] read_pipe;

  dvr_ram_2p #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .OUT_REG(1'b1)
  ) u_ram (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(coef.wr_valid),
      .wr_addr(coef.wr_addr),
      .wr_data(coef.wr_row),
      .rd_en(coef.rd_valid),
      .rd_addr(coef.rd_addr),
      .rd_data(coef.rd_row)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) read_pipe <= '0;
    else read_pipe <= {read_pipe[0], coef.rd_valid};
  end

  assign coef.rd_data_valid = read_pipe[1];

  // The count restarts with the first row of every pass. A pass the chest
  // cuts short never writes its last row, so that row cannot mark the restart.
  always_ff @(posedge clk) begin
    if (!rst_n) coef.rows_written <= '0;
    else if (coef.wr_valid)
      coef.rows_written <= coef.wr_first ? (ADDR_W + 1)'(1) : coef.rows_written + 1'b1;
  end

endmodule
