// Top-level harness: dvr_rx with its transceiver, host, APB driver and watchdog
module dvr_rx_harness
  import dvr_pkg::*;
  import dvr_tb_pkg::*;
#(
    parameter int NUM_CHAINS = 4,
    parameter int NUM_STREAMS = 4,
    parameter longint WATCHDOG_CYCLES = 2_000_000
);

  localparam time HALF_PERIOD = 8333ps;

  // Registers read by the counter check
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h030;
  localparam logic [11:0] REG_CNT_DET = 12'h040;
  localparam logic [11:0] REG_CNT_RECORD = 12'h044;
  localparam logic [11:0] REG_CNT_ACQ_TIMEOUT = 12'h048;
  localparam logic [11:0] REG_CNT_PAY_CRC = 12'h068;
  localparam logic [11:0] REG_CNT_TRUNC = 12'h06C;
  localparam logic [11:0] REG_CNT_LOST_DET = 12'h070;
  localparam logic [11:0] REG_CNT_LONG_PLATEAU = 12'h074;
  localparam logic [11:0] REG_CNT_FFT_OVF = 12'h078;
  localparam logic [11:0] REG_CNT_DROP = 12'h07C;
  localparam int IRQ_RECORD = 0;
  localparam int IRQ_HDR_CRC = 1;
  localparam int IRQ_PAY_CRC = 2;
  localparam int IRQ_ABORT = 3;
  localparam int IRQ_TRUNCATED = 4;
  localparam int IRQ_LOST_DET = 5;
  localparam int IRQ_FFT_OVERFLOW = 7;
  localparam int STATUS_ARMED = 0;
  localparam int STATUS_ON_AIR = 1;
  localparam int CTRL_ENABLE = 0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [NUM_CHAINS-1:0] adc_valid;
  logic [NUM_CHAINS-1:0][SAMPLE_W-1:0] adc_i;
  logic [NUM_CHAINS-1:0][SAMPLE_W-1:0] adc_q;
  logic [GAIN_W-1:0] rf_gain;

  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [31:0] m_axis_tdata;
  logic [3:0] m_axis_tkeep;
  logic m_axis_tuser;
  logic m_axis_tlast;

  logic irq;

  always #HALF_PERIOD clk = ~clk;

  dvr_rx #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .adc_valid    (adc_valid),
      .adc_i        (adc_i),
      .adc_q        (adc_q),
      .rf_gain      (rf_gain),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .irq          (irq)
  );

  dvr_xcvr_model #(
      .NUM_CHAINS(NUM_CHAINS)
  ) xcvr (
      .clk      (clk),
      .adc_valid(adc_valid),
      .adc_i    (adc_i),
      .adc_q    (adc_q),
      .rf_gain  (rf_gain)
  );

  // In narrow mode the half-band decimator keeps every second set from its
  // last restart. Each case names the sample of its wave that the model keeps
  // first (narrow_phase), so the wave starts that many sets after an even set
  // count from the restart. Without this the parity of the idle air before a
  // case would pick the samples the design sees. The synthesized netlist
  // (DVR_GATE) hides the restart and the mode, so gate-level runs play normal
  // mode only.
  int narrow_phase = 0;
  longint restart_launched = 0;

`ifndef DVR_GATE
  always @(posedge clk) begin
    if (dut.u_fe.restart) restart_launched = xcvr.samples_launched;
    xcvr.align_origin = restart_launched + longint'(narrow_phase);
    xcvr.align_sets   = dut.cfg.narrow ? 2 : 1;
  end
`endif

  dvr_axis_host host (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_axis_tvalid),
      .tready(m_axis_tready),
      .tdata (m_axis_tdata),
      .tkeep (m_axis_tkeep),
      .tuser (m_axis_tuser),
      .tlast (m_axis_tlast)
  );

  dvr_apb_driver apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  dvr_watchdog #(.DEFAULT_CYCLES(WATCHDOG_CYCLES)) watchdog (.clk(clk));

  dvr_scoreboard scoreboard = new(NUM_CHAINS, NUM_STREAMS);

  // Cover points of the test plan. The record groups are sampled from each
  // record as the host collects it and from the model's case description, the
  // AGC group from rf_gain and the transceiver's clip counts, and the staging
  // group from the output buffer's ports inside dvr_rx, because the number of
  // records waiting in staging is seen nowhere else. make coverage reads the
  // bins from the coverage data.
  localparam int HEADER_START = STF_LEN + LTF_LEN;
  localparam int TRAINING_START = HEADER_START + 2 * 80;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam int SEARCH_GAIN = 64;

  typedef enum int {
    FLUSH_ACQUISITION,
    FLUSH_HEADER,
    FLUSH_TRAINING,
    FLUSH_PAYLOAD
  } flush_point_e;

  typedef enum int {
    RULE_CRC,
    RULE_MCS8,
    RULE_MCS_ABOVE_8,
    RULE_LDPC,
    RULE_STBC,
    RULE_BW40,
    RULE_STREAMS_BUILD,
    RULE_STREAMS_CHAINS,
    RULE_LENGTH,
    RULE_SEED
  } header_rule_e;

  typedef enum int {
    AGC_STEP_DOWN,
    AGC_STEP_UP,
    AGC_SEARCH_GAIN,
    AGC_SATURATION_STEP,
    AGC_SATURATION_RECOVERY
  } agc_event_e;

  int cover_cause;
  int cover_mcs;
  int cover_nss;
  int cover_sgi;
  int cover_narrow;
  int cover_decimation;
  int cover_bf;
  int cover_keep;
  int cover_flush;
  int cover_phase;
  int cover_truncation;
  int cover_slip;
  int cover_rule;
  int cover_agc;
  int cover_in_flight;
  int cover_waiting;

  covergroup records;
    cause: coverpoint cover_cause {
      bins none = {0};
      bins acq_timeout = {1};
      bins hdr_crc = {2};
      bins unsupported = {3};
      bins preempted = {4};
      bins signal_lost = {5};
      bins packet_timeout = {6};
      bins disabled = {7};
      bins internal = {8};
    }
  endgroup

  covergroup decoded;
    mcs: coverpoint cover_mcs {bins mcs[] = {[0 : 7]};}
    streams: coverpoint cover_nss {bins nss[] = {[1 : NUM_STREAMS]};}
    guard: coverpoint cover_sgi {bins long_guard = {0}; bins short_guard = {1};}
    width: coverpoint cover_narrow {bins normal = {0}; bins narrow = {1};}
    decimation: coverpoint cover_decimation {bins first = {0}; bins second = {1};}
    steering: coverpoint cover_bf {bins basic = {0}; bins beamformed = {1};}
    last_keep: coverpoint cover_keep {
      bins keep_1 = {1}; bins keep_3 = {3}; bins keep_7 = {7}; bins keep_f = {15};
    }
    mcs_streams: cross mcs, streams;
  endgroup

  covergroup flushes;
    point: coverpoint cover_flush {
      bins acquisition = {FLUSH_ACQUISITION};
      bins header = {FLUSH_HEADER};
      bins training = {FLUSH_TRAINING};
      bins payload = {FLUSH_PAYLOAD};
    }
  endgroup

  covergroup preemption;
    phase: coverpoint cover_phase {
      bins acquisition = {FLUSH_ACQUISITION};
      bins header = {FLUSH_HEADER};
      bins training = {FLUSH_TRAINING};
      bins payload = {FLUSH_PAYLOAD};
    }
  endgroup

  covergroup truncation;
    packet: coverpoint cover_truncation {bins truncated = {0}; bins next_complete = {1};}
  endgroup

  covergroup slips;
    sign: coverpoint cover_slip {bins negative = {-1}; bins positive = {1};}
  endgroup

  covergroup header_rules;
    rule: coverpoint cover_rule {
      bins crc = {RULE_CRC};
      bins mcs8 = {RULE_MCS8};
      bins mcs_above_8 = {RULE_MCS_ABOVE_8};
      bins ldpc = {RULE_LDPC};
      bins stbc = {RULE_STBC};
      bins bw40 = {RULE_BW40};
      bins streams_build = {RULE_STREAMS_BUILD};
      bins streams_chains = {RULE_STREAMS_CHAINS};
      bins length = {RULE_LENGTH};
      bins seed = {RULE_SEED};
    }
  endgroup

  covergroup agc;
    step: coverpoint cover_agc {
      bins step_down = {AGC_STEP_DOWN};
      bins step_up = {AGC_STEP_UP};
      bins search_gain = {AGC_SEARCH_GAIN};
      bins saturation_step = {AGC_SATURATION_STEP};
      bins saturation_recovery = {AGC_SATURATION_RECOVERY};
    }
  endgroup

  covergroup staging;
    in_flight: coverpoint cover_in_flight {bins packets[] = {[1 : 4]};}
    waiting: coverpoint cover_waiting {bins records[] = {[1 : 4]};}
  endgroup

  records records_cover = new();
  decoded decoded_cover = new();
  flushes flushes_cover = new();
  preemption preemption_cover = new();
  truncation truncation_cover = new();
  slips slips_cover = new();
  header_rules header_rules_cover = new();
  agc agc_cover = new();
  staging staging_cover = new();

  // State carried from one record to the next
  bit last_truncated = 0;
  bit saturated = 0;
  logic [MAX_CHAINS-1:0] chain_mask = '1;

  function automatic void sample_rule(header_rule_e rule);
    cover_rule = rule;
    header_rules_cover.sample();
  endfunction

  function automatic void sample_agc(agc_event_e step);
    cover_agc = step;
    agc_cover.sample();
  endfunction

  // Phase of the packet on air that a preempting packet arrived in, from the
  // start samples of both in the model's case
  function automatic flush_point_e arrival_phase(dvr_expect_packet first, dvr_expect_packet next);
    int offset;
    int scale;
    int ltf_symbols;
    scale = first.narrow ? 2 : 1;
    ltf_symbols = first.nss > 2 ? 4 : first.nss;
    offset = next.start - first.start;
    if (offset < scale * HEADER_START) return FLUSH_ACQUISITION;
    if (offset < scale * TRAINING_START) return FLUSH_HEADER;
    if (offset < scale * (TRAINING_START + 80 * ltf_symbols)) return FLUSH_TRAINING;
    return FLUSH_PAYLOAD;
  endfunction

  // Where a closed packet's record shows it was flushed
  function automatic flush_point_e flush_point_of(dvr_record record);
    if (record.cause == int'(CAUSE_ACQ_TIMEOUT)) return FLUSH_ACQUISITION;
    if (record.cause == int'(CAUSE_HDR_CRC) || record.cause == int'(CAUSE_UNSUPPORTED))
      return FLUSH_HEADER;
    if (record.hdr_crc_ok == 0) return FLUSH_ACQUISITION;
    if (record.data_syms == 0) return FLUSH_TRAINING;
    return FLUSH_PAYLOAD;
  endfunction

  function automatic string flush_name(flush_point_e point);
    case (point)
      FLUSH_ACQUISITION: return "acquisition";
      FLUSH_HEADER: return "header";
      FLUSH_TRAINING: return "training";
      default: return "payload";
    endcase
  endfunction

  // Flush point that the case asks for, or "" when it asks for none or it matches
  function automatic string flush_missed(dvr_packet packet, int index);
    dvr_expect_packet want;
    string got;
    if (index >= scoreboard.expected.size()) return "";
    want = scoreboard.expected[index];
    if (!want.has_flush) return "";
    got = packet.record.cause == int'(CAUSE_NONE) ? "none" :
        flush_name(flush_point_of(packet.record));
    if (got == want.flush) return "";
    return $sformatf(
        "flushed at %s (cause %0d, HDR_CRC_OK %0d, DATA_SYMS %0d), expected %s",
        got,
        packet.record.cause,
        packet.record.hdr_crc_ok,
        packet.record.data_syms,
        want.flush
    );
  endfunction

  function automatic void sample_record(dvr_packet packet, int index);
    dvr_record record;
    dvr_expect_packet want;
    dvr_expect_packet next;
    int enabled;
    record = packet.record;
    if (index < scoreboard.expected.size()) want = scoreboard.expected[index];
    if (index + 1 < scoreboard.expected.size()) next = scoreboard.expected[index+1];

    cover_cause = record.cause;
    records_cover.sample();

    if (record.cause == int'(CAUSE_NONE) && record.pay_crc_ok != 0) begin
      cover_mcs = record.mcs;
      cover_nss = record.nss;
      cover_sgi = record.sgi;
      cover_narrow = want != null ? want.narrow : -1;
      cover_decimation = cover_narrow == 1 ? narrow_phase : -1;
      cover_bf = record.bf;
      cover_keep = packet.payload.size() == 0 ? 0 : 4'hF >> (3 - (packet.payload.size() + 3) % 4);
      decoded_cover.sample();
      if (saturated) sample_agc(AGC_SATURATION_RECOVERY);
    end
    saturated   = 0;

    // Where the packet was flushed
    cover_flush = flush_point_of(record);
    if (record.cause != int'(CAUSE_NONE)) flushes_cover.sample();

    if (record.cause == int'(CAUSE_PREEMPTED) && want != null && next != null) begin
      cover_phase = arrival_phase(want, next);
      preemption_cover.sample();
    end

    if (record.truncated != 0) begin
      cover_truncation = 0;
      truncation_cover.sample();
    end else if (last_truncated && record.cause == int'(CAUSE_NONE)) begin
      cover_truncation = 1;
      truncation_cover.sample();
    end
    last_truncated = record.truncated != 0;

    if (record.slips != 0) begin
      cover_slip = record.slips > 0 ? 1 : -1;
      slips_cover.sample();
    end

    // Every rule that the header breaks
    enabled = $countones(chain_mask & {MAX_CHAINS{1'b1}} >> (MAX_CHAINS - NUM_CHAINS));
    if (record.cause == int'(CAUSE_HDR_CRC)) sample_rule(RULE_CRC);
    if (record.cause == int'(CAUSE_UNSUPPORTED)) begin
      if (record.mcs == 8) sample_rule(RULE_MCS8);
      if (record.mcs > 8) sample_rule(RULE_MCS_ABOVE_8);
      if (record.ldpc != 0) sample_rule(RULE_LDPC);
      if (record.stbc != 0) sample_rule(RULE_STBC);
      if (record.bw40 != 0) sample_rule(RULE_BW40);
      if (record.nss > NUM_STREAMS) sample_rule(RULE_STREAMS_BUILD);
      else if (record.nss > enabled) sample_rule(RULE_STREAMS_CHAINS);
      if (record.length < 5) sample_rule(RULE_LENGTH);
      if (record.seed == 0) sample_rule(RULE_SEED);
    end
  endfunction

  // Chain mask as last written over APB
  always @(posedge clk) begin
    if (!rst_n) chain_mask <= '1;
    else if (psel && penable && pwrite && paddr == REG_CTRL && pstrb[0]) chain_mask <= pwdata[7:4];
  end

  // Gain steps, with a step down counted as a saturation step when the
  // transceiver clipped since the previous change
  logic [GAIN_W-1:0] previous_gain;
  longint clipped_before = 0;
  always @(posedge clk) begin
    longint clipped;
    previous_gain <= rf_gain;
    if (rst_n && rf_gain != previous_gain) begin
      clipped = xcvr.total_clipped();
      if (rf_gain < previous_gain) begin
        sample_agc(AGC_STEP_DOWN);
        if (clipped > clipped_before) begin
          sample_agc(AGC_SATURATION_STEP);
          saturated = 1;
        end
      end else begin
        sample_agc(AGC_STEP_UP);
      end
      if (rf_gain == GAIN_W'(SEARCH_GAIN)) sample_agc(AGC_SEARCH_GAIN);
      clipped_before = clipped;
    end
  end

  // Packets reserved and records handed to the output buffer, less those written
  int reserved_count = 0;
  int record_count = 0;
`ifndef DVR_GATE
  always @(posedge clk) begin
    if (!rst_n) begin
      reserved_count <= 0;
      record_count   <= 0;
    end else begin
      reserved_count <= reserved_count + int'(dut.reserve_valid) - int'(dut.written.valid);
      record_count   <= record_count + int'(dut.record_valid) - int'(dut.written.valid);
      if (dut.reserve_valid || dut.record_valid) begin
        cover_in_flight = reserved_count + int'(dut.reserve_valid) - int'(dut.written.valid);
        cover_waiting   = record_count + int'(dut.record_valid) - int'(dut.written.valid);
        staging_cover.sample();
      end
    end
  end
`endif

  // Record time base: cycle 0 is the first cycle out of reset, and the
  // transceiver cycle count at that point is kept for detection times
  longint reset_xcvr_cycle = 0;
  longint packets_at_reset = 0;

  // Records since the last reset, for the counter and interrupt checks
  int records_by_cause[16];
  int records_total = 0;
  int records_pay_crc_failed = 0;
  int records_truncated = 0;
  int lost_detections = 0;

  // With +no_fft_overflow the counter check also wants CNT_FFT_OVF at 0, and
  // with +long_plateaus=N it wants CNT_LONG_PLATEAU at N. With +records every
  // record is printed for scripts that gather figures over many packets.
  bit no_fft_overflow = 0;
  int long_plateaus = -1;
  bit print_records = 0;

  // Last sample of each decoded packet to its last payload byte
  longint wave_start_cycle = 0;
  int latency_cycles[$];
  string latency_labels[$];

  // Run-time knobs, applied only when given so that a test's own settings at
  // time 0 are not overwritten
  initial begin
    int value;
    if ($value$plusargs("host_ready=%d", value))
      host.set_backpressure(value, plusarg_int("host_seed", 1));
    if ($value$plusargs("rssi_tol=%d", value)) scoreboard.rssi_tol = value;
    if ($value$plusargs("gain_tol=%d", value)) scoreboard.gain_tol = value;
    if ($value$plusargs("sinr_tol=%d", value)) scoreboard.sinr_tol = value;
    if ($value$plusargs("cfo_tol_hz=%d", value)) scoreboard.cfo_tol_hz = value;
    if ($value$plusargs("sco_tol=%d", value)) scoreboard.sco_tol = value;
    if ($value$plusargs("det_late=%d", value)) scoreboard.det_late = value;
    no_fft_overflow = $test$plusargs("no_fft_overflow");
    print_records   = $test$plusargs("records");
    long_plateaus   = plusarg_int("long_plateaus", -1);
  end

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Drives rst_n low on the next falling edge
  task automatic assert_reset();
    @(negedge clk);
    rst_n = 1'b0;
  endtask

  // Releases rst_n on a falling edge after the given cycles and returns there,
  // so an access started right after the call lands in the first cycle out of
  // reset. With align_strobe that cycle also carries a sample strobe of chain 0.
  task automatic release_reset(int cycles = 8, bit align_strobe = 0);
    repeat (cycles) @(negedge clk);
    if (align_strobe) begin
      @(posedge clk iff adc_valid[0]);
      repeat (CYCLES_PER_SAMPLE) @(negedge clk);
    end
    rst_n = 1'b1;
    reset_xcvr_cycle = xcvr.cycle;
    packets_at_reset = host.packets_seen;
    foreach (records_by_cause[c]) records_by_cause[c] = 0;
    records_total = 0;
    records_pay_crc_failed = 0;
    records_truncated = 0;
    lost_detections = 0;
  endtask

  task automatic reset(int cycles = 8, bit align_strobe = 0);
    assert_reset();
    release_reset(cycles, align_strobe);
  endtask

  // The record's GAIN must have been driven on rf_gain around the detection.
  // The transceiver notes a new index at its next sample set, up to three
  // cycles late, and the detection cycle is taken from the record itself.
  function automatic string gain_seen(dvr_record record, longint end_cycle, int gain_before);
    longint detection;
    int in_effect;
    detection = reset_xcvr_cycle + longint'($unsigned(record.det_time)) + 1;
    in_effect = gain_before;
    foreach (xcvr.gain_history[i]) begin
      if (xcvr.gain_history[i].cycle < detection - CYCLES_PER_SAMPLE - 1)
        in_effect = xcvr.gain_history[i].gain;
      else if (xcvr.gain_history[i].cycle <= end_cycle && xcvr.gain_history[i].gain == record.gain)
        return "";
    end
    if (in_effect == record.gain) return "";
    return $sformatf("GAIN %0d never on rf_gain between detection and record", record.gain);
  endfunction

  function automatic void tally(dvr_record record);
    records_total++;
    records_by_cause[record.cause]++;
    if (record.cause == int'(CAUSE_NONE) && record.pay_crc_checked != 0 && record.pay_crc_ok == 0)
      records_pay_crc_failed++;
    if (record.truncated != 0) records_truncated++;
  endfunction

  // Register writes timed on the wave, from a case's writes.txt, and the
  // rules that a cleared CTRL.ENABLE must keep: the search gain on rf_gain from
  // the second cycle after the write, detection disarmed and no packet on air
  // while the receiver is off, and detection armed again within 2 us of the
  // enable. The Interface page says that rf_gain follows AGC.SEARCH_GAIN "from
  // the cycle after a write", which we read as one cycle for the write to
  // reach the register and one for rf_gain to follow it.
  localparam int SETTLED_CYCLES = 30;
  localparam int REARM_CYCLES = 120;
  localparam logic [GAIN_W-1:0] SEARCH_GAIN_RESET = GAIN_W'(SEARCH_GAIN);

  bit watch_search_gain = 0;
  int gain_off_search = 0;
  int writes_total = 0;
  int writes_done = 0;
  int write_mismatches = 0;

  int gain_watched = 0;

  always @(posedge clk) begin
    if (rst_n && watch_search_gain) gain_watched++;
    if (rst_n && watch_search_gain && rf_gain !== SEARCH_GAIN_RESET) begin
      if (gain_off_search == 0)
        $display(
            "MISMATCH disable: rf_gain %0d while the receiver is disabled, expected %0d",
            rf_gain,
            SEARCH_GAIN_RESET
        );
      gain_off_search++;
    end
  end

  // A mismatch of the harness's own checks, counted with the write checks
  function automatic void case_problem(string kind, string what);
    write_mismatches++;
    $display("MISMATCH %s: %s", kind, what);
  endfunction

  task automatic check_status(string when, bit armed, bit check_on_air);
    logic [31:0] value;
    apb.read(REG_STATUS, value);
    if (value[STATUS_ARMED] != armed || (check_on_air && value[STATUS_ON_AIR]))
      case_problem("disable", $sformatf(
                    "STATUS %h %s, expected ARMED %0b%s",
                    value,
                    when,
                    armed,
                    check_on_air ? " and ON_AIR 0" : ""
                    ));
  endtask

  localparam int ON_AIR_WAIT_CYCLES = 3000;

  // A write marked on_air waits until STATUS.ON_AIR reads 1
  task automatic wait_on_air(int sample);
    logic [31:0] value;
    longint since;
    since = xcvr.cycle;
    do apb.read(REG_STATUS, value); while (!value[STATUS_ON_AIR] && xcvr.cycle - since < ON_AIR_WAIT_CYCLES);
    if (!value[STATUS_ON_AIR])
      case_problem("close", $sformatf("no packet on air within %0d cycles of sample %0d",
                                      ON_AIR_WAIT_CYCLES, sample));
  endtask

  // The packet on air must leave it between wave samples first and last
  task automatic check_close(int first, int last);
    logic [31:0] value;
    while (xcvr.play_index >= 0 && xcvr.play_index < first) @(negedge clk);
    apb.read(REG_STATUS, value);
    if (!value[STATUS_ON_AIR]) begin
      case_problem("close", $sformatf("STATUS.ON_AIR reads 0 at sample %0d", first));
      return;
    end
    do apb.read(REG_STATUS, value);
    while (value[STATUS_ON_AIR] && xcvr.play_index >= 0 && xcvr.play_index <= last);
    if (value[STATUS_ON_AIR])
      case_problem("close", $sformatf("the packet is still on air after sample %0d", last));
    else $display("close: ON_AIR reads 0 at wave sample %0d", xcvr.play_index);
  endtask

  // A reset inside a case, after which the case's configuration is written
  // again. Records after it count from sequence number 0 and detection times
  // from the new first cycle.
  task automatic reset_in_case(string config_file, int cycles, int sample);
    logic [31:0] value;
    longint since;
    longint seen;
    seen = host.packets_seen - packets_at_reset;
    assert_reset();
    release_reset(cycles);
    scoreboard.first_seq -= int'(seen);
    scoreboard.det_offset = xcvr.play_start_cycle - reset_xcvr_cycle;
    $display("reset for %0d cycles at wave sample %0d, cycle %0d", cycles, sample, xcvr.cycle);

    apb.read(REG_STATUS, value);
    if (value[STATUS_ARMED] || value[STATUS_ON_AIR])
      case_problem("reset", $sformatf("STATUS %h in the first cycle after the reset", value));
    if (file_exists(config_file)) apb.apply_config(config_file);

    since = xcvr.cycle;
    do apb.read(REG_STATUS, value); while (!value[STATUS_ARMED] && xcvr.cycle - since < REARM_CYCLES);
    if (!value[STATUS_ARMED])
      case_problem("reset", $sformatf("detection not armed %0d cycles after the configuration",
                              REARM_CYCLES));
    else $display("armed %0d cycles after the configuration", xcvr.cycle - since);
  endtask

  task automatic play_writes(string path, string config_file);
    int fd;
    string line;
    bit enabled;
    enabled = 1;
    fd = $fopen(path, "r");
    if (fd == 0) test_fail({"cannot open ", path});
    @(posedge clk iff xcvr.play_index == 0);
    while ($fgets(
        line, fd
    ) != 0) begin
      int sample;
      logic [31:0] address;
      logic [31:0] data;
      int pending;
      int last;
      int cycles;
      string option;
      if ($sscanf(line, "close %d %d", sample, last) == 2) begin
        check_close(sample, last);
        writes_done++;
        continue;
      end
      if ($sscanf(line, "reset %d %d", sample, cycles) == 2) begin
        while (xcvr.play_index >= 0 && xcvr.play_index < sample) @(negedge clk);
        if (xcvr.play_index < 0)
          test_fail($sformatf("%s: the wave ended before sample %0d", path, sample));
        reset_in_case(config_file, cycles, sample);
        enabled = 1;
        writes_done++;
        continue;
      end
      if ($sscanf(line, "write %d %h %h %d", sample, address, data, pending) != 4)
        test_fail({path, ": bad line ", line});
      option = "";
      if ($sscanf(line, "write %d %h %h %d %s", sample, address, data, pending, option) != 5)
        option = "";
      while (xcvr.play_index >= 0 && xcvr.play_index < sample) @(negedge clk);
      if (xcvr.play_index < 0)
        test_fail($sformatf("%s: the wave ended before sample %0d", path, sample));
      if (option == "on_air") wait_on_air(sample);

      // A record still to come shows that its packet drains at the write
      if (pending >= 0 && scoreboard.received > pending)
        case_problem("disable", $sformatf(
            "the record of packet %0d arrived before the write at sample %0d", pending, sample));
      if (address == 32'(REG_CTRL) && !enabled && data[CTRL_ENABLE]) begin
        check_status("before the enable", 0, 1);
        watch_search_gain = 0;
      end
      apb.write(address[11:0], data);
      $display("write %h to %h at wave sample %0d, cycle %0d", data, address, sample, xcvr.cycle);

      if (address == 32'(REG_CTRL) && enabled && !data[CTRL_ENABLE]) begin
        @(negedge clk);
        watch_search_gain = 1;
        wait_cycles(SETTLED_CYCLES);
        check_status("after the disable", 0, 1);
        enabled = 0;
      end else if (address == 32'(REG_CTRL) && !enabled && data[CTRL_ENABLE]) begin
        logic [31:0] value;
        longint since;
        since = xcvr.cycle;
        do
        apb.read(REG_STATUS, value);
        while (!value[STATUS_ARMED] && xcvr.cycle - since < REARM_CYCLES);
        if (!value[STATUS_ARMED])
          case_problem("disable", $sformatf("detection not armed %0d cycles after the enable", REARM_CYCLES));
        else $display("armed %0d cycles after the enable", xcvr.cycle - since);
        enabled = 1;
      end
      writes_done++;
    end
    $fclose(fd);
  endtask

  // Rules of the Interface page for a record closed by clearing CTRL.ENABLE,
  // checked apart from the model's figures
  function automatic string disabled_rules(dvr_packet packet);
    dvr_record record;
    record = packet.record;
    if (record.truncated != 0) return "disabled record flagged truncated";
    if (record.pay_crc_ok != 0 || record.pay_crc_checked != 0)
      return "disabled record with a payload CRC result";
    if (record.bytes != packet.payload.size() || record.bytes % 4 != 0)
      return $sformatf(
          "disabled record says %0d bytes, %0d delivered", record.bytes, packet.payload.size()
      );
    if (record.hdr_crc_ok == 0) begin
      if (record.words[2] != 0)
        return $sformatf("header word %h without a header", record.words[2]);
      if (packet.payload.size() != 0) return "payload without a header";
      if (record.data_syms != 0)
        return $sformatf("%0d data symbols without a header", record.data_syms);
      if (record.words[5] != 0) return $sformatf("SINR %h without a header", record.words[5]);
    end
    return "";
  endfunction

  // Plays one model case from a folder: config.txt, wave.txt and expect.txt.
  // Returns the number of mismatches once every expected packet has arrived
  // and a quiet tail has passed, or after drain_cycles past the end of the wave.
  task automatic run_case(input string dir, output int mismatches, input int drain_cycles = 20000,
                          input int tail_cycles = 2000);
    dvr_expect_file expect_file = new();
    dvr_wave wave = new();
    string error;
    int gain_before;
    int extra;

    if (file_exists({dir, "/config.txt"})) apb.apply_config({dir, "/config.txt"});

    error = expect_file.read({dir, "/expect.txt"});
    if (error != "") test_fail(error);
    error = wave.read({dir, "/wave.txt"});
    if (error != "") test_fail(error);
    if (wave.chains != NUM_CHAINS)
      test_fail($sformatf(
                "%s/wave.txt has %0d chains, the build has %0d", dir, wave.chains, NUM_CHAINS));

    gain_before = xcvr.gain_target;
    writes_total = 0;
    writes_done = 0;
    write_mismatches = 0;
    gain_off_search = 0;
    gain_watched = 0;
    if (file_exists({dir, "/writes.txt"})) begin
      int fd;
      string line;
      fd = $fopen({dir, "/writes.txt"}, "r");
      while ($fgets(line, fd) != 0) writes_total++;
      $fclose(fd);
    end
    xcvr.clear_statistics();
    clipped_before = 0;
    lost_detections += expect_file.lost;
    scoreboard.load(expect_file.packets);
    scoreboard.first_seq = int'(host.packets_seen - packets_at_reset);

    // The isolating fork keeps disable fork away from the caller's own threads
    fork
      begin
        fork
          begin
            dvr_packet packet;
            forever begin
              int index;
              host.packets.get(packet);
              index = scoreboard.received;
              void'(scoreboard.check(packet));
              if (packet.record != null) begin
                string problem;
                if (print_records)
                  $display("record %s packet %0d: %s", dir, index, packet.record.sprint());
                sample_record(packet, index);
                tally(packet.record);
                problem = gain_seen(packet.record, packet.first_cycle, gain_before);
                if (problem != "") begin
                  extra++;
                  $display("MISMATCH packet %0d: %s", index, problem);
                end
                problem = flush_missed(packet, index);
                if (problem != "") begin
                  extra++;
                  $display("MISMATCH packet %0d: %s", index, problem);
                end
                if (packet.record.cause == int'(CAUSE_DISABLED)) begin
                  problem = disabled_rules(packet);
                  if (problem != "") begin
                    extra++;
                    $display("MISMATCH packet %0d: %s", index, problem);
                  end
                end
                measure_latency(packet, dir, index);
              end
            end
          end
          begin
            fork
              begin
                @(posedge clk iff xcvr.play_index == 0);
                scoreboard.det_offset = xcvr.play_start_cycle - reset_xcvr_cycle;
                wave_start_cycle = xcvr.play_start_cycle;
              end
            join_none
            if (writes_total > 0) begin
              fork
                play_writes({dir, "/writes.txt"}, {dir, "/config.txt"});
              join_none
            end
            xcvr.play(wave);
            for (int i = 0; i < drain_cycles && !scoreboard.done(); i++) @(negedge clk);
            wait_cycles(tail_cycles);
          end
        join_any
        disable fork;
      end
    join

    $display("xcvr: %0d clipped samples, %0d gain changes", xcvr.total_clipped(),
             xcvr.gain_history.size());
    watch_search_gain = 0;
    if (writes_done != writes_total) begin
      extra++;
      $display("MISMATCH disable: %0d of %0d timed writes done", writes_done, writes_total);
    end
    if (writes_total > 0)
      $display("rf_gain watched over %0d cycles with the receiver disabled", gain_watched);
    if (gain_off_search > 0) begin
      extra++;
      $display("MISMATCH disable: rf_gain off the search gain in %0d cycles", gain_off_search);
    end
    mismatches = scoreboard.report({"case ", dir}) + extra + write_mismatches;
  endtask

  // A set launched at transceiver cycle C is taken at the edge that host
  // cycle C + 1 counts, and the host counts a beat at the edge it is taken.
  // The packet is matched by its header word, so that the figure survives an
  // extra or missing record ahead of it.
  function automatic void measure_latency(dvr_packet packet, string dir, int index);
    dvr_expect_packet want;
    longint last_sample;
    if (packet.record.cause != int'(CAUSE_NONE) || packet.payload.size() == 0) return;
    foreach (scoreboard.expected[i]) begin
      if (scoreboard.expected[i].has_air && scoreboard.expected[i].has_header &&
          scoreboard.expected[i].cause == int'(CAUSE_NONE) &&
          scoreboard.expected[i].header == packet.record.words[2]) begin
        want = scoreboard.expected[i];
        break;
      end
    end
    if (want == null) return;
    last_sample = wave_start_cycle + longint'(want.air_last) * CYCLES_PER_SAMPLE + 1;
    latency_cycles.push_back(int'(packet.payload_cycle - last_sample));
    latency_labels.push_back($sformatf("%s packet %0d", dir, index));
    $display("latency %s packet %0d: %0d cycles, %.2f us", dir, index,
             packet.payload_cycle - last_sample, real'(packet.payload_cycle - last_sample) / 60.0);
  endfunction

  // Counters and IRQ_STATUS against the records seen since the last reset,
  // read once the stream has drained. Returns the number of mismatches.
  task automatic check_counters(output int mismatches);
    logic [31:0] value;
    logic [31:0] irq_expected;
    mismatches = 0;

    apb.read(REG_STATUS, value);
    if (value[4:2] != 0 || value[27:16] != 0) begin
      mismatches++;
      $display("MISMATCH counters: STATUS %h shows packets in flight or words held", value);
    end
    check_counter(REG_CNT_DET, records_total, "CNT_DET", mismatches);
    check_counter(REG_CNT_RECORD, records_total, "CNT_RECORD", mismatches);
    for (int cause = 1; cause <= 8; cause++)
      check_counter(REG_CNT_ACQ_TIMEOUT + 12'(4 * (cause - 1)), records_by_cause[cause], $sformatf(
                    "cause %0d counter", cause), mismatches);
    check_counter(REG_CNT_PAY_CRC, records_pay_crc_failed, "CNT_PAY_CRC", mismatches);
    check_counter(REG_CNT_TRUNC, records_truncated, "CNT_TRUNC", mismatches);
    check_counter(REG_CNT_LOST_DET, lost_detections, "CNT_LOST_DET", mismatches);
    check_counter(REG_CNT_DROP, 0, "CNT_DROP", mismatches);

    irq_expected = '0;
    irq_expected[IRQ_RECORD] = records_total > 0;
    irq_expected[IRQ_HDR_CRC] = records_by_cause[CAUSE_HDR_CRC] > 0;
    irq_expected[IRQ_PAY_CRC] = records_pay_crc_failed > 0;
    irq_expected[IRQ_ABORT] = records_total > records_by_cause[CAUSE_NONE] + records_by_cause[CAUSE_HDR_CRC];
    irq_expected[IRQ_TRUNCATED] = records_truncated > 0;
    irq_expected[IRQ_LOST_DET] = lost_detections > 0;
    apb.read(REG_IRQ_STATUS, value);

    // An FFT overflow is predicted only where the plan asks for none
    if ((value & ~(32'(1) << IRQ_FFT_OVERFLOW)) != irq_expected) begin
      mismatches++;
      $display("MISMATCH counters: IRQ_STATUS %h, expected %h apart from FFT_OVERFLOW", value,
               irq_expected);
    end
    if (no_fft_overflow) begin
      if (value[IRQ_FFT_OVERFLOW]) begin
        mismatches++;
        $display("MISMATCH counters: IRQ_STATUS.FFT_OVERFLOW set");
      end
      check_counter(REG_CNT_FFT_OVF, 0, "CNT_FFT_OVF", mismatches);
    end
    if (long_plateaus >= 0)
      check_counter(REG_CNT_LONG_PLATEAU, long_plateaus, "CNT_LONG_PLATEAU", mismatches);
  endtask

  task automatic check_counter(logic [11:0] address, int expected, string name,
                               inout int mismatches);
    logic [31:0] value;
    apb.read(address, value);
    if (value != 32'(expected)) begin
      mismatches++;
      $display("MISMATCH counters: %s reads %0d, expected %0d", name, value, expected);
    end
  endtask

  // Runs every case folder of a plan.txt in order, then checks the counters.
  // A line holds the folder, the host's ready probability in 1/1000, a stall
  // in cycles from the start of the case, the drain limit in cycles and
  // optionally the noise sigma of the case and the narrow-mode phase of its
  // wave. The transceiver plays that noise between and after the captures,
  // because exact zeros never reach a real receiver.
  task automatic run_plan(input string dir, output int mismatches);
    int fd;
    string line;
    int count;
    mismatches = 0;
    count = 0;
    fd = $fopen({dir, "/plan.txt"}, "r");
    if (fd == 0) test_fail({"cannot open ", dir, "/plan.txt"});
    while ($fgets(
        line, fd
    ) != 0) begin
      string folder;
      int ready;
      int stall;
      int drain;
      int case_mismatches;
      real sigma;
      int phase;
      int fields;
      fields = $sscanf(line, "%s %d %d %d %f %d", folder, ready, stall, drain, sigma, phase);
      if (fields < 4) continue;
      if (fields >= 5) xcvr.idle_sigma = sigma;
      narrow_phase = fields == 6 ? phase : 0;
      if (narrow_phase != 0 && narrow_phase != 1)
        test_fail($sformatf("%s/plan.txt: phase %0d of %s is not 0 or 1", dir, phase, folder));
      count++;
      host.set_backpressure(ready, 32'(count));
      host.stall(stall);
      run_case({dir, "/", folder}, case_mismatches, drain);
      mismatches += case_mismatches;
    end
    $fclose(fd);
    if (count == 0) test_fail({dir, "/plan.txt lists no case"});

    host.set_backpressure(1000, 1);
    begin
      int counter_mismatches;
      check_counters(counter_mismatches);
      mismatches += counter_mismatches;
    end
    if (host.framing_errors != 0) begin
      mismatches++;
      $display("MISMATCH stream: %0d framing errors", host.framing_errors);
    end
    $display("plan %s: %0d cases, %0d records, %0d mismatches", dir, count, records_total,
             mismatches);
  endtask

endmodule
