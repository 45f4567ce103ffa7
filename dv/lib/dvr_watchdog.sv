// Cycle watchdog, limit from +max_cycles=N
module dvr_watchdog
  import dvr_tb_pkg::*;
#(
    parameter longint DEFAULT_CYCLES = 1_000_000
) (
    input logic clk
);

  longint limit;
  longint count = 0;

  initial begin
    if (!$value$plusargs("max_cycles=%d", limit)) limit = DEFAULT_CYCLES;
  end

  always @(posedge clk) begin
    count++;
    if (count >= limit) test_fail($sformatf("watchdog expired after %0d cycles", limit));
  end

endmodule
