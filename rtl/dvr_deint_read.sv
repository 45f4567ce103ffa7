// Deinterleaver read side: coded bits in encoder order, depunctured into
// trellis steps. Counters walk the interleaver's column, row and bit order so
// that no divide is needed, and the two LLRs of a full step always sit in
// subcarriers of opposite parity, which are kept in separate banks.
module dvr_deint_read
  import dvr_pkg::*;
#(
    parameter int BUFFERS = 3,
    parameter int ADDR_W = 7,
    parameter int OUT_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    // Head buffer
    input  logic                              head_valid,
    input  logic        [$clog2(BUFFERS)-1:0] head_index,
    input  modulation_e                       head_modulation,
    input  code_rate_e                        head_rate,
    input  logic        [       STREAM_W-1:0] head_stream,
    input  logic                              head_first,
    input  logic                              head_last,
    input  logic        [          TAG_W-1:0] head_tag,
    input  logic                              head_abort,
    output logic                              head_done,

    // Bank reads, registered with one extra output stage
    output logic [1:0]                          rd_en,
    output logic [1:0][  ADDR_W-1:0]            rd_addr,
    input  logic [1:0][MAX_BPSC-1:0][LLR_W-1:0] rd_data,

    dvr_trellis_if.src trellis
);

  localparam int COLUMNS = 16;
  localparam int ROW_GROUPS = 3;
  localparam int ROTATION = 11;
  localparam int HALF_SC = NUM_DATA_SC / 2;
  localparam int READ_LATENCY = 2;
  localparam int OUT_W = 2 * LLR_W + 2 + TAG_W;
  localparam int CREDIT_W = $clog2(OUT_DEPTH + 1);
  localparam int SC_W = $clog2(NUM_DATA_SC);
  localparam int ELEM_W = $clog2(MAX_BPSC);
  localparam int COLUMN_W = $clog2(COLUMNS);
  localparam int GROUP_W = $clog2(ROW_GROUPS);
  localparam int BIT_W = $clog2(MAX_BPSC + 1);
  localparam int HALF_GROUP = MAX_BPSC / 2;

  // Position of coded bit k: column k mod 16, then bit and row group of k / 16
  typedef struct packed {
    logic [COLUMN_W-1:0] column;
    logic [1:0]          column_mod3;
    logic [BIT_W-1:0]    bit_index;
    logic [GROUP_W-1:0]  row_group;
  } position_t;

  typedef struct packed {
    logic              bank;
    logic [ADDR_W-1:0] addr;
    logic [ELEM_W-1:0] element;
  } location_t;

  typedef struct packed {
    logic              need_a;
    logic              need_b;
    logic              bank_a;
    logic              bank_b;
    logic [ELEM_W-1:0] element_a;
    logic [ELEM_W-1:0] element_b;
    logic              first;
    logic              last;
    logic [TAG_W-1:0]  tag;
  } step_info_t;

  function automatic position_t advance(input position_t pos, input logic [BIT_W-1:0] bits_per_sc);
    position_t next;
    next = pos;
    next.column = pos.column + 1'b1;
    next.column_mod3 = (pos.column_mod3 == 2'd2) ? 2'd0 : pos.column_mod3 + 1'b1;
    if (pos.column == COLUMN_W'(COLUMNS - 1)) begin
      next.column_mod3 = 2'd0;
      next.bit_index   = pos.bit_index + 1'b1;
      if (pos.bit_index == bits_per_sc - 1'b1) begin
        next.bit_index = '0;
        next.row_group = pos.row_group + 1'b1;
      end
    end
    return next;
  endfunction

  function automatic logic final_position(input logic [3:0] column, input logic [2:0] bit_index,
                                          input logic [1:0] row_group,
                                          input logic [BIT_W-1:0] bits_per_sc);
    return column == 4'(COLUMNS - 1) && bit_index == bits_per_sc - 1'b1 &&
        row_group == 2'(ROW_GROUPS - 1);
  endfunction

  // Stream rotation in subcarriers, J = 0, 2, 1, 3 times 11
  function automatic logic [SC_W-1:0] rotation(input logic [STREAM_W-1:0] stream);
    case (stream)
      2'd1: return SC_W'(2 * ROTATION);
      2'd2: return SC_W'(ROTATION);
      2'd3: return SC_W'(3 * ROTATION);
      default: return '0;
    endcase
  endfunction

  function automatic location_t locate(input position_t pos, input modulation_e modulation,
                                       input logic [STREAM_W-1:0] stream,
                                       input logic [$clog2(BUFFERS)-1:0] buffer);
    location_t where;
    logic [SC_W:0] subcarrier;
    logic [BIT_W-1:0] low_bit;
    logic [BIT_W-1:0] swap;

    // Subcarrier 3 * column + row group, rotated per stream
    subcarrier = (SC_W + 1)'(3 * pos.column) + (SC_W + 1)'(pos.row_group) -
        (SC_W + 1)'(rotation(stream));
    if (subcarrier[SC_W]) subcarrier = subcarrier + (SC_W + 1)'(NUM_DATA_SC);

    // Bit within the subcarrier, rotated inside groups of N_BPSC / 2
    case (modulation)
      MOD_QAM16: where.element = ELEM_W'({pos.bit_index[1], pos.bit_index[0] ^ pos.column[0]});
      MOD_QAM64: begin
        low_bit = (pos.bit_index >= BIT_W'(HALF_GROUP)) ? pos.bit_index - BIT_W'(HALF_GROUP) :
            pos.bit_index;
        swap = low_bit - BIT_W'(pos.column_mod3);
        if (swap[BIT_W-1]) swap = swap + BIT_W'(HALF_GROUP);
        where.element = ELEM_W'(((pos.bit_index >= BIT_W'(HALF_GROUP)) ? BIT_W'(HALF_GROUP) : '0) + swap);
      end
      default:   where.element = ELEM_W'(pos.bit_index);
    endcase

    where.bank = subcarrier[0];
    where.addr = ADDR_W'(buffer) * ADDR_W'(HALF_SC) + ADDR_W'(subcarrier[SC_W-1:1]);
    return where;
  endfunction

  position_t                      position;
  position_t                      position_next1;
  position_t                      position_next2;
  logic        [             1:0] phase;
  logic                           symbol_start;
  logic        [       BIT_W-1:0] bits_per_sc;
  logic                           need_a;
  logic                           need_b;
  logic                           two_bits;
  logic                           phase_end;
  logic                           symbol_end;
  logic                           issue;
  location_t                      location_0;
  location_t                      location_1;
  location_t                      location_a;
  location_t                      location_b;
  step_info_t                     issue_info;
  step_info_t  [READ_LATENCY-1:0] info_q;
  step_info_t                     out_info;
  logic        [READ_LATENCY-1:0] valid_q;
  logic        [    CREDIT_W-1:0] outstanding;
  logic signed [       LLR_W-1:0] llr_a;
  logic signed [       LLR_W-1:0] llr_b;
  logic        [       OUT_W-1:0] fifo_in_data;
  logic        [       OUT_W-1:0] fifo_out_data;

  assign bits_per_sc = BIT_W'(head_modulation);

  // Puncture pattern per step
  always_comb begin
    need_a = 1'b1;
    need_b = 1'b1;
    phase_end = 1'b1;
    case (head_rate)
      RATE_2_3: begin
        need_b = (phase == 2'd0);
        phase_end = (phase == 2'd1);
      end
      RATE_3_4: begin
        need_a = (phase != 2'd2);
        need_b = (phase != 2'd1);
        phase_end = (phase == 2'd2);
      end
      default: ;
    endcase
  end

  assign two_bits = need_a && need_b;
  assign position_next1 = advance(position, bits_per_sc);
  assign position_next2 = advance(position_next1, bits_per_sc);
  assign symbol_end = two_bits ? final_position(
      position_next1.column, position_next1.bit_index, position_next1.row_group, bits_per_sc
  ) : final_position(
      position.column, position.bit_index, position.row_group, bits_per_sc
  );

  // Issue one step when the output has room for it
  assign issue = head_valid && !head_abort && (outstanding < CREDIT_W'(OUT_DEPTH));
  assign head_done = issue && symbol_end;

  always_ff @(posedge clk) begin
    if (!rst_n || head_abort) begin
      position <= '0;
      phase <= '0;
      symbol_start <= 1'b1;
    end else if (issue) begin
      if (symbol_end) begin
        position <= '0;
        phase <= '0;
        symbol_start <= 1'b1;
      end else begin
        position <= two_bits ? position_next2 : position_next1;
        phase <= phase_end ? 2'd0 : phase + 1'b1;
        symbol_start <= 1'b0;
      end
    end
  end

  // Bank reads
  assign location_0 = locate(position, head_modulation, head_stream, head_index);
  assign location_1 = locate(position_next1, head_modulation, head_stream, head_index);
  assign location_a = location_0;
  assign location_b = need_a ? location_1 : location_0;

  always_comb begin
    rd_en   = '0;
    rd_addr = '0;
    if (issue && need_a) begin
      rd_en[location_a.bank]   = 1'b1;
      rd_addr[location_a.bank] = location_a.addr;
    end
    if (issue && need_b) begin
      rd_en[location_b.bank]   = 1'b1;
      rd_addr[location_b.bank] = location_b.addr;
    end
  end

  assign issue_info = '{
          need_a: need_a,
          need_b: need_b,
          bank_a: location_a.bank,
          bank_b: location_b.bank,
          element_a: location_a.element,
          element_b: location_b.element,
          first: head_first && symbol_start,
          last: head_last && symbol_end,
          tag: head_tag
      };

  always_ff @(posedge clk) begin
    info_q <= {info_q[READ_LATENCY-2:0], issue_info};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[READ_LATENCY-2:0], issue};
  end

  // Depunctured pair, zero where nothing was sent
  assign out_info = info_q[READ_LATENCY-1];
  assign llr_a = out_info.need_a ? $signed(rd_data[out_info.bank_a][out_info.element_a]) : '0;
  assign llr_b = out_info.need_b ? $signed(rd_data[out_info.bank_b][out_info.element_b]) : '0;

  // Output space, counted from issue to delivery
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + CREDIT_W'(issue) - CREDIT_W'(trellis.valid && trellis.ready);
    end
  end

  assign fifo_in_data = {llr_b, llr_a, out_info.first, out_info.last, out_info.tag};

  dvr_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (valid_q[READ_LATENCY-1]),
      /* verilator lint_off PINCONNECTEMPTY */  // space is tracked by outstanding
      .in_ready (),
      .in_data  (fifo_in_data),
      .out_valid(trellis.valid),
      .out_ready(trellis.ready),
      .out_data (fifo_out_data),
      .full     (),
      .empty    (),
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign trellis.llr[0] = fifo_out_data[TAG_W+2+:LLR_W];
  assign trellis.llr[1] = fifo_out_data[TAG_W+2+LLR_W+:LLR_W];
  assign trellis.first = fifo_out_data[TAG_W+1];
  assign trellis.last = fifo_out_data[TAG_W];
  assign trellis.tag = fifo_out_data[TAG_W-1:0];

endmodule
