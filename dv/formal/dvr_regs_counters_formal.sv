// Formal harness: a counter at 0xFFFFFFFF stays there and never skips a value
module dvr_regs_counters_formal (
    input logic        clk,
    input logic        rst_n,
    input logic [ 4:0] slot,
    input logic [19:0] events,
    input logic [ 7:0] irq_events
);
  import dvr_pkg::*;

  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic [11:0] paddr;
  cfg_t        cfg;
  cfg_t        snapshot;
  logic        restart;
  logic        irq;
  logic        started = 1'b0;
  logic [31:0] previous;
  logic [ 4:0] previous_slot;

  dvr_stat_if stat ();

  assign stat.cnt_det = events[0];
  assign stat.cnt_record = events[1];
  assign stat.cnt_acq_timeout = events[2];
  assign stat.cnt_hdr_crc = events[3];
  assign stat.cnt_unsupported = events[4];
  assign stat.cnt_preempt = events[5];
  assign stat.cnt_sig_lost = events[6];
  assign stat.cnt_pkt_timeout = events[7];
  assign stat.cnt_disabled = events[8];
  assign stat.cnt_internal = events[9];
  assign stat.cnt_pay_crc = events[10];
  assign stat.cnt_trunc = events[11];
  assign stat.cnt_lost_det = events[12];
  assign stat.cnt_long_plateau = events[13];
  assign stat.cnt_fft_ovf = events[14];
  assign stat.cnt_drop = events[15];
  assign stat.cnt_sat = events[19:16];
  assign stat.irq_record = irq_events[0];
  assign stat.irq_hdr_crc = irq_events[1];
  assign stat.irq_pay_crc = irq_events[2];
  assign stat.irq_abort = irq_events[3];
  assign stat.irq_truncated = irq_events[4];
  assign stat.irq_lost_det = irq_events[5];
  assign stat.irq_dropped = irq_events[6];
  assign stat.irq_fft_overflow = irq_events[7];
  assign stat.armed = 1'b0;
  assign stat.on_air = 1'b0;
  assign stat.in_flight = '0;
  assign stat.gain = '0;
  assign stat.out_words = '0;
  assign stat.detect = 1'b0;

  // A read of one counter held in every cycle, so prdata shows it directly.
  // No write can reach CNT_CTRL, so nothing clears it after reset.
  assign paddr = 12'h040 + {5'd0, slot, 2'd0};

  dvr_regs #(
      .NUM_CHAINS (4),
      .NUM_STREAMS(4)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .psel    (1'b1),
      .penable (1'b1),
      .pwrite  (1'b0),
      .paddr   (paddr),
      .pwdata  (32'h0),
      .pstrb   (4'h0),
      .pprot   (3'h0),
      .prdata  (prdata),
      .pready  (pready),
      .pslverr (pslverr),
      .stat    (stat),
      .cfg     (cfg),
      .snapshot(snapshot),
      .restart (restart),
      .irq     (irq)
  );

  always_ff @(posedge clk) begin
    started <= 1'b1;
    previous <= prdata;
    previous_slot <= slot;
  end

  always_comb begin
    if (!started)
      assume (!rst_n);
      else assume (rst_n);
    assume (slot < 5'd20);
    if (started) assume (slot == previous_slot);
  end

  always_ff @(posedge clk) begin
    if (started && rst_n && $past(rst_n)) begin
      if (previous == 32'hFFFF_FFFF) assert (prdata == 32'hFFFF_FFFF);
      assert (prdata == previous || prdata == previous + 32'd1);
    end
  end

endmodule
