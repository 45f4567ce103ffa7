// AXI4-Stream host model: backpressure, packet framing and record decoding
module dvr_axis_host
  import dvr_pkg::*;
  import dvr_tb_pkg::*;
#(
    parameter int unsigned SEED = 32'h0057_A11D
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        tvalid,
    output logic        tready,
    input  logic [31:0] tdata,
    input  logic [ 3:0] tkeep,
    input  logic        tuser,
    input  logic        tlast
);

  mailbox #(dvr_packet) packets = new();

  // Backpressure
  int ready_permille = 1000;
  int stall_cycles = 0;
  dvr_random ready_random = new(SEED);

  // Statistics
  longint cycle = 0;
  longint beats = 0;
  longint packets_seen = 0;
  longint framing_errors = 0;
  longint reset_beats = 0;
  longint dropped_at_reset = 0;
  bit report_errors = 1;

  dvr_packet current;
  bit partial_keep = 0;

  initial tready = 1'b0;

  function automatic void set_backpressure(int permille, int unsigned seed);
    ready_permille = permille;
    ready_random   = new(seed);
  endfunction

  // Holds tready low for the given number of cycles from the next falling edge
  function automatic void stall(int cycles);
    stall_cycles = cycles;
  endfunction

  task automatic wait_packets(longint count, longint max_cycles);
    longint waited = 0;
    while (packets_seen < count && waited < max_cycles) begin
      @(negedge clk);
      waited++;
    end
  endtask

  function automatic bit contiguous_keep(logic [3:0] keep);
    return keep == 4'b0001 || keep == 4'b0011 || keep == 4'b0111 || keep == 4'b1111;
  endfunction

  function automatic void flag(string what);
    framing_errors++;
    if (current == null) current = new();
    current.add_error(what);
    if (report_errors) $display("host: framing error at cycle %0d: %s", cycle, what);
  endfunction

  function automatic void close_packet();
    if (current.record_words.size() == RECORD_WORDS) begin
      bit [31:0] words[RECORD_WORDS];
      foreach (words[i]) words[i] = current.record_words[i];
      current.record = new();
      current.record.decode(words);
    end
    current.last_cycle = cycle;
    packets_seen++;
    void'(packets.try_put(current));
    current = null;
    partial_keep = 0;
  endfunction

  function automatic void take_beat();
    beats++;
    if (current == null) begin
      current = new();
      current.first_cycle = cycle;
    end

    if (!tuser) begin
      // Payload beat
      if (current.record_words.size() > 0)
        flag($sformatf("payload beat after record word %0d", current.record_words.size() - 1));
      if (!contiguous_keep(tkeep))
        flag($sformatf("payload tkeep %b is not contiguous from bit 0", tkeep));
      if (partial_keep) flag("payload beat after a partial beat");
      for (int b = 0; b < 4; b++) if (tkeep[b]) current.payload.push_back(tdata[8*b+:8]);
      current.payload_cycle = cycle;
      partial_keep = tkeep != 4'b1111;
      if (tlast) begin
        flag("tlast on a payload beat");
        close_packet();
      end
    end else begin
      // Record word
      if (tkeep != 4'b1111) flag($sformatf("record word with tkeep %b", tkeep));
      current.record_words.push_back(tdata);
      if (tlast && current.record_words.size() != RECORD_WORDS)
        flag($sformatf("tlast on record word %0d", current.record_words.size() - 1));
      if (!tlast && current.record_words.size() == RECORD_WORDS) flag("no tlast on record word 7");
      if (tlast || current.record_words.size() == RECORD_WORDS) close_packet();
    end
  endfunction

  // Beats are taken on the rising edge and tready is driven on the falling one
  always @(posedge clk) begin
    cycle++;

    if (tvalid && tready) begin
      if (!rst_n) reset_beats++;
      else take_beat();
    end

    if (!rst_n && current != null) begin
      dropped_at_reset++;
      current = null;
      partial_keep = 0;
    end
  end

  always @(negedge clk) begin
    if (stall_cycles > 0) begin
      stall_cycles--;
      tready = 1'b0;
    end else begin
      tready = ready_random.chance(ready_permille);
    end
  end

endmodule
