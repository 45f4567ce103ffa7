// Delay-16 correlator and power meter of the AGC and detector. Each settled
// sample set adds its delay-16 product and its per-chain power to 32-sample
// moving sums, the threshold test compares |C|^2 with (THRESHOLD/256)^2 E^2,
// and base-2 logarithms of |C|^2, E and each chain's power leave with every
// set, with the 128-set correlation of 16 sets before for the coarse CFO. A
// restart (after a gain change) drops the sets in flight, ignores the
// next 16 sets while the transceiver settles, and refills the sums from zero.
module dvr_agc_det_corr
  import dvr_pkg::*;
#(
    parameter  int NUM_CHAINS = 4,
    localparam int CORR_W     = 32,
    localparam int LOG_W      = 12
) (
    input logic clk,
    input logic rst_n,

    input logic                  enable,
    input logic [NUM_CHAINS-1:0] chain_mask,
    input logic [           7:0] threshold,
    input logic                  restart,
    input logic                  hold_long,

    dvr_raw_if.dst raw_in,

    output logic                                    out_valid,
    output logic        [          31:0]            out_index,
    output logic                                    out_ready,
    output logic                                    out_full,
    output logic                                    out_above,
    output logic                                    out_saturated,
    output logic        [     LOG_W-1:0]            out_log_corr,
    output logic        [     LOG_W-1:0]            out_log_power,
    output logic        [NUM_CHAINS-1:0][LOG_W-1:0] out_log_chain,
    output logic signed [    CORR_W-1:0]            out_corr_re,
    output logic signed [    CORR_W-1:0]            out_corr_im
);

  localparam int DELAY = STF_PERIOD;
  localparam int WINDOW = 32;
  localparam int HISTORY = 16;
  localparam int LONG = 128;
  localparam int LONG_W = CORR_W + 2;
  localparam int READY_FILL = DELAY + 8;
  localparam int FULL_FILL = DELAY + WINDOW;
  localparam int FILL_W = 6;
  localparam int PROD_W = 2 * SAMPLE_W + 1;
  localparam int PSUM_W = PROD_W + CHAIN_W;
  localparam int POW_W = 2 * SAMPLE_W;
  localparam int PACC_W = POW_W + 5;
  localparam int ENERGY_W = PACC_W + CHAIN_W;
  localparam int NORM_W = 16;
  localparam int CNORM_W = NORM_W + 2;
  localparam int SQ_W = 2 * CNORM_W + 1;
  localparam int SHIFT_W = 5;
  localparam int LINE_W = 2 * PSUM_W + NUM_CHAINS * POW_W;
  localparam int LAST = 11;

  logic [LAST:0] stage_valid;
  logic [SHIFT_W-1:0] settle_count;
  logic [FILL_W-1:0] fill;
  logic [31:0] index;
  logic [4:0] window_ptr;
  logic [6:0] long_ptr;
  logic [7:0] long_fill;
  logic accept;
  logic take;
  sample_t [NUM_CHAINS-1:0] masked;

  // Input acceptance and settling
  assign accept = raw_in.valid && enable && !restart;
  assign take   = accept && settle_count == 0;

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      settle_count <= '0;
      fill <= '0;
      index <= '0;
      window_ptr <= '0;
      long_ptr <= '0;
      long_fill <= '0;
      stage_valid <= '0;
    end else begin
      if (raw_in.valid) index <= index + 1'b1;
      if (restart) begin
        settle_count <= SHIFT_W'(SETTLE_SAMPLES);
        fill <= '0;
        long_fill <= '0;
        stage_valid <= '0;
      end else begin
        stage_valid <= {stage_valid[LAST-1:0], take};
        if (accept && settle_count != 0) settle_count <= settle_count - 1'b1;
      end
      if (take) begin
        if (fill != FILL_W'(FULL_FILL)) fill <= fill + 1'b1;
        if (long_fill != 8'(LONG)) long_fill <= long_fill + 1'b1;
        window_ptr <= window_ptr + 1'b1;
        long_ptr   <= long_ptr + 1'b1;
      end
    end
  end

  // Masked samples, saturation, delay line
  sample_t [NUM_CHAINS-1:0] sample0;
  sample_t [NUM_CHAINS-1:0] delayed1;
  logic saturated0;
  logic product_on0;
  logic subtract_on0;
  logic long_on0;
  logic [6:0] long_ptr0;
  logic ready0;
  logic full0;
  logic [31:0] index0;
  logic [4:0] window_ptr0;

  always_ff @(posedge clk) begin
    if (take) begin
      saturated0 <= raw_in.clip;
      for (int c = 0; c < NUM_CHAINS; c++) begin
        sample0[c] <= masked[c];
      end
      product_on0 <= fill >= FILL_W'(DELAY);
      subtract_on0 <= fill >= FILL_W'(WINDOW);
      long_on0 <= long_fill == 8'(LONG);
      long_ptr0 <= long_ptr;
      ready0 <= fill >= FILL_W'(READY_FILL - 1);
      full0 <= fill >= FILL_W'(FULL_FILL - 1);
      index0 <= index;
      window_ptr0 <= window_ptr;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CHAINS; c++) begin
      masked[c] = chain_mask[c] ? raw_in.data[c] : '0;
    end
  end

  // The short delay lines are shift registers, which take about a third of
  // the cells of an addressed array in flops
  sample_t [NUM_CHAINS-1:0] delay_line[DELAY];

  always_ff @(posedge clk) begin
    if (take) begin
      delayed1 <= delay_line[DELAY-1];
      delay_line[0] <= masked;
      for (int k = 1; k < DELAY; k++) delay_line[k] <= delay_line[k-1];
    end
  end

  // Delay products and powers. A set holds still in sample0 and delayed1 for
  // three cycles, so one product set per group of two chains does the first
  // member in stage 0 and the second in stage 1, where it joins the first
  // member's sum on the way into the window lines.
  localparam int GROUP = 2;
  localparam int MULTS = (NUM_CHAINS + GROUP - 1) / GROUP;

  logic signed [MULTS-1:0][PROD_W-1:0] product_re;
  logic signed [MULTS-1:0][PROD_W-1:0] product_im;
  logic [MULTS-1:0][POW_W-1:0] power;
  logic signed [PSUM_W-1:0] first_re;
  logic signed [PSUM_W-1:0] first_im;
  logic signed [PSUM_W-1:0] part_re1;
  logic signed [PSUM_W-1:0] part_im1;
  logic [NUM_CHAINS-1:0][POW_W-1:0] power1;
  logic product_on1;

  for (genvar m = 0; m < MULTS; m++) begin : g_mult
    sample_t newest;
    sample_t older;

    // Chain of the member in turn
    always_comb begin
      newest = sample0[m*GROUP];
      older  = delayed1[m*GROUP];
      for (int g = 1; g < GROUP; g++) begin
        if (stage_valid[g] && m * GROUP + g < NUM_CHAINS) begin
          newest = sample0[m*GROUP+g];
          older  = delayed1[m*GROUP+g];
        end
      end
    end

    assign product_re[m] = PROD_W'(newest.re * older.re) + PROD_W'(newest.im * older.im);
    assign product_im[m] = PROD_W'(newest.im * older.re) - PROD_W'(newest.re * older.im);
    assign power[m] = POW_W'(newest.re * newest.re) + POW_W'(newest.im * newest.im);
  end

  always_comb begin
    first_re = '0;
    first_im = '0;
    for (int m = 0; m < MULTS; m++) begin
      first_re = first_re + PSUM_W'($signed(product_re[m]));
      first_im = first_im + PSUM_W'($signed(product_im[m]));
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      product_on1 <= product_on0;
      part_re1 <= product_on0 ? first_re : '0;
      part_im1 <= product_on0 ? first_im : '0;
      for (int c = 0; c < NUM_CHAINS; c++) begin
        power1[c] <= (product_on0 && c % GROUP == 0) ? power[c/GROUP] : '0;
      end
    end
  end

  // Chain sums and the window lines
  logic signed [PSUM_W-1:0] product_re2;
  logic signed [PSUM_W-1:0] product_im2;
  logic [NUM_CHAINS-1:0][POW_W-1:0] power2;
  logic [LINE_W-1:0] line_old3;
  logic signed [PSUM_W-1:0] chain_sum_re;
  logic signed [PSUM_W-1:0] chain_sum_im;
  logic [NUM_CHAINS-1:0][POW_W-1:0] power_all;

  always_comb begin
    chain_sum_re = part_re1;
    chain_sum_im = part_im1;
    power_all = power1;
    for (int m = 0; m < MULTS; m++) begin
      for (int g = 1; g < GROUP; g++) begin
        if (m * GROUP + g < NUM_CHAINS && product_on1) begin
          chain_sum_re = chain_sum_re + PSUM_W'($signed(product_re[m]));
          chain_sum_im = chain_sum_im + PSUM_W'($signed(product_im[m]));
          power_all[m*GROUP+g] = power[m];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      product_re2 <= chain_sum_re;
      product_im2 <= chain_sum_im;
      power2 <= power_all;
    end
  end

  logic [4:0] window_ptr1;
  logic [4:0] window_ptr2;
  logic subtract_on1;
  logic subtract_on2;
  logic long_on1;
  logic long_on2;
  logic long_on3;
  logic [6:0] long_ptr1;
  logic [6:0] long_ptr2;
  logic [2:0] flags1;
  logic [2:0] flags2;
  logic [2:0] flags3;
  logic [31:0] index1;
  logic [31:0] index2;
  logic [31:0] index3;

  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      window_ptr1 <= window_ptr0;
      subtract_on1 <= subtract_on0;
      long_on1 <= long_on0;
      long_ptr1 <= long_ptr0;
      flags1 <= {saturated0, ready0, full0};
      index1 <= index0;
    end
    if (stage_valid[1]) begin
      window_ptr2 <= window_ptr1;
      subtract_on2 <= subtract_on1;
      long_on2 <= long_on1;
      long_ptr2 <= long_ptr1;
      flags2 <= flags1;
      index2 <= index1;
    end
    if (stage_valid[2]) begin
      flags3 <= flags2;
      index3 <= index2;
    end
  end

  // The two long lines are macros in synthesis, so their outputs are registered
  dvr_ram_2p #(
      .WIDTH  (LINE_W),
      .DEPTH  (WINDOW),
      .OUT_REG(1'b1)
  ) window_line (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (stage_valid[2]),
      .wr_addr(window_ptr2),
      .wr_data({product_re2, product_im2, power2}),
      .rd_en  (stage_valid[2]),
      .rd_addr(window_ptr2),
      .rd_data(line_old3)
  );

  logic [2*PSUM_W-1:0] long_old3;

  dvr_ram_2p #(
      .WIDTH  (2 * PSUM_W),
      .DEPTH  (LONG),
      .OUT_REG(1'b1)
  ) long_line (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (stage_valid[2]),
      .wr_addr(long_ptr2),
      .wr_data({product_re2, product_im2}),
      .rd_en  (stage_valid[2]),
      .rd_addr(long_ptr2),
      .rd_data(long_old3)
  );

  // Moving sums, one stage late for the registered line outputs
  logic signed [CORR_W-1:0] corr_re;
  logic signed [CORR_W-1:0] corr_im;
  logic [NUM_CHAINS-1:0][PACC_W-1:0] chain_power;
  logic signed [PSUM_W-1:0] old_re3;
  logic signed [PSUM_W-1:0] old_im3;
  logic [NUM_CHAINS-1:0][POW_W-1:0] old_power3;
  logic subtract_on3;

  assign {old_re3, old_im3, old_power3} = line_old3;

  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      subtract_on3 <= subtract_on2;
      long_on3 <= long_on2;
    end
  end

  logic signed [LONG_W-1:0] long_re;
  logic signed [LONG_W-1:0] long_im;

  always_ff @(posedge clk) begin
    if (!rst_n || !enable || restart) begin
      long_re <= '0;
      long_im <= '0;
    end else if (stage_valid[4]) begin
      long_re <= long_re + LONG_W'(product_re2) - (long_on3 ? LONG_W'($signed(
          long_old3[2*PSUM_W-1:PSUM_W]
      )) : '0);
      long_im <= long_im + LONG_W'(product_im2) - (long_on3 ? LONG_W'($signed(
          long_old3[PSUM_W-1:0]
      )) : '0);
    end
  end

  // A late detection leaves few products of the short training between the
  // refill and the falling edge, so the long sum from before the detection's
  // restart is kept aside and added back until the search for the edge ends.
  // Real gains do not turn a product, so its angle stays valid at any gain.
  logic signed [LONG_W-1:0] base_re;
  logic signed [LONG_W-1:0] base_im;
  logic signed [  LONG_W:0] coarse_re;
  logic signed [  LONG_W:0] coarse_im;

  always_ff @(posedge clk) begin
    if (!rst_n || !enable || !hold_long) begin
      base_re <= '0;
      base_im <= '0;
    end else if (restart) begin
      base_re <= long_re;
      base_im <= long_im;
    end
  end

  assign coarse_re = (LONG_W + 1)'(long_re) + (LONG_W + 1)'(base_re);
  assign coarse_im = (LONG_W + 1)'(long_im) + (LONG_W + 1)'(base_im);

  always_ff @(posedge clk) begin
    if (!rst_n || !enable || restart) begin
      corr_re <= '0;
      corr_im <= '0;
      chain_power <= '0;
    end else if (stage_valid[4]) begin
      corr_re <= corr_re + CORR_W'(product_re2) - (subtract_on3 ? CORR_W'(old_re3) : '0);
      corr_im <= corr_im + CORR_W'(product_im2) - (subtract_on3 ? CORR_W'(old_im3) : '0);
      for (int c = 0; c < NUM_CHAINS; c++) begin
        chain_power[c] <= chain_power[c] + PACC_W'(power2[c]) -
            (subtract_on3 ? PACC_W'(old_power3[c]) : '0);
      end
    end
  end

  // Energy and correlation history
  logic [ENERGY_W-1:0] energy4;
  logic signed [CORR_W-1:0] corr_re4;
  logic signed [CORR_W-1:0] corr_im4;
  logic signed [CORR_W-1:0] long_re4;
  logic signed [CORR_W-1:0] long_im4;
  logic [NUM_CHAINS-1:0][PACC_W-1:0] chain_power4;
  logic [2:0] flags4;
  logic [31:0] index4;
  logic [2*CORR_W-1:0] history5;
  logic [ENERGY_W-1:0] energy_sum;

  always_comb begin
    energy_sum = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      energy_sum = energy_sum + ENERGY_W'(chain_power[c]);
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[5]) begin
      energy4 <= energy_sum;
      corr_re4 <= corr_re;
      corr_im4 <= corr_im;
      long_re4 <= CORR_W'(coarse_re >>> (LONG_W + 1 - CORR_W));
      long_im4 <= CORR_W'(coarse_im >>> (LONG_W + 1 - CORR_W));
      chain_power4 <= chain_power;
      flags4 <= flags3;
      index4 <= index3;
    end
  end

  logic [2*CORR_W-1:0] history_line[HISTORY];

  always_ff @(posedge clk) begin
    if (stage_valid[6]) begin
      history5 <= history_line[HISTORY-1];
      history_line[0] <= {long_re4, long_im4};
      for (int k = 1; k < HISTORY; k++) history_line[k] <= history_line[k-1];
    end
  end

  // Normalize C and E to 16 bits of E
  logic [SHIFT_W-1:0] lead4;
  logic [SHIFT_W-1:0] shift5;
  logic [NORM_W-1:0] energy5;
  logic signed [CNORM_W-1:0] norm_re5;
  logic signed [CNORM_W-1:0] norm_im5;
  logic signed [CORR_W-1:0] shifted_re4;
  logic signed [CORR_W-1:0] shifted_im4;
  logic [SHIFT_W-1:0] shift4;

  always_comb begin
    lead4 = '0;
    for (int i = 0; i < ENERGY_W; i++) begin
      if (energy4[i]) lead4 = SHIFT_W'(i);
    end
    shift4 = (lead4 >= SHIFT_W'(NORM_W)) ? lead4 - SHIFT_W'(NORM_W - 1) : '0;
    shifted_re4 = corr_re4 >>> shift4;
    shifted_im4 = corr_im4 >>> shift4;
  end

  function automatic logic signed [CNORM_W-1:0] saturate(input logic signed [CORR_W-1:0] value);
    localparam logic signed [CORR_W-1:0] HIGH = CORR_W'((1 << (CNORM_W - 1)) - 1);
    localparam logic signed [CORR_W-1:0] LOW = -CORR_W'(1 << (CNORM_W - 1));
    if (value > HIGH) return HIGH[CNORM_W-1:0];
    if (value < LOW) return LOW[CNORM_W-1:0];
    return value[CNORM_W-1:0];
  endfunction

  logic [ENERGY_W-1:0] energy5_full;
  logic [NUM_CHAINS-1:0][PACC_W-1:0] chain_power5;
  logic [2:0] flags5;
  logic [31:0] index5;

  always_ff @(posedge clk) begin
    if (stage_valid[6]) begin
      shift5 <= shift4;
      energy5 <= NORM_W'(energy4 >> shift4);
      norm_re5 <= saturate(shifted_re4);
      norm_im5 <= saturate(shifted_im4);
      energy5_full <= energy4;
      chain_power5 <= chain_power4;
      flags5 <= flags4;
      index5 <= index4;
    end
  end

  // Squares and the scaled threshold. One squarer takes the real part in
  // stage 7, the imaginary part in stage 8 and the rounded threshold in stage
  // 9, while its operands hold still in their stage 6 and 7 registers.
  logic [SQ_W-2:0] square_re6;
  logic [NORM_W+7:0] limit6;
  logic [SHIFT_W-1:0] shift6;
  logic [ENERGY_W-1:0] energy6;
  logic [2*CORR_W-1:0] history6;
  logic [NUM_CHAINS-1:0][PACC_W-1:0] chain_power6;
  logic [2:0] flags6;
  logic [31:0] index6;
  logic [NORM_W:0] limit_rounded6;
  logic signed [CNORM_W-1:0] square_in;
  logic [SQ_W-2:0] square_out;

  assign limit_rounded6 = (NORM_W + 1)'((limit6 + 24'd128) >> 8);

  always_comb begin
    if (stage_valid[8]) square_in = norm_im5;
    else if (stage_valid[9]) square_in = CNORM_W'(limit_rounded6);
    else square_in = norm_re5;
  end

  assign square_out = (SQ_W - 1)'(square_in * square_in);

  always_ff @(posedge clk) begin
    if (stage_valid[7]) begin
      square_re6 <= square_out;
      limit6 <= threshold * energy5;
      shift6 <= shift5;
      energy6 <= energy5_full;
      history6 <= history5;
      chain_power6 <= chain_power5;
      flags6 <= flags5;
      index6 <= index5;
    end
  end

  // |C|^2 against (THRESHOLD E / 256)^2
  logic [SQ_W-1:0] magnitude7;
  logic [SHIFT_W-1:0] shift7;
  logic [ENERGY_W-1:0] energy7;
  logic [2*CORR_W-1:0] history7;
  logic [NUM_CHAINS-1:0][PACC_W-1:0] chain_power7;
  logic [2:0] flags7;
  logic [31:0] index7;

  always_ff @(posedge clk) begin
    if (stage_valid[8]) begin
      magnitude7 <= SQ_W'(square_re6) + SQ_W'(square_out);
      shift7 <= shift6;
      energy7 <= energy6;
      history7 <= history6;
      chain_power7 <= chain_power6;
      flags7 <= flags6;
      index7 <= index6;
    end
  end

  // Threshold decision, logarithms start
  logic above8;
  logic [SHIFT_W-1:0] shift8;
  logic [2*CORR_W-1:0] history8;
  logic [2:0] flags8;
  logic [31:0] index8;
  logic [LOG_W-1:0] log_corr10;
  logic [LOG_W-1:0] log_power10;
  logic [NUM_CHAINS-1:0][LOG_W-1:0] log_chain10;

  always_ff @(posedge clk) begin
    if (stage_valid[9]) begin
      above8   <= magnitude7 >= SQ_W'(square_out) && magnitude7 != '0;
      shift8   <= shift7;
      history8 <= history7;
      flags8   <= flags7;
      index8   <= index7;
    end
  end

  dvr_agc_det_log2 #(
      .IN_W (SQ_W),
      .OUT_W(LOG_W)
  ) log_corr (
      .clk     (clk),
      .in_valid(stage_valid[9]),
      .in_data (magnitude7),
      .out_log (log_corr10)
  );

  dvr_agc_det_log2 #(
      .IN_W (ENERGY_W),
      .OUT_W(LOG_W)
  ) log_power (
      .clk     (clk),
      .in_valid(stage_valid[9]),
      .in_data (energy7),
      .out_log (log_power10)
  );

  for (genvar c = 0; c < NUM_CHAINS; c++) begin : g_chain_log
    dvr_agc_det_log2 #(
        .IN_W (PACC_W),
        .OUT_W(LOG_W)
    ) log_chain (
        .clk     (clk),
        .in_valid(stage_valid[9]),
        .in_data (chain_power7[c]),
        .out_log (log_chain10[c])
    );
  end

  // Logarithms finish
  logic above9;
  logic [SHIFT_W-1:0] shift9;
  logic [2*CORR_W-1:0] history9;
  logic [2:0] flags9;
  logic [31:0] index9;

  always_ff @(posedge clk) begin
    if (stage_valid[10]) begin
      above9   <= above8;
      shift9   <= shift8;
      history9 <= history8;
      flags9   <= flags8;
      index9   <= index8;
    end
  end

  // Output registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= stage_valid[LAST] && enable && !restart;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[LAST]) begin
      out_index <= index9;
      {out_saturated, out_ready, out_full} <= flags9;
      out_above <= above9 && flags9[1];
      out_log_corr <= log_corr10 + LOG_W'({shift9, 6'd0});
      out_log_power <= log_power10;
      out_log_chain <= log_chain10;
      {out_corr_re, out_corr_im} <= history9;
    end
  end

endmodule
