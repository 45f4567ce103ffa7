// One model packet through dvr_rx, for the synthesized netlist in Icarus
`timescale 1ns / 1ps
module tb_gate_e2e;

  parameter int NUM_CHAINS = 2;
  parameter int NUM_STREAMS = 2;

  localparam int SAMPLE_W = 12;
  localparam int GAIN_W = 7;
  localparam int MAX_CHAINS = 4;
  localparam int MAX_STREAMS = 4;
  localparam int RECORD_WORDS = 8;
  localparam int MAX_BYTES = 4095;
  localparam int MAX_SETS = 131072;
  localparam int MAX_WRITES = 16;
  localparam int MAX_GAIN_CHANGES = 1024;

  // Transceiver
  localparam int CYCLES_PER_SAMPLE = 3;
  localparam int SETTLE_SETS = 16;
  localparam int CODE_MAX = 2047;
  localparam int CODE_MIN = -2048;
  localparam real FULL_SCALE = 2048.0;
  localparam real REFERENCE_GAIN = 64.0;

  // Host
  localparam int READY_PERMILLE = 700;
  localparam logic [31:0] READY_SEED = 32'h6A7E_0001;
  localparam logic [31:0] NOISE_SEED = 32'h0A15_E001;
  localparam int RESET_CYCLES = 8;
  localparam int DRAIN_CYCLES = 20000;
  localparam int TAIL_CYCLES = 2000;
  localparam int WATCHDOG_CYCLES = 100_000;
  localparam int PROGRESS_CYCLES = 1000;
  localparam int APB_MAX_WAIT = 64;

  // Scoreboard tolerances, as in the top_e2e scoreboard
  localparam int RSSI_TOL = 2;
  localparam int SINR_TOL = 2;
  localparam real CFO_TOL_HZ = 2000.0;
  localparam real SAMPLE_RATE = 20.0e6;
  localparam int SCO_TOL = 33;
  localparam int SLIPS_TOL = 1;
  localparam int GAIN_TOL = 2;
  localparam int AGC_TARGET = 20;
  localparam logic [GAIN_W-1:0] SEARCH_GAIN = 7'd64;
  localparam int DET_EARLY = 48;
  localparam int DET_LATE = CYCLES_PER_SAMPLE * 320;
  localparam int RSSI_ABSENT = -128;
  localparam logic [3:0] RECORD_MARK = 4'hA;

  // Registers
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h030;
  localparam logic [11:0] REG_CNT_DET = 12'h040;
  localparam logic [11:0] REG_CNT_RECORD = 12'h044;
  localparam logic [11:0] REG_CNT_ACQ_TIMEOUT = 12'h048;
  localparam logic [11:0] REG_CNT_PAY_CRC = 12'h068;
  localparam logic [11:0] REG_CNT_TRUNC = 12'h06C;
  localparam logic [11:0] REG_CNT_LOST_DET = 12'h070;
  localparam logic [11:0] REG_CNT_DROP = 12'h07C;
  localparam int IRQ_FFT_OVERFLOW = 7;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [NUM_CHAINS-1:0] adc_valid = '0;
  logic [NUM_CHAINS*SAMPLE_W-1:0] adc_i = '0;
  logic [NUM_CHAINS*SAMPLE_W-1:0] adc_q = '0;
  logic [GAIN_W-1:0] rf_gain;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  logic m_axis_tvalid;
  logic m_axis_tready = 1'b0;
  logic [31:0] m_axis_tdata;
  logic [3:0] m_axis_tkeep;
  logic m_axis_tuser;
  logic m_axis_tlast;

  logic irq;

  always #8.333 clk = ~clk;

  dvr_rx dut (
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

  // The netlist keeps the parameters of its build
`ifndef DVR_GATE
  defparam dut.NUM_CHAINS = NUM_CHAINS, dut.NUM_STREAMS = NUM_STREAMS;
`endif

  int errors = 0;
  longint cycle = 0;
  longint limit_cycles = WATCHDOG_CYCLES;
  longint reset_cycle = 0;

  task automatic fail_now(input string message);
    $display("TEST FAILED: %s", message);
    $fatal(1, message);
  endtask

  function automatic int distance(input int a, input int b);
    return a > b ? a - b : b - a;
  endfunction

  // xorshift32, so that Icarus and Verilator draw the same numbers
  function automatic logic [31:0] next_state(input logic [31:0] state);
    logic [31:0] x;
    x = state;
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    return x;
  endfunction

  function automatic real uniform(input logic [31:0] state);
    return (real'(state) + 0.5) / 4294967296.0;
  endfunction

  // Case from gate.txt

  string dir;
  real wave[0:MAX_SETS*MAX_CHAINS*2-1];
  int wave_sets = 0;
  real case_sigma = 0.0;
  int start_sample = 0;
  int write_count = 0;
  logic [11:0] write_address[0:MAX_WRITES-1];
  logic [31:0] write_data[0:MAX_WRITES-1];

  int want_cause;
  int want_hdr_crc_ok;
  int want_pay_crc_ok;
  int want_length;
  int want_mcs;
  int want_nss;
  int want_sgi;
  int want_bf;
  int want_seed;
  logic [31:0] want_header;
  int want_data_syms;
  int want_rssi[0:MAX_CHAINS-1];
  int want_sinr[0:MAX_STREAMS-1];
  int want_cfo;
  int want_sco;
  int want_slips;
  int want_gain;
  int want_bytes;
  logic [7:0] want_payload[0:MAX_BYTES-1];

  int fd;
  int values[0:3];

  // Reads "name v0 v1 ..." with count decimal values into values[]
  task automatic read_line(input logic [8*24-1:0] name, input int count);
    logic [8*24-1:0] key;
    key = '0;
    if ($fscanf(fd, " %s", key) != 1 || key != name)
      fail_now($sformatf("gate.txt: expected the line '%0s'", name));
    for (int i = 0; i < count; i++)
      if ($fscanf(fd, " %d", values[i]) != 1)
        fail_now($sformatf("gate.txt: bad value on line '%0s'", name));
  endtask

  task automatic read_case();
    logic [8*24-1:0] key;
    int chains;
    int fields;

    fd = $fopen({dir, "/gate.txt"}, "r");
    if (fd == 0) fail_now({"cannot open ", dir, "/gate.txt"});
    read_line("chains", 1);
    chains = values[0];
    read_line("sets", 1);
    wave_sets = values[0];
    key = '0;
    if ($fscanf(fd, " %s %f", key, case_sigma) != 2 || key != "sigma")
      fail_now("gate.txt: bad sigma");
    read_line("start", 1);
    start_sample = values[0];
    read_line("writes", 1);
    write_count = values[0];
    if (write_count > MAX_WRITES) fail_now("gate.txt: too many register writes");
    for (int i = 0; i < write_count; i++)
      if ($fscanf(fd, " %h %h", write_address[i], write_data[i]) != 2)
        fail_now("gate.txt: bad register write");
    read_line("cause", 1);
    want_cause = values[0];
    read_line("hdr_crc_ok", 1);
    want_hdr_crc_ok = values[0];
    read_line("pay_crc_ok", 1);
    want_pay_crc_ok = values[0];
    read_line("length", 1);
    want_length = values[0];
    read_line("mcs", 1);
    want_mcs = values[0];
    read_line("nss", 1);
    want_nss = values[0];
    read_line("sgi", 1);
    want_sgi = values[0];
    read_line("bf", 1);
    want_bf = values[0];
    read_line("seed", 1);
    want_seed = values[0];
    key = '0;
    if ($fscanf(fd, " %s %h", key, want_header) != 2 || key != "header")
      fail_now("gate.txt: bad header");
    read_line("data_syms", 1);
    want_data_syms = values[0];
    read_line("rssi", MAX_CHAINS);
    for (int c = 0; c < MAX_CHAINS; c++) want_rssi[c] = values[c];
    read_line("sinr", MAX_STREAMS);
    for (int s = 0; s < MAX_STREAMS; s++) want_sinr[s] = values[s];
    read_line("cfo", 1);
    want_cfo = values[0];
    read_line("sco", 1);
    want_sco = values[0];
    read_line("slips", 1);
    want_slips = values[0];
    read_line("gain", 1);
    want_gain = values[0];
    read_line("payload", 1);
    want_bytes = values[0];
    if (want_bytes > MAX_BYTES) fail_now("gate.txt: payload too long");
    for (int i = 0; i < want_bytes; i++)
      if ($fscanf(fd, " %h", want_payload[i]) != 1) fail_now("gate.txt: payload ends early");
    $fclose(fd);

    if (chains != NUM_CHAINS) fail_now("gate.txt: the wave's chains differ from the build's");
    if (wave_sets > MAX_SETS) fail_now("gate.txt: wave too long");

    // The model's own wave.txt
    fd = $fopen({dir, "/wave.txt"}, "r");
    if (fd == 0) fail_now({"cannot open ", dir, "/wave.txt"});
    fields = $fscanf(fd, " chains %d samples %d", values[0], values[1]);
    if (fields != 2 || values[0] != NUM_CHAINS || values[1] != wave_sets)
      fail_now("wave.txt: first line differs from gate.txt");
    for (int i = 0; i < wave_sets * NUM_CHAINS * 2; i++)
      if ($fscanf(fd, " %f", wave[i]) != 1) fail_now("wave.txt ends early");
    $fclose(fd);
    $display("case %s: %0d sets, MCS %0d, %0d bytes, STF at set %0d", dir, wave_sets, want_mcs,
             want_bytes, start_sample);
  endtask

  // Transceiver: one set every third cycle on every chain, launched on the
  // falling edge, with the gain ramp and 12-bit quantization of the Air
  // interface page

  int phase = 0;
  real sigma = 0.0;
  bit wave_requested = 0;
  bit playing = 0;
  bit wave_done = 0;
  int play_index = -1;
  longint play_start_cycle = 0;
  logic [31:0] noise_state = NOISE_SEED;

  bit gain_known = 0;
  int gain_target = 64;
  real gain_now = 64.0;
  real ramp_from = 64.0;
  int ramp_step = SETTLE_SETS;
  int gain_changes = 0;
  int gain_before = 64;
  longint gain_cycle[0:MAX_GAIN_CHANGES-1];
  int gain_value[0:MAX_GAIN_CHANGES-1];

  function automatic logic [SAMPLE_W-1:0] quantize(input real value, input real scale);
    real scaled;
    int  code;
    scaled = value * scale;
    if (scaled >= real'(CODE_MAX) + 0.5) code = CODE_MAX;
    else if (scaled <= real'(CODE_MIN) - 0.5) code = CODE_MIN;
    else code = int'(scaled);
    return code[SAMPLE_W-1:0];
  endfunction

  task automatic note_gain(input int gain);
    if (gain_changes < MAX_GAIN_CHANGES) begin
      gain_cycle[gain_changes] = cycle;
      gain_value[gain_changes] = gain;
    end
    gain_changes++;
  endtask

  // A new index starts a 16-set ramp from the gain applied to the previous set
  task automatic update_gain();
    int gain;
    if ($isunknown(rf_gain)) begin
      errors++;
      $display("ERROR at cycle %0d: rf_gain unknown", cycle);
      gain = gain_target;
    end else begin
      gain = int'(rf_gain);
    end
    if (!gain_known) begin
      gain_known = 1;
      gain_target = gain;
      gain_now = real'(gain);
      ramp_step = SETTLE_SETS;
      note_gain(gain);
    end else if (gain != gain_target) begin
      ramp_from   = gain_now;
      gain_target = gain;
      ramp_step   = 0;
      note_gain(gain);
    end
    if (ramp_step < SETTLE_SETS) begin
      ramp_step++;
      gain_now = ramp_from + (real'(gain_target) - ramp_from) * real'(ramp_step) / real'(SETTLE_SETS);
    end else begin
      gain_now = real'(gain_target);
    end
  endtask

  task automatic next_source();
    if (playing) begin
      play_index++;
      if (play_index >= wave_sets) begin
        playing = 0;
        play_index = -1;
        wave_done = 1;
      end
    end
    if (!playing && wave_requested && !wave_done && play_index < 0) begin
      wave_requested = 0;
      playing = wave_sets > 0;
      play_index = 0;
      play_start_cycle = cycle;
      if (!playing) wave_done = 1;
    end
  endtask

  task automatic gauss(output real value);
    real u1;
    real u2;
    noise_state = next_state(noise_state);
    u1 = uniform(noise_state);
    noise_state = next_state(noise_state);
    u2 = uniform(noise_state);
    value = $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endtask

  always @(negedge clk) begin
    if (phase == 0) begin
      real scale;
      real re;
      real im;
      next_source();
      update_gain();
      scale = FULL_SCALE * (10.0 ** ((gain_now - REFERENCE_GAIN) / 20.0));
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (playing) begin
          re = wave[(play_index*NUM_CHAINS+c)*2];
          im = wave[(play_index*NUM_CHAINS+c)*2+1];
        end else if (sigma > 0.0) begin
          gauss(re);
          gauss(im);
          re = sigma * re;
          im = sigma * im;
        end else begin
          re = 0.0;
          im = 0.0;
        end
        adc_i[c*SAMPLE_W+:SAMPLE_W] = quantize(re, scale);
        adc_q[c*SAMPLE_W+:SAMPLE_W] = quantize(im, scale);
      end
      adc_valid = '1;
    end else begin
      adc_valid = '0;
    end
    phase = (phase + 1) % CYCLES_PER_SAMPLE;
  end

  // Host: tready from a fixed seed, driven on the falling edge. The outputs
  // are taken there too, half a cycle ahead of the edge that takes the beat,
  // because in a netlist without delays they change at that rising edge.

  logic [31:0] ready_state = READY_SEED;
  int payload_count = 0;
  logic [7:0] payload[0:MAX_BYTES+3];
  int record_count = 0;
  logic [31:0] record[0:RECORD_WORDS-1];
  int packets = 0;
  longint first_cycle = -1;
  longint beats = 0;
  bit partial_seen = 0;
  bit stalled = 0;
  logic [37:0] stalled_beat;

  task automatic stream_error(input string message);
    errors++;
    if (errors <= 40) $display("ERROR at cycle %0d: stream %s", cycle, message);
  endtask

  function automatic bit contiguous(input logic [3:0] keep);
    return keep == 4'b0001 || keep == 4'b0011 || keep == 4'b0111 || keep == 4'b1111;
  endfunction

  task automatic take_beat();
    beats++;
    if (first_cycle < 0) first_cycle = cycle + 1;
    if (packets > 0) begin
      stream_error("beat after the expected packet's record");
    end else if (!m_axis_tuser) begin
      if (record_count > 0) stream_error("payload beat after a record word");
      if (!contiguous(m_axis_tkeep)) stream_error("payload tkeep not contiguous from bit 0");
      if (partial_seen) stream_error("payload beat after a partial beat");
      if (m_axis_tlast) stream_error("tlast on a payload beat");
      for (int b = 0; b < 4; b++) begin
        if (m_axis_tkeep[b]) begin
          if ($isunknown(m_axis_tdata[8*b+:8])) stream_error("unknown payload byte");
          if (payload_count <= MAX_BYTES) payload[payload_count] = m_axis_tdata[8*b+:8];
          payload_count++;
        end
      end
      partial_seen = m_axis_tkeep != 4'b1111;
    end else begin
      if (m_axis_tkeep != 4'b1111) stream_error("record word with tkeep other than 1111");
      if ($isunknown(m_axis_tdata)) stream_error("unknown record word");
      if (record_count < RECORD_WORDS) record[record_count] = m_axis_tdata;
      record_count++;
      if (m_axis_tlast != (record_count == RECORD_WORDS))
        stream_error("tlast not on record word 7");
      if (m_axis_tlast || record_count == RECORD_WORDS) packets++;
    end
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      if ($isunknown(m_axis_tvalid)) stream_error("tvalid unknown");
      if (stalled && (m_axis_tvalid !== 1'b1 ||
                      {m_axis_tdata, m_axis_tkeep, m_axis_tuser, m_axis_tlast} !== stalled_beat))
        stream_error("beat changed while stalled");
      ready_state   = next_state(ready_state);
      m_axis_tready = ready_state % 1000 < READY_PERMILLE;
      if (m_axis_tvalid === 1'b1) begin
        if ($isunknown({m_axis_tkeep, m_axis_tuser, m_axis_tlast}))
          stream_error("tkeep, tuser or tlast unknown");
        else if (m_axis_tready) take_beat();
      end
      stalled = m_axis_tvalid === 1'b1 && !m_axis_tready;
      stalled_beat = {m_axis_tdata, m_axis_tkeep, m_axis_tuser, m_axis_tlast};
    end else begin
      m_axis_tready = 1'b0;
      stalled = 0;
    end
  end

  // Cycle count, watchdog and progress
  always @(posedge clk) begin
    cycle = cycle + 1;
    if (cycle >= limit_cycles) fail_now("watchdog expired");
    if (cycle % PROGRESS_CYCLES == 0)
      $display(
          "cycle %0d: gain %0d, set %0d of the wave, %0d beats", cycle, rf_gain, play_index, beats
      );
  end

  // APB4 access, started on a falling edge. The response is taken 1 ns into
  // the access phase and the task returns on the falling edge after it.
  task automatic apb_access(input bit write, input logic [11:0] address, input logic [31:0] data,
                            output logic [31:0] rdata, output bit error);
    int waits;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = write ? data : 32'h0;
    pstrb = write ? 4'hF : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    #1;
    while (pready !== 1'b1) begin
      if (waits >= APB_MAX_WAIT) fail_now("APB access got no PREADY");
      @(negedge clk);
      #1;
      waits++;
    end
    rdata = prdata;
    error = pslverr;
    if ($isunknown(pslverr) || (!write && $isunknown(prdata))) begin
      errors++;
      $display("ERROR: APB response at %h has unknown bits", address);
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pstrb = 4'h0;
  endtask

  task automatic apb_write(input logic [11:0] address, input logic [31:0] data);
    logic [31:0] unused;
    bit error;
    apb_access(1, address, data, unused, error);
    if (error) begin
      errors++;
      $display("ERROR: APB write %h to %h answered PSLVERR", data, address);
    end
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] data);
    bit error;
    apb_access(0, address, 32'h0, data, error);
    if (error) begin
      errors++;
      $display("ERROR: APB read of %h answered PSLVERR", address);
    end
  endtask

  // Record and payload against the model

  task automatic mismatch(input string message);
    errors++;
    $display("MISMATCH packet 0: %s", message);
  endtask

  task automatic check_record();
    int seq;
    int cause;
    int length;
    int mcs;
    int nss;
    int sgi;
    int bf;
    int seed;
    int bytes;
    int data_syms;
    int rssi;
    int sinr;
    int cfo;
    int sco;
    int slips;
    int gain;
    int strongest;
    int rule;
    int cfo_limit;
    longint nominal;
    longint delta;
    longint detection;
    int in_effect;
    bit seen;

    $display("record: %h %h %h %h %h %h %h %h", record[0], record[1], record[2], record[3],
             record[4], record[5], record[6], record[7]);

    // Constant fields and outcome
    seq   = int'(record[0][15:0]);
    cause = int'(record[0][19:16]);
    if (record[0][31:28] != RECORD_MARK) mismatch($sformatf("mark %h", record[0][31:28]));
    if (record[0][27:24] != 0 || record[2][31:30] != 0 || record[3][15:13] != 0 || record[7][31])
      mismatch("reserved record bits set");
    if (seq != 0) mismatch($sformatf("sequence %0d, expected 0", seq));
    if (cause != want_cause) mismatch($sformatf("cause %0d, expected %0d", cause, want_cause));
    if (int'(record[0][20]) != want_hdr_crc_ok)
      mismatch($sformatf("header CRC ok %0b, expected %0d", record[0][20], want_hdr_crc_ok));
    if (int'(record[0][21]) != want_pay_crc_ok)
      mismatch($sformatf("payload CRC ok %0b, expected %0d", record[0][21], want_pay_crc_ok));
    if (record[0][22] !== 1'b1) mismatch("payload CRC not checked");
    if (record[0][23] !== 1'b0) mismatch("truncated");

    // Header
    length = int'(record[2][11:0]);
    mcs = int'(record[2][15:12]);
    nss = int'(record[2][17:16]) + 1;
    sgi = int'(record[2][18]);
    bf = int'(record[2][19]);
    seed = int'(record[2][29:23]);
    if (length != want_length || mcs != want_mcs || nss != want_nss || sgi != want_sgi ||
        bf != want_bf || seed != want_seed)
      mismatch($sformatf(
               "header len %0d mcs %0d nss %0d sgi %0d bf %0d seed %0d, expected %0d %0d %0d %0d %0d %0d",
               length,
               mcs,
               nss,
               sgi,
               bf,
               seed,
               want_length,
               want_mcs,
               want_nss,
               want_sgi,
               want_bf,
               want_seed
               ));
    if (record[2] != want_header)
      mismatch($sformatf("header word %h, expected %h", record[2], want_header));

    // Symbols and payload
    bytes = int'(record[3][12:0]);
    data_syms = int'(record[3][31:16]);
    if (data_syms != want_data_syms)
      mismatch($sformatf("%0d data symbols, expected %0d", data_syms, want_data_syms));
    if (bytes != payload_count)
      mismatch($sformatf("record says %0d bytes, %0d delivered", bytes, payload_count));
    if (payload_count != want_bytes)
      mismatch($sformatf("%0d bytes delivered, expected %0d", payload_count, want_bytes));
    if (want_pay_crc_ok != 0) begin
      for (int i = 0; i < payload_count && i < want_bytes; i++) begin
        if (payload[i] != want_payload[i]) begin
          mismatch($sformatf("payload byte %0d %h, expected %h", i, payload[i], want_payload[i]));
          break;
        end
      end
    end

    // RSSI per chain
    strongest = RSSI_ABSENT;
    for (int c = 0; c < MAX_CHAINS; c++) begin
      rssi = int'($signed(record[4][8*c+:8]));
      if (c >= NUM_CHAINS || want_rssi[c] == RSSI_ABSENT) begin
        if (rssi != RSSI_ABSENT)
          mismatch($sformatf("chain %0d RSSI %0d, expected absent", c, rssi));
      end else if (distance(rssi, want_rssi[c]) > RSSI_TOL) begin
        mismatch($sformatf("chain %0d RSSI %0d, expected %0d", c, rssi, want_rssi[c]));
      end
      if (rssi != RSSI_ABSENT && rssi > strongest) strongest = rssi;
    end

    // SINR per stream
    for (int s = 0; s < MAX_STREAMS; s++) begin
      sinr = int'(record[5][8*s+:8]);
      if (s >= NUM_STREAMS || s >= want_nss) begin
        if (sinr != 0) mismatch($sformatf("unused stream %0d SINR %0d", s, sinr));
      end else if (distance(sinr, want_sinr[s]) > SINR_TOL) begin
        mismatch($sformatf("stream %0d SINR %0d, expected %0d", s, sinr, want_sinr[s]));
      end
    end

    // Offsets
    cfo = int'($signed(record[6]));
    sco = int'($signed(record[7][15:0]));
    slips = int'($signed(record[7][23:16]));
    cfo_limit = int'($floor(CFO_TOL_HZ * 16777216.0 / SAMPLE_RATE));
    if (distance(cfo, want_cfo) > cfo_limit)
      mismatch($sformatf("CFO %0d, expected %0d", cfo, want_cfo));
    if (distance(sco, want_sco) > SCO_TOL)
      mismatch($sformatf("SCO %0d, expected %0d", sco, want_sco));
    if (distance(slips, want_slips) > SLIPS_TOL)
      mismatch($sformatf("SLIPS %0d, expected %0d", slips, want_slips));

    // Locked gain against the model and the record's own RSSI
    gain = int'(record[7][30:24]);
    rule = 64 - AGC_TARGET - strongest;
    rule = rule < 0 ? 0 : (rule > 127 ? 127 : rule);
    if (distance(gain, want_gain) > GAIN_TOL)
      mismatch($sformatf("GAIN %0d, expected %0d", gain, want_gain));
    else if (strongest != RSSI_ABSENT && distance(gain, rule) > 1)
      mismatch($sformatf(
               "GAIN %0d does not put the strongest RSSI %0d at %0d dB below full scale",
               gain,
               strongest,
               AGC_TARGET
               ));

    // Detection time around the STF start
    nominal = play_start_cycle - reset_cycle + longint'(start_sample) * CYCLES_PER_SAMPLE;
    delta   = longint'(record[1]) - nominal;
    if (delta < -longint'(DET_EARLY) || delta > longint'(DET_LATE))
      mismatch($sformatf("detected at cycle %0d, STF starts at cycle %0d", record[1], nominal));

    // GAIN seen on rf_gain between the detection and the first beat. The
    // transceiver notes a new index at its next set, up to three cycles late.
    detection = reset_cycle + longint'(record[1]) + 1;
    in_effect = gain_before;
    seen = 0;
    for (int i = 0; i < gain_changes && i < MAX_GAIN_CHANGES; i++) begin
      if (gain_cycle[i] < detection - CYCLES_PER_SAMPLE - 1) in_effect = gain_value[i];
      else if (gain_cycle[i] <= first_cycle && gain_value[i] == gain) seen = 1;
    end
    if (!seen && in_effect != gain)
      mismatch($sformatf("GAIN %0d never on rf_gain between detection and record", gain));
  endtask

  task automatic check_counter(input logic [11:0] address, input int expected, input string name);
    logic [31:0] value;
    apb_read(address, value);
    if (value !== 32'(expected)) begin
      errors++;
      $display("MISMATCH counters: %s reads %0d, expected %0d", name, value, expected);
    end
  endtask

  // Counters, IRQ_STATUS and the gain against the one record
  task automatic check_status();
    logic [31:0] value;
    logic [31:0] irq_expected;
    apb_read(REG_STATUS, value);
    if (value[4:2] != 0 || value[27:16] != 0) begin
      errors++;
      $display("MISMATCH counters: STATUS %h shows packets in flight or words held", value);
    end

    // Back at the search gain once the packet has left the air
    if (value[14:8] !== SEARCH_GAIN || rf_gain !== SEARCH_GAIN) begin
      errors++;
      $display("MISMATCH agc: STATUS.GAIN %0d and rf_gain %0d after the packet, expected %0d",
               value[14:8], rf_gain, SEARCH_GAIN);
    end
    check_counter(REG_CNT_DET, 1, "CNT_DET");
    check_counter(REG_CNT_RECORD, 1, "CNT_RECORD");
    for (int cause = 1; cause <= 8; cause++)
      check_counter(REG_CNT_ACQ_TIMEOUT + 12'(4 * (cause - 1)), 0, $sformatf(
                    "cause %0d counter", cause));
    check_counter(REG_CNT_PAY_CRC, want_pay_crc_ok != 0 ? 0 : 1, "CNT_PAY_CRC");
    check_counter(REG_CNT_TRUNC, 0, "CNT_TRUNC");
    check_counter(REG_CNT_LOST_DET, 0, "CNT_LOST_DET");
    check_counter(REG_CNT_DROP, 0, "CNT_DROP");
    irq_expected = 32'h1 | (want_pay_crc_ok != 0 ? 32'h0 : 32'h4);
    apb_read(REG_IRQ_STATUS, value);
    if ((value & ~(32'h1 << IRQ_FFT_OVERFLOW)) !== irq_expected) begin
      errors++;
      $display("MISMATCH counters: IRQ_STATUS %h, expected %h apart from FFT_OVERFLOW", value,
               irq_expected);
    end
  endtask

  initial begin
    int waited;
    if (!$value$plusargs("case=%s", dir)) fail_now("no +case=DIR given");
    void'($value$plusargs("max_cycles=%d", limit_cycles));
    read_case();

    // Reset, released on a falling edge
    @(negedge clk);
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    reset_cycle = cycle;

    // Idle noise from here, the case's writes, then the wave at the next set
    sigma = case_sigma;
    for (int i = 0; i < write_count; i++) apb_write(write_address[i], write_data[i]);
    gain_before = gain_target;
    gain_changes = 0;
    wave_requested = 1;
    while (!wave_done) @(negedge clk);
    $display("wave played from cycle %0d to %0d", play_start_cycle, cycle);

    // The record, then a quiet tail
    waited = 0;
    while (packets == 0 && waited < DRAIN_CYCLES) begin
      @(negedge clk);
      waited++;
    end
    repeat (TAIL_CYCLES) @(negedge clk);

    if (packets == 0) begin
      errors++;
      $display("MISMATCH packet 0: no record within %0d cycles after the wave", DRAIN_CYCLES);
    end else begin
      check_record();
    end
    check_status();
    $display("%0d packets, %0d beats, %0d payload bytes, %0d gain changes, %0d errors", packets,
             beats, payload_count, gain_changes, errors);
    if (errors == 0 && packets == 1) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      fail_now($sformatf("%0d errors", errors));
    end
  end

endmodule
