// Detector behind the coefficient store's two-cycle read, with free rows
module dvr_mimo_det_store_env
  import dvr_pkg::*;
#(
    parameter int NUM_CHAINS  = MAX_CHAINS,
    parameter int NUM_STREAMS = MAX_STREAMS
) (
    input logic clk,
    input logic rst_n,

    dvr_event_if.dst   slot_done,
    dvr_fdrd_if.reader fd_rd,
    dvr_pkt_if.unit    pkt,

    input logic                    corr_valid,
    input logic      [  TAG_W-1:0] corr_tag,
    input sym_kind_e               corr_kind,
    input logic      [  SYM_W-1:0] corr_index,
    input logic      [PHASE_W-1:0] corr_phase,
    input logic      [PHASE_W-1:0] corr_ramp,

           dvr_coef_if.det                               coef,
           dvr_soft_if.src                               soft_out,
    output logic                                         sinr_mean_valid,
    output logic           [NUM_STREAMS-1:0][SINR_W-1:0] sinr_mean,
    output logic           [      TAG_W-1:0]             sinr_mean_tag
);

  dvr_coef_if #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) store ();

  logic [1:0] read_pipe;

  assign coef.rd_valid = store.rd_valid;
  assign coef.rd_addr = store.rd_addr;
  assign store.rd_row = coef.rd_row;
  assign store.rows_written = coef.rows_written;
  assign store.wr_tag = coef.wr_tag;
  assign store.wr_legacy = coef.wr_legacy;
  assign store.rd_data_valid = read_pipe[1];

  always_ff @(posedge clk) begin
    if (!rst_n) read_pipe <= '0;
    else read_pipe <= {read_pipe[0], store.rd_valid};
  end

  dvr_mimo_det #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) u_det (
      .clk(clk),
      .rst_n(rst_n),
      .slot_done(slot_done),
      .fd_rd(fd_rd),
      .pkt(pkt),
      .corr_valid(corr_valid),
      .corr_tag(corr_tag),
      .corr_kind(corr_kind),
      .corr_index(corr_index),
      .corr_phase(corr_phase),
      .corr_ramp(corr_ramp),
      .coef(store),
      .soft_out(soft_out),
      .sinr_mean_valid(sinr_mean_valid),
      .sinr_mean(sinr_mean),
      .sinr_mean_tag(sinr_mean_tag)
  );

endmodule
