// Tag queue at depth 4: one watched entry keeps its place, its tag and its data,
// and reads dead exactly when a flush of its own tag came while it was queued
module dvr_tag_queue_formal
  import dvr_pkg::*;
#(
    parameter bit STRENGTHEN = 1'b1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic [TAG_W-1:0] push_tag,
    input logic [      1:0] push_data,
    input logic             pop,
    input logic             flush_valid,
    input logic [TAG_W-1:0] flush_tag,
    input logic             watch_pick
);

  localparam int DEPTH = 4;
  localparam int INDEX_W = $clog2(DEPTH);

  logic             empty;
  logic             full;
  logic [TAG_W-1:0] head_tag;
  logic [      1:0] head_data;
  logic             head_dead;

  dvr_tag_queue #(
      .WIDTH(2),
      .DEPTH(DEPTH)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (push),
      .push_tag   (push_tag),
      .push_data  (push_data),
      .pop        (pop),
      .flush_valid(flush_valid),
      .flush_tag  (flush_tag),
      .empty      (empty),
      .full       (full),
      .head_tag   (head_tag),
      .head_data  (head_data),
      .head_dead  (head_dead)
  );

  // Reset in the first cycle, then a user that never overfills or overdraws
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    if (push) assume (!full);
    if (pop) assume (!empty);
  end

  // Watched entry: its tag, data, expected dead flag and entries ahead of it
  logic             watching;
  logic [TAG_W-1:0] watch_tag;
  logic [      1:0] watch_data;
  logic             watch_dead;
  logic [INDEX_W:0] ahead;
  logic [INDEX_W:0] count;
  logic             watch_now;

  assign count = dut.write_ptr - dut.read_ptr;
  assign watch_now = push && !watching && watch_pick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching <= 1'b0;
    end else if (watch_now) begin
      watching   <= 1'b1;
      watch_tag  <= push_tag;
      watch_data <= push_data;
      watch_dead <= flush_valid && flush_tag == push_tag;
      ahead      <= count - (INDEX_W + 1)'(pop);
    end else if (watching) begin
      if (pop && ahead == '0) watching <= 1'b0;
      if (pop) ahead <= ahead - 1'b1;
      if (flush_valid && flush_tag == watch_tag) watch_dead <= 1'b1;
    end
  end

  // Where the watched entry sits
  logic [INDEX_W-1:0] watch_index;

  assign watch_index = INDEX_W'(dut.read_ptr) + INDEX_W'(ahead);

  always_comb begin
    if (started && rst_n) begin
      assert (count <= (INDEX_W + 1)'(DEPTH));
      assert (empty == (count == '0));
      assert (full == (count == (INDEX_W + 1)'(DEPTH)));
      if (watching) begin
        assert (ahead < count);

        // The head reading of the watched entry
        if (ahead == '0) begin
          assert (head_tag == watch_tag);
          assert (head_data == watch_data);
          assert (head_dead == watch_dead);
        end

        // Induction strengthening: the entry in place
        if (STRENGTHEN) begin
          assert (dut.tags[watch_index] == watch_tag);
          assert (dut.entries[watch_index] == watch_data);
          assert (dut.dead[watch_index] == watch_dead);
        end
      end
    end
  end

  // Reachability
  always_comb begin
    if (started && rst_n) begin
      cover (watching && ahead == '0 && head_dead && watch_tag != push_tag && count == 3'd2);
      cover (watching && ahead == '0 && !head_dead && full);
      cover (watching && ahead == 3'd2 && watch_dead && flush_valid && flush_tag != watch_tag);
    end
  end

endmodule
