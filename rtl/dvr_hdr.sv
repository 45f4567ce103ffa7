// Header unit. The 48 decoded header bits of stream 0 are collected while the
// CRC-8 runs over bits 0 to 33. After the last bit the fields are checked
// against what this build and the enabled chains can receive, and the number
// of data symbols is found by an 11-step restoring division before the result
// is reported as one event with its tag.
module dvr_hdr
  import dvr_pkg::*;
#(
    parameter int NUM_STREAMS = MAX_STREAMS
) (
    input logic clk,
    input logic rst_n,

    dvr_bits_if.dst bits_in,
    dvr_pkt_if.unit pkt,
    input logic [MAX_CHAINS-1:0] chain_mask,

    dvr_event_if.src result,
    output logic [SYM_W-1:0] num_sym,
    output logic [2:0] num_ltf
);

  localparam int COUNT_W = $clog2(HDR_BITS);
  localparam int DIVIDEND_W = 17;
  localparam int DIVISOR_W = 10;
  localparam int TRIAL_W = DIVISOR_W + SYM_W;
  localparam int STEP_W = $clog2(SYM_W);
  localparam int CHAIN_COUNT_W = $clog2(MAX_CHAINS + 1);

  typedef enum logic [1:0] {
    COLLECT,
    DIVIDE,
    REPORT
  } state_e;

  state_e state;
  logic [COUNT_W-1:0] bit_count;
  logic [HDR_BITS-1:0] header;
  logic [7:0] crc;
  logic [TAG_W-1:0] tag;
  logic [STEP_W-1:0] step;
  logic [DIVIDEND_W-1:0] remainder;
  logic [DIVISOR_W-1:0] divisor;
  hdr_result_t outcome;

  logic take;
  logic end_bit;
  logic flush_hit;

  assign bits_in.ready = rst_n && state == COLLECT;
  assign take = bits_in.valid && bits_in.ready;
  assign end_bit = take && (bits_in.last || bit_count == COUNT_W'(HDR_BITS - 1));

  // A flush drops the header in progress, including a first bit taken with it
  always_comb begin
    if (state != COLLECT || bit_count != '0) flush_hit = pkt.flush_valid && pkt.flush_tag == tag;
    else flush_hit = pkt.flush_valid && take && pkt.flush_tag == bits_in.tag;
  end

  // Fields of the collected header
  hdr_fields_t fields;
  logic [HDR_BITS-1:0] header_next;
  logic [7:0] crc_received;

  // Fields and CRC bits are complete in the register once bit 47 arrives
  always_comb begin
    header_next = header;
    header_next[bit_count] = bits_in.data;
    fields = hdr_fields_t'(header[$bits(hdr_fields_t)-1:HDR_LENGTH_LSB]);
    for (int i = 0; i < 8; i++) crc_received[7-i] = header[HDR_CRC_LSB+i];
  end

  // Support check
  logic [CHAIN_COUNT_W-1:0] chains_enabled;
  logic [STREAM_W:0] streams;
  logic supported;

  always_comb begin
    chains_enabled = '0;
    for (int c = 0; c < MAX_CHAINS; c++) chains_enabled += CHAIN_COUNT_W'(chain_mask[c]);
  end

  assign streams = {1'b0, fields.nss_m1} + 1'b1;
  assign supported = fields.mcs < MCS_W'(NUM_MCS)
      && !fields.ldpc
      && !fields.stbc
      && !fields.bw40
      && streams <= (STREAM_W + 1)'(NUM_STREAMS)
      && streams <= (STREAM_W + 1)'(chains_enabled)
      && fields.length >= LENGTH_W'(LENGTH_MIN)
      && fields.seed != '0;

  // Symbol count operands: ceil(a / b) as floor((a + b - 1) / b)
  logic [ DIVISOR_W-1:0] divisor_next;
  logic [DIVIDEND_W-1:0] dividend_next;

  assign divisor_next = DIVISOR_W'(MCS_TABLE[fields.mcs[2:0]].dbps * streams);
  assign dividend_next = DIVIDEND_W'({fields.length, 3'b000}) + DIVIDEND_W'(streams * TAIL_BITS)
      + DIVIDEND_W'(divisor_next) - 1'b1;

  // Restoring division, quotient MSB first
  logic [TRIAL_W-1:0] trial;
  logic fits;

  assign trial = TRIAL_W'(remainder) - (TRIAL_W'(divisor) << step);
  assign fits  = !trial[TRIAL_W-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= COLLECT;
      bit_count <= '0;
      result.valid <= 1'b0;
    end else begin
      result.valid <= 1'b0;
      unique case (state)
        COLLECT: begin
          if (flush_hit) begin
            bit_count <= '0;
          end else if (end_bit) begin
            bit_count <= '0;
            state <= DIVIDE;
          end else if (take) begin
            bit_count <= bit_count + 1'b1;
          end
        end
        DIVIDE: begin
          if (flush_hit) state <= COLLECT;
          else if (step == '0) state <= REPORT;
        end
        default: begin
          if (!flush_hit) result.valid <= 1'b1;
          state <= COLLECT;
        end
      endcase
    end
  end

  // Header bits and CRC-8
  function automatic logic [7:0] crc_step(input logic [7:0] value, input logic data);
    return {value[6:0], 1'b0} ^ ((value[7] ^ data) ? HDR_CRC_POLY : 8'h00);
  endfunction

  always_ff @(posedge clk) begin
    if (take) begin
      header <= header_next;
      if (bit_count == '0) tag <= bits_in.tag;
      if (bit_count < COUNT_W'(HDR_FIELD_BITS)) begin
        crc <= crc_step(bit_count == '0 ? HDR_CRC_INIT : crc, bits_in.data);
      end
    end
  end

  // Result and division
  always_ff @(posedge clk) begin
    if (end_bit) begin
      outcome.fields <= fields;
      outcome.crc_ok <= bit_count == COUNT_W'(HDR_BITS - 1) && crc_received == ~crc;
      outcome.supported <= supported;
      num_ltf <= ltf_count(fields.nss_m1);
      remainder <= dividend_next;
      divisor <= divisor_next;
      step <= STEP_W'(SYM_W - 1);
      num_sym <= '0;
    end else if (state == DIVIDE) begin
      if (fits) remainder <= trial[DIVIDEND_W-1:0];
      num_sym <= {num_sym[SYM_W-2:0], fits};
      step <= step - 1'b1;
    end
  end

  assign result.tag  = tag;
  assign result.data = outcome;

endmodule
