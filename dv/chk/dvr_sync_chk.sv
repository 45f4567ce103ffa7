// Acquisition checks: one outcome per detection, boundary inside the search range
module dvr_sync_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        enable,
    input logic        set_valid,
    input logic        set_skipped,
    input logic        det_valid,
    input logic        acq_abort,
    input logic        coarse_valid,
    input logic [31:0] coarse_index,
    input logic        boundary_valid,
    input logic [31:0] boundary_index,
    input logic        acq_timeout,
    input logic        cordic_in_valid
);

  localparam int GAP_LIMIT = 255;

  // Boundary range from the coarse boundary: the search covers T2 positions
  // 28 ahead to 35 after the expected start, less a body and the backoff
  localparam int EARLIEST = 32 + 64 - 28 - 66;
  localparam int LATEST = 32 + 64 + 35 - 66;

  int set_gap;
  int cordic_gap;
  logic open;
  logic [31:0] last_coarse;

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      set_gap <= GAP_LIMIT;
      cordic_gap <= GAP_LIMIT;
      open <= 1'b0;
    end else begin
      set_gap <= set_valid ? 1 : (set_gap < GAP_LIMIT ? set_gap + 1 : set_gap);
      cordic_gap <= cordic_in_valid ? 1 : (cordic_gap < GAP_LIMIT ? cordic_gap + 1 : cordic_gap);
      if (det_valid) open <= 1'b1;
      else if (boundary_valid || acq_timeout || acq_abort) open <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (coarse_valid) last_coarse <= coarse_index;
  end

  sample_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) set_valid && enable |-> set_gap >= 3);

  one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) !(boundary_valid && acq_timeout));

  outcome_needs_detection :
  assert property (@(posedge clk) disable iff (!rst_n || !enable) boundary_valid || acq_timeout |-> open);

  boundary_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      boundary_valid |-> boundary_index - last_coarse >= 32'(EARLIEST) &&
                         boundary_index - last_coarse <= 32'(LATEST));

  // Only a slip's repeated set is kept out of the correlators, never one
  // that acquisition needs
  skip_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) set_skipped |-> !open);

  cordic_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) cordic_in_valid |-> cordic_gap > 1);

endmodule

bind dvr_sync dvr_sync_chk u_dvr_sync_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .enable         (cfg.enable),
    .set_valid      (accept),
    .set_skipped    (rot_in.valid && cfg.enable && !accept),
    .det_valid      (det_valid),
    .acq_abort      (acq_abort),
    .coarse_valid   (coarse_valid),
    .coarse_index   (coarse_index),
    .boundary_valid (boundary_valid),
    .boundary_index (boundary_index),
    .acq_timeout    (acq_timeout),
    .cordic_in_valid(cordic_in_valid)
);

// Shared fine-correlation products: the two member stages never overlap, and
// the operands of the second member are still those of its set. The fine sum
// read for a new best window is in the history and not yet overwritten.
module dvr_sync_fine_chk
  import dvr_pkg::*;
#(
    parameter int NUM_CHAINS = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     enable,
    input logic                     accept,
    input logic    [          31:0] index,
    input logic    [           4:1] fine_stage,
    input sample_t [NUM_CHAINS-1:0] sample1,
    input sample_t [NUM_CHAINS-1:0] delayed1,
    input logic                     fine_ready,
    input logic                     fine_read,
    input logic    [          31:0] candidate
);

  localparam int HISTORY = 64;

  // Set index of each fine sum, through the stages of the sum
  logic [31:0] index1;
  logic [31:0] index2;
  logic [31:0] index3;
  logic [31:0] written;
  logic [31:0] newest;

  always_ff @(posedge clk) begin
    if (accept) index1 <= index;
    if (fine_stage[2]) index2 <= index1;
    if (fine_stage[4]) index3 <= index2;
    if (!rst_n || !enable) written <= '0;
    else if (fine_ready) written <= index3;
  end

  assign newest = fine_ready ? index3 : written;

  fine_sum_live :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      fine_read |-> newest - (candidate + 32'(FFT_SIZE - 1)) < 32'(HISTORY));

  member_stages_apart :
  assert property (@(posedge clk) disable iff (!rst_n || !enable) $onehot0(fine_stage[4:2]));

  member_operands_held :
  assert property (@(posedge clk) disable iff (!rst_n || !enable) fine_stage[3] |-> $stable(
      sample1
  ) && $stable(
      delayed1
  ));

endmodule

bind dvr_sync dvr_sync_fine_chk #(
    .NUM_CHAINS(NUM_CHAINS)
) u_dvr_sync_fine_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .enable    (cfg.enable),
    .accept    (accept),
    .index     (index),
    .fine_stage(fine_stage),
    .sample1   (sample1),
    .delayed1  (delayed1),
    .fine_ready(fine_ready),
    .fine_read (fine_read),
    .candidate (candidate)
);
