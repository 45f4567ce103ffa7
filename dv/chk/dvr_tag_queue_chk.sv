// Bound checker for dvr_tag_queue
module dvr_tag_queue_chk
  import dvr_pkg::*;
#(
    parameter  int WIDTH   = 16,
    parameter  int DEPTH   = 8,
    localparam int INDEX_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input logic             push,
    input logic [TAG_W-1:0] push_tag,
    input logic [WIDTH-1:0] push_data,
    input logic             pop,
    input logic             flush_valid,
    input logic [TAG_W-1:0] flush_tag,

    input logic             empty,
    input logic             full,
    input logic [TAG_W-1:0] head_tag,
    input logic [WIDTH-1:0] head_data,
    input logic             head_dead,

    input logic [INDEX_W:0] write_ptr,
    input logic [INDEX_W:0] read_ptr,
    input logic [DEPTH-1:0] dead,
    input logic [TAG_W-1:0] tags     [DEPTH]
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Occupancy model
  logic [INDEX_W+1:0] count_model;
  logic [  INDEX_W:0] count;

  assign count = write_ptr - read_ptr;

  always_ff @(posedge clk) begin
    if (!rst_n) count_model <= '0;
    else count_model <= count_model + (INDEX_W + 2)'(push) - (INDEX_W + 2)'(pop);
  end

  a_count_model :
  assert property ((INDEX_W + 2)'(count) == count_model);
  a_empty_flag :
  assert property (empty == (count == '0));
  a_full_flag :
  assert property (full == (count == (INDEX_W + 1)'(DEPTH)));

  // The users size the queue so that it never overflows
  a_no_push_full :
  assert property (push |-> !full);
  a_no_pop_empty :
  assert property (pop |-> !empty);

  // Entries in the queue, oldest at offset 0
  function automatic logic occupied(input logic [INDEX_W-1:0] e, input logic [INDEX_W:0] wr,
                                    input logic [INDEX_W:0] rd);
    logic [INDEX_W:0] offset;
    offset = {1'b0, e} - rd;
    offset[INDEX_W] = 1'b0;
    return offset < (wr - rd);
  endfunction

  // Each entry against its state one cycle before, registered by hand because
  // $stable inside this loop gives wrong sampled values in Verilator 5.052
  for (genvar e = 0; e < DEPTH; e++) begin : g_entry
    logic [TAG_W-1:0] tag;
    logic queued;
    logic held;
    logic held_last;
    logic dead_last;
    logic killed_last;
    logic [TAG_W-1:0] tag_last;

    // Held over the edge: in the queue before it and not popped
    assign tag = tags[e];
    assign queued = occupied(INDEX_W'(e), write_ptr, read_ptr);
    assign held = queued && !(pop && read_ptr[INDEX_W-1:0] == INDEX_W'(e));

    always_ff @(posedge clk) begin
      if (!rst_n) held_last <= 1'b0;
      else held_last <= held;
      dead_last <= dead[e];
      killed_last <= flush_valid && tag == flush_tag;
      tag_last <= tag;
    end

    // A flush kills every held entry of its tag, and nothing else kills one
    a_flush_kills :
    assert property (held_last && killed_last |-> dead[e]);
    a_dies_by_flush :
    assert property (held_last && !dead_last && !killed_last |-> !dead[e]);

    // A held entry keeps its tag and never comes back to life
    a_tag_stable :
    assert property (held_last |-> tag == tag_last);
    a_stays_dead :
    assert property (held_last && dead_last |-> dead[e]);
  end

  // Reference queue: a flush kills exactly the queued entries of its tag
  logic [TAG_W+WIDTH:0] model[$];
  logic [TAG_W+WIDTH:0] model_head;
  logic model_empty;

  always_comb begin
    model_empty = model.size() == 0;
    model_head  = model_empty ? '0 : model[0];
  end

  // Updated in order within the cycle: kills, then the pop, then the push
  always @(posedge clk) begin
    if (!rst_n) begin
      model.delete();
    end else begin
      if (flush_valid) begin
        foreach (model[i]) begin
          if (model[i][TAG_W+WIDTH-1-:TAG_W] == flush_tag) model[i][TAG_W+WIDTH] = 1'b1;
        end
      end
      if (pop && model.size() != 0) void'(model.pop_front());
      if (push) model.push_back({flush_valid && flush_tag == push_tag, push_tag, push_data});
    end
  end

  a_model_head :
  assert property (!empty |-> !model_empty && {head_dead, head_tag, head_data} == model_head);
  a_model_empty :
  assert property (empty == model_empty);

  // An entry pushed in the cycle of a flush of its tag is born dead
  logic pushed;
  logic born_dead;
  logic [INDEX_W-1:0] pushed_index;

  always_ff @(posedge clk) begin
    if (!rst_n) pushed <= 1'b0;
    else pushed <= push;
    born_dead <= flush_valid && flush_tag == push_tag;
    pushed_index <= write_ptr[INDEX_W-1:0];
  end

  a_born_dead :
  assert property (pushed |-> dead[pushed_index] == born_dead);

  // The head holds until popped
  a_head_hold :
  assert property (!empty && !pop |=> !empty && $stable(head_tag) && $stable(head_data));

  // No unknown control
  a_known :
  assert property (!$isunknown({push, pop, flush_valid}));
  a_known_head :
  assert property (!empty |-> !$isunknown({head_tag, head_dead}));

  c_full :
  cover property (full);
  c_flush_busy :
  cover property (flush_valid && !empty);
  c_dead_pop :
  cover property (pop && head_dead);
  c_push_pop :
  cover property (push && pop);
  c_born_dead :
  cover property (push && flush_valid && flush_tag == push_tag);

endmodule

bind dvr_tag_queue dvr_tag_queue_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_tag_queue_chk (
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
    .head_dead  (head_dead),
    .write_ptr  (write_ptr),
    .read_ptr   (read_ptr),
    .dead       (dead),
    .tags       (tags)
);
