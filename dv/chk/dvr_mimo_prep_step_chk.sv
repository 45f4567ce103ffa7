// Step checks: one job at a time, no slot reused before its job has read it
module dvr_mimo_prep_step_chk #(
    parameter int SLOTS  = 8,
    parameter int SLOT_W = 3
) (
    input logic              clk,
    input logic              rst_n,
    input logic              in_valid,
    input logic              in_first,
    input logic [SLOT_W-1:0] cur_slot,
    input logic              pivot_read,
    input logic              pivot_valid,
    input logic              seq_busy,
    input logic              seq_token,
    input logic [SLOT_W-1:0] job_slot
);

  // Slots from their first word until their job has read its last word
  logic [SLOTS-1:0] held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      if (seq_busy && seq_token) held[job_slot] <= 1'b0;
      if (in_valid && in_first) held[cur_slot] <= 1'b1;
    end
  end

  // A new job overwrites the job registers and, two cycles later, q. Its
  // pivot read one cycle earlier must find the read port free.
  a_one_job :
  assert property (@(posedge clk) disable iff (!rst_n) pivot_valid |-> !seq_busy || seq_token);

  a_pivot_read :
  assert property (@(posedge clk) disable iff (!rst_n) pivot_read |-> !seq_busy || seq_token);

  a_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_first |-> !held[cur_slot]);

  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n) seq_busy && seq_token |-> held[job_slot]);

endmodule

bind dvr_mimo_prep_step dvr_mimo_prep_step_chk #(
    .SLOTS (SLOTS),
    .SLOT_W(SLOT_W)
) u_dvr_mimo_prep_step_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_first(in_word.first),
    .cur_slot(cur_slot),
    .pivot_read(pivot_read),
    .pivot_valid(pivot_valid),
    .seq_busy(seq_busy),
    .seq_token(seq_token),
    .job_slot(job.slot)
);
