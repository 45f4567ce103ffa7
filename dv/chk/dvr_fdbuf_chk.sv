// Bound checker for dvr_fdbuf
module dvr_fdbuf_chk
  import dvr_pkg::*;
#(
    parameter int NUM_CHAINS = MAX_CHAINS,
    parameter int PIPES = NUM_CHAINS / 2,
    parameter int SLOTS = 8,
    parameter int SLOT_W = 3,
    parameter int READERS = 3
) (
    input logic clk,
    input logic rst_n,

    input logic [SLOTS-1:0] free_mask,
    input logic [SLOTS-1:0] fill_mask,
    input logic [SLOTS-1:0] slot_full,
    input logic [READERS-1:0] owners[SLOTS],
    input logic [SLOTS-1:0][TAG_W+3+SYM_W+SLIP_W+EXP_W-1:0] slot_desc,
    input logic [SLOT_W:0] free_count,

    input logic [NUM_CHAINS-1:0] chain_mask,
    input burst_tag_t pipe_tag[PIPES],
    input logic [PIPES-1:0] bin_valid,
    input logic [PIPES-1:0] first,
    input logic [PIPES-1:0] writing,
    input logic [PIPES-1:0] allocate,
    input logic [PIPES-1:0] start_overrun,
    input logic [SLOT_W-1:0] write_slot[PIPES],
    input logic [SLOT_W-1:0] start_slot[PIPES],

    input logic [READERS-1:0] req_valid,
    input logic [READERS-1:0] req_release,
    input logic [READERS-1:0] grant,
    input logic chest_priority,
    input logic [SLOT_W-1:0] req_slot[READERS],
    input logic [READERS-1:0] rsp_valid,

    input logic flush_valid,
    input logic [TAG_W-1:0] flush_tag,
    input logic boundary_valid,
    input logic [TAG_W-1:0] boundary_tag
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int DESC_W = TAG_W + 3 + SYM_W + SLIP_W + EXP_W;

  // Slot states are exclusive and counted
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    a_state_onehot :
    assert property ($onehot({free_mask[s], fill_mask[s], slot_full[s]}));
    a_held_owned :
    assert property (slot_full[s] |-> owners[s] != '0);

    // A held slot stays held until its last owner releases it or its tag is flushed
    logic [TAG_W-1:0] slot_tag;
    logic last_release;

    assign slot_tag = slot_desc[s][DESC_W-1-:TAG_W];

    always_comb begin
      last_release = 1'b0;
      for (int r = 0; r < READERS; r++) begin
        if (grant[r] && req_release[r] && req_slot[r] == SLOT_W'(s) &&
            owners[s] == READERS'(1 << r))
          last_release = 1'b1;
      end
    end
    a_held_kept :
    assert property (slot_full[s] && !(flush_valid && flush_tag == slot_tag) && !last_release
                     |=> slot_full[s]);

    // The last release frees the slot, and a free slot has no owner
    a_last_release_frees :
    assert property (slot_full[s] && last_release |=> free_mask[s]);
    a_free_unowned :
    assert property (free_mask[s] |-> owners[s] == '0);
  end

  a_free_count :
  assert property (free_count == ($countones(free_mask)));

  // Writes only into the slot being filled or taken in this cycle
  for (genvar p = 0; p < PIPES; p++) begin : g_pipe
    a_write_not_held :
    assert property (writing[p] |-> !slot_full[write_slot[p]]);
    a_write_target :
    assert property (writing[p] |-> fill_mask[write_slot[p]] ||
                     (first[p] && free_mask[start_slot[p]]));
    a_allocate_free :
    assert property (allocate[p] |-> free_mask[start_slot[p]]);
    a_overrun_full :
    assert property (start_overrun[p] |-> free_count <= (SLOT_W + 1)'(p));

    // Bursts of disabled chains take no slot, raise no overrun and write nothing
    logic enabled;

    assign enabled = int'(pipe_tag[p].chain) < NUM_CHAINS && chain_mask[pipe_tag[p].chain];

    a_disabled_dropped :
    assert property (bin_valid[p] && !enabled |-> !writing[p] && !allocate[p] && !start_overrun[p]);
  end

  // A flushed tag takes no slot and writes no bin until a fine boundary names it again
  logic [MAX_PACKETS-1:0] closed_tags;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      closed_tags <= '0;
    end else begin
      if (boundary_valid) closed_tags[boundary_tag] <= 1'b0;
      if (flush_valid) closed_tags[flush_tag] <= 1'b1;
    end
  end

  for (genvar p = 0; p < PIPES; p++) begin : g_closed
    a_closed_tag_dropped :
    assert property (bin_valid[p] && closed_tags[pipe_tag[p].tag] |-> !writing[p] && !allocate[p]);
  end

  if (PIPES > 1) begin : g_two
    a_distinct :
    assert property (allocate[0] && allocate[1] |-> start_slot[0] != start_slot[1]);
  end

  // Reader ownership, arbitration and response timing
  a_one_grant :
  assert property ($onehot0(grant));
  a_grant_requested :
  assert property ((grant & ~req_valid) == '0);

  // A chest read with priority is granted at once. The chest asks for it at
  // most once between two of its reads granted in turn.
  logic chest_in_turn;

  always_ff @(posedge clk) begin
    if (!rst_n) chest_in_turn <= 1'b1;
    else if (grant[0]) chest_in_turn <= !chest_priority;
  end

  a_priority_granted :
  assert property (chest_priority && req_valid[0] |-> grant[0]);
  a_priority_spaced :
  assert property (chest_priority && req_valid[0] |-> chest_in_turn);

  for (genvar r = 0; r < READERS; r++) begin : g_reader
    a_read_owned :
    assert property (grant[r] |-> slot_full[req_slot[r]] && owners[req_slot[r]][r]);
    a_response :
    assert property (grant[r] |-> ##2 rsp_valid[r]);
    a_no_stray_response :
    assert property (rsp_valid[r] |-> $past(grant[r], 2));

    // Round robin serves a waiting reader within three cycles. The chest's
    // reads in turn can wait four, because its early turns are made up.
    localparam int WAIT_LIMIT = r == 0 ? 4 : 3;

    int waited;
    always_ff @(posedge clk) begin
      if (!rst_n || !req_valid[r] || grant[r]) waited <= 0;
      else waited <= waited + 1;
    end
    a_no_starvation :
    assert property (req_valid[r] |-> waited <= WAIT_LIMIT);
  end

endmodule

bind dvr_fdbuf dvr_fdbuf_chk #(
    .NUM_CHAINS(NUM_CHAINS)
) u_dvr_fdbuf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .free_mask(free_mask),
    .fill_mask(fill_mask),
    .slot_full(slot_full),
    .owners(owners),
    .slot_desc(slot_desc),
    .free_count(free_count),
    .chain_mask(chain_mask),
    .pipe_tag(pipe_tag),
    .bin_valid(bin_valid),
    .first(first),
    .writing(writing),
    .allocate(allocate),
    .start_overrun(start_overrun),
    .write_slot(write_slot),
    .start_slot(start_slot),
    .req_valid(req_valid),
    .req_release(req_release),
    .grant(grant),
    .chest_priority(chest_rd.req_priority),
    .req_slot(req_slot),
    .rsp_valid({det_rd.rsp_valid, track_rd.rsp_valid, chest_rd.rsp_valid}),
    .flush_valid(pkt.flush_valid),
    .flush_tag(pkt.flush_tag),
    .boundary_valid(boundary.valid),
    .boundary_tag(boundary.tag)
);
