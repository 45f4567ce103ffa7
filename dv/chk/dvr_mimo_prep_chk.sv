// Prep checks: input spacing and frames, wait FIFO room, pass order,
// coefficient writes
module dvr_mimo_prep_chk
  import dvr_pkg::*;
  import dvr_mimo_prep_plan_pkg::*;
#(
    parameter int NUM_STREAMS = MAX_STREAMS,
    parameter int ROW_ADDR_W  = 8
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  take,
    input logic                  chmat_valid_data,
    input logic [  STREAM_W-1:0] nss_m1,
    input logic [  SC_IDX_W-1:0] subcarrier,
    input logic [     TAG_W-1:0] tag,
    input logic                  last,
    input logic                  beamformed,
    input logic                  frame_start,
    input logic                  idle,
    input logic                  same_cfg,
    input logic                  qr_done,
    input logic                  qr_first_word,
    input logic                  fifo_full,
    input logic                  wr_valid,
    input logic [ROW_ADDR_W-1:0] wr_addr,
    input logic                  wr_done,
    input logic                  wr_first
);

  // Cycles since the last accepted subcarrier and the spacing it asked for
  int since_take;
  int gap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_take <= 1 << 20;
      gap <= 0;
    end else if (take) begin
      since_take <= 1;
      gap <= 2 * (int'(nss_m1) + 1);
    end else if (since_take < (1 << 20)) begin
      since_take <= since_take + 1;
    end
  end

  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> since_take >= gap);
  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !fifo_full);
  a_nss :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> int'(nss_m1) < NUM_STREAMS);

  // Subcarriers are taken on frame starts, and a new stream count or mode
  // only once the last subcarrier of the old one has left
  a_frame :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> idle || frame_start);
  a_drain :
  assert property (@(posedge clk) disable iff (!rst_n) take && !same_cfg |-> idle);
  a_done_counted :
  assert property (@(posedge clk) disable iff (!rst_n) qr_done |-> !idle);
  // Every subcarrier reaches the QR datapath and leaves it at the cycles of
  // its plan
  longint cycle;
  longint taken[$];
  longint arrivals[$];
  int plan_done[$];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      taken.delete();
      arrivals.delete();
      plan_done.delete();
    end else begin
      cycle <= cycle + 1;
      if (take) begin
        taken.push_back(cycle);
        arrivals.push_back(cycle);
        plan_done.push_back(PLAN_DONE[beamformed][nss_m1]);
      end
      if (qr_first_word) begin
        a_input_time :
        assert (arrivals.size() > 0 && cycle - arrivals.pop_front() == PLAN_INPUT)
        else $error("prep: first column word off the plan");
      end
      if (qr_done) begin
        a_done_time :
        assert (taken.size() > 0 && cycle - taken.pop_front() == longint'(plan_done.pop_front()))
        else $error("prep: last row read off the plan");
      end
    end
  end

  c_drain :
  cover property (@(posedge clk) disable iff (!rst_n) chmat_valid_data && !same_cfg && !idle);

  // Coefficient writes
  a_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid |-> int'(wr_addr) < NUM_DATA_SC * NUM_STREAMS);
  a_done_with_write :
  assert property (@(posedge clk) disable iff (!rst_n) wr_done && wr_valid |-> !$isunknown(
      wr_addr
  ));
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(wr_valid));

  // A pass starts at data subcarrier 0 and goes on in order within one tag.
  // The chest drops a flushed pass without its last subcarrier, so a new
  // pass may begin while the previous one is open, and prep must not rely on
  // the last flag to find the start of a pass.
  logic open;
  logic [SC_IDX_W-1:0] open_subcarrier;
  logic [TAG_W-1:0] open_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= 1'b0;
      open_subcarrier <= '0;
      open_tag <= '0;
    end else if (take) begin
      open <= !last;
      open_subcarrier <= subcarrier;
      open_tag <= tag;
    end
  end

  a_pass_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    take && subcarrier != '0 |-> open && subcarrier == open_subcarrier + 1'b1 && tag == open_tag);
  c_pass_cut :
  cover property (@(posedge clk) disable iff (!rst_n) take && subcarrier == '0 && open)
    $info("prep: pass of tag %0d cut after subcarrier %0d", open_tag, open_subcarrier);

  // The first row of a pass restarts the store's row count
  a_first_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid && wr_first |-> int'(wr_addr) < NUM_STREAMS);

endmodule

bind dvr_mimo_prep dvr_mimo_prep_chk #(
    .NUM_STREAMS(NUM_STREAMS),
    .ROW_ADDR_W (ROW_ADDR_W)
) u_dvr_mimo_prep_chk (
    .clk(clk),
    .rst_n(rst_n),
    .take(take),
    .chmat_valid_data(chmat.valid && !chmat.pilot),
    .nss_m1(chmat.nss_m1),
    .subcarrier(chmat.subcarrier),
    .tag(chmat.tag),
    .last(chmat.last),
    .beamformed(chmat.beamformed),
    .frame_start(phase == '0),
    .idle(inflight == '0),
    .same_cfg(same_cfg),
    .qr_done(qr_done),
    .qr_first_word(link[0].valid && link[0].word.first),
    .fifo_full(fifo_full),
    .wr_valid(coef.wr_valid),
    .wr_addr(coef.wr_addr),
    .wr_done(coef.wr_done),
    .wr_first(coef.wr_first)
);
