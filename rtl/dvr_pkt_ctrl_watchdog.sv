// Packet watchdog, one cycle counter and limit per table entry
module dvr_pkt_ctrl_watchdog
  import dvr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             start_valid,
    input logic [TAG_W-1:0] start_tag,

    input logic             header_valid,
    input logic [TAG_W-1:0] header_tag,
    input logic [SYM_W-1:0] header_num_sym,
    input logic [      2:0] header_num_ltf,
    input logic             header_short_gi,

    input  logic             narrow,
    input  logic [      7:0] margin,
    output logic [TAG_W-1:0] config_tag,

    input  logic [MAX_PACKETS-1:0] stop,
    output logic [MAX_PACKETS-1:0] expired
);

  localparam int LIMIT_W = 20;
  localparam int SAMPLES_W = 18;
  localparam int PREAMBLE_SAMPLES = 2 * FFT_SIZE + HDR_SYMS * SYM_LONG;
  localparam int SLACK_CYCLES = 1200;

  // The limit takes three cycles to build. The pre-header limit is at least
  // 2,064 cycles, so loading it late or replacing it a few cycles after the
  // header result cannot make a packet expire early.

  // Stage 1, request
  logic             request1;
  logic             header1;
  logic [TAG_W-1:0] tag1;
  logic [SYM_W-1:0] num_sym1;
  logic [      2:0] num_ltf1;
  logic             short_gi1;

  always_ff @(posedge clk) begin
    if (!rst_n) request1 <= 1'b0;
    else request1 <= start_valid || header_valid;
  end

  always_ff @(posedge clk) begin
    header1   <= header_valid;
    tag1      <= header_valid ? header_tag : start_tag;
    num_sym1  <= header_num_sym;
    num_ltf1  <= header_num_ltf;
    short_gi1 <= header_short_gi;
  end

  // The table answers with the snapshot of the requesting tag
  assign config_tag = tag1;

  // Stage 2, samples
  logic                 request2;
  logic [    TAG_W-1:0] tag2;
  logic                 narrow2;
  logic [SAMPLES_W-1:0] base2;
  logic [SAMPLES_W-1:0] extra2;

  always_ff @(posedge clk) begin
    if (!rst_n) request2 <= 1'b0;
    else request2 <= request1;
  end

  always_ff @(posedge clk) begin
    tag2    <= tag1;
    narrow2 <= narrow;
    base2   <= SAMPLES_W'(PREAMBLE_SAMPLES) + (SAMPLES_W'(margin) << 6) + (SAMPLES_W'(margin) << 4);
    if (header1) begin
      extra2 <= (SAMPLES_W'(num_sym1) << 6) + (SAMPLES_W'(num_sym1) << (short_gi1 ? 3 : 4)) +
          (SAMPLES_W'(num_ltf1) << 6) + (SAMPLES_W'(num_ltf1) << 4);
    end else begin
      extra2 <= '0;
    end
  end

  // Stage 3, cycles
  logic                 request3;
  logic [    TAG_W-1:0] tag3;
  logic                 narrow3;
  logic [SAMPLES_W-1:0] samples3;

  always_ff @(posedge clk) begin
    if (!rst_n) request3 <= 1'b0;
    else request3 <= request2;
  end

  always_ff @(posedge clk) begin
    tag3     <= tag2;
    narrow3  <= narrow2;
    samples3 <= base2 + extra2;
  end

  logic [LIMIT_W-1:0] limit_next;

  always_comb begin
    if (narrow3) begin
      limit_next = (LIMIT_W'(samples3) << 2) + (LIMIT_W'(samples3) << 1) + LIMIT_W'(SLACK_CYCLES);
    end else begin
      limit_next = (LIMIT_W'(samples3) << 1) + LIMIT_W'(samples3) + LIMIT_W'(SLACK_CYCLES);
    end
  end

  // Counters
  logic [MAX_PACKETS-1:0] running;
  logic [MAX_PACKETS-1:0] limited;
  logic [LIMIT_W-1:0] elapsed[MAX_PACKETS];
  logic [LIMIT_W-1:0] limit[MAX_PACKETS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= '0;
      limited <= '0;
      expired <= '0;
    end else begin
      for (int e = 0; e < MAX_PACKETS; e++) begin
        expired[e] <= running[e] && limited[e] && !stop[e] && !expired[e] && elapsed[e] >= limit[e];
        if (start_valid && start_tag == TAG_W'(e)) begin
          running[e] <= 1'b1;
          limited[e] <= 1'b0;
        end else if (stop[e] || expired[e]) begin
          running[e] <= 1'b0;
        end
        if (request3 && tag3 == TAG_W'(e)) limited[e] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < MAX_PACKETS; e++) begin
      if (start_valid && start_tag == TAG_W'(e)) elapsed[e] <= '0;
      else if (running[e] && elapsed[e] != '1) elapsed[e] <= elapsed[e] + 1'b1;
      if (request3 && tag3 == TAG_W'(e)) limit[e] <= limit_next;
    end
  end

endmodule
