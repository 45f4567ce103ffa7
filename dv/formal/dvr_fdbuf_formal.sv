// FD buffer with two pipelines: no bin lands in a slot that readers own, a held
// slot always has an owner, and the last release frees it
module dvr_fdbuf_formal
  import dvr_pkg::*;
#(
    parameter int NUM_CHAINS = 4,
    parameter int BURST_BINS = FFT_SIZE,
    parameter bit STRENGTHEN = 1'b1
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic       [  NUM_CHAINS-1:0]                chain_mask,
    input logic       [NUM_CHAINS/2-1:0]                bin_valid,
    input burst_tag_t                                   bin_tag     [NUM_CHAINS/2],
    input logic       [NUM_CHAINS/2-1:0][    EXP_W-1:0] bin_exponent,
    input bin_t                                         bin_data,
    input logic       [             2:0]                req_valid,
    input logic       [             2:0]                req_release,
    input logic       [             2:0][          2:0] req_slot,
    input logic       [             2:0][BIN_IDX_W-1:0] req_bin,
    input logic                                         chest_priority,
    input logic                                         flush_valid,
    input logic       [       TAG_W-1:0]                flush_tag,
    input logic                                         boundary_valid,
    input logic       [       TAG_W-1:0]                boundary_tag
);

  localparam int PIPES = NUM_CHAINS / 2;
  localparam int SLOTS = 8;
  localparam int SLOT_W = 3;
  localparam int READERS = 3;
  localparam int DESC_W = TAG_W + 3 + SYM_W + SLIP_W + EXP_W;

  // Slot states as the unit encodes them
  localparam logic [1:0] SLOT_FREE = 2'd0;
  localparam logic [1:0] SLOT_FILL = 2'd1;
  localparam logic [1:0] SLOT_HELD = 2'd2;

  dvr_bin_if spectrum[PIPES] ();
  dvr_fdrd_if #(.NUM_CHAINS(NUM_CHAINS)) chest_rd ();
  dvr_fdrd_if #(.NUM_CHAINS(NUM_CHAINS)) track_rd ();
  dvr_fdrd_if #(.NUM_CHAINS(NUM_CHAINS)) det_rd ();
  dvr_pkt_if pkt ();
  dvr_event_if done ();
  dvr_event_if overrun ();
  dvr_event_if boundary ();

  logic [SLOTS-1:0] slot_full;
  logic [SLOTS-1:0][DESC_W-1:0] slot_desc;
  logic [SLOT_W:0] free_count;
  logic slot_available;
  logic [BIN_IDX_W-1:0] bin_count[PIPES];

  for (genvar p = 0; p < PIPES; p++) begin : g_pipe
    assign spectrum[p].valid = bin_valid[p];
    assign spectrum[p].data = bin_data;
    assign spectrum[p].index = bin_count[p];
    assign spectrum[p].last = bin_count[p] == BIN_IDX_W'(BURST_BINS - 1);
    assign spectrum[p].tag = bin_tag[p];
    assign spectrum[p].exponent = bin_exponent[p];
    assign spectrum[p].overflow = 1'b0;
  end

  assign chest_rd.req_valid = req_valid[0];
  assign chest_rd.req_release = req_release[0];
  assign chest_rd.req_slot = req_slot[0];
  assign chest_rd.req_bin = req_bin[0];
  assign chest_rd.req_priority = chest_priority;
  assign track_rd.req_valid = req_valid[1];
  assign track_rd.req_release = req_release[1];
  assign track_rd.req_slot = req_slot[1];
  assign track_rd.req_bin = req_bin[1];
  assign det_rd.req_valid = req_valid[2];
  assign det_rd.req_release = req_release[2];
  assign det_rd.req_slot = req_slot[2];
  assign det_rd.req_bin = req_bin[2];
  assign pkt.param_valid = 1'b0;
  assign pkt.param_tag = '0;
  assign pkt.param = '0;
  assign pkt.flush_valid = flush_valid;
  assign pkt.flush_tag = flush_tag;
  assign boundary.valid = boundary_valid;
  assign boundary.tag = boundary_tag;
  assign boundary.data = '0;

  dvr_fdbuf #(
      .NUM_CHAINS(NUM_CHAINS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .chain_mask    (chain_mask),
      .spectrum      (spectrum),
      .chest_rd      (chest_rd),
      .track_rd      (track_rd),
      .det_rd        (det_rd),
      .pkt           (pkt),
      .boundary      (boundary),
      .done          (done),
      .overrun       (overrun),
      .slot_full     (slot_full),
      .slot_desc     (slot_desc),
      .free_count    (free_count),
      .slot_available(slot_available)
  );

  logic started = 1'b0;
  logic [NUM_CHAINS-1:0] past_mask;
  burst_tag_t burst_held[PIPES];

  always_ff @(posedge clk) begin
    started   <= 1'b1;
    past_mask <= chain_mask;
    for (int p = 0; p < PIPES; p++) begin
      if (!rst_n) bin_count[p] <= '0;
      else if (bin_valid[p])
        bin_count[p] <= bin_count[p] == BIN_IDX_W'(BURST_BINS - 1) ? '0 : bin_count[p] + 1'b1;
      if (bin_valid[p] && bin_count[p] == '0) burst_held[p] <= bin_tag[p];
    end
  end

  // Environment: a fixed chain mask, 64 bins per burst of one chain of the
  // pipeline, one tag per burst, and readers that touch only slots they own.
  // Disabled chains send bursts as the window unit does.
  always_comb begin
    if (!started) assume (!rst_n);
    if (started) assume (chain_mask == past_mask);
    assume (chain_mask != '0);
    for (int p = 0; p < PIPES; p++) begin
      assume (bin_tag[p].kind inside {SYM_T1, SYM_T2, SYM_HDR, SYM_TRAIN, SYM_DATA});
      assume (int'(bin_tag[p].chain) / 2 == p);
      assume (bin_tag[p].index < SYM_W'(4));
      if (bin_count[p] != '0) begin
        assume (bin_tag[p] == burst_held[p]);
      end
    end
    if (started && rst_n) begin
      // No chain twice into one symbol
      for (int p = 0; p < PIPES; p++) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (bin_valid[p] && bin_count[p] == '0 && dut.match[p][s]) begin
            assume (!dut.landed[s][bin_tag[p].chain]);
          end
        end
      end
      for (int r = 0; r < READERS; r++) begin
        if (req_valid[r]) begin
          assume (dut.state[req_slot[r]] == SLOT_HELD && dut.owners[req_slot[r]][r]);
        end
      end
    end
  end

  // Last release of each slot in the previous cycle
  logic [SLOTS-1:0] last_release;
  logic [SLOTS-1:0] released;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      last_release[s] = dut.release_fire && dut.release_slot == SLOT_W'(s) &&
          dut.state[s] == SLOT_HELD &&
          dut.owners[s] == READERS'(1 << dut.release_reader);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) released <= '0;
    else released <= last_release;
  end

  // Readers of a kind
  function automatic logic [READERS-1:0] readers_of(input sym_kind_e kind);
    return (kind == SYM_HDR || kind == SYM_DATA) ? 3'b110 : 3'b001;
  endfunction

  always_comb begin
    if (started && rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        // The properties: no write into a held slot, an owner for every held slot,
        // and a free slot after its last release
        for (int p = 0; p < PIPES; p++) begin
          if (dut.writing[p] && dut.write_slot[p] == SLOT_W'(s)) assert (dut.state[s] != SLOT_HELD);
        end
        if (dut.state[s] == SLOT_HELD) assert (dut.owners[s] != '0);
        if (released[s]) assert (dut.state[s] == SLOT_FREE);

        // Strengthening
        if (STRENGTHEN) begin
          assert (dut.state[s] != 2'd3);
          if (dut.state[s] == SLOT_FREE) assert (dut.owners[s] == '0);
          if (dut.state[s] != SLOT_FREE) begin
            assert ((dut.owners[s] & ~readers_of(dut.desc[s].kind)) == '0);
          end
          if (dut.state[s] == SLOT_FILL) begin
            assert (dut.owners[s] == readers_of(dut.desc[s].kind));
          end
        end
      end
      if (STRENGTHEN) begin
        for (int p = 0; p < PIPES; p++) begin
          assert (dut.in_burst[p] == (bin_count[p] != '0));
          if (dut.in_burst[p] && !dut.dropping[p]) begin
            assert (dut.state[dut.burst_slot[p]] == SLOT_FILL);
            assert (dut.desc[dut.burst_slot[p]].tag == burst_held[p].tag);
            assert (dut.desc[dut.burst_slot[p]].kind == burst_held[p].kind);
            assert (dut.desc[dut.burst_slot[p]].index == burst_held[p].index);
            assert (dut.burst_tag[p] == burst_held[p].tag);
            assert (!dut.landed[dut.burst_slot[p]][burst_held[p].chain]);
          end
          if (dut.in_burst[p]) assert (dut.burst_tag[p] == burst_held[p].tag);
          if (dut.in_burst[p] && !chain_mask[burst_held[p].chain]) assert (dut.dropping[p]);
        end
      end
    end
  end

  // Reachability
  always_comb begin
    if (started && rst_n) begin
      cover (released != '0 && dut.writing != '0);
      cover (free_count == '0 && dut.writing != '0);
      cover (dut.release_fire && !last_release[dut.release_slot]);
    end
  end

endmodule
