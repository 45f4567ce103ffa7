// Frequency-domain buffer: eight symbol slots of 64 bins in one 2-port RAM per
// chain. A burst's first bin joins the slot that is filling for the same
// tag, kind and index, or takes the lowest free slot, and the slot completes
// once every enabled chain has landed. Readers named by the symbol kind own a
// completed slot until each of them releases it, and one round-robin read
// per cycle serves the chest, tracker and detector ports, with a chest read
// that asks for priority granted at once.
module dvr_fdbuf
  import dvr_pkg::*;
#(
    parameter  int NUM_CHAINS = MAX_CHAINS,
    localparam int PIPES      = NUM_CHAINS / 2,
    localparam int SLOTS      = 8,
    localparam int SLOT_W     = $clog2(SLOTS),
    localparam int DESC_W     = TAG_W + 3 + SYM_W + SLIP_W + EXP_W
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic                       [NUM_CHAINS-1:0]             chain_mask,
           dvr_bin_if.dst                                           spectrum      [PIPES],
           dvr_fdrd_if.priority_buffer                              chest_rd,
           dvr_fdrd_if.buffer                                       track_rd,
           dvr_fdrd_if.buffer                                       det_rd,
           dvr_pkt_if.unit                                          pkt,
           dvr_event_if.dst                                         boundary,
           dvr_event_if.src                                         done,
           dvr_event_if.src                                         overrun,
    output logic                       [     SLOTS-1:0]             slot_full,
    output logic                       [     SLOTS-1:0][DESC_W-1:0] slot_desc,
    output logic                       [      SLOT_W:0]             free_count,
    output logic                                                    slot_available
);

  localparam int READERS = 3;
  localparam int CHEST = 0;
  localparam int TRACK = 1;
  localparam int DET = 2;
  localparam int ADDR_W = SLOT_W + BIN_IDX_W;
  localparam int READ_LATENCY = 2;

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_FILL,
    SLOT_HELD
  } slot_state_e;

  typedef struct packed {
    logic [TAG_W-1:0]         tag;
    sym_kind_e                kind;
    logic [SYM_W-1:0]         index;
    logic signed [SLIP_W-1:0] slips;
    logic [EXP_W-1:0]         exponent;
  } desc_t;

  slot_state_e state[SLOTS];
  desc_t desc[SLOTS];
  logic [NUM_CHAINS-1:0] landed[SLOTS];
  logic [READERS-1:0] owners[SLOTS];
  logic [SLOTS-1:0] announce;

  // Readers by symbol kind
  function automatic logic [READERS-1:0] kind_owners(input sym_kind_e kind);
    case (kind)
      SYM_HDR, SYM_DATA: return READERS'((1 << TRACK) | (1 << DET));
      default: return READERS'(1 << CHEST);
    endcase
  endfunction

  // Burst framing per pipeline
  logic [PIPES-1:0] bin_valid;
  logic [PIPES-1:0] bin_last;
  burst_tag_t pipe_tag[PIPES];
  logic [EXP_W-1:0] pipe_exponent[PIPES];
  logic [PIPES-1:0] in_burst;
  logic [PIPES-1:0] dropping;
  logic [SLOT_W-1:0] burst_slot[PIPES];
  logic [TAG_W-1:0] burst_tag[PIPES];
  logic [PIPES-1:0] first;
  logic [PIPES-1:0] flushed;
  logic [PIPES-1:0] chain_on;

  for (genvar p = 0; p < PIPES; p++) begin : g_pipe_io
    assign spectrum[p].ready = 1'b1;
    assign bin_valid[p] = spectrum[p].valid;
    assign bin_last[p] = spectrum[p].last;
    assign pipe_tag[p] = spectrum[p].tag;
    assign pipe_exponent[p] = spectrum[p].exponent;
  end

  // A burst that was already in the FFT when its tag was flushed comes out
  // after the flush. It must not take a slot, because no reader takes that
  // tag any more and the slot would stay filling until the tag's next packet
  // joined it. The tag stays flushed until the next fine boundary names it.
  logic [MAX_PACKETS-1:0] tag_flushed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_flushed <= '0;
    end else begin
      if (boundary.valid) tag_flushed[boundary.tag] <= 1'b0;
      if (pkt.flush_valid) tag_flushed[pkt.flush_tag] <= 1'b1;
    end
  end

  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      first[p] = bin_valid[p] && !in_burst[p];
      flushed[p] = (pkt.flush_valid && pkt.flush_tag == pipe_tag[p].tag) ||
          tag_flushed[pipe_tag[p].tag];
    end
  end

  // The window unit sends every chain, and a disabled chain's burst is dropped
  // whole. Letting it in would open a second slot for its symbol once the
  // enabled chains have completed the first, and that slot would never complete.
  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      chain_on[p] = 1'b0;
      for (int c = 2 * p; c < 2 * p + 2 && c < NUM_CHAINS; c++) begin
        if (pipe_tag[p].chain == CHAIN_W'(c)) chain_on[p] = chain_mask[c];
      end
    end
  end

  // Slot lookup for first bins
  logic [SLOTS-1:0] match[PIPES];
  logic [PIPES-1:0] has_match;
  logic [SLOT_W-1:0] match_slot[PIPES];
  logic [SLOTS-1:0] free_mask;
  logic [SLOTS-1:0] fill_mask;
  logic [SLOTS-1:0] free_after_first;
  logic [SLOT_W-1:0] free_slot[2];
  logic [1:0] free_found;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      free_mask[s] = state[s] == SLOT_FREE;
      fill_mask[s] = state[s] == SLOT_FILL;
    end

    for (int p = 0; p < PIPES; p++) begin
      has_match[p]  = 1'b0;
      match_slot[p] = '0;
      for (int s = 0; s < SLOTS; s++) begin
        match[p][s] = fill_mask[s] && desc[s].tag == pipe_tag[p].tag &&
            desc[s].kind == pipe_tag[p].kind && desc[s].index == pipe_tag[p].index;
      end
      for (int s = SLOTS - 1; s >= 0; s--) begin
        if (match[p][s]) begin
          has_match[p]  = 1'b1;
          match_slot[p] = SLOT_W'(s);
        end
      end
    end

    free_found[0] = 1'b0;
    free_slot[0]  = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (free_mask[s]) begin
        free_found[0] = 1'b1;
        free_slot[0]  = SLOT_W'(s);
      end
    end
    free_after_first = free_mask;
    free_after_first[free_slot[0]] = 1'b0;
    free_found[1] = 1'b0;
    free_slot[1] = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (free_after_first[s]) begin
        free_found[1] = 1'b1;
        free_slot[1]  = SLOT_W'(s);
      end
    end
  end

  // Allocation, at most one new slot per pipeline and cycle
  logic [PIPES-1:0] allocate;
  logic [PIPES-1:0] start_ok;
  logic [PIPES-1:0] start_overrun;
  logic [SLOT_W-1:0] start_slot[PIPES];

  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      allocate[p] = 1'b0;
      start_ok[p] = 1'b0;
      start_overrun[p] = 1'b0;
      start_slot[p] = match_slot[p];
      if (first[p] && !flushed[p] && chain_on[p]) begin
        if (has_match[p]) begin
          start_ok[p] = 1'b1;
        end else if (p == 1 && allocate[0] && pipe_tag[0].tag == pipe_tag[p].tag &&
                     pipe_tag[0].kind == pipe_tag[p].kind &&
                     pipe_tag[0].index == pipe_tag[p].index) begin
          start_ok[p]   = 1'b1;
          start_slot[p] = start_slot[0];
        end else if (p == 1 && allocate[0]) begin
          allocate[p] = free_found[1];
          start_ok[p] = free_found[1];
          start_overrun[p] = !free_found[1];
          start_slot[p] = free_slot[1];
        end else begin
          allocate[p] = free_found[0];
          start_ok[p] = free_found[0];
          start_overrun[p] = !free_found[0];
          start_slot[p] = free_slot[0];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PIPES; p++) begin
      if (!rst_n) begin
        in_burst[p] <= 1'b0;
        dropping[p] <= 1'b0;
      end else begin
        if (bin_valid[p]) in_burst[p] <= !bin_last[p];
        if (first[p]) dropping[p] <= !start_ok[p];
        else if (in_burst[p] && pkt.flush_valid && pkt.flush_tag == burst_tag[p])
          dropping[p] <= 1'b1;
      end
    end
  end

  // The tag is kept because a flush can land in a hole of the burst
  always_ff @(posedge clk) begin
    for (int p = 0; p < PIPES; p++) begin
      if (first[p]) begin
        burst_slot[p] <= start_slot[p];
        burst_tag[p]  <= pipe_tag[p].tag;
      end
    end
  end

  // Bin writes, one RAM per chain fed by its pipeline
  logic [ PIPES-1:0] writing;
  logic [SLOT_W-1:0] write_slot[PIPES];
  logic [ PIPES-1:0] landing;

  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      writing[p] = first[p] ? start_ok[p] : (bin_valid[p] && !dropping[p] && !flushed[p]);
      write_slot[p] = first[p] ? start_slot[p] : burst_slot[p];
      landing[p] = writing[p] && bin_last[p];
    end
  end

  // Read arbitration, round robin after the last grant. A chest request with
  // req_priority is granted at once and takes the chest's turn early, so the
  // round robin then passes over the chest once. The chest asks for it at most
  // once between two of its reads granted in turn, which keeps the wait of
  // the other ports to three cycles.
  logic [READERS-1:0] req_valid;
  logic [READERS-1:0] req_release;
  logic [SLOT_W-1:0] req_slot[READERS];
  logic [BIN_IDX_W-1:0] req_bin[READERS];
  logic [READERS-1:0] grant;
  logic [$clog2(READERS)-1:0] last_grant;
  logic [$clog2(READERS)-1:0] grant_index;
  logic read_fire;
  logic urgent;
  logic early;
  logic chest_ahead;

  assign req_valid = {det_rd.req_valid, track_rd.req_valid, chest_rd.req_valid};
  assign req_release = {det_rd.req_release, track_rd.req_release, chest_rd.req_release};
  assign req_slot[CHEST] = chest_rd.req_slot;
  assign req_slot[TRACK] = track_rd.req_slot;
  assign req_slot[DET] = det_rd.req_slot;
  assign req_bin[CHEST] = chest_rd.req_bin;
  assign req_bin[TRACK] = track_rd.req_bin;
  assign req_bin[DET] = det_rd.req_bin;

  logic [READERS-1:0] turn_valid;
  logic [READERS-1:0] above_last;
  logic [READERS-1:0] candidates;
  logic [READERS-1:0] turn_grant;

  always_comb begin
    turn_valid = req_valid;
    if (chest_ahead && (req_valid & ~READERS'(1 << CHEST)) != '0) turn_valid[CHEST] = 1'b0;
    above_last = ~((READERS'(2) << last_grant) - READERS'(1));
    candidates = (turn_valid & above_last) != '0 ? turn_valid & above_last : turn_valid;
    turn_grant = candidates & ~(candidates - READERS'(1));
    grant = urgent ? READERS'(1 << CHEST) : turn_grant;
    grant_index = '0;
    for (int r = 0; r < READERS; r++) begin
      if (grant[r]) grant_index = $clog2(READERS)'(r);
    end
  end

  assign urgent = chest_rd.req_priority && chest_rd.req_valid;
  assign early = urgent && !turn_grant[CHEST];
  assign read_fire = |grant;
  assign chest_rd.req_ready = grant[CHEST];
  assign track_rd.req_ready = grant[TRACK];
  assign det_rd.req_ready = grant[DET];

  // The chest is port 0, so a grant at or below the last one has come round
  // past the chest's place and ends its early turn.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_grant  <= $clog2(READERS)'(READERS - 1);
      chest_ahead <= 1'b0;
    end else if (early) begin
      chest_ahead <= 1'b1;
    end else if (read_fire) begin
      last_grant <= grant_index;
      if (grant_index <= last_grant) chest_ahead <= 1'b0;
    end
  end

  // Release by the granted reader
  logic release_fire;
  logic [SLOT_W-1:0] release_slot;
  logic [$clog2(READERS)-1:0] release_reader;

  assign release_fire   = read_fire && req_release[grant_index];
  assign release_slot   = req_slot[grant_index];
  assign release_reader = grant_index;

  // Slot state
  logic [NUM_CHAINS-1:0] land_mask[SLOTS];
  logic [SLOTS-1:0] completing;
  logic [SLOTS-1:0] announce_pick;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      land_mask[s] = landed[s];
      for (int p = 0; p < PIPES; p++) begin
        if (landing[p] && write_slot[p] == SLOT_W'(s)) begin
          for (int c = 0; c < NUM_CHAINS; c++) begin
            if (pipe_tag[p].chain == CHAIN_W'(c)) land_mask[s][c] = 1'b1;
          end
        end
      end
      completing[s] = state[s] == SLOT_FILL && (land_mask[s] & chain_mask) == chain_mask &&
          !(pkt.flush_valid && pkt.flush_tag == desc[s].tag);
    end
    announce_pick = announce & ~(announce - 1'b1);
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (!rst_n) begin
        state[s] <= SLOT_FREE;
        landed[s] <= '0;
        owners[s] <= '0;
        announce[s] <= 1'b0;
      end else begin
        if (state[s] == SLOT_FILL) landed[s] <= land_mask[s];
        if (completing[s]) begin
          state[s] <= SLOT_HELD;
          announce[s] <= 1'b1;
        end else if (announce_pick[s]) begin
          announce[s] <= 1'b0;
        end

        if (release_fire && release_slot == SLOT_W'(s) && state[s] == SLOT_HELD) begin
          owners[s][release_reader] <= 1'b0;
          if ((owners[s] & ~(READERS'(1) << release_reader)) == '0) state[s] <= SLOT_FREE;
        end

        for (int p = 0; p < PIPES; p++) begin
          if (allocate[p] && start_slot[p] == SLOT_W'(s)) begin
            state[s] <= SLOT_FILL;
            landed[s] <= '0;
            owners[s] <= kind_owners(pipe_tag[p].kind);
            announce[s] <= 1'b0;
          end
        end

        if (pkt.flush_valid && pkt.flush_tag == desc[s].tag && state[s] != SLOT_FREE) begin
          state[s] <= SLOT_FREE;
          owners[s] <= '0;
          announce[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PIPES; p++) begin
      if (allocate[p]) begin
        desc[start_slot[p]] <= '{
            tag: pipe_tag[p].tag,
            kind: pipe_tag[p].kind,
            index: pipe_tag[p].index,
            slips: pipe_tag[p].slips,
            exponent: pipe_exponent[p]
        };
      end
    end
  end

  // Occupancy and descriptors
  always_comb begin
    free_count = '0;
    for (int s = 0; s < SLOTS; s++) begin
      free_count   = free_count + (SLOT_W + 1)'(state[s] == SLOT_FREE);
      slot_full[s] = state[s] == SLOT_HELD;
      slot_desc[s] = desc[s];
    end
  end

  assign slot_available = free_count != '0;

  // Completion stream, lowest slot first
  logic [SLOT_W-1:0] announce_slot;

  always_comb begin
    announce_slot = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (announce_pick[s]) announce_slot = SLOT_W'(s);
    end
  end

  always_comb begin
    done.valid = |announce;
    done.tag = desc[announce_slot].tag;
    done.data = '0;
    done.data[SLOT_W+DESC_W-1:0] = {announce_slot, desc[announce_slot]};
  end

  // Overrun, one event per dropped burst
  logic overrun_pipe;

  always_comb begin
    overrun_pipe = 1'b0;
    for (int p = PIPES - 1; p >= 0; p--) begin
      if (start_overrun[p]) overrun_pipe = 1'(p);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) overrun.valid <= 1'b0;
    else overrun.valid <= |start_overrun;
  end

  always_ff @(posedge clk) begin
    overrun.tag <= pipe_tag[overrun_pipe].tag;
    overrun.data <= '0;
    overrun.data[3+SYM_W-1:0] <= {pipe_tag[overrun_pipe].kind, pipe_tag[overrun_pipe].index};
  end

  // Storage
  logic [ADDR_W-1:0] read_addr;
  bin_t [NUM_CHAINS-1:0] read_word;
  logic [READ_LATENCY-1:0][READERS-1:0] read_pipe;

  assign read_addr = {req_slot[grant_index], req_bin[grant_index]};

  for (genvar c = 0; c < NUM_CHAINS; c++) begin : g_chain
    localparam int PIPE = c / 2;

    dvr_ram_2p #(
        .WIDTH  ($bits(bin_t)),
        .DEPTH  (SLOTS * FFT_SIZE),
        .OUT_REG(1'b1)
    ) u_ram (
        .clk(clk),
        .rst_n(rst_n),
        .wr_en(writing[PIPE] && spectrum[PIPE].tag.chain == CHAIN_W'(c)),
        .wr_addr({write_slot[PIPE], spectrum[PIPE].index}),
        .wr_data(spectrum[PIPE].data),
        .rd_en(read_fire),
        .rd_addr(read_addr),
        .rd_data(read_word[c])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) read_pipe <= '0;
    else read_pipe <= {read_pipe[READ_LATENCY-2:0], grant};
  end

  // Disabled chains read as zero
  bin_t [NUM_CHAINS-1:0] read_data;

  always_comb begin
    for (int c = 0; c < NUM_CHAINS; c++) read_data[c] = chain_mask[c] ? read_word[c] : '0;
  end

  assign chest_rd.rsp_valid = read_pipe[READ_LATENCY-1][CHEST];
  assign track_rd.rsp_valid = read_pipe[READ_LATENCY-1][TRACK];
  assign det_rd.rsp_valid = read_pipe[READ_LATENCY-1][DET];
  assign chest_rd.rsp_data = read_data;
  assign track_rd.rsp_data = read_data;
  assign det_rd.rsp_data = read_data;

endmodule
