// Step checks: one job at a time, one pivot in the scaler, every use of q
// by the job that owns it, no slot reused before its job has read it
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
    input logic [SLOT_W-1:0] job_slot,
    input logic              scale_start,
    input logic              scale_second,
    input logic              scale_done,
    input logic              x0_valid,
    input logic              x0_uses_q,
    input logic              x2_valid,
    input logic              x2_update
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

  // The scaler takes the second half of a pivot in the cycle after the first
  a_scale_one :
  assert property (@(posedge clk) disable iff (!rst_n) scale_start |-> !scale_second);

  // Every job that scales a pivot flips the job parity, which the words it
  // reads carry down the pipeline, and the q parity flips when its q is
  // written. X1 (products and the row word's q) and X3 (the update) must see
  // the q of their own job.
  logic job_parity;
  logic q_parity;
  logic rd_parity;
  logic [2:0] x_parity;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_parity <= 1'b0;
      q_parity   <= 1'b0;
    end else begin
      if (scale_start) job_parity <= !job_parity;
      if (scale_done) q_parity <= !q_parity;
    end
  end

  always_ff @(posedge clk) begin
    rd_parity <= job_parity;
    x_parity  <= {x_parity[1:0], rd_parity};
  end

  a_q_x1 :
  assert property (@(posedge clk) disable iff (!rst_n) x0_valid && x0_uses_q |-> x_parity[0] == q_parity);

  a_q_x3 :
  assert property (@(posedge clk) disable iff (!rst_n) x2_valid && x2_update |-> x_parity[2] == q_parity);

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
    .job_slot(job.slot),
    .scale_start(scale_start),
    .scale_second(scale_second),
    .scale_done(scale_done),
    .x0_valid(x_ctx[0].valid),
    .x0_uses_q(x_ctx[0].dot || x_ctx[0].token),
    .x2_valid(x_ctx[2].valid),
    .x2_update(x_ctx[2].update)
);
