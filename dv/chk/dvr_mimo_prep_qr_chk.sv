// Folded prep checks: no collision in the plan, no store word overwritten
// before it is read, one pivot at a time, every use of q by its own job
module dvr_mimo_prep_qr_chk
  import dvr_pkg::*;
  import dvr_mimo_prep_plan_pkg::*;
#(
    parameter int NUM_STREAMS = MAX_STREAMS,
    parameter int BANKS       = 2,
    parameter int LANES       = 2,
    parameter int DEPTH       = 64,
    parameter int ADDR_W      = 6,
    parameter int SEQ_W       = 3,
    parameter int AGE_LEN     = 24
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic [   STREAM_W-1:0]                  nss_m1,
    input logic                                    beamformed,
    input logic [NUM_STREAMS-1:0]                  start,
    input logic [NUM_STREAMS-1:0][      SEQ_W-1:0] q_seq,
    input logic [NUM_STREAMS-1:0][    AGE_LEN-1:0] age,
    input logic                                    inv_valid,
    input logic [   STREAM_W-1:0]                  inv_step,
    input logic [      SEQ_W-1:0]                  inv_seq,
    input logic                                    pivot_read,
    input logic                                    pivot_bank,
    input logic [     ADDR_W-1:0]                  pivot_addr,
    input logic [NUM_STREAMS-1:0][NUM_STREAMS-1:0] proj_fire,
    input logic [      BANKS-1:0]                  rd_en,
    input logic [      BANKS-1:0][     ADDR_W-1:0] rd_addr,
    input logic                                    in_valid,
    input logic                                    in_first,
    input logic                                    in_beamformed,
    input logic [   STREAM_W-1:0]                  in_nss_m1,
    input logic [     ADDR_W-1:0]                  alloc_base,
    input logic                                    upd_write,
    input logic                                    upd_bank,
    input logic [      BANKS-1:0]                  x0_valid,
    input logic [      BANKS-1:0][   STREAM_W-1:0] x0_step,
    input logic [      BANKS-1:0][      SEQ_W-1:0] x0_seq,
    input logic                                    x2_valid,
    input logic [   STREAM_W-1:0]                  x2_step,
    input logic [      SEQ_W-1:0]                  x2_seq,
    input logic                                    upd_start,
    input logic                                    norm_valid,
    input logic [   STREAM_W-1:0]                  norm_step,
    input logic [      SEQ_W-1:0]                  norm_seq,
    input logic                                    row_write,
    input logic [     ADDR_W-1:0]                  row_wr_addr,
    input logic                                    row_busy,
    input logic                                    row_trigger,
    input logic                                    done,
    input logic [     ADDR_W-1:0]                  done_base,
    input logic                                    out_valid,
    input logic [   STREAM_W-1:0]                  out_qr_index
);

  int frame;
  int nss;

  assign nss   = int'(nss_m1) + 1;
  assign frame = 2 * nss;

  // The plan must fit the age registers
  initial begin
    for (int b = 0; b < 2; b++) begin
      for (int n = 0; n < NUM_STREAMS; n++) begin
        assert (int'(PLAN_GAP[b][n]) < AGE_LEN && 2 * (n + 1) + 4 < AGE_LEN)
        else $error("prep plan longer than the age registers");
      end
    end
  end

  // One user per resource and cycle
  a_one_rsqrt :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(start));
  // The scaler takes the second half of a pivot in the cycle after the first
  a_one_pivot :
  assert property (@(posedge clk) disable iff (!rst_n) inv_valid |=> !inv_valid);

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    int readers;
    always_comb begin
      readers = int'(pivot_read && int'(pivot_bank) == b);
      for (int k = 0; k < NUM_STREAMS; k++) begin
        for (int j = 0; j < NUM_STREAMS; j++) begin
          if (proj_fire[k][j] && int'(PLAN_BANK[beamformed][nss_m1][k]) == b) readers++;
        end
      end
    end
    a_one_read :
    assert property (@(posedge clk) disable iff (!rst_n) readers <= 1);
    a_one_write :
    assert property (@(posedge clk) disable iff (!rst_n)
      upd_write && int'(upd_bank) == b |-> !(in_valid && (b == 0 || in_beamformed)));
  end

  // Lane 0 takes one projection, and a single lane never a projection and
  // an update together
  a_one_projection :
  assert property (@(posedge clk) disable iff (!rst_n) (LANES == 1 || !beamformed) |-> $onehot0(
      x0_valid
  ));
  a_lane_free :
  assert property (@(posedge clk) disable iff (!rst_n) LANES == 1 && upd_start |-> x0_valid == '0);

  int row_writers;
  always_comb begin
    row_writers = 0;
    for (int k = 0; k < NUM_STREAMS; k++)
    if (k < nss && age[k][frame+PLAN_ROW_WRITE-1]) row_writers++;
  end

  a_one_row_write :
  assert property (@(posedge clk) disable iff (!rst_n) row_writers <= 1);
  a_row_reads_apart :
  assert property (@(posedge clk) disable iff (!rst_n) row_trigger |-> !row_busy);

  // A step's job is replaced only after its reads, which end at age
  // frame - 2. The subcarrier of every job is followed through its ages.
  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_step
    logic recent;
    logic [SEQ_W-1:0] seq_at[AGE_LEN];

    always_comb begin
      recent = 1'b0;
      for (int a = 0; a < AGE_LEN; a++) if (a <= frame - 2 && age[k][a]) recent = 1'b1;
    end

    always_ff @(posedge clk) begin
      seq_at[0] <= inv_seq;
      for (int a = 1; a < AGE_LEN; a++) seq_at[a] <= seq_at[a-1];
    end

    a_one_job :
    assert property (@(posedge clk) disable iff (!rst_n)
      inv_valid && int'(inv_step) == k |-> !recent);

    // The row takes q of its own job
    a_q_row :
    assert property (@(posedge clk) disable iff (!rst_n) age[k][2] |-> q_seq[k] == seq_at[2]);

    // The list of a basic step is complete, and from one subcarrier, when
    // the step starts
    if (k > 0) begin : g_later
      int written;
      logic mixed;
      logic [SEQ_W-1:0] list_seq;
      logic write;

      assign write = norm_valid && int'(norm_step) + 1 == k;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          written <= 0;
          mixed   <= 1'b0;
        end else if (start[k]) begin
          written <= int'(write);
          mixed <= 1'b0;
          list_seq <= norm_seq;
        end else if (write) begin
          written <= written + 1;
          if (written == 0) list_seq <= norm_seq;
          else if (norm_seq != list_seq) mixed <= 1'b1;
        end
      end

      a_list_complete :
      assert property (@(posedge clk) disable iff (!rst_n)
        start[k] && !beamformed |-> written == nss - k && !mixed);
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_q_use
    a_q_projection :
    assert property (@(posedge clk) disable iff (!rst_n)
      x0_valid[b] |-> q_seq[x0_step[b]] == x0_seq[b]);
  end

  a_q_update :
  assert property (@(posedge clk) disable iff (!rst_n) upd_start |-> q_seq[x2_step] == x2_seq);
  a_update_valid :
  assert property (@(posedge clk) disable iff (!rst_n) upd_start |-> x2_valid && !beamformed);
  a_norm_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    norm_valid |-> int'(norm_step) < nss - 1 && !beamformed);

  // Store words are held from the first input word of their subcarrier
  // until its last row is read
  logic [DEPTH-1:0] held;
  logic [DEPTH-1:0] claim;
  logic [DEPTH-1:0] release_mask;

  always_comb begin
    claim = '0;
    release_mask = '0;
    for (int i = 0; i < NUM_STREAMS; i++) begin
      if (i <= int'(in_nss_m1) && in_valid && in_first) claim[int'(alloc_base)+i] = 1'b1;
      if (i < nss && done) release_mask[int'(done_base)+i] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) held <= '0;
    else held <= (held & ~release_mask) | claim;
  end

  a_base_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && in_first |-> int'(alloc_base) + int'(in_nss_m1) < DEPTH);
  a_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) (claim & held & ~release_mask) == '0);
  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n) (release_mask & ~held) == '0);
  a_pivot_held :
  assert property (@(posedge clk) disable iff (!rst_n) pivot_read |-> held[pivot_addr]);
  a_row_held :
  assert property (@(posedge clk) disable iff (!rst_n) row_write |-> held[row_wr_addr]);

  for (genvar b = 0; b < BANKS; b++) begin : g_read_held
    a_read_held :
    assert property (@(posedge clk) disable iff (!rst_n) rd_en[b] |-> held[rd_addr[b]]);
  end

  // Rows leave in QR order on consecutive cycles
  logic [STREAM_W-1:0] out_next;

  always_ff @(posedge clk) begin
    if (!rst_n) out_next <= '0;
    else if (out_valid) out_next <= out_qr_index == nss_m1 ? '0 : out_qr_index + 1'b1;
  end

  a_row_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_qr_index == out_next);
  a_row_run :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && out_qr_index != nss_m1 |=> out_valid);

  c_full_banks :
  cover property (@(posedge clk) disable iff (!rst_n) rd_en == '1);

endmodule

// The checks span the stages, so they bind to the QR top and reach into a
// stage for the signals that stay inside it
bind dvr_mimo_prep_qr dvr_mimo_prep_qr_chk #(
    .NUM_STREAMS(NUM_STREAMS),
    .BANKS(BANKS),
    .LANES(LANES),
    .DEPTH(DEPTH),
    .ADDR_W(ADDR_W),
    .SEQ_W(SEQ_W),
    .AGE_LEN(AGE_LEN)
) u_dvr_mimo_prep_qr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .nss_m1(qr.nss_m1),
    .beamformed(qr.beamformed),
    .start(u_step.start),
    .q_seq(chk_q_seq),
    .age(chk_age),
    .inv_valid(qr.inv_valid),
    .inv_step(qr.inv_info.step),
    .inv_seq(qr.inv_info.seq),
    .pivot_read(u_step.pivot_pipe_valid[u_step.PIVOT_DELAY-1]),
    .pivot_bank(u_step.pivot_pipe_bank[u_step.PIVOT_DELAY-1]),
    .pivot_addr(u_step.pivot_pipe_addr[u_step.PIVOT_DELAY-1]),
    .proj_fire(u_step.proj_fire),
    .rd_en(qr.rd_en),
    .rd_addr(chk_rd_addr),
    .in_valid(in_valid),
    .in_first(in_word.first),
    .in_beamformed(in_word.side.beamformed),
    .in_nss_m1(in_word.side.nss_m1),
    .alloc_base(in_base),
    .upd_write(qr.upd_write),
    .upd_bank(qr.upd_bank),
    .x0_valid(chk_x0_valid),
    .x0_step(chk_x0_step),
    .x0_seq(chk_x0_seq),
    .x2_valid(qr.x2_tag[0].valid),
    .x2_step(qr.x2_tag[0].step),
    .x2_seq(qr.x2_tag[0].seq),
    .upd_start(u_lanes.upd_start),
    .norm_valid(qr.norm_tag.valid),
    .norm_step(qr.norm_tag.step),
    .norm_seq(qr.norm_tag.seq),
    .row_write(u_rows.row_write),
    .row_wr_addr(u_rows.row_wr_addr),
    .row_busy(u_rows.row_busy),
    .row_trigger(qr.age[qr.nss_m1[ID_W-1:0]][int'(qr.frame)+dvr_mimo_prep_plan_pkg::PLAN_ROW_WRITE-1]),
    .done(done),
    .done_base(u_rows.row_rd_base),
    .out_valid(out_link.valid),
    .out_qr_index(out_link.word.qr_index)
);
