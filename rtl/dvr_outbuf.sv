// Output buffer and AXI4-Stream sequencer. Payload words and status records are
// written in stream order into one 2,048-word ring, and dvr_outbuf_stream reads
// the ring out one beat per cycle. Only the packet at the head of detection
// order may write, so records that close early wait in a four-entry staging
// store, and payload that finds no unreserved space is dropped and the record
// flagged truncated.
module dvr_outbuf
  import dvr_pkg::*;
#(
    parameter  int BUF_WORDS   = 2048,
    localparam int OUT_WORDS_W = 12
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              reserve_valid,
    input  logic            [      TAG_W-1:0] reserve_tag,
    output logic                              space_ok,
           dvr_word_if.dst                    words,
    input  logic                              record_valid,
    input  logic            [      TAG_W-1:0] record_tag,
    input  record_t                           record,
           dvr_event_if.src                   written,
    output logic            [OUT_WORDS_W-1:0] out_words,
    output logic                              m_axis_tvalid,
    input  logic                              m_axis_tready,
    output logic            [           31:0] m_axis_tdata,
    output logic            [            3:0] m_axis_tkeep,
    output logic                              m_axis_tuser,
    output logic                              m_axis_tlast
);

  localparam int ADDR_W = $clog2(BUF_WORDS);
  localparam int LEVEL_W = $clog2(BUF_WORDS + 1) + 1;
  localparam int ORDER_W = $clog2(MAX_PACKETS);
  localparam int ORDER_COUNT_W = $clog2(MAX_PACKETS + 1);
  localparam int WORD_INDEX_W = $clog2(RECORD_WORDS);
  localparam int RECORD_BITS = $bits(record_t);
  localparam logic [LEVEL_W-1:0] RECORD_SPACE = LEVEL_W'(RECORD_WORDS);
  localparam logic [LEVEL_W-1:0] PAYLOAD_SPACE = LEVEL_W'(RECORD_WORDS + 1);
  localparam logic [LEVEL_W-1:0] FULL_LEVEL = LEVEL_W'(BUF_WORDS);
  localparam logic [WORD_INDEX_W-1:0] LAST_WORD = WORD_INDEX_W'(RECORD_WORDS - 1);

  typedef struct packed {
    logic        user;
    logic        last;
    logic [3:0]  keep;
    logic [31:0] data;
  } beat_t;

  localparam int BEAT_W = $bits(beat_t);

  // Detection order
  logic    [        TAG_W-1:0] order         [MAX_PACKETS];
  logic    [      ORDER_W-1:0] order_head;
  logic    [      ORDER_W-1:0] order_tail;
  logic    [ORDER_COUNT_W-1:0] order_count;
  logic    [  MAX_PACKETS-1:0] in_flight;
  logic    [  MAX_PACKETS-1:0] staged;
  logic                        head_valid;
  logic    [        TAG_W-1:0] head_tag;

  // Space accounting
  logic    [      LEVEL_W-1:0] free_words;
  logic    [      LEVEL_W-1:0] free_next;
  logic    [      LEVEL_W-1:0] held_words;
  logic                        payload_room;

  // Head packet
  logic                        truncating;
  logic    [      BYTES_W-1:0] byte_count;

  // Record commit
  logic                        commit_start;
  logic                        commit_busy;
  logic                        commit_done;
  logic    [ WORD_INDEX_W-1:0] commit_index;
  logic    [  RECORD_BITS-1:0] staged_record;
  record_t                     final_record;

  // Ring write side
  logic                        word_take;
  logic                        word_for_head;
  logic                        payload_write;
  logic                        payload_drop;
  logic                        ram_wr_en;
  logic    [       ADDR_W-1:0] wr_ptr;
  beat_t                       wr_beat;
  logic                        ram_rd_en;
  logic    [       ADDR_W-1:0] ram_rd_addr;
  logic    [       BEAT_W-1:0] ram_rd_data;
  logic                        host_pop;
  beat_t                       out_beat;

  assign head_valid = (order_count != '0);
  assign head_tag = order[order_head];

  // Payload acceptance
  // A word of a packet behind the head waits upstream. A word whose tag is not
  // in flight, even one reserved in this cycle, is a leftover of a flushed packet
  // and is taken and dropped.
  assign word_for_head = head_valid && !commit_busy && (words.tag == head_tag);
  assign words.ready = rst_n && (word_for_head || !in_flight[words.tag]);
  assign word_take = words.valid && words.ready;
  assign payload_write = word_take && word_for_head && !truncating && payload_room;
  assign payload_drop = word_take && word_for_head && !payload_write;

  // Record commit
  // A word of the head packet offered in the start cycle is still written ahead
  // of the record, which keeps a word left over from a flush in its packet.
  assign commit_start = head_valid && staged[head_tag] && !commit_busy;
  assign commit_done = commit_busy && (commit_index == LAST_WORD);

  always_comb begin
    final_record = record_t'(staged_record);
    final_record.w0.truncated = truncating;
    final_record.w3.bytes = byte_count;
  end

  always_comb begin
    wr_beat = '{user: 1'b0, last: 1'b0, keep: words.keep, data: words.data};
    if (commit_busy) begin
      wr_beat.user = 1'b1;
      wr_beat.last = commit_done;
      wr_beat.keep = 4'hF;
      wr_beat.data = final_record[32*commit_index+:32];
    end
  end

  assign ram_wr_en = payload_write || commit_busy;

  // Order, staging flags and commit state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_head <= '0;
      order_tail <= '0;
      order_count <= '0;
      in_flight <= '0;
      staged <= '0;
      commit_busy <= 1'b0;
      commit_index <= '0;
      truncating <= 1'b0;
      byte_count <= '0;
      wr_ptr <= '0;
    end else begin
      if (reserve_valid) begin
        order_tail <= order_tail + 1'b1;
        in_flight[reserve_tag] <= 1'b1;
      end
      if (record_valid) begin
        staged[record_tag] <= 1'b1;
      end
      order_count <= order_count + ORDER_COUNT_W'(reserve_valid) - ORDER_COUNT_W'(commit_done);

      if (commit_start) begin
        commit_busy  <= 1'b1;
        commit_index <= '0;
      end else if (commit_busy) begin
        commit_index <= commit_index + 1'b1;
      end

      if (commit_done) begin
        commit_busy <= 1'b0;
        order_head <= order_head + 1'b1;
        in_flight[head_tag] <= 1'b0;
        staged[head_tag] <= 1'b0;
        truncating <= 1'b0;
        byte_count <= '0;
      end else begin
        if (payload_drop) begin
          truncating <= 1'b1;
        end
        if (payload_write) begin
          byte_count <= byte_count + BYTES_W'(words.keep[0]) + BYTES_W'(words.keep[1]) +
              BYTES_W'(words.keep[2]) + BYTES_W'(words.keep[3]);
        end
      end

      if (ram_wr_en) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reserve_valid) begin
      order[order_tail] <= reserve_tag;
    end
  end

  // Space accounting
  // Free words exclude the 8 reserved for every record in flight. A record's
  // words move from reserved to held as they are written, so only payload,
  // reservations and host beats change the free count.
  assign host_pop = m_axis_tvalid && m_axis_tready;
  assign free_next = free_words - LEVEL_W'(payload_write) -
      (reserve_valid ? RECORD_SPACE : '0) + LEVEL_W'(host_pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_words <= FULL_LEVEL;
      held_words <= '0;
      payload_room <= 1'b1;
      space_ok <= 1'b1;
    end else begin
      free_words <= free_next;
      held_words <= held_words + LEVEL_W'(ram_wr_en) - LEVEL_W'(host_pop);
      payload_room <= (free_next >= PAYLOAD_SPACE);
      space_ok <= (free_next >= RECORD_SPACE);
    end
  end

  assign out_words = OUT_WORDS_W'(held_words);

  // Record written event
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written.valid <= 1'b0;
    end else begin
      written.valid <= commit_done;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_done) begin
      written.tag  <= head_tag;
      written.data <= final_record.w0;
    end
  end

  // Record staging, one entry per tag
  dvr_ram_2p #(
      .WIDTH  (RECORD_BITS),
      .DEPTH  (MAX_PACKETS),
      .OUT_REG(1'b0)
  ) u_staging (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (record_valid),
      .wr_addr(record_tag),
      .wr_data(record),
      .rd_en  (commit_start),
      .rd_addr(head_tag),
      .rd_data(staged_record)
  );

  // Ring of payload and record beats
  dvr_ram_2p #(
      .WIDTH  (BEAT_W),
      .DEPTH  (BUF_WORDS),
      .OUT_REG(1'b1)
  ) u_ring (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (ram_wr_en),
      .wr_addr(wr_ptr),
      .wr_data(wr_beat),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  dvr_outbuf_stream #(
      .ADDR_W(ADDR_W),
      .BEAT_W(BEAT_W)
  ) u_stream (
      .clk        (clk),
      .rst_n      (rst_n),
      .ring_write (ram_wr_en),
      .ram_rd_en  (ram_rd_en),
      .ram_rd_addr(ram_rd_addr),
      .ram_rd_data(ram_rd_data),
      .out_valid  (m_axis_tvalid),
      .out_ready  (m_axis_tready),
      .out_beat   (out_beat)
  );

  assign m_axis_tdata = out_beat.data;
  assign m_axis_tkeep = out_beat.keep;
  assign m_axis_tuser = out_beat.user;
  assign m_axis_tlast = out_beat.last;

endmodule
