// Dover-RX APB4 register block
// We decode APB4 accesses with no wait states and keep the live configuration,
// the configuration snapshot taken at each detection, the event counters and
// the interrupt status. Reads see the register value at the start of the access
// phase and writes land at the edge that ends it. Where hardware and software
// meet on one register, an event beats a W1C of its status bit and a counter
// clear beats a counter event.
module dvr_regs
  import dvr_pkg::*;
#(
    parameter int NUM_CHAINS  = 4,
    parameter int NUM_STREAMS = 4
) (
    input logic clk,
    input logic rst_n,

    // APB4 completer
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    /* verilator lint_off UNUSEDSIGNAL */  // paddr[1:0] and pprot are ignored by the map
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    // Receiver side
    dvr_stat_if.dst stat,
    output cfg_t    cfg,
    output cfg_t    snapshot,
    output logic    restart,
    output logic    irq
);

  localparam int ADDR_W = 12;
  localparam int INDEX_W = ADDR_W - 2;
  localparam int COUNT_W = 32;
  localparam int NUM_COUNTERS = 20;
  localparam int SLOT_W = $clog2(NUM_COUNTERS);
  localparam int IRQ_W = 8;

  // Word indices
  localparam logic [INDEX_W-1:0] ID_INDEX = INDEX_W'(0);
  localparam logic [INDEX_W-1:0] CTRL_INDEX = INDEX_W'(1);
  localparam logic [INDEX_W-1:0] STATUS_INDEX = INDEX_W'(2);
  localparam logic [INDEX_W-1:0] CNT_CTRL_INDEX = INDEX_W'(3);
  localparam logic [INDEX_W-1:0] DET_INDEX = INDEX_W'(4);
  localparam logic [INDEX_W-1:0] AGC_INDEX = INDEX_W'(5);
  localparam logic [INDEX_W-1:0] ACQ_INDEX = INDEX_W'(6);
  localparam logic [INDEX_W-1:0] PKT_INDEX = INDEX_W'(7);
  localparam logic [INDEX_W-1:0] CHEST_INDEX = INDEX_W'(8);
  localparam logic [INDEX_W-1:0] IRQ_STATUS_INDEX = INDEX_W'(12);
  localparam logic [INDEX_W-1:0] IRQ_ENABLE_INDEX = INDEX_W'(13);
  localparam logic [INDEX_W-1:0] COUNTER_INDEX = INDEX_W'(16);

  // Counter slots, in address order
  localparam int CNT_DET = 0;
  localparam int CNT_RECORD = 1;
  localparam int CNT_ACQ_TIMEOUT = 2;
  localparam int CNT_HDR_CRC = 3;
  localparam int CNT_UNSUPPORTED = 4;
  localparam int CNT_PREEMPT = 5;
  localparam int CNT_SIG_LOST = 6;
  localparam int CNT_PKT_TIMEOUT = 7;
  localparam int CNT_DISABLED = 8;
  localparam int CNT_INTERNAL = 9;
  localparam int CNT_PAY_CRC = 10;
  localparam int CNT_TRUNC = 11;
  localparam int CNT_LOST_DET = 12;
  localparam int CNT_LONG_PLATEAU = 13;
  localparam int CNT_FFT_OVF = 14;
  localparam int CNT_DROP = 15;
  localparam int CNT_SAT = 16;

  // Fixed values
  localparam logic [MAX_CHAINS-1:0] BUILD_MASK = MAX_CHAINS'((1 << NUM_CHAINS) - 1);
  localparam logic [15:0] ID_MAGIC = 16'h4456;
  localparam logic [7:0] ID_VERSION = 8'h01;
  localparam logic [31:0] ID_WORD = {ID_MAGIC, ID_VERSION, 4'(NUM_STREAMS), 4'(NUM_CHAINS)};

  localparam cfg_t CFG_RESET = '{
      enable: 1'b0,
      narrow: 1'b0,
      chain_mask: BUILD_MASK,
      det_threshold: 8'h80,
      det_plateau: 8'h20,
      agc_target: 8'h14,
      agc_search_gain: GAIN_W'(7'h40),
      sat_step: 8'h14,
      acq_window: 8'h18,
      fine_fraction: 4'h8,
      preempt_margin: 8'h06,
      loss_threshold: 8'h0A,
      loss_time: 8'h0A,
      watchdog_margin: 8'h04,
      smooth_snr: 8'h14
  };

  logic [     INDEX_W-1:0] index;
  logic                    access;
  logic                    mapped;
  logic                    writable;
  logic                    write_ok;
  logic                    read_ok;
  logic [            31:0] byte_mask;
  logic [            31:0] read_word;
  logic [            31:0] write_word;
  logic [     INDEX_W-1:0] counter_offset;

  logic [     COUNT_W-1:0] count            [NUM_COUNTERS];
  logic [NUM_COUNTERS-1:0] count_event;
  logic                    count_clear;

  logic [       IRQ_W-1:0] irq_status;
  logic [       IRQ_W-1:0] irq_enable;
  logic [       IRQ_W-1:0] irq_event;
  logic [       IRQ_W-1:0] irq_clear;
  logic [       IRQ_W-1:0] irq_status_next;
  logic [       IRQ_W-1:0] irq_enable_next;

  logic                    ctrl_enable_next;
  logic                    ctrl_narrow_next;
  logic [  MAX_CHAINS-1:0] ctrl_mask_next;

  // Address decode
  assign index = paddr[ADDR_W-1:2];
  assign access = rst_n && psel && penable;
  assign counter_offset = index - COUNTER_INDEX;

  always_comb begin
    writable = index inside {CTRL_INDEX, CNT_CTRL_INDEX, DET_INDEX, AGC_INDEX, ACQ_INDEX, PKT_INDEX,
                             CHEST_INDEX, IRQ_STATUS_INDEX, IRQ_ENABLE_INDEX};
    mapped = writable || index inside {ID_INDEX, STATUS_INDEX} ||
        (index >= COUNTER_INDEX && counter_offset < INDEX_W'(NUM_COUNTERS));
  end

  assign write_ok = access && pwrite && writable;
  assign read_ok  = access && !pwrite && mapped;

  // APB response
  assign pready   = rst_n;
  assign pslverr  = access && !(pwrite ? writable : mapped);
  assign prdata   = read_ok ? read_word : '0;

  // Read mux
  always_comb begin
    read_word = '0;
    case (index)
      ID_INDEX: read_word = ID_WORD;
      CTRL_INDEX: begin
        read_word[0]   = cfg.enable;
        read_word[1]   = cfg.narrow;
        read_word[7:4] = cfg.chain_mask;
      end
      STATUS_INDEX: begin
        read_word[0] = stat.armed;
        read_word[1] = stat.on_air;
        read_word[4:2] = stat.in_flight;
        read_word[14:8] = stat.gain;
        read_word[27:16] = stat.out_words;
      end
      DET_INDEX: read_word[15:0] = {cfg.det_plateau, cfg.det_threshold};
      AGC_INDEX: begin
        read_word[7:0]   = cfg.agc_target;
        read_word[14:8]  = cfg.agc_search_gain;
        read_word[23:16] = cfg.sat_step;
      end
      ACQ_INDEX: read_word[11:0] = {cfg.fine_fraction, cfg.acq_window};
      PKT_INDEX:
      read_word = {cfg.watchdog_margin, cfg.loss_time, cfg.loss_threshold, cfg.preempt_margin};
      CHEST_INDEX: read_word[7:0] = cfg.smooth_snr;
      IRQ_STATUS_INDEX: read_word[IRQ_W-1:0] = irq_status;
      IRQ_ENABLE_INDEX: read_word[IRQ_W-1:0] = irq_enable;
      default: begin
        if (mapped && index >= COUNTER_INDEX) read_word = count[SLOT_W'(counter_offset)];
      end
    endcase
  end

  // Byte lanes of a write
  always_comb begin
    for (int lane = 0; lane < 4; lane++) byte_mask[8*lane+:8] = {8{pstrb[lane]}};
  end

  assign write_word = (read_word & ~byte_mask) | (pwdata & byte_mask);

  // Configuration
  assign ctrl_enable_next = write_word[0];
  assign ctrl_narrow_next = write_word[1];
  assign ctrl_mask_next = write_word[7:4] & BUILD_MASK;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg <= CFG_RESET;
      restart <= 1'b0;
    end else begin
      restart <= 1'b0;
      if (write_ok) begin
        case (index)
          CTRL_INDEX: begin
            cfg.enable <= ctrl_enable_next;
            cfg.narrow <= ctrl_narrow_next;
            cfg.chain_mask <= ctrl_mask_next;
            restart <= ctrl_narrow_next != cfg.narrow || ctrl_mask_next != cfg.chain_mask ||
                (cfg.enable && !ctrl_enable_next);
          end
          DET_INDEX: begin
            cfg.det_threshold <= write_word[7:0];
            cfg.det_plateau   <= write_word[15:8];
          end
          AGC_INDEX: begin
            cfg.agc_target <= write_word[7:0];
            cfg.agc_search_gain <= write_word[14:8];
            cfg.sat_step <= write_word[23:16];
          end
          ACQ_INDEX: begin
            cfg.acq_window <= write_word[7:0];
            cfg.fine_fraction <= write_word[11:8];
          end
          PKT_INDEX: begin
            cfg.preempt_margin <= write_word[7:0];
            cfg.loss_threshold <= write_word[15:8];
            cfg.loss_time <= write_word[23:16];
            cfg.watchdog_margin <= write_word[31:24];
          end
          CHEST_INDEX: cfg.smooth_snr <= write_word[7:0];
          default: ;
        endcase
      end
    end
  end

  // Snapshot at detection. The live value is taken, so a write in the
  // detection cycle only shows from the next packet on.
  always_ff @(posedge clk) begin
    if (!rst_n) snapshot <= CFG_RESET;
    else if (stat.detect) snapshot <= cfg;
  end

  // Interrupt status and level
  assign irq_event = {
    stat.irq_fft_overflow,
    stat.irq_dropped,
    stat.irq_lost_det,
    stat.irq_truncated,
    stat.irq_abort,
    stat.irq_pay_crc,
    stat.irq_hdr_crc,
    stat.irq_record
  };

  assign irq_clear = write_ok && index == IRQ_STATUS_INDEX ? pwdata[IRQ_W-1:0] & byte_mask[IRQ_W-1:0] : '0;
  assign irq_status_next = (irq_status & ~irq_clear) | irq_event;
  assign irq_enable_next = write_ok && index == IRQ_ENABLE_INDEX ? write_word[IRQ_W-1:0] : irq_enable;

  // The level is registered from the next state, so irq still matches the
  // status and enable that a read sees in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_enable <= '0;
      irq <= 1'b0;
    end else begin
      irq_status <= irq_status_next;
      irq_enable <= irq_enable_next;
      irq <= |(irq_status_next & irq_enable_next);
    end
  end

  // Counter events
  assign count_event[CNT_DET] = stat.cnt_det;
  assign count_event[CNT_RECORD] = stat.cnt_record;
  assign count_event[CNT_ACQ_TIMEOUT] = stat.cnt_acq_timeout;
  assign count_event[CNT_HDR_CRC] = stat.cnt_hdr_crc;
  assign count_event[CNT_UNSUPPORTED] = stat.cnt_unsupported;
  assign count_event[CNT_PREEMPT] = stat.cnt_preempt;
  assign count_event[CNT_SIG_LOST] = stat.cnt_sig_lost;
  assign count_event[CNT_PKT_TIMEOUT] = stat.cnt_pkt_timeout;
  assign count_event[CNT_DISABLED] = stat.cnt_disabled;
  assign count_event[CNT_INTERNAL] = stat.cnt_internal;
  assign count_event[CNT_PAY_CRC] = stat.cnt_pay_crc;
  assign count_event[CNT_TRUNC] = stat.cnt_trunc;
  assign count_event[CNT_LOST_DET] = stat.cnt_lost_det;
  assign count_event[CNT_LONG_PLATEAU] = stat.cnt_long_plateau;
  assign count_event[CNT_FFT_OVF] = stat.cnt_fft_ovf;
  assign count_event[CNT_DROP] = stat.cnt_drop;
  assign count_event[CNT_SAT+:MAX_CHAINS] = stat.cnt_sat & BUILD_MASK;

  assign count_clear = write_ok && index == CNT_CTRL_INDEX && pwdata[0] && pstrb[0];

  // Counters
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < NUM_COUNTERS; slot++) begin
      if (!rst_n || count_clear) count[slot] <= '0;
      else if (count_event[slot] && count[slot] != '1) count[slot] <= count[slot] + 1'b1;
    end
  end

endmodule
