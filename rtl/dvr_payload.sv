// Payload unit. Each cycle we take one bit from every stream of the packet,
// which gives N_ss consecutive merged bits, until each stream has given
// N_SYM x N_DBPS bits. The first 8 x LENGTH merged bits are descrambled, run
// through the CRC-32 and packed into words, and the pad and tail bits are
// dropped. Acceptance of the last word raises the done event.
module dvr_payload
  import dvr_pkg::*;
#(
    parameter int NUM_STREAMS = MAX_STREAMS
) (
    input logic clk,
    input logic rst_n,

    dvr_bits_if.dst bits_in[NUM_STREAMS],
    dvr_pkt_if.unit pkt,

    dvr_word_if.src  words,
    dvr_event_if.src done
);

  localparam int BITS_LEFT_W = LENGTH_W + 3;
  localparam int COLUMN_W = 8;
  localparam int COUNT_W = $clog2(MAX_STREAMS + 1);
  localparam int PTR_W = 6;
  localparam int ACC_W = 32 + MAX_STREAMS;
  localparam int DONE_W = 32;
  localparam logic [31:0] CRC32_INIT = 32'hFFFF_FFFF;
  localparam logic [31:0] CRC32_RESIDUE = 32'hDEBB_20E3;

  // Stream inputs
  logic [NUM_STREAMS-1:0] in_valid;
  logic [NUM_STREAMS-1:0] in_data;
  logic [NUM_STREAMS-1:0] in_ready;
  logic [NUM_STREAMS-1:0][TAG_W-1:0] in_tag;

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
    assign in_valid[s] = bits_in[s].valid;
    assign in_data[s] = bits_in[s].data;
    assign in_tag[s] = bits_in[s].tag;
    assign bits_in[s].ready = in_ready[s];
  end

  // Parameters by tag
  pkt_param_t param_table[MAX_PACKETS];
  logic [MAX_PACKETS-1:0] param_known;

  // Packet in progress
  logic active;
  logic first_pending;
  logic [TAG_W-1:0] tag;
  logic [STREAM_W-1:0] nss_m1;
  logic [SEED_W-1:0] seed;
  logic [BITS_LEFT_W-1:0] bits_left;
  logic [COLUMN_W-1:0] column;
  logic [COLUMN_W-1:0] column_last;
  logic [SYM_W-1:0] symbol;
  logic [SYM_W-1:0] symbol_last;

  // Column stage
  logic column_valid;
  logic [MAX_STREAMS-1:0] column_bits;
  logic [COUNT_W-1:0] column_count;
  logic column_first;
  logic column_final;
  logic [SEED_W-1:0] column_seed;
  logic [TAG_W-1:0] column_tag;

  // Pack stage state
  logic [SEED_W-1:0] lfsr;
  logic [31:0] crc;
  logic [ACC_W-1:0] acc;
  logic [PTR_W-1:0] ptr;
  logic [BYTES_W-1:0] byte_count;
  logic final_crc_ok;
  logic [BYTES_W-1:0] final_bytes;

  // Handshake and flush terms
  logic start;
  logic take;
  logic pack;
  logic enable_pack;
  logic enable_column;
  logic flush_active;
  logic flush_column;
  logic final_take;
  logic [NUM_STREAMS-1:0] used;
  logic [NUM_STREAMS-1:0] present;
  /* verilator lint_off UNUSEDSIGNAL */  // guard, mode and training fields are not needed here
  pkt_param_t start_param;
  /* verilator lint_on UNUSEDSIGNAL */

  assign start_param = param_table[in_tag[0]];
  assign flush_active = pkt.flush_valid && active && pkt.flush_tag == tag;
  assign flush_column = pkt.flush_valid && pkt.flush_tag == column_tag;
  assign start = !active && in_valid[0] && param_known[in_tag[0]]
      && !(pkt.flush_valid && pkt.flush_tag == in_tag[0]);

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      used[s] = s <= int'(nss_m1);
      present[s] = in_valid[s] && in_tag[s] == tag;
    end
  end

  assign enable_pack = !words.valid || words.ready;
  assign pack = column_valid && enable_pack && !flush_column;
  assign enable_column = !column_valid || pack;
  assign take = active && !flush_active && enable_column && &(present | ~used);
  assign final_take = take && column == column_last && symbol == symbol_last;

  // Bits of a tag without parameters are stale and are consumed unseen
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      in_ready[s] = rst_n && ((in_valid[s] && !param_known[in_tag[s]]) || (take && used[s]));
    end
  end

  // Parameter table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      param_known <= '0;
    end else begin
      if (pkt.flush_valid) param_known[pkt.flush_tag] <= 1'b0;
      if (final_take) param_known[tag] <= 1'b0;
      if (pkt.param_valid) param_known[pkt.param_tag] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (pkt.param_valid) param_table[pkt.param_tag] <= pkt.param;
  end

  // Packet sequencing
  logic [COUNT_W-1:0] take_count;
  logic [COUNT_W-1:0] streams;

  assign streams = COUNT_W'(nss_m1) + 1'b1;
  assign take_count = bits_left < BITS_LEFT_W'(streams) ? COUNT_W'(bits_left) : streams;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else if (flush_active || final_take) begin
      active <= 1'b0;
    end else if (start) begin
      active <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      tag <= in_tag[0];
      nss_m1 <= start_param.nss_m1;
      seed <= start_param.seed;
      bits_left <= {start_param.length, 3'b000};
      column <= '0;
      column_last <= MCS_TABLE[start_param.mcs].dbps - 1'b1;
      symbol <= '0;
      symbol_last <= start_param.num_sym - 1'b1;
      first_pending <= 1'b1;
    end else if (take) begin
      bits_left <= bits_left - BITS_LEFT_W'(take_count);
      first_pending <= 1'b0;
      if (column == column_last) begin
        column <= '0;
        symbol <= symbol + 1'b1;
      end else begin
        column <= column + 1'b1;
      end
    end
  end

  // Column stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      column_valid <= 1'b0;
    end else if (take) begin
      column_valid <= 1'b1;
    end else if (pack || flush_column) begin
      column_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      column_bits  <= MAX_STREAMS'(in_data);
      column_count <= take_count;
      column_first <= first_pending;
      column_final <= bits_left != '0 && bits_left <= BITS_LEFT_W'(streams);
      column_seed  <= seed;
      column_tag   <= tag;
    end
  end

  // Descrambling, CRC-32 and packing
  logic [SEED_W-1:0] lfsr_next;
  logic [31:0] crc_next;
  logic [ACC_W-1:0] acc_next;
  logic [PTR_W-1:0] ptr_next;

  always_comb begin
    logic feedback;
    logic data;
    feedback = 1'b0;
    data = 1'b0;
    lfsr_next = column_first ? column_seed : lfsr;
    crc_next = column_first ? CRC32_INIT : crc;
    acc_next = column_first ? '0 : acc;
    ptr_next = column_first ? '0 : ptr;
    for (int k = 0; k < MAX_STREAMS; k++) begin
      if (k < int'(column_count)) begin
        feedback = lfsr_next[6] ^ lfsr_next[3];
        lfsr_next = {lfsr_next[5:0], feedback};
        data = column_bits[k] ^ feedback;
        crc_next = (crc_next >> 1) ^ ((crc_next[0] ^ data) ? CRC32_POLY_REFLECTED : 32'h0);
        acc_next[ptr_next] = data;
        ptr_next = ptr_next + 1'b1;
      end
    end
  end

  // Word output
  logic word_full;
  logic word_emit;
  logic [3:0] keep_next;
  logic [BYTES_W-1:0] bytes_next;

  assign word_full = ptr_next >= PTR_W'(32);
  assign word_emit = word_full || column_final;

  always_comb begin
    for (int b = 0; b < 4; b++) keep_next[b] = word_full || ptr_next > PTR_W'(8 * b);
    bytes_next = (column_first ? '0 : byte_count) + BYTES_W'($countones(keep_next));
  end

  always_ff @(posedge clk) begin
    if (pack) begin
      lfsr <= lfsr_next;
      crc  <= crc_next;
      if (word_full) begin
        acc <= ACC_W'(acc_next[ACC_W-1:32]);
        ptr <= ptr_next - PTR_W'(32);
      end else begin
        acc <= acc_next;
        ptr <= ptr_next;
      end
      if (word_emit) begin
        byte_count <= bytes_next;
      end else if (column_first) begin
        byte_count <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      words.valid <= 1'b0;
    end else if (pack && word_emit) begin
      words.valid <= 1'b1;
    end else if (words.ready) begin
      words.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pack && word_emit) begin
      words.data <= acc_next[31:0];
      words.keep <= keep_next;
      words.last <= column_final;
      words.tag  <= column_tag;
      if (column_final) begin
        final_crc_ok <= crc_next == CRC32_RESIDUE;
        final_bytes  <= bytes_next;
      end
    end
  end

  // Done event on acceptance of the last word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done.valid <= 1'b0;
    end else begin
      done.valid <= words.valid && words.ready && words.last;
    end
  end

  always_ff @(posedge clk) begin
    if (words.valid && words.ready && words.last) begin
      done.tag  <= words.tag;
      done.data <= DONE_W'({final_crc_ok, final_bytes});
    end
  end

endmodule
