// Bound checker for dvr_outbuf
module dvr_outbuf_chk
  import dvr_pkg::*;
#(
    parameter  int BUF_WORDS   = 2048,
    localparam int LEVEL_W     = $clog2(BUF_WORDS + 1) + 1,
    localparam int OUT_WORDS_W = 12
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   reserve_valid,
    input logic [      TAG_W-1:0] reserve_tag,
    input logic                   space_ok,
    input logic                   word_valid,
    input logic                   word_ready,
    input logic [      TAG_W-1:0] word_tag,
    input logic [            3:0] word_keep,
    input logic                   record_valid,
    input logic [      TAG_W-1:0] record_tag,
    input logic                   written_valid,
    input logic [OUT_WORDS_W-1:0] out_words,
    input logic                   m_axis_tvalid,
    input logic                   m_axis_tready,
    input logic [           31:0] m_axis_tdata,
    input logic [            3:0] m_axis_tkeep,
    input logic                   m_axis_tuser,
    input logic                   m_axis_tlast,
    input logic [    LEVEL_W-1:0] free_words,
    input logic [    LEVEL_W-1:0] held_words,
    input logic [            2:0] order_count,
    input logic [MAX_PACKETS-1:0] in_flight,
    input logic [MAX_PACKETS-1:0] staged,
    input logic                   head_valid,
    input logic [      TAG_W-1:0] head_tag,
    input logic                   commit_busy,
    input logic                   commit_done,
    input logic [            2:0] commit_index,
    input logic                   payload_write,
    input logic                   payload_drop,
    input logic                   truncating,
    input logic                   payload_room,
    input logic                   ram_wr_en,
    input logic [           37:0] wr_beat,
    input logic                   written_truncated
);

  localparam int HEAD_WAIT_MAX = RECORD_WORDS + 2;

  logic       beat;
  logic       after_reset = 1'b0;
  logic [3:0] record_pos;
  logic       partial_seen;
  logic [3:0] head_wait;
  logic       keep_contiguous;
  logic       stray_word;
  int         space_sum;

  assign beat = m_axis_tvalid && m_axis_tready;
  assign keep_contiguous = (m_axis_tkeep == 4'b0001) || (m_axis_tkeep == 4'b0011) ||
      (m_axis_tkeep == 4'b0111) || (m_axis_tkeep == 4'b1111);
  assign stray_word = word_valid && !in_flight[word_tag];

  // Stream framing state
  always_ff @(posedge clk) begin
    after_reset <= !rst_n;
    if (!rst_n) begin
      record_pos   <= '0;
      partial_seen <= 1'b0;
    end else if (beat) begin
      if (m_axis_tuser) begin
        record_pos   <= m_axis_tlast ? '0 : record_pos + 1'b1;
        partial_seen <= 1'b0;
      end else begin
        partial_seen <= (m_axis_tkeep != 4'hF);
      end
    end
  end

  // Wait of a word of the head packet
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_wait <= '0;
    end else if (word_valid && !word_ready && head_valid && (word_tag == head_tag)) begin
      head_wait <= head_wait + 1'b1;
    end else begin
      head_wait <= '0;
    end
  end

  // Words of the buffer: free, held, and reserved record words not yet written
  always_comb begin
    space_sum = int'(free_words) + int'(held_words) +
        RECORD_WORDS * (int'(order_count) - int'(commit_busy));
    if (commit_busy) begin
      space_sum = space_sum + RECORD_WORDS - int'(commit_index);
    end
  end

  // AXI4-Stream stability
  a_axis_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      {m_axis_tdata, m_axis_tkeep, m_axis_tuser, m_axis_tlast}
  ));
  a_axis_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_axis_tvalid));
  a_axis_known_beat :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> !$isunknown(
      {m_axis_tdata, m_axis_tkeep, m_axis_tuser, m_axis_tlast}
  ));
  a_axis_reset :
  assert property (@(posedge clk) after_reset |-> !m_axis_tvalid);

  // Framing
  a_record_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat && m_axis_tuser |-> m_axis_tkeep == 4'hF);
  a_record_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat && m_axis_tuser |-> m_axis_tlast == (record_pos == 4'(RECORD_WORDS - 1)));
  a_payload_last :
  assert property (@(posedge clk) disable iff (!rst_n) beat && !m_axis_tuser |-> !m_axis_tlast);
  a_payload_between :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat && !m_axis_tuser |-> record_pos == '0 && !partial_seen);
  a_payload_keep :
  assert property (@(posedge clk) disable iff (!rst_n) beat && !m_axis_tuser |-> keep_contiguous);

  // Requests from packet control
  a_reserve_space :
  assert property (@(posedge clk) disable iff (!rst_n)
      reserve_valid |-> space_ok && !in_flight[reserve_tag] &&
      order_count < 3'(MAX_PACKETS));
  a_record_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid |-> in_flight[record_tag] && !staged[record_tag]);
  a_word_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_valid |-> word_keep inside {4'b0001, 4'b0011, 4'b0111, 4'b1111});

  // Space accounting
  a_space_sum :
  assert property (@(posedge clk) disable iff (!rst_n) space_sum == BUF_WORDS);
  a_space_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      space_ok == (free_words >= LEVEL_W'(RECORD_WORDS)));
  a_out_words :
  assert property (@(posedge clk) disable iff (!rst_n) out_words == OUT_WORDS_W'(held_words));
  a_held_range :
  assert property (@(posedge clk) disable iff (!rst_n) held_words <= LEVEL_W'(BUF_WORDS));
  a_payload_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      payload_write |-> free_words >= LEVEL_W'(RECORD_WORDS + 1));
  a_truncation_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) truncating && !commit_done |=> truncating);
  a_truncated_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) truncating |-> !payload_write);

  // Payload input never waits long
  a_head_wait :
  assert property (@(posedge clk) disable iff (!rst_n) head_wait <= 4'(HEAD_WAIT_MAX));
  a_stray_taken :
  assert property (@(posedge clk) disable iff (!rst_n) stray_word |-> word_ready);

  // Record commit
  a_commit_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_busy |-> head_valid && staged[head_tag]);
  a_written_event :
  assert property (@(posedge clk) disable iff (!rst_n) written_valid == $past(commit_done));

  // Every ring write leaves as one host beat, in write order
  logic [37:0] beat_model[$];
  logic [37:0] beat_front;
  logic beat_model_empty;

  always_comb begin
    beat_model_empty = beat_model.size() == 0;
    beat_front = beat_model_empty ? '0 : beat_model[0];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_model.delete();
    end else begin
      if (beat && beat_model.size() != 0) void'(beat_model.pop_front());
      if (ram_wr_en) beat_model.push_back(wr_beat);
    end
  end

  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat |-> !beat_model_empty &&
      {m_axis_tuser, m_axis_tlast, m_axis_tkeep, m_axis_tdata} == beat_front);

  // A head word is dropped only without room or after an earlier drop, and the
  // record of the packet carries the flag
  a_drop_reason :
  assert property (@(posedge clk) disable iff (!rst_n) payload_drop |-> truncating || !payload_room);
  a_written_truncated :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_done |=> written_valid && written_truncated == $past(
      truncating
  ));

  c_truncate :
  cover property (@(posedge clk) disable iff (!rst_n) payload_drop && !truncating);
  c_space_low :
  cover property (@(posedge clk) disable iff (!rst_n) !space_ok);
  c_commit_waiting_word :
  cover property (@(posedge clk) disable iff (!rst_n) commit_busy && word_valid && !word_ready);
  c_stream_run :
  cover property (@(posedge clk) disable iff (!rst_n) beat ##1 beat ##1 beat ##1 beat);

endmodule

bind dvr_outbuf dvr_outbuf_chk #(
    .BUF_WORDS(BUF_WORDS)
) u_dvr_outbuf_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .reserve_valid    (reserve_valid),
    .reserve_tag      (reserve_tag),
    .space_ok         (space_ok),
    .word_valid       (words.valid),
    .word_ready       (words.ready),
    .word_tag         (words.tag),
    .word_keep        (words.keep),
    .record_valid     (record_valid),
    .record_tag       (record_tag),
    .written_valid    (written.valid),
    .out_words        (out_words),
    .m_axis_tvalid    (m_axis_tvalid),
    .m_axis_tready    (m_axis_tready),
    .m_axis_tdata     (m_axis_tdata),
    .m_axis_tkeep     (m_axis_tkeep),
    .m_axis_tuser     (m_axis_tuser),
    .m_axis_tlast     (m_axis_tlast),
    .free_words       (free_words),
    .held_words       (held_words),
    .order_count      (order_count),
    .in_flight        (in_flight),
    .staged           (staged),
    .head_valid       (head_valid),
    .head_tag         (head_tag),
    .commit_busy      (commit_busy),
    .commit_done      (commit_done),
    .commit_index     (commit_index),
    .payload_write    (payload_write),
    .payload_drop     (payload_drop),
    .truncating       (truncating),
    .payload_room     (payload_room),
    .ram_wr_en        (ram_wr_en),
    .wr_beat          (wr_beat),
    .written_truncated(written.data[23])
);
