// Two-port RAM wrapper with one write port and one read port on one clock.
// Reads are registered and return the old word when the same address is
// written in the same cycle. With DVR_SRAM_MACROS defined, arrays above
// MACRO_MIN_BITS, and those from SMALL_MACRO_MIN_BITS that macros hold in less
// area than flops, are built from IHP SG13G2 2-port SRAM macros, otherwise
// from a behavioral array.
module dvr_ram_2p #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 256,
    parameter  bit OUT_REG = 1'b0,
    localparam int ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    /* verilator lint_off UNUSEDSIGNAL */  // unused by a plain array without OUT_REG
    input  logic              rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

`ifdef DVR_SRAM_MACROS
  localparam int MACRO_MIN_BITS = 4096;
  localparam int SMALL_MACRO_MIN_BITS = 2048;
  // Flop array with its write decoder and read multiplexer, per bit
  localparam int FLOP_BIT_AREA = 84;
  localparam longint BITS = longint'(WIDTH) * longint'(DEPTH);

  // Macro geometries and areas in square microns
  localparam int NUM_KINDS = 9;
  localparam int KIND_DEPTH[NUM_KINDS] = '{256, 256, 256, 512, 512, 512, 1024, 1024, 64};
  localparam int KIND_WIDTH[NUM_KINDS] = '{8, 16, 32, 8, 16, 32, 16, 32, 32};
  localparam int KIND_AREA[NUM_KINDS] = '{
      38148,
      57521,
      96267,
      57397,
      88482,
      150650,
      155154,
      264167,
      52621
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

    // The macros have no collision handling, so we hold each write for one
    // cycle and execute it late. A read of the held address takes the held
    // word instead of the macro output.
    logic                       held_valid;
    logic [         ADDR_W-1:0] held_addr;
    logic [          WIDTH-1:0] held_data;
    logic                       bypass_q;
    logic [          WIDTH-1:0] bypass_data_q;
    logic [          ROW_W-1:0] read_row_q;
    logic [TILE_WIDTH*COLS-1:0] tile_read     [ROWS];
    logic [TILE_WIDTH*COLS-1:0] held_padded;
    logic [    TILE_ADDR_W-1:0] tile_wr_addr;
    logic [    TILE_ADDR_W-1:0] tile_rd_addr;
    logic [          ROW_W-1:0] wr_row;
    logic [          ROW_W-1:0] rd_row;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held_valid <= 1'b0;
      end else begin
        held_valid <= wr_en;
      end
    end

    always_ff @(posedge clk) begin
      if (wr_en) begin
        held_addr <= wr_addr;
        held_data <= wr_data;
      end
      if (rd_en) begin
        bypass_q <= held_valid && (held_addr == rd_addr);
        bypass_data_q <= held_data;
        read_row_q <= rd_row;
      end
    end

    // Address split
    assign held_padded  = {{(TILE_WIDTH * COLS - WIDTH) {1'b0}}, held_data};
    assign tile_wr_addr = TILE_ADDR_W'(held_addr);
    assign tile_rd_addr = TILE_ADDR_W'(rd_addr);
    if (ROWS > 1) begin : g_rows
      assign wr_row = ROW_W'(held_addr >> TILE_ADDR_W);
      assign rd_row = ROW_W'(rd_addr >> TILE_ADDR_W);
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic tile_wr;
      logic tile_rd;

      assign tile_wr = held_valid && (wr_row == ROW_W'(row));
      assign tile_rd = rd_en && (rd_row == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [TILE_WIDTH-1:0] din;
        logic [TILE_WIDTH-1:0] dout;

        assign din = held_padded[col*TILE_WIDTH+:TILE_WIDTH];
        assign tile_read[row][col*TILE_WIDTH+:TILE_WIDTH] = dout;

        case (KIND)
          0: begin : g_256x8
            RM_IHPSG13_2P_256x8_c2_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (tile_wr),
                .A_WEN      (tile_wr),
                .A_REN      (1'b0),
                .A_ADDR     (tile_wr_addr),
                .A_DIN      (din),
                .A_DLY      (1'b1),
                .A_DOUT     (),
                .A_BM       ({TILE_WIDTH{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0),
                .B_CLK      (clk),
                .B_MEN      (tile_rd),
                .B_WEN      (1'b0),
                .B_REN      (tile_rd),
                .B_ADDR     (tile_rd_addr),
                .B_DIN      ('0),
                .B_DLY      (1'b1),
                .B_DOUT     (dout),
                .B_BM       ('0),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR('0),
                .B_BIST_DIN ('0),
                .B_BIST_BM  ('0)
            );
          end
          1: begin : g_256x16
            RM_IHPSG13_2P_256x16_c2_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (tile_wr),
                .A_WEN      (tile_wr),
                .A_REN      (1'b0),
                .A_ADDR     (tile_wr_addr),
                .A_DIN      (din),
                .A_DLY      (1'b1),
                .A_DOUT     (),
                .A_BM       ({TILE_WIDTH{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0),
                .B_CLK      (clk),
                .B_MEN      (tile_rd),
                .B_WEN      (1'b0),
                .B_REN      (tile_rd),
                .B_ADDR     (tile_rd_addr),
                .B_DIN      ('0),
                .B_DLY      (1'b1),
                .B_DOUT     (dout),
                .B_BM       ('0),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR('0),
                .B_BIST_DIN ('0),
                .B_BIST_BM  ('0)
            );
          end
          2: begin : g_256x32
            RM_IHPSG13_2P_256x32_c2_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (tile_wr),
                .A_WEN      (tile_wr),
                .A_REN      (1'b0),
                .A_ADDR     (tile_wr_addr),
                .A_DIN      (din),
                .A_DLY      (1'b1),
                .A_DOUT     (),
                .A_BM       ({TILE_WIDTH{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0),
                .B_CLK      (clk),
                .B_MEN      (tile_rd),
                .B_WEN      (1'b0),
                .B_REN      (tile_rd),
                .B_ADDR     (tile_rd_addr),
                .B_DIN      ('0),
                .B_DLY      (1'b1),
                .B_DOUT     (dout),
                .B_BM       ('0),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR('0),
                .B_BIST_DIN ('0),
                .B_BIST_BM  ('0)
            );
          end
          3: begin : g_512x8
            RM_IHPSG13_2P_512x8_c2_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (tile_wr),
                .A_WEN      (tile_wr),
                .A_REN      (1'b0),
                .A_ADDR     (tile_wr_addr),
                .A_DIN      (din),
                .A_DLY      (1'b1),
                .A_DOUT     (),
                .A_BM       ({TILE_WIDTH{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0),
                .B_CLK      (clk),
                .B_MEN      (tile_rd),
                .B_WEN      (1'b0),
                .B_REN      (tile_rd),
                .B_ADDR     (tile_rd_addr),
                .B_DIN      ('0),
                .B_DLY      (1'b1),
                .B_DOUT     (dout),
                .B_BM       ('0),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR('0),
                .B_BIST_DIN ('0),
                .B_BIST_BM  ('0)
            );
          end
          4: begin : g_512x16
            RM_IHPSG13_2P_512x16_c2_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (tile_wr),
                .A_WEN      (tile_wr),
                .A_REN      (1'b0),
                .A_ADDR     (tile_wr_addr),
                .A_DIN      (din),
                .A_DLY      (1'b1),
                .A_DOUT     (),
                .A_BM       ({TILE_WIDTH{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0),
                .B_CLK      (clk),
                .B_MEN      (tile_rd),
                .B_WEN      (1'b0),
                .B_REN      (tile_rd),
                .B_ADDR     (tile_rd_addr),
                .B_DIN      ('0),
                .B_DLY      (1'b1),
                .B_DOUT     (dout),
                .B_BM       ('0),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR('0),
                .B_BIST_DIN ('0),
                .B_BIST_BM  ('0)
            );
          end
          5: begin : g_512x32
            RM_IHPSG13_2P_512x32_c2_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (tile_wr),
                .A_WEN      (tile_wr),
                .A_REN      (1'b0),
                .A_ADDR     (tile_wr_addr),
                .A_DIN      (din),
                .A_DLY      (1'b1),
                .A_DOUT     (),
                .A_BM       ({TILE_WIDTH{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0),
                .B_CLK      (clk),
                .B_MEN      (tile_rd),
                .B_WEN      (1'b0),
                .B_REN      (tile_rd),
                .B_ADDR     (tile_rd_addr),
                .B_DIN      ('0),
                .B_DLY      (1'b1),
                .B_DOUT     (dout),
                .B_BM       ('0),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR('0),
                .B_BIST_DIN ('0),
                .B_BIST_BM  ('0)
            );
          end
          6: begin : g_1024x16
            RM_IHPSG13_2P_1024x16_c2_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (tile_wr),
                .A_WEN      (tile_wr),
                .A_REN      (1'b0),
                .A_ADDR     (tile_wr_addr),
                .A_DIN      (din),
                .A_DLY      (1'b1),
                .A_DOUT     (),
                .A_BM       ({TILE_WIDTH{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0),
                .B_CLK      (clk),
                .B_MEN      (tile_rd),
                .B_WEN      (1'b0),
                .B_REN      (tile_rd),
                .B_ADDR     (tile_rd_addr),
                .B_DIN      ('0),
                .B_DLY      (1'b1),
                .B_DOUT     (dout),
                .B_BM       ('0),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR('0),
                .B_BIST_DIN ('0),
                .B_BIST_BM  ('0)
            );
          end
          8: begin : g_64x32
            RM_IHPSG13_2P_64x32_c2 u_sram (
                .A_CLK (clk),
                .A_MEN (tile_wr),
                .A_WEN (tile_wr),
                .A_REN (1'b0),
                .A_ADDR(tile_wr_addr),
                .A_DIN (din),
                .A_DLY (1'b1),
                .A_DOUT(),
                .B_CLK (clk),
                .B_MEN (tile_rd),
                .B_WEN (1'b0),
                .B_REN (tile_rd),
                .B_ADDR(tile_rd_addr),
                .B_DIN ('0),
                .B_DLY (1'b1),
                .B_DOUT(dout)
            );
          end
          default:
          begin : g_1024x32
            RM_IHPSG13_2P_1024x32_c2_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (tile_wr),
                .A_WEN      (tile_wr),
                .A_REN      (1'b0),
                .A_ADDR     (tile_wr_addr),
                .A_DIN      (din),
                .A_DLY      (1'b1),
                .A_DOUT     (),
                .A_BM       ({TILE_WIDTH{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0),
                .B_CLK      (clk),
                .B_MEN      (tile_rd),
                .B_WEN      (1'b0),
                .B_REN      (tile_rd),
                .B_ADDR     (tile_rd_addr),
                .B_DIN      ('0),
                .B_DLY      (1'b1),
                .B_DOUT     (dout),
                .B_BM       ('0),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR('0),
                .B_BIST_DIN ('0),
                .B_BIST_BM  ('0)
            );
          end
        endcase
      end
    end

    // Row select and bypass
    always_comb begin
      read_word = tile_read[read_row_q][WIDTH-1:0];
      if (bypass_q) begin
        read_word = bypass_data_q;
      end
    end

  end
`endif

  if (!USE_MACRO) begin : g_array

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
      if (rd_en) begin
        read_word <= mem[rd_addr];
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
        read_done <= rd_en;
      end
    end

    always_ff @(posedge clk) begin
      if (read_done) begin
        rd_data <= read_word;
      end
    end
  end else begin : g_no_out_reg
    assign rd_data = read_word;
  end

endmodule
