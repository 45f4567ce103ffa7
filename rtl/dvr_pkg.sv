// Dover-RX shared build constants, widths, tables and record layout
package dvr_pkg;

  // Each unit uses only some of these constants, so unused ones are expected
  /* verilator lint_off UNUSEDPARAM */

  // Build limits
  localparam int MAX_CHAINS = 4;
  localparam int MAX_STREAMS = 4;
  localparam int MAX_PACKETS = 4;

  // Clock and air timing
  localparam int CYCLES_PER_SAMPLE = 3;
  localparam int FFT_SIZE = 64;
  localparam int GI_LONG = 16;
  localparam int GI_SHORT = 8;
  localparam int SYM_LONG = FFT_SIZE + GI_LONG;
  localparam int SYM_SHORT = FFT_SIZE + GI_SHORT;
  localparam int STF_LEN = 160;
  localparam int STF_PERIOD = 16;
  localparam int LTF_GI = 32;
  localparam int LTF_LEN = LTF_GI + 2 * FFT_SIZE;
  localparam int HDR_SYMS = 2;
  localparam int SETTLE_SAMPLES = 16;

  // Subcarriers
  localparam int NUM_DATA_SC = 48;
  localparam int NUM_PILOT_SC = 4;
  localparam int NUM_USED_SC = NUM_DATA_SC + NUM_PILOT_SC;
  localparam int SC_MAX = 26;

  // Datapath widths
  localparam int SAMPLE_W = 12;
  localparam int BIN_W = 16;
  localparam int CH_W = 16;
  localparam int SOFT_W = 16;
  localparam int SINR_W = 16;
  // Noise variance as mantissa x 2^exponent chan_t LSB squared
  localparam int NOISE_MANT_W = 16;
  localparam int NOISE_EXP_W = 7;
  localparam int NOISE_W = NOISE_MANT_W + NOISE_EXP_W;
  localparam int PHASE_W = 16;
  localparam int FREQ_W = 24;
  localparam int LLR_W = 5;
  localparam int EXP_W = 4;
  localparam int GAIN_W = 7;

  // Gain index out of reset, in the AGC and in every copy of it
  localparam logic [GAIN_W-1:0] GAIN_RESET = GAIN_W'(64);

  // Fixed-point scales: soft symbols have 1.0 at the unit-power constellation
  // scale, SINR is linear and unsigned
  localparam int SOFT_FRAC = 12;
  localparam int SINR_FRAC = 4;

  // Indices and counts
  localparam int TAG_W = $clog2(MAX_PACKETS);
  localparam int CHAIN_W = $clog2(MAX_CHAINS);
  localparam int STREAM_W = $clog2(MAX_STREAMS);
  localparam int BIN_IDX_W = $clog2(FFT_SIZE);
  localparam int SC_IDX_W = $clog2(NUM_USED_SC);
  localparam int SYM_W = 11;
  localparam int SLIP_W = 8;
  localparam int LENGTH_W = 12;
  localparam int BYTES_W = 13;
  localparam int MCS_W = 4;
  localparam int SEED_W = 7;
  localparam int MAX_BPSC = 6;
  localparam int MAX_CBPS = NUM_DATA_SC * MAX_BPSC;
  localparam int MAX_DBPS = 216;
  localparam int NUM_MCS = 8;
  localparam int LENGTH_MIN = 5;
  localparam int LENGTH_MAX = 4095;

  // Header bit positions, bit 0 sent first
  localparam int HDR_BITS = 48;
  localparam int HDR_FIELD_BITS = 34;
  localparam int HDR_LENGTH_LSB = 0;
  localparam int HDR_MCS_LSB = 12;
  localparam int HDR_NSS_LSB = 16;
  localparam int HDR_SGI_BIT = 18;
  localparam int HDR_BF_BIT = 19;
  localparam int HDR_LDPC_BIT = 20;
  localparam int HDR_STBC_BIT = 21;
  localparam int HDR_BW40_BIT = 22;
  localparam int HDR_SEED_LSB = 23;
  localparam int HDR_CRC_LSB = 34;
  localparam int HDR_TAIL_LSB = 42;
  localparam logic [7:0] HDR_CRC_POLY = 8'h07;
  localparam logic [7:0] HDR_CRC_INIT = 8'hFF;

  // Code
  localparam int CODE_K = 7;
  localparam int TRELLIS_STATES = 64;
  localparam int TAIL_BITS = 6;
  localparam logic [6:0] CODE_G0 = 7'o133;
  localparam logic [6:0] CODE_G1 = 7'o171;
  localparam logic [6:0] SCRAMBLER_TAPS = 7'b1001000;
  localparam logic [31:0] CRC32_POLY_REFLECTED = 32'hEDB88320;

  typedef enum logic [1:0] {
    RATE_1_2 = 2'd0,
    RATE_2_3 = 2'd1,
    RATE_3_4 = 2'd2
  } code_rate_e;

  typedef enum logic [2:0] {
    MOD_BPSK = 3'd1,
    MOD_QPSK = 3'd2,
    MOD_QAM16 = 3'd4,
    MOD_QAM64 = 3'd6
  } modulation_e;

  // MCS table, indexed by MCS 0 to 7
  typedef struct packed {
    modulation_e modulation;
    code_rate_e  rate;
    logic [8:0]  cbps;
    logic [7:0]  dbps;
  } mcs_entry_t;

  localparam mcs_entry_t MCS_TABLE[NUM_MCS] = '{
    '{MOD_BPSK, RATE_1_2, 9'd48, 8'd24},
    '{MOD_BPSK, RATE_3_4, 9'd48, 8'd36},
    '{MOD_QPSK, RATE_1_2, 9'd96, 8'd48},
    '{MOD_QPSK, RATE_3_4, 9'd96, 8'd72},
    '{MOD_QAM16, RATE_1_2, 9'd192, 8'd96},
    '{MOD_QAM16, RATE_3_4, 9'd192, 8'd144},
    '{MOD_QAM64, RATE_2_3, 9'd288, 8'd192},
    '{MOD_QAM64, RATE_3_4, 9'd288, 8'd216}
  };

  // Training symbols per stream count: 1, 2, 4, 4
  function automatic logic [2:0] ltf_count(input logic [STREAM_W-1:0] nss_m1);
    case (nss_m1)
      2'd0: return 3'd1;
      2'd1: return 3'd2;
      default: return 3'd4;
    endcase
  endfunction

  // Complex sample types
  typedef struct packed {
    logic signed [SAMPLE_W-1:0] re;
    logic signed [SAMPLE_W-1:0] im;
  } sample_t;

  typedef struct packed {
    logic signed [BIN_W-1:0] re;
    logic signed [BIN_W-1:0] im;
  } bin_t;

  typedef struct packed {
    logic signed [CH_W-1:0] re;
    logic signed [CH_W-1:0] im;
  } chan_t;

  typedef struct packed {
    logic signed [NOISE_EXP_W-1:0] exponent;
    logic [NOISE_MANT_W-1:0]       mantissa;
  } noise_t;

  typedef struct packed {
    logic signed [SOFT_W-1:0] re;
    logic signed [SOFT_W-1:0] im;
  } soft_t;

  // Symbol kinds carried in burst and bin tags
  typedef enum logic [2:0] {
    SYM_T1 = 3'd0,
    SYM_T2 = 3'd1,
    SYM_HDR = 3'd2,
    SYM_TRAIN = 3'd3,
    SYM_DATA = 3'd4
  } sym_kind_e;

  typedef struct packed {
    logic [TAG_W-1:0]         tag;
    sym_kind_e                kind;
    logic [SYM_W-1:0]         index;
    logic [CHAIN_W-1:0]       chain;
    logic signed [SLIP_W-1:0] slips;
  } burst_tag_t;

  // Per-packet parameters, broadcast by packet control with the tag
  typedef struct packed {
    logic [LENGTH_W-1:0] length;
    logic [2:0]          mcs;
    logic [STREAM_W-1:0] nss_m1;
    logic                short_gi;
    logic                beamformed;
    logic [SEED_W-1:0]   seed;
    logic [SYM_W-1:0]    num_sym;
    logic [2:0]          num_ltf;
    logic                narrow;
  } pkt_param_t;

  // Header fields as decoded
  typedef struct packed {
    logic [SEED_W-1:0]   seed;
    logic                bw40;
    logic                stbc;
    logic                ldpc;
    logic                beamformed;
    logic                short_gi;
    logic [STREAM_W-1:0] nss_m1;
    logic [MCS_W-1:0]    mcs;
    logic [LENGTH_W-1:0] length;
  } hdr_fields_t;

  typedef struct packed {
    hdr_fields_t fields;
    logic        crc_ok;
    logic        supported;
  } hdr_result_t;

  // Record causes
  typedef enum logic [3:0] {
    CAUSE_NONE = 4'd0,
    CAUSE_ACQ_TIMEOUT = 4'd1,
    CAUSE_HDR_CRC = 4'd2,
    CAUSE_UNSUPPORTED = 4'd3,
    CAUSE_PREEMPTED = 4'd4,
    CAUSE_SIGNAL_LOST = 4'd5,
    CAUSE_PKT_TIMEOUT = 4'd6,
    CAUSE_DISABLED = 4'd7,
    CAUSE_INTERNAL = 4'd8
  } cause_e;

  // Status record, eight 32-bit words
  localparam int RECORD_WORDS = 8;
  localparam logic [3:0] RECORD_MARK = 4'hA;

  typedef struct packed {
    logic [3:0]  mark;
    logic [3:0]  reserved;
    logic        truncated;
    logic        pay_crc_checked;
    logic        pay_crc_ok;
    logic        hdr_crc_ok;
    cause_e      cause;
    logic [15:0] seq;
  } record_w0_t;

  typedef struct packed {
    logic [15:0]        data_syms;
    logic [2:0]         reserved;
    logic [BYTES_W-1:0] bytes;
  } record_w3_t;

  typedef struct packed {
    logic             reserved;
    logic [GAIN_W-1:0] gain;
    logic signed [7:0] slips;
    logic signed [15:0] sco;
  } record_w7_t;

  // RSSI per chain and SINR per stream, chain or stream 0 in the low byte
  localparam logic [7:0] RSSI_ABSENT = 8'h80;

  typedef struct packed {
    record_w7_t              w7;
    logic signed [31:0]      cfo;
    logic [MAX_STREAMS-1:0][7:0] sinr;
    logic [MAX_CHAINS-1:0][7:0]  rssi;
    record_w3_t              w3;
    logic [31:0]             header;
    logic [31:0]             det_time;
    record_w0_t              w0;
  } record_t;

  // Configuration snapshot fields
  typedef struct packed {
    logic                  enable;
    logic                  narrow;
    logic [MAX_CHAINS-1:0] chain_mask;
    logic [7:0]            det_threshold;
    logic [7:0]            det_plateau;
    logic [7:0]            agc_target;
    logic [GAIN_W-1:0]     agc_search_gain;
    logic [7:0]            sat_step;
    logic [7:0]            acq_window;
    logic [3:0]            fine_fraction;
    logic [7:0]            preempt_margin;
    logic [7:0]            loss_threshold;
    logic [7:0]            loss_time;
    logic [7:0]            watchdog_margin;
    logic [7:0]            smooth_snr;
  } cfg_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
