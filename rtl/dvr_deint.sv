// Block deinterleaver and depuncturer for one stream. Subcarriers are written
// into one of three symbol buffers while the read side walks an earlier
// buffer in encoder order and sends one depunctured trellis step per cycle.
// A new block is a two-symbol rate-1/2 header while its tag has no parameters,
// and a data block at the packet's rate and length once it has them.
module dvr_deint
  import dvr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    dvr_pkt_if.unit    pkt,
    dvr_llr_if.dst     llr,
    dvr_trellis_if.src trellis
);

  localparam int BUFFERS = 3;
  localparam int BUF_W = $clog2(BUFFERS);
  localparam int HALF_SC = NUM_DATA_SC / 2;
  localparam int BANK_DEPTH = BUFFERS * HALF_SC;
  localparam int ADDR_W = $clog2(BANK_DEPTH);
  localparam int WORD_W = MAX_BPSC * LLR_W;
  localparam int SC_W = $clog2(NUM_DATA_SC);
  localparam int OUT_DEPTH = 8;

  typedef struct packed {
    modulation_e         modulation;
    code_rate_e          rate;
    logic [STREAM_W-1:0] stream;
    logic                first;
    logic                last;
    logic [TAG_W-1:0]    tag;
  } symbol_info_t;

  function automatic logic [BUF_W-1:0] next_buffer(input logic [BUF_W-1:0] index);
    return (index == BUF_W'(BUFFERS - 1)) ? '0 : index + 1'b1;
  endfunction

  // Packet parameters by tag
  logic         [MAX_PACKETS-1:0]                          param_known;
  logic         [MAX_PACKETS-1:0][         2:0]            param_mcs;
  logic         [MAX_PACKETS-1:0][   SYM_W-1:0]            param_num_sym;

  // Buffers
  logic         [    BUFFERS-1:0]                          buffer_full;
  logic         [    BUFFERS-1:0]                          buffer_drop;
  symbol_info_t                                            buffer_info    [BUFFERS];
  logic         [      BUF_W-1:0]                          fill_index;
  logic         [      BUF_W-1:0]                          head_index;
  logic                                                    head_done;
  logic                                                    head_abort;

  // Fill side
  logic         [       SC_W-1:0]                          fill_sc;
  logic                                                    block_open;
  logic                                                    block_data;
  logic                                                    block_closing;
  logic         [      TAG_W-1:0]                          block_tag;
  code_rate_e                                              block_rate;
  logic         [      SYM_W-1:0]                          symbols_left;
  logic                                                    discard_active;
  logic         [      TAG_W-1:0]                          discard_tag;
  logic                                                    discard_now;
  logic                                                    discard_match;
  logic                                                    flush_incoming;
  logic                                                    flush_filling;
  logic                                                    accept;
  logic                                                    write;
  logic                                                    commit;
  logic                                                    new_block;
  logic                                                    start_data;
  logic         [      SYM_W-1:0]                          start_left;
  code_rate_e                                              start_rate;

  // Banks
  logic         [            1:0]                          wr_en;
  logic         [     ADDR_W-1:0]                          wr_addr;
  logic         [            1:0]                          rd_en;
  logic         [            1:0][  ADDR_W-1:0]            rd_addr;
  logic         [            1:0][MAX_BPSC-1:0][LLR_W-1:0] rd_data;

  // Input gate. Subcarriers of a flushed symbol are taken and dropped. The
  // flush port stays out of ready, so that it never reaches the detector's
  // FIFO pop through the demapper in the same cycle. A subcarrier of the tag
  // that waits on a full buffer in the cycle of its flush is not taken, and
  // the demapper drops it from its output at that edge instead.
  assign discard_match = discard_active && (llr.tag == discard_tag);
  assign flush_incoming = pkt.flush_valid && (pkt.flush_tag == llr.tag);
  assign discard_now = discard_match || flush_incoming;
  assign flush_filling = pkt.flush_valid && (fill_sc != '0) && (pkt.flush_tag == block_tag);
  assign llr.ready = discard_match || !buffer_full[fill_index];
  assign accept = llr.valid && llr.ready;
  assign write = accept && !discard_now && !flush_filling;
  assign commit = write && llr.last;

  // Block framing at the first subcarrier of a symbol
  assign new_block = !block_open || (llr.tag != block_tag);
  assign start_data = param_known[llr.tag];
  always_comb begin
    if (!new_block) begin
      start_left = symbols_left;
      start_rate = block_rate;
    end else if (start_data) begin
      start_left = param_num_sym[llr.tag];
      start_rate = MCS_TABLE[param_mcs[llr.tag]].rate;
    end else begin
      start_left = SYM_W'(HDR_SYMS);
      start_rate = RATE_1_2;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_sc <= '0;
      fill_index <= '0;
      block_open <= 1'b0;
      discard_active <= 1'b0;
    end else begin
      if (write) begin
        fill_sc <= llr.last ? '0 : fill_sc + 1'b1;
        if (fill_sc == '0) block_open <= 1'b1;
      end
      if (commit) begin
        fill_index <= next_buffer(fill_index);
        if (block_closing) block_open <= 1'b0;
      end

      // Flush of the symbol being filled
      if (flush_filling || (accept && flush_incoming)) begin
        fill_sc <= '0;
        discard_active <= !(accept && llr.last);
        discard_tag <= pkt.flush_tag;
      end else if (accept && discard_match && llr.last) begin
        discard_active <= 1'b0;
      end else if (llr.valid && discard_active && !discard_match) begin
        discard_active <= 1'b0;
      end else if (pkt.param_valid && pkt.param_tag == discard_tag && !(accept && discard_match)) begin
        // The tag is in use again. Without this a stream that sees no other
        // tag until then would drop the first symbol of the new packet.
        discard_active <= 1'b0;
      end
      if (pkt.flush_valid && pkt.flush_tag == block_tag) block_open <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (write && fill_sc == '0) begin
      block_tag <= llr.tag;
      block_rate <= start_rate;
      symbols_left <= start_left - 1'b1;
      block_closing <= (start_left == SYM_W'(1));
      if (new_block) block_data <= start_data;
      buffer_info[fill_index] <= '{
          modulation: llr.modulation,
          rate: start_rate,
          stream: llr.stream,
          first: new_block,
          last: start_left == SYM_W'(1),
          tag: llr.tag
      };
    end
  end

  // Parameter table, cleared by a flush or by the end of its data block
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      param_known <= '0;
    end else begin
      if (commit && block_closing && block_data) param_known[block_tag] <= 1'b0;
      if (pkt.param_valid) param_known[pkt.param_tag] <= 1'b1;
      if (pkt.flush_valid) param_known[pkt.flush_tag] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pkt.param_valid) begin
      param_mcs[pkt.param_tag] <= pkt.param.mcs;
      param_num_sym[pkt.param_tag] <= pkt.param.num_sym;
    end
  end

  // Buffer ring
  assign head_abort = buffer_full[head_index] && buffer_drop[head_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buffer_full <= '0;
      buffer_drop <= '0;
      head_index  <= '0;
    end else begin
      if (commit) begin
        buffer_full[fill_index] <= 1'b1;
        buffer_drop[fill_index] <= 1'b0;
      end
      if (head_done || head_abort) begin
        buffer_full[head_index] <= 1'b0;
        buffer_drop[head_index] <= 1'b0;
        head_index <= next_buffer(head_index);
      end
      for (int b = 0; b < BUFFERS; b++) begin
        if (pkt.flush_valid && buffer_full[b] && buffer_info[b].tag == pkt.flush_tag) begin
          buffer_drop[b] <= 1'b1;
        end
      end
    end
  end

  // Banks by subcarrier parity
  always_comb begin
    wr_en = '0;
    wr_en[fill_sc[0]] = write;
  end
  assign wr_addr = ADDR_W'(fill_index) * ADDR_W'(HALF_SC) + ADDR_W'(fill_sc[SC_W-1:1]);

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    dvr_ram_2p #(
        .WIDTH  (WORD_W),
        .DEPTH  (BANK_DEPTH),
        .OUT_REG(1'b1)
    ) u_ram (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (wr_en[bank]),
        .wr_addr(wr_addr),
        .wr_data(llr.data),
        .rd_en  (rd_en[bank]),
        .rd_addr(rd_addr[bank]),
        .rd_data(rd_data[bank])
    );
  end

  // Read side
  dvr_deint_read #(
      .BUFFERS  (BUFFERS),
      .ADDR_W   (ADDR_W),
      .OUT_DEPTH(OUT_DEPTH)
  ) u_read (
      .clk            (clk),
      .rst_n          (rst_n),
      .head_valid     (buffer_full[head_index] && !buffer_drop[head_index]),
      .head_index     (head_index),
      .head_modulation(buffer_info[head_index].modulation),
      .head_rate      (buffer_info[head_index].rate),
      .head_stream    (buffer_info[head_index].stream),
      .head_first     (buffer_info[head_index].first),
      .head_last      (buffer_info[head_index].last),
      .head_tag       (buffer_info[head_index].tag),
      .head_abort     (head_abort),
      .head_done      (head_done),
      .rd_en          (rd_en),
      .rd_addr        (rd_addr),
      .rd_data        (rd_data),
      .trellis        (trellis)
  );

endmodule
