// Row words of the prep QR. Each step collects q, its pivot and the r values
// of its frame in one word, which waits in the row store until the last step
// of the subcarrier is done. The rows of a subcarrier then leave on N_ss
// consecutive cycles in QR order.
module dvr_mimo_prep_qr_rows
  import dvr_pkg::*;
  import dvr_mimo_prep_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
           dvr_mimo_prep_qr_if.rows  qr,
           dvr_mimo_prep_link_if.src out_link,
    output logic                     done
);

  localparam int NUM_CHAINS = qr.NUM_CHAINS;
  localparam int NUM_STREAMS = qr.NUM_STREAMS;
  localparam int LANES = qr.LANES;
  localparam int DEPTH = qr.DEPTH;
  localparam int ADDR_W = qr.ADDR_W;
  localparam int ID_W = qr.ID_W;

  typedef out_link.word_t word_t;



  // Row words. A step's row takes q and the pivot at age 3, collects r
  // until the end of its frame and is written to the row store at age
  // frame + 3, which is also when the next job of the step takes it over.
  word_t row_word[NUM_STREAMS];
  logic [ADDR_W-1:0] row_base[NUM_STREAMS];
  logic row_write;
  logic [ADDR_W-1:0] row_wr_addr;
  word_t row_wr_data;

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (qr.age[s][2]) begin
        row_word[s] <= '0;
        row_word[s].side <= qr.q_info[s].side;
        row_word[s].is_row <= 1'b1;
        row_word[s].stream <= qr.q_info[s].pivot;
        row_word[s].qr_index <= STREAM_W'(s);
        row_word[s].norm <= qr.q_info[s].norm;
        row_word[s].body.row.inv_mant <= qr.q_info[s].inv_mant;
        row_word[s].body.row.inv_exp <= qr.q_info[s].inv_exp;
        for (int c = 0; c < NUM_CHAINS; c++) row_word[s].body.row.q_top[c] <= qr.q[s][c];
        row_base[s] <= qr.q_info[s].base;
      end else begin
        for (int l = 0; l < LANES; l++) begin
          if (qr.x2_tag[l].valid && int'(qr.x2_tag[l].step) == s) begin
            entry_t r;
            r = qr.x2_r[l];
            if (!qr.beamformed || qr.x2_tag[l].picked) begin
              row_word[s].body.row.cancel[qr.x2_tag[l].id[ID_W-1:0]] <= r;
              row_word[s].body.row.cancel_valid[qr.x2_tag[l].id[ID_W-1:0]] <= 1'b1;
            end else begin
              row_word[s].body.row.resid <= row_word[s].body.row.resid + NORM_W'(square_of(r.re)) +
                  NORM_W'(square_of(r.im));
            end
          end
        end
      end
    end
  end

  always_comb begin
    row_write   = 1'b0;
    row_wr_addr = '0;
    row_wr_data = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (s <= int'(qr.nss_m1) && qr.age[s][qr.frame+5'd2]) begin
        row_write   = 1'b1;
        row_wr_addr = row_base[s] + ADDR_W'(s);
        row_wr_data = row_word[s];
      end
    end
  end

  // Row reads, one per cycle in QR order from the cycle after the last step
  // is written. The base is taken as the last row goes in, before the next
  // job of that step takes the row register.
  logic row_busy;
  logic [STREAM_W-1:0] row_pos;
  logic [ADDR_W-1:0] row_rd_base;
  logic row_rd_en;
  word_t row_rd_data;
  logic row_rd_q;

  assign row_rd_en = row_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_busy <= 1'b0;
      row_pos  <= '0;
    end else if (qr.age[qr.nss_m1[ID_W-1:0]][qr.frame+5'd2]) begin
      row_busy <= 1'b1;
      row_pos <= '0;
      row_rd_base <= row_base[qr.nss_m1[ID_W-1:0]];
    end else if (row_busy) begin
      row_pos <= row_pos + 1'b1;
      if (row_pos == qr.nss_m1) row_busy <= 1'b0;
    end
  end

  assign done = row_busy && row_pos == qr.nss_m1;

  dvr_ram_2p #(
      .WIDTH  ($bits(word_t)),
      .DEPTH  (DEPTH),
      .OUT_REG(1'b0)
  ) u_rows (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(row_write),
      .wr_addr(row_wr_addr),
      .wr_data(row_wr_data),
      .rd_en(row_rd_en),
      .rd_addr(row_rd_base + ADDR_W'(row_pos)),
      .rd_data(row_rd_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_rd_q <= 1'b0;
      out_link.valid <= 1'b0;
    end else begin
      row_rd_q <= row_rd_en;
      out_link.valid <= row_rd_q;
    end
  end

  always_ff @(posedge clk) begin
    if (row_rd_q) out_link.word <= row_rd_data;
  end

endmodule
