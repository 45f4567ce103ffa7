// Single-port RAM wrapper. A cycle with en and we writes, a cycle with en
// alone reads, and the read word appears one cycle later (two with OUT_REG)
// and holds until the next read. With DVR_SRAM_MACROS defined, arrays above
// MACRO_MIN_BITS, and those from SMALL_MACRO_MIN_BITS that macros hold in less
// area than flops, are built from IHP SG13G2 1-port SRAM macros, otherwise
// from a behavioral array.
module dvr_ram_1p #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 256,
    parameter  bit OUT_REG = 1'b0,
    localparam int ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    /* verilator lint_off UNUSEDSIGNAL */  // unused by a plain array without OUT_REG
    input logic rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic en,
    input logic we,
    input logic [ADDR_W-1:0] addr,
    input logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

`ifdef DVR_SRAM_MACROS
  localparam int MACRO_MIN_BITS = 4096;
  localparam int SMALL_MACRO_MIN_BITS = 2048;
  // Flop array with its write decoder and read multiplexer, per bit
  localparam int FLOP_BIT_AREA = 84;
  localparam longint BITS = longint'(WIDTH) * longint'(DEPTH);

  // Macro geometries and areas in square microns
  localparam int NUM_KINDS = 8;
  localparam int KIND_DEPTH[NUM_KINDS] = '{256, 256, 512, 512, 1024, 1024, 1024, 2048};
  localparam int KIND_WIDTH[NUM_KINDS] = '{16, 32, 16, 32, 16, 32, 64, 64};
  localparam int KIND_AREA[NUM_KINDS] = '{
      28127,
      49489,
      45309,
      79720,
      79674,
      140183,
      263946,
      491634
  };

  function automatic longint kind_area(input int kind);
    longint rows = (DEPTH + KIND_DEPTH[kind] - 1) / KIND_DEPTH[kind];
    longint cols = (WIDTH + KIND_WIDTH[kind] - 1) / KIND_WIDTH[kind];
    return rows * cols * KIND_AREA[kind];
  endfunction

  function automatic int best_kind();
    int best = 0;
    for (int k = 1; k < NUM_KINDS; k++) begin
      if (kind_area(k) < kind_area(best)) best = k;
    end
    return best;
  endfunction

  localparam bit USE_MACRO = BITS > MACRO_MIN_BITS ||
      (BITS >= SMALL_MACRO_MIN_BITS && kind_area(best_kind()) < FLOP_BIT_AREA * BITS);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  logic [WIDTH-1:0] read_word;

`ifdef DVR_SRAM_MACROS
  if (USE_MACRO) begin : g_macro

    localparam int KIND = best_kind();
    localparam int TILE_DEPTH = KIND_DEPTH[KIND];
    localparam int TILE_WIDTH = KIND_WIDTH[KIND];
    localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [ROW_W-1:0] read_row_q;
    logic [TILE_WIDTH*COLS-1:0] tile_read[ROWS];
    logic [TILE_WIDTH*COLS-1:0] wdata_padded;
    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [ROW_W-1:0] row_sel;

    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_row_q <= row_sel;
      end
    end

    // Address split
    assign wdata_padded = {{(TILE_WIDTH * COLS - WIDTH) {1'b0}}, wdata};
    assign tile_addr = TILE_ADDR_W'(addr);
    if (ROWS > 1) begin : g_rows
      assign row_sel = ROW_W'(addr >> TILE_ADDR_W);
    end else begin : g_one_row
      assign row_sel = '0;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic tile_en;

      assign tile_en = en && (row_sel == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [TILE_WIDTH-1:0] din;
        logic [TILE_WIDTH-1:0] dout;

        assign din = wdata_padded[col*TILE_WIDTH+:TILE_WIDTH];
        assign tile_read[row][col*TILE_WIDTH+:TILE_WIDTH] = dout;

        case (KIND)
          0: begin : g_256x16
            RM_IHPSG13_1P_256x16_c2_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (tile_en),
                .A_WEN      (we),
                .A_REN      (!we),
                .A_ADDR     (tile_addr),
                .A_DIN      (din),
                .A_DLY      (1'b1),
                .A_DOUT     (dout),
                .A_BM       ({TILE_WIDTH{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
          1: begin : g_256x32
            RM_IHPSG13_1P_256x32_c2_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (tile_en),
                .A_WEN      (we),
                .A_REN      (!we),
                .A_ADDR     (tile_addr),
                .A_DIN      (din),
                .A_DLY      (1'b1),
                .A_DOUT     (dout),
                .A_BM       ({TILE_WIDTH{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
          2: begin : g_512x16
            RM_IHPSG13_1P_512x16_c2_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (tile_en),
                .A_WEN      (we),
                .A_REN      (!we),
                .A_ADDR     (tile_addr),
                .A_DIN      (din),
                .A_DLY      (1'b1),
                .A_DOUT     (dout),
                .A_BM       ({TILE_WIDTH{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
          3: begin : g_512x32
            RM_IHPSG13_1P_512x32_c2_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (tile_en),
                .A_WEN      (we),
                .A_REN      (!we),
                .A_ADDR     (tile_addr),
                .A_DIN      (din),
                .A_DLY      (1'b1),
                .A_DOUT     (dout),
                .A_BM       ({TILE_WIDTH{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
          4: begin : g_1024x16
            RM_IHPSG13_1P_1024x16_c2_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (tile_en),
                .A_WEN      (we),
                .A_REN      (!we),
                .A_ADDR     (tile_addr),
                .A_DIN      (din),
                .A_DLY      (1'b1),
                .A_DOUT     (dout),
                .A_BM       ({TILE_WIDTH{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
          5: begin : g_1024x32
            RM_IHPSG13_1P_1024x32_c2_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (tile_en),
                .A_WEN      (we),
                .A_REN      (!we),
                .A_ADDR     (tile_addr),
                .A_DIN      (din),
                .A_DLY      (1'b1),
                .A_DOUT     (dout),
                .A_BM       ({TILE_WIDTH{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
          6: begin : g_1024x64
            RM_IHPSG13_1P_1024x64_c2_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (tile_en),
                .A_WEN      (we),
                .A_REN      (!we),
                .A_ADDR     (tile_addr),
                .A_DIN      (din),
                .A_DLY      (1'b1),
                .A_DOUT     (dout),
                .A_BM       ({TILE_WIDTH{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
          default:
          begin : g_2048x64
            RM_IHPSG13_1P_2048x64_c2_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (tile_en),
                .A_WEN      (we),
                .A_REN      (!we),
                .A_ADDR     (tile_addr),
                .A_DIN      (din),
                .A_DLY      (1'b1),
                .A_DOUT     (dout),
                .A_BM       ({TILE_WIDTH{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
        endcase
      end
    end

    assign read_word = tile_read[read_row_q][WIDTH-1:0];

  end
`endif

  if (!USE_MACRO) begin : g_array

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wdata;
      end
      if (en && !we) begin
        read_word <= mem[addr];
      end
    end

  end

  // Optional output stage
  if (OUT_REG) begin : g_out_reg
    logic read_done;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_done <= 1'b0;
      end else begin
        read_done <= en && !we;
      end
    end

    always_ff @(posedge clk) begin
      if (read_done) begin
        rdata <= read_word;
      end
    end
  end else begin : g_no_out_reg
    assign rdata = read_word;
  end

endmodule
