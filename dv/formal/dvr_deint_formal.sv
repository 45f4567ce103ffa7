// Deinterleaver: no subcarrier is written into a symbol buffer between the first
// and the last read of the symbol it holds, under any flush and output stall
module dvr_deint_formal
  import dvr_pkg::*;
#(
    parameter bit STRENGTHEN = 1'b1
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             param_valid,
    input logic        [         TAG_W-1:0] param_tag,
    input logic        [               2:0] param_mcs,
    input logic        [               1:0] param_num_sym,
    input logic                             flush_valid,
    input logic        [         TAG_W-1:0] flush_tag,
    input logic                             llr_valid,
    input logic        [MAX_BPSC*LLR_W-1:0] llr_data,
    input modulation_e                      llr_modulation,
    input logic        [      STREAM_W-1:0] llr_stream,
    input logic        [         TAG_W-1:0] llr_tag,
    input logic                             trellis_ready
);

  localparam int BUFFERS = 3;
  localparam int HALF_SC = NUM_DATA_SC / 2;
  localparam int SC_W = $clog2(NUM_DATA_SC);

  dvr_pkt_if pkt ();
  dvr_llr_if llr ();
  dvr_trellis_if trellis ();

  // Source side: 48 subcarriers per symbol, fields held within a symbol
  logic [SC_W-1:0] source_sc;

  assign pkt.param_valid = param_valid;
  assign pkt.param_tag = param_tag;
  assign pkt.param = '{mcs: param_mcs, num_sym: SYM_W'(param_num_sym), default: '0};
  assign pkt.flush_valid = flush_valid;
  assign pkt.flush_tag = flush_tag;
  assign llr.valid = llr_valid;
  assign llr.data = llr_data;
  assign llr.modulation = llr_modulation;
  assign llr.stream = llr_stream;
  assign llr.tag = llr_tag;
  assign llr.last = source_sc == SC_W'(NUM_DATA_SC - 1);
  assign trellis.ready = trellis_ready;

  dvr_deint dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .pkt    (pkt),
      .llr    (llr),
      .trellis(trellis)
  );

  logic started = 1'b0;
  logic held_valid;
  logic [TAG_W-1:0] held_tag;
  logic [STREAM_W-1:0] held_stream;
  modulation_e held_modulation;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    held_valid <= rst_n && llr.valid && !llr.ready && !(pkt.flush_valid && pkt.flush_tag == llr.tag);
    held_tag <= llr.tag;
    held_stream <= llr.stream;
    held_modulation <= llr.modulation;
    if (!rst_n) source_sc <= '0;
    else if (llr.valid && llr.ready) source_sc <= llr.last ? '0 : source_sc + 1'b1;
  end

  // The source holds a symbol's fields, keeps a word it offered until taken or
  // flushed, sends a valid modulation and a stream the large build has
  logic symbol_going;
  logic [TAG_W-1:0] symbol_tag;
  logic [STREAM_W-1:0] symbol_stream;
  modulation_e symbol_modulation;

  always_ff @(posedge clk) begin
    if (llr.valid && llr.ready && source_sc == '0) begin
      symbol_tag <= llr.tag;
      symbol_stream <= llr.stream;
      symbol_modulation <= llr.modulation;
    end
  end

  assign symbol_going = source_sc != '0;

  always_comb begin
    if (!started) assume (!rst_n);
    if (started && rst_n) begin
      assume (llr.modulation inside {MOD_BPSK, MOD_QPSK, MOD_QAM16, MOD_QAM64});
      if (held_valid) assume (llr.valid);
      if (symbol_going) begin
        assume (llr.tag == symbol_tag);
        // Parameters follow the header and come before the data symbols
        assume (!(pkt.param_valid && pkt.param_tag == symbol_tag));
        assume (llr.stream == symbol_stream);
        assume (llr.modulation == symbol_modulation);
      end
    end
  end

  // Buffer of an address in either bank
  function automatic logic [1:0] buffer_of(input logic [6:0] addr);
    if (addr < 7'(HALF_SC)) return 2'd0;
    if (addr < 7'(2 * HALF_SC)) return 2'd1;
    if (addr < 7'(3 * HALF_SC)) return 2'd2;
    return 2'd3;
  endfunction

  // Buffers between the first and the last read of their symbol
  logic [BUFFERS-1:0] reading;
  logic write_any;
  logic [1:0] write_buffer;

  assign write_any = |dut.wr_en;
  assign write_buffer = buffer_of(dut.wr_addr);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading <= '0;
    end else begin
      if (dut.u_read.issue) reading[dut.head_index] <= 1'b1;
      if (dut.head_done || dut.head_abort) reading[dut.head_index] <= 1'b0;
    end
  end

  // Coded bit the read side stands at, in the order of the interleaver's columns
  int read_bit;

  assign read_bit = int'(dut.u_read.position.column) + 16 * (int'(dut.u_read.position.bit_index) +
      int'(dut.u_read.bits_per_sc) * int'(dut.u_read.position.row_group));

  always_comb begin
    if (started && rst_n) begin
      // The property
      for (int b = 0; b < BUFFERS; b++) begin
        if (reading[b]) assert (!(write_any && write_buffer == 2'(b)));
      end

      // Strengthening: writes go to a free buffer, reads come from the full head
      if (STRENGTHEN) begin
        assert (dut.fill_index < 2'(BUFFERS));
        assert (dut.head_index < 2'(BUFFERS));
        assert (source_sc < SC_W'(NUM_DATA_SC));
        if (write_any) begin
          assert (write_buffer == dut.fill_index);
          assert (!dut.buffer_full[dut.fill_index]);
        end
        for (int bank = 0; bank < 2; bank++) begin
          if (dut.rd_en[bank]) begin
            assert (buffer_of(dut.rd_addr[bank]) == dut.head_index);
            assert (dut.buffer_full[dut.head_index] && !dut.buffer_drop[dut.head_index]);
          end
        end
        for (int b = 0; b < BUFFERS; b++) begin
          if (reading[b]) assert (dut.buffer_full[b] && 2'(b) == dut.head_index);
        end
        assert (dut.fill_sc == source_sc || dut.fill_sc == '0);
        if (dut.fill_sc != '0) begin
          assert (!dut.discard_active && dut.block_tag == symbol_tag);
          assert (dut.buffer_info[dut.fill_index].modulation == symbol_modulation);
        end
        if (symbol_going && dut.fill_sc == '0) begin
          assert (dut.discard_active && dut.discard_tag == symbol_tag);
        end
        if (symbol_going) begin
          assert (symbol_modulation inside {MOD_BPSK, MOD_QPSK, MOD_QAM16, MOD_QAM64});
        end
        assert (dut.u_read.position.row_group < 2'd3);
        for (int b = 0; b < BUFFERS; b++) begin
          if (dut.buffer_full[b]) begin
            assert (dut.buffer_info[b].modulation inside {MOD_BPSK, MOD_QPSK, MOD_QAM16, MOD_QAM64});
          end
        end
        if (dut.u_read.position != '0 || dut.u_read.phase != '0) assert (reading[dut.head_index]);
        if (reading[dut.head_index]) begin
          assert (dut.u_read.position.bit_index < dut.u_read.bits_per_sc);
          case (dut.u_read.head_rate)
            RATE_2_3: begin
              assert (dut.u_read.phase < 2'd2);
              assert (read_bit % 3 == (dut.u_read.phase == 2'd1 ? 2 : 0));
            end
            RATE_3_4: begin
              assert (dut.u_read.phase != 2'd3);
              assert (read_bit % 4 == (dut.u_read.phase == 2'd0 ? 0 : int'(dut.u_read.phase) + 1));
            end
            default: assert (read_bit % 2 == 0 && dut.u_read.phase == 2'd0);
          endcase
        end
      end
    end
  end

  // Reachability
  always_comb begin
    if (started && rst_n) begin
      cover (write_any && reading != '0);
      cover (dut.head_abort && reading[dut.head_index]);
    end
  end

endmodule
