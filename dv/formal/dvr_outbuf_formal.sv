// Output buffer with a 32-word ring. One watched ring write leaves as the host
// beat of the same ordinal, one watched record leaves unchanged but for its
// truncation flag and byte count, and records leave in reservation order.
module dvr_outbuf_formal
  import dvr_pkg::*;
#(
    parameter int BUF_WORDS  = 32,
    parameter bit STRENGTHEN = 1'b1
) (
    input logic                clk,
    input logic                rst_n,
    input logic                reserve_valid,
    input logic                record_valid,
    input logic    [TAG_W-1:0] record_tag,
    input record_t             record,
    input logic                word_valid,
    input logic    [     31:0] word_data,
    input logic    [      3:0] word_keep,
    input logic    [TAG_W-1:0] word_tag,
    input logic                m_axis_tready,
    input logic                watch_pick
);

  localparam int ADDR_W = $clog2(BUF_WORDS);
  localparam int COUNT_W = ADDR_W + 2;
  localparam int BEAT_W = 38;

  dvr_word_if words ();
  dvr_event_if written ();

  logic [TAG_W-1:0] reserve_tag;
  logic space_ok;
  logic [11:0] out_words;
  logic m_axis_tvalid;
  logic [31:0] m_axis_tdata;
  logic [3:0] m_axis_tkeep;
  logic m_axis_tuser;
  logic m_axis_tlast;

  assign words.valid = word_valid;
  assign words.data  = word_data;
  assign words.keep  = word_keep;
  assign words.last  = 1'b0;
  assign words.tag   = word_tag;

  dvr_outbuf #(
      .BUF_WORDS(BUF_WORDS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .reserve_valid(reserve_valid),
      .reserve_tag  (reserve_tag),
      .space_ok     (space_ok),
      .words        (words),
      .record_valid (record_valid),
      .record_tag   (record_tag),
      .record       (record),
      .written      (written),
      .out_words    (out_words),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast)
  );

  // Packet control as packet control behaves: tags in turn, one reservation per
  // free entry while space lasts, one record per reserved tag
  logic started = 1'b0;
  logic [TAG_W-1:0] alloc;
  logic [MAX_PACKETS-1:0] busy;
  logic [MAX_PACKETS-1:0] recorded;

  assign reserve_tag = alloc;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      alloc <= '0;
      busy <= '0;
      recorded <= '0;
    end else begin
      if (written.valid) busy[written.tag] <= 1'b0;
      if (record_valid) recorded[record_tag] <= 1'b1;
      if (reserve_valid) begin
        alloc <= alloc + 1'b1;
        busy[alloc] <= 1'b1;
        recorded[alloc] <= 1'b0;
      end
    end
  end

  always_comb begin
    if (!started) assume (!rst_n);
    if (reserve_valid) assume (space_ok && !busy[alloc]);
    if (record_valid) assume (busy[record_tag] && !recorded[record_tag]);
    if (word_valid) assume (word_keep inside {4'b0001, 4'b0011, 4'b0111, 4'b1111});
  end

  // Ordinals of ring writes, host beats, reservations and written records
  logic host_pop;
  logic [COUNT_W-1:0] write_count;
  logic [COUNT_W-1:0] pop_count;
  logic [2:0] reserve_count;
  logic [2:0] written_count;

  assign host_pop = m_axis_tvalid && m_axis_tready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_count <= '0;
      pop_count <= '0;
      reserve_count <= '0;
      written_count <= '0;
    end else begin
      write_count <= write_count + COUNT_W'(dut.ram_wr_en);
      pop_count <= pop_count + COUNT_W'(host_pop);
      reserve_count <= reserve_count + 3'(reserve_valid);
      written_count <= written_count + 3'(written.valid);
    end
  end

  // Watched ring write
  logic beat_watching;
  logic [COUNT_W-1:0] beat_ordinal;
  logic [BEAT_W-1:0] beat_expected;
  logic [BEAT_W-1:0] beat_in;
  logic [BEAT_W-1:0] beat_out;

  assign beat_in  = dut.commit_busy ? dut.wr_beat : {1'b0, 1'b0, word_keep, word_data};
  assign beat_out = {m_axis_tuser, m_axis_tlast, m_axis_tkeep, m_axis_tdata};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_watching <= 1'b0;
    end else if (!beat_watching && dut.ram_wr_en && watch_pick) begin
      beat_watching <= 1'b1;
      beat_ordinal  <= write_count;
      beat_expected <= beat_in;
    end else if (host_pop && pop_count == beat_ordinal) begin
      beat_watching <= 1'b0;
    end
  end

  // Watched reservation and its record
  logic tag_watching;
  logic [2:0] tag_ordinal;
  logic [TAG_W-1:0] tag_watched;
  logic record_seen;
  record_t record_watched;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_watching <= 1'b0;
      record_seen  <= 1'b0;
    end else if (!tag_watching && reserve_valid && watch_pick) begin
      tag_watching <= 1'b1;
      tag_ordinal  <= reserve_count;
      tag_watched  <= reserve_tag;
      record_seen  <= 1'b0;
    end else if (tag_watching) begin
      if (record_valid && record_tag == tag_watched) begin
        record_seen <= 1'b1;
        record_watched <= record;
      end
      if (written.valid && written_count == tag_ordinal) tag_watching <= 1'b0;
    end
  end

  // Payload of the head packet: words dropped and bytes written
  logic head_take;
  logic head_dropped;
  logic [BYTES_W-1:0] head_bytes;
  logic [BYTES_W-1:0] keep_bytes;

  assign head_take = words.valid && words.ready && dut.head_valid && !dut.commit_busy &&
      words.tag == dut.head_tag;
  assign keep_bytes = BYTES_W'(word_keep[0]) + BYTES_W'(word_keep[1]) + BYTES_W'(word_keep[2]) +
      BYTES_W'(word_keep[3]);

  always_ff @(posedge clk) begin
    if (!rst_n || dut.commit_done) begin
      head_dropped <= 1'b0;
      head_bytes   <= '0;
    end else if (head_take) begin
      if (dut.ram_wr_en) head_bytes <= head_bytes + keep_bytes;
      else head_dropped <= 1'b1;
    end
  end

  // Record beat being committed
  record_t committed;
  logic [31:0] record_word;

  always_comb begin
    committed = record_watched;
    committed.w0.truncated = head_dropped;
    committed.w3.bytes = head_bytes;
    record_word = committed[32*dut.commit_index+:32];
  end

  always_comb begin
    if (started && rst_n) begin
      // No beat lost, duplicated or reordered
      assert (COUNT_W'(write_count - pop_count) <= COUNT_W'(BUF_WORDS));
      if (beat_watching)
        assert (COUNT_W'(beat_ordinal - pop_count) < COUNT_W'(write_count - pop_count));
      if (beat_watching && host_pop && pop_count == beat_ordinal)
        assert (beat_out == beat_expected);

      // Records in reservation order, each with its own contents
      if (tag_watching && written.valid && written_count == tag_ordinal) begin
        assert (written.tag == tag_watched);
      end
      if (tag_watching && dut.commit_busy && dut.head_tag == tag_watched) begin
        assert (record_seen);
        assert (dut.wr_beat.data == record_word);
        assert (dut.wr_beat.user && dut.wr_beat.keep == 4'hF);
        assert (dut.wr_beat.last == (dut.commit_index == 3'(RECORD_WORDS - 1)));
      end

      // A word of the head packet is dropped only for want of space or after an
      // earlier drop of its packet, and the record carries the drop
      if (head_take && !dut.ram_wr_en) begin
        assert (dut.free_words < 7'(RECORD_WORDS + 1) || head_dropped);
      end
      assert (dut.truncating == head_dropped);
      assert (dut.byte_count == head_bytes);
    end
  end

  // Where the beats of the ring are: unread, in a ring read, in the prefetch
  // queue or its store, or in the output register
  logic [COUNT_W-1:0] read_count;
  logic [COUNT_W-1:0] arrive_count;
  logic [COUNT_W-1:0] load_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_count   <= '0;
      arrive_count <= '0;
      load_count   <= '0;
    end else begin
      read_count   <= read_count + COUNT_W'(dut.u_stream.ram_rd_en);
      arrive_count <= arrive_count + COUNT_W'(dut.u_stream.arrive);
      load_count   <= load_count + COUNT_W'(dut.u_stream.load);
    end
  end

  logic [COUNT_W-1:0] ahead_read;
  logic [COUNT_W-1:0] ahead_arrive;
  logic [COUNT_W-1:0] ahead_load;
  logic [1:0] store_slot;

  assign ahead_read = beat_ordinal - read_count;
  assign ahead_arrive = beat_ordinal - arrive_count;
  assign ahead_load = beat_ordinal - load_count;
  assign store_slot = 2'(dut.u_stream.u_prefetch.rd_ptr) +
      2'(ahead_load - COUNT_W'(dut.u_stream.u_prefetch.queue_count));

  always_comb begin
    if (STRENGTHEN && started && rst_n) begin
      assert (dut.wr_ptr == ADDR_W'(write_count));
      assert (dut.u_stream.rd_ptr == ADDR_W'(read_count));
      assert (dut.held_words == 7'(write_count - pop_count));
      assert (COUNT_W'(dut.u_stream.unread) == COUNT_W'(write_count - read_count));
      assert (COUNT_W'(read_count - arrive_count) ==
              COUNT_W'(dut.u_stream.reading[0]) + COUNT_W'(dut.u_stream.reading[1]));
      assert (COUNT_W'(arrive_count - load_count) == COUNT_W'(dut.u_stream.u_prefetch.count));
      assert (COUNT_W'(load_count - pop_count) == COUNT_W'(m_axis_tvalid));
      assert (dut.u_stream.credit_used == 3'(COUNT_W'(read_count - load_count)));
      assert (dut.u_stream.u_prefetch.count <= 3'd4);
      assert (dut.u_stream.u_prefetch.store_count <= 3'd4);
      assert (4'(dut.u_stream.u_prefetch.count) ==
              4'(dut.u_stream.u_prefetch.store_count) + 4'(dut.u_stream.u_prefetch.queue_count));
      assert (dut.u_stream.u_prefetch.wr_ptr ==
              2'(dut.u_stream.u_prefetch.rd_ptr + 2'(dut.u_stream.u_prefetch.store_count)));
      assert (dut.u_stream.u_prefetch.queue_count <= 2'd2);
      assert (dut.u_stream.u_prefetch.queue_count == 2'(dut.u_stream.u_prefetch.filled[0]) +
              2'(dut.u_stream.u_prefetch.filled[1]) + 2'(dut.u_stream.u_prefetch.in_flight[0]));
      if (dut.u_stream.u_prefetch.queue_count < 2'd2) assert (!dut.u_stream.u_prefetch.filled[1]);
      assert (dut.u_stream.u_prefetch.out_valid == dut.u_stream.u_prefetch.filled[0]);
      assert (dut.u_stream.u_prefetch.full == (dut.u_stream.u_prefetch.count == 3'd4));
      assert (dut.u_stream.u_prefetch.empty == (dut.u_stream.u_prefetch.count == 3'd0));

      if (beat_watching) begin
        if (ahead_read < COUNT_W'(write_count - read_count)) begin
          assert (dut.u_ring.g_array.mem[ADDR_W'(beat_ordinal)] == beat_expected);
        end
        if (ahead_arrive == '0 && dut.u_stream.reading[1]) begin
          assert (dut.u_ring.rd_data == beat_expected);
        end
        if (ahead_arrive == COUNT_W'(dut.u_stream.reading[1]) && dut.u_stream.reading[0]) begin
          assert (dut.u_ring.read_word == beat_expected);
        end
        if (ahead_load < COUNT_W'(dut.u_stream.u_prefetch.count)) begin
          if (ahead_load < COUNT_W'(dut.u_stream.u_prefetch.queue_count)) begin
            if (dut.u_stream.u_prefetch.filled[ahead_load[0]]) begin
              assert (dut.u_stream.u_prefetch.queue[ahead_load[0]] == beat_expected);
            end else begin
              assert (dut.u_stream.u_prefetch.in_flight[0]);
              assert (dut.u_stream.u_prefetch.store_read_data == beat_expected);
            end
          end else begin
            assert (dut.u_stream.u_prefetch.g_flops.mem[store_slot] == beat_expected);
          end
        end
        if (m_axis_tvalid && beat_ordinal == pop_count) assert (beat_out == beat_expected);
      end

      // Space: free, held and reserved words add up to the ring
      assert (int'(dut.free_words) + int'(dut.held_words) +
              RECORD_WORDS * (int'(dut.order_count) - int'(dut.commit_busy)) +
              (dut.commit_busy ? RECORD_WORDS - int'(dut.commit_index) : 0) == BUF_WORDS);
      assert (dut.free_words <= 7'(BUF_WORDS));
      assert (dut.payload_room == (dut.free_words >= 7'(RECORD_WORDS + 1)));
      assert (space_ok == (dut.free_words >= 7'(RECORD_WORDS)));

      // Tags in turn, records staged by tag
      assert (alloc == TAG_W'(reserve_count));
      assert (dut.order_tail == TAG_W'(reserve_count));
      assert (dut.order_head == TAG_W'(written_count + 3'(written.valid)));
      assert (dut.order_count == 3'(reserve_count - written_count - 3'(written.valid)));
      assert (dut.order_count <= 3'(MAX_PACKETS));
      for (int t = 0; t < MAX_PACKETS; t++) begin
        assert (dut.in_flight[t] == (busy[t] && !(written.valid && written.tag == TAG_W'(t))));
        if (dut.in_flight[t]) assert (dut.order[t] == TAG_W'(t));
        assert (dut.in_flight[t] == (3'(TAG_W'(TAG_W'(t) - dut.order_head)) < dut.order_count));
        if (dut.staged[t]) assert (dut.in_flight[t] && recorded[t]);
        if (busy[t] && !dut.in_flight[t]) assert (!recorded[t] || !dut.staged[t]);
      end
      if (written.valid) assert (busy[written.tag] && !dut.commit_busy);
      assert ($countones(busy) == int'(dut.order_count) + int'(written.valid));
      if (written.valid) assert (written.tag == TAG_W'(written_count));
      if (dut.commit_busy) assert (dut.head_valid && dut.staged[dut.head_tag]);
      if (tag_watching) begin
        assert (tag_watched == TAG_W'(tag_ordinal));
        assert (busy[tag_watched]);
        assert (recorded[tag_watched] == record_seen);
        assert (3'(tag_ordinal - written_count) < 3'(reserve_count - written_count));
        if (!(written.valid && written.tag == tag_watched)) begin
          assert (dut.staged[tag_watched] == record_seen);
        end
        if (record_seen) assert (dut.u_staging.g_array.mem[tag_watched] == record_watched);
        if (dut.commit_busy && dut.head_tag == tag_watched) begin
          assert (dut.staged_record == record_watched);
        end
      end
    end
  end

  // Word 0 of a written record
  record_w0_t written_w0;

  assign written_w0 = record_w0_t'(written.data);

  // Reachability
  always_comb begin
    if (started && rst_n) begin
      cover (beat_watching && host_pop && pop_count == beat_ordinal && m_axis_tuser && !m_axis_tlast);
      cover (tag_watching && written.valid && written_count == tag_ordinal && tag_ordinal == 3'd1 &&
             written_w0.truncated);
      cover (dut.commit_done && dut.truncating);
    end
  end

endmodule
