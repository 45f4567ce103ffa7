// Packet control bench: scripted packets against the neighbours' event contracts
module tb_pkt_ctrl;
  import dvr_pkg::*;

  parameter int NUM_CHAINS = 4;
  parameter int NUM_STREAMS = 4;
  localparam int NUM_PIPES = (NUM_CHAINS + 1) / 2;
  localparam int WATCHDOG_CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // Neighbour signals
  cfg_t cfg;
  cfg_t snapshot;
  logic restart;
  logic det_valid;
  logic det_preempt;
  logic [GAIN_W-1:0] det_gain;
  logic [MAX_CHAINS-1:0][7:0] det_rssi;
  logic lost_det;
  logic long_plateau;
  logic signal_loss;
  logic room;
  logic air_done;
  logic air_left;
  logic acq_timeout;
  logic nco_update;
  logic signed [FREQ_W-1:0] nco_freq;
  logic boundary_valid;
  logic [31:0] boundary_index;
  logic acq_abort;
  logic [SYM_W-1:0] hdr_num_sym;
  logic [2:0] hdr_num_ltf;
  logic figure_valid;
  logic [TAG_W-1:0] figure_tag;
  logic signed [FREQ_W-1:0] figure_cfo;
  logic signed [15:0] figure_sco;
  logic signed [SLIP_W-1:0] figure_slips;
  logic sinr_valid;
  logic [TAG_W-1:0] sinr_tag;
  logic [NUM_STREAMS-1:0][SINR_W-1:0] sinr_mean;
  logic reserve_valid;
  logic [TAG_W-1:0] reserve_tag;
  logic space_ok;
  logic record_valid;
  logic [TAG_W-1:0] record_tag;
  record_t record;
  logic [GAIN_W-1:0] gain;
  logic [11:0] out_words;
  logic drop_inc;
  logic [NUM_CHAINS-1:0] sat_inc;
  logic [NUM_PIPES-1:0] fft_overflow;

  dvr_event_if boundary ();
  dvr_event_if hdr_result ();
  dvr_event_if data_window ();
  dvr_event_if win_overrun ();
  dvr_event_if fd_overrun ();
  dvr_event_if pay_done ();
  dvr_event_if written ();
  dvr_pkt_if pkt ();
  dvr_stat_if stat ();

  dvr_pkt_ctrl #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .snapshot      (snapshot),
      .restart       (restart),
      .det_valid     (det_valid),
      .det_preempt   (det_preempt),
      .det_gain      (det_gain),
      .det_rssi      (det_rssi),
      .lost_det      (lost_det),
      .long_plateau  (long_plateau),
      .signal_loss   (signal_loss),
      .room          (room),
      .air_done      (air_done),
      .air_left      (air_left),
      .acq_timeout   (acq_timeout),
      .nco_update    (nco_update),
      .nco_freq      (nco_freq),
      .boundary_valid(boundary_valid),
      .boundary_index(boundary_index),
      .acq_abort     (acq_abort),
      .boundary      (boundary),
      .hdr_result    (hdr_result),
      .hdr_num_sym   (hdr_num_sym),
      .hdr_num_ltf   (hdr_num_ltf),
      .data_window   (data_window),
      .win_overrun   (win_overrun),
      .fd_overrun    (fd_overrun),
      .figure_valid  (figure_valid),
      .figure_tag    (figure_tag),
      .figure_cfo    (figure_cfo),
      .figure_sco    (figure_sco),
      .figure_slips  (figure_slips),
      .sinr_valid    (sinr_valid),
      .sinr_tag      (sinr_tag),
      .sinr_mean     (sinr_mean),
      .pay_done      (pay_done),
      .pkt           (pkt),
      .reserve_valid (reserve_valid),
      .reserve_tag   (reserve_tag),
      .space_ok      (space_ok),
      .record_valid  (record_valid),
      .record_tag    (record_tag),
      .record        (record),
      .written       (written),
      .gain          (gain),
      .out_words     (out_words),
      .drop_inc      (drop_inc),
      .sat_inc       (sat_inc),
      .fft_overflow  (fft_overflow),
      .stat          (stat)
  );

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endtask

  // Register block model, the snapshot follows the detection strobe
  always_ff @(posedge clk) begin
    if (!rst_n) snapshot <= '0;
    else if (stat.detect) snapshot <= cfg;
  end

  // Time base, 0 in the first cycle after reset
  int unsigned now;
  always_ff @(posedge clk) begin
    if (!rst_n) now <= 0;
    else now <= now + 1;
  end

  // Scenario state per detection
  typedef struct {
    int tag;
    int unsigned det_time;
    int seq;
    logic [GAIN_W-1:0] gain;
    logic [MAX_CHAINS-1:0][7:0] rssi;
    logic [MAX_CHAINS-1:0] mask;
    cause_e cause;
    bit closed;
    bit header;
    bit header_late;
    hdr_fields_t fields;
    bit crc_ok;
    bit supported;
    int num_sym;
    int num_ltf;
    int data_syms;
    bit acq_seen;
    int acq_freq;
    bit figure_seen;
    int cfo;
    int sco;
    int slips;
    int sinr[MAX_STREAMS];
    int bytes;
    bit pay_ok;
    int flushes;
    int params;
    bit dropped;
    int unsigned boundary_time;
    bit leaves;
    int left;
  } packet_t;

  packet_t packets[$];
  int seq_next;

  // Output buffer model: reserve at detection, stage records, write in order
  int order[$];
  record_t staged[MAX_PACKETS];
  bit staged_valid[MAX_PACKETS];
  record_t got[$];
  int unsigned record_time[int];
  bit space_force;

  always @(posedge clk) begin
    if (!rst_n) begin
      written.valid <= 1'b0;
      order.delete();
      for (int t = 0; t < MAX_PACKETS; t++) staged_valid[t] = 1'b0;
    end else begin
      written.valid <= 1'b0;
      if (record_valid) begin
        if (staged_valid[record_tag]) fail($sformatf("second record for tag %0d", record_tag));
        staged[record_tag] = record;
        staged_valid[record_tag] = 1'b1;
        record_time[int'(record.w0.seq)] = now;
      end
      if (!written.valid && order.size() != 0 && staged_valid[order[0]]) begin
        written.valid <= 1'b1;
        written.tag   <= TAG_W'(order[0]);
        written.data  <= 32'(staged[order[0]].w0);
        got.push_back(staged[order[0]]);
        staged_valid[order[0]] = 1'b0;
        void'(order.pop_front());
      end
      if (reserve_valid) order.push_back(int'(reserve_tag));
    end
  end

  assign space_ok = space_force;

  // Monitors: flushes, parameters, boundary events
  int boundary_expected_tag;
  int boundary_expected_index;
  int boundary_wait;

  function automatic int find_open(int tag);
    for (int i = packets.size() - 1; i >= 0; i--) begin
      if (packets[i].tag == tag && !packets[i].dropped) return i;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (pkt.flush_valid) begin
        int i;
        i = find_open(int'(pkt.flush_tag));
        if (i < 0) fail($sformatf("flush of unused tag %0d", pkt.flush_tag));
        packets[i].flushes++;
      end
      if (pkt.param_valid) begin
        int i;
        i = find_open(int'(pkt.param_tag));
        if (i < 0) fail($sformatf("parameters for unused tag %0d", pkt.param_tag));
        packets[i].params++;
        if (pkt.param.length != packets[i].fields.length ||
            pkt.param.mcs != packets[i].fields.mcs[2:0] ||
            pkt.param.nss_m1 != packets[i].fields.nss_m1 ||
            pkt.param.short_gi != packets[i].fields.short_gi ||
            pkt.param.beamformed != packets[i].fields.beamformed ||
            pkt.param.seed != packets[i].fields.seed ||
            int'(pkt.param.num_sym) != packets[i].num_sym ||
            int'(pkt.param.num_ltf) != packets[i].num_ltf || pkt.param.narrow != cfg.narrow)
          fail($sformatf("parameters of packet %0d wrong", i));
      end
      if (boundary.valid) begin
        if (boundary_wait == 0) fail("unexpected boundary event");
        if (int'(boundary.tag) != boundary_expected_tag ||
            boundary.data != 32'(boundary_expected_index))
          fail("boundary event with wrong tag or index");
        boundary_wait = 0;
      end else if (boundary_wait != 0) begin
        boundary_wait++;
        if (boundary_wait > 3) fail("boundary event missing");
      end
    end
  end

  // The packet on air leaves it at its end once its last data window is in,
  // and only then comes air_left, always with air_done. Every detection puts
  // its packet on air.
  int air_index;
  int count_left;

  always @(posedge clk) begin
    if (!rst_n) begin
      air_index = -1;
      count_left = 0;
    end else if (air_left) begin
      if (!air_done) fail("air_left without air_done");
      if (air_index < 0 || !packets[air_index].leaves)
        fail($sformatf("air_left for packet %0d, which has not reached its end", air_index));
      packets[air_index].left++;
      count_left++;
    end
  end

  // Event counts seen on the register block strobes
  int count_det;
  int count_record;
  int count_cause[9];
  int count_lost;
  int count_long;
  int count_air_done;
  int count_abort;
  int count_ovf;
  int count_drop;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_det = 0;
      count_record = 0;
      for (int c = 0; c < 9; c++) count_cause[c] = 0;
      count_lost = 0;
      count_long = 0;
      count_air_done = 0;
      count_abort = 0;
      count_ovf = 0;
      count_drop = 0;
    end else begin
      count_det += int'(stat.cnt_det);
      count_record += int'(stat.cnt_record);
      count_cause[1] += int'(stat.cnt_acq_timeout);
      count_cause[2] += int'(stat.cnt_hdr_crc);
      count_cause[3] += int'(stat.cnt_unsupported);
      count_cause[4] += int'(stat.cnt_preempt);
      count_cause[5] += int'(stat.cnt_sig_lost);
      count_cause[6] += int'(stat.cnt_pkt_timeout);
      count_cause[7] += int'(stat.cnt_disabled);
      count_cause[8] += int'(stat.cnt_internal);
      count_lost += int'(stat.cnt_lost_det);
      count_long += int'(stat.cnt_long_plateau);
      count_air_done += int'(air_done);
      count_abort += int'(stat.irq_abort);
      count_ovf += int'(stat.cnt_fft_ovf);
      count_drop += int'(stat.cnt_drop);
      if (stat.cnt_lost_det != stat.irq_lost_det) fail("lost detection strobes differ");
    end
  end

  // Stimulus, driven between clock edges
  task automatic idle_inputs();
    restart = 1'b0;
    det_valid = 1'b0;
    det_preempt = 1'b0;
    lost_det = 1'b0;
    long_plateau = 1'b0;
    signal_loss = 1'b0;
    acq_timeout = 1'b0;
    nco_update = 1'b0;
    boundary_valid = 1'b0;
    hdr_result.valid = 1'b0;
    data_window.valid = 1'b0;
    win_overrun.valid = 1'b0;
    fd_overrun.valid = 1'b0;
    figure_valid = 1'b0;
    sinr_valid = 1'b0;
    pay_done.valid = 1'b0;
    drop_inc = 1'b0;
    sat_inc = '0;
    fft_overflow = '0;
  endtask

  task automatic step(int cycles = 1);
    repeat (cycles) begin
      @(negedge clk);
      idle_inputs();
    end
  endtask

  function automatic logic [MAX_CHAINS-1:0][7:0] random_rssi();
    logic [MAX_CHAINS-1:0][7:0] value;
    for (int c = 0; c < MAX_CHAINS; c++) value[c] = 8'($urandom_range(200, 20));
    return value;
  endfunction

  // Detection as the detector reports it, returns the packet index
  task automatic detect(output int index, input bit preempt = 1'b0);
    packet_t p;
    if (!room) fail("detection while not armed");
    p = '{default: 0, cause: CAUSE_NONE};
    p.gain = GAIN_W'($urandom_range(100, 10));
    p.rssi = random_rssi();
    p.det_time = now;
    p.seq = seq_next;
    p.mask = cfg.chain_mask;
    p.cause = CAUSE_NONE;
    det_valid = 1'b1;
    det_preempt = preempt;
    det_gain = p.gain;
    det_rssi = p.rssi;
    #1;
    if (!reserve_valid) fail("detection not taken");
    p.tag = int'(reserve_tag);
    seq_next++;
    packets.push_back(p);
    index = packets.size() - 1;
    air_index = index;
  endtask

  task automatic acquire(int index, int freq);
    nco_update = 1'b1;
    nco_freq = FREQ_W'(freq);
    packets[index].acq_seen = 1'b1;
    packets[index].acq_freq = freq;
  endtask

  task automatic fine(int index);
    int value;
    value = $urandom();
    boundary_valid = 1'b1;
    boundary_index = 32'(value);
    boundary_expected_tag = packets[index].tag;
    boundary_expected_index = value;
    boundary_wait = 1;
    packets[index].boundary_time = now;
  endtask

  function automatic hdr_fields_t random_fields(int nss);
    hdr_fields_t f;
    f = '0;
    f.length = LENGTH_W'($urandom_range(4095, 5));
    f.mcs = MCS_W'($urandom_range(7));
    f.nss_m1 = STREAM_W'(nss - 1);
    f.short_gi = 1'($urandom_range(1));
    f.beamformed = 1'($urandom_range(1));
    f.seed = SEED_W'($urandom_range(127, 1));
    return f;
  endfunction

  task automatic header(int index, bit crc_ok, bit supported, int num_sym, int nss);
    hdr_result_t r;
    r.fields = random_fields(nss);
    r.crc_ok = crc_ok;
    r.supported = supported;
    hdr_result.valid = 1'b1;
    hdr_result.tag = TAG_W'(packets[index].tag);
    hdr_result.data = 32'(r);
    hdr_num_sym = SYM_W'(num_sym);
    hdr_num_ltf = ltf_count(STREAM_W'(nss - 1));
    packets[index].header = 1'b1;
    packets[index].fields = r.fields;
    packets[index].crc_ok = crc_ok;
    packets[index].supported = supported;
    packets[index].num_sym = num_sym;
    packets[index].num_ltf = int'(ltf_count(STREAM_W'(nss - 1)));
  endtask

  task automatic window(int index);
    data_window.valid = 1'b1;
    data_window.tag   = TAG_W'(packets[index].tag);
    data_window.data  = '0;
    packets[index].data_syms++;
  endtask

  task automatic drive_figures(int tag, int cfo, int sco, int slips);
    figure_valid = 1'b1;
    figure_tag   = TAG_W'(tag);
    figure_cfo   = FREQ_W'(cfo);
    figure_sco   = 16'(sco);
    figure_slips = SLIP_W'(slips);
  endtask

  task automatic figures(int index);
    int cfo;
    int sco;
    int slips;
    cfo   = int'($urandom_range(200000)) - 100000;
    sco   = int'($urandom_range(4000)) - 2000;
    slips = int'($urandom_range(20)) - 10;
    drive_figures(packets[index].tag, cfo, sco, slips);
    packets[index].figure_seen = 1'b1;
    packets[index].cfo = cfo;
    packets[index].sco = sco;
    packets[index].slips = slips;
  endtask

  // Reference conversion of the linear mean (1/16 units) to quarter dB
  function automatic int quarter_db(int value);
    real db;
    int  code;
    if (value == 0) return 0;
    db   = 40.0 * $log10(real'(value) / 16.0);
    code = $rtoi($floor(db + 0.5));
    if (code < 0) return 0;
    if (code > 255) return 255;
    return code;
  endfunction

  int sinr_values[$];

  // Takes the next values from sinr_values when there are any
  task automatic sinr(int index);
    sinr_valid = 1'b1;
    sinr_tag   = TAG_W'(packets[index].tag);
    for (int s = 0; s < NUM_STREAMS; s++) begin
      int value;
      if (sinr_values.size() != 0) value = sinr_values.pop_front();
      else value = $urandom_range(65535);
      sinr_mean[s] = SINR_W'(value);
      packets[index].sinr[s] = quarter_db(value);
    end
  endtask

  // Mean SINR of a header symbol, the legacy rows in stream 0 only, which is
  // not a stream SINR of the packet
  task automatic header_sinr(int index);
    sinr_valid = 1'b1;
    sinr_tag = TAG_W'(packets[index].tag);
    sinr_mean = '0;
    sinr_mean[0] = SINR_W'($urandom_range(65535, 16));
  endtask

  task automatic done(int index, bit crc_ok);
    pay_done.valid = 1'b1;
    pay_done.tag = TAG_W'(packets[index].tag);
    pay_done.data = {18'd0, crc_ok, BYTES_W'(packets[index].fields.length)};
    packets[index].bytes = int'(packets[index].fields.length);
    packets[index].pay_ok = crc_ok;
  endtask

  task automatic expect_close(int index, cause_e cause);
    packets[index].cause  = cause;
    packets[index].closed = 1'b1;
  endtask

  // A packet that gets through its header and all its data windows
  task automatic air(int index, int num_sym, int nss);
    step(5);
    acquire(index, int'($urandom_range(400000)) - 200000);
    step(20);
    fine(index);
    step(30);
    header(index, 1'b1, 1'b1, num_sym, nss);
    step(4);
    for (int n = 0; n < num_sym; n++) begin
      if (n == num_sym - 1) packets[index].leaves = 1'b1;
      window(index);
      step(3);
    end
    step(2);
    if (packets[index].left != 1)
      fail($sformatf("packet %0d: %0d air_left strobes after its last data window", index,
                     packets[index].left));
  endtask

  task automatic finish(int index, bit crc_ok = 1'b1);
    figures(index);
    step(2);
    sinr(index);
    step(10);
    done(index, crc_ok);
    expect_close(index, CAUSE_NONE);
    step(1);
  endtask

  // Expected record from the scenario
  function automatic record_t expected(packet_t p);
    record_t r;
    bit good;
    r = '0;
    good = p.header && p.crc_ok && p.supported && !p.header_late;
    r.w0.mark = RECORD_MARK;
    r.w0.seq = 16'(p.seq);
    r.w0.cause = p.cause;
    r.w0.hdr_crc_ok = p.header && p.crc_ok;
    r.w0.pay_crc_checked = p.cause == CAUSE_NONE;
    r.w0.pay_crc_ok = p.cause == CAUSE_NONE && p.pay_ok;
    r.det_time = p.det_time;
    r.header = p.header ? 32'(p.fields) : 32'd0;
    r.w3.bytes = p.cause == CAUSE_NONE ? BYTES_W'(p.bytes) : '0;
    r.w3.data_syms = 16'(p.data_syms);
    for (int c = 0; c < MAX_CHAINS; c++) begin
      r.rssi[c] = (c < NUM_CHAINS && p.mask[c]) ? p.rssi[c] : RSSI_ABSENT;
    end
    for (int s = 0; s < MAX_STREAMS; s++) begin
      r.sinr[s] = (good && s < NUM_STREAMS && s <= int'(p.fields.nss_m1)) ? 8'(p.sinr[s]) : 8'd0;
    end
    r.cfo = 32'((p.acq_seen ? p.acq_freq : 0) + (p.figure_seen ? p.cfo : 0));
    r.w7.sco = 16'(p.sco);
    r.w7.slips = SLIP_W'(p.slips);
    r.w7.gain = p.gain;
    return r;
  endfunction

  // Names of the record fields that differ, reserved bits included
  function automatic string field_report(record_t got, record_t want);
    string report;
    report = "";
    if (got.w0.mark !== want.w0.mark) report = {report, " MARK"};
    if (got.w0.reserved !== want.w0.reserved) report = {report, " word0-reserved"};
    if (got.w0.truncated !== want.w0.truncated) report = {report, " TRUNCATED"};
    if (got.w0.pay_crc_checked !== want.w0.pay_crc_checked) report = {report, " PAY_CRC_CHECKED"};
    if (got.w0.pay_crc_ok !== want.w0.pay_crc_ok) report = {report, " PAY_CRC_OK"};
    if (got.w0.hdr_crc_ok !== want.w0.hdr_crc_ok) report = {report, " HDR_CRC_OK"};
    if (got.w0.cause !== want.w0.cause) report = {report, " CAUSE"};
    if (got.w0.seq !== want.w0.seq) report = {report, " SEQ"};
    if (got.det_time !== want.det_time) report = {report, " DET_TIME"};
    if (got.header !== want.header) report = {report, " word2"};
    if (got.w3.bytes !== want.w3.bytes) report = {report, " BYTES"};
    if (got.w3.reserved !== want.w3.reserved) report = {report, " word3-reserved"};
    if (got.w3.data_syms !== want.w3.data_syms) report = {report, " DATA_SYMS"};
    for (int c = 0; c < MAX_CHAINS; c++) begin
      if (got.rssi[c] !== want.rssi[c]) report = {report, $sformatf(" RSSI%0d", c)};
    end
    for (int s = 0; s < MAX_STREAMS; s++) begin
      if (got.sinr[s] !== want.sinr[s]) report = {report, $sformatf(" SINR%0d", s)};
    end
    if (got.cfo !== want.cfo) report = {report, " CFO"};
    if (got.w7.sco !== want.w7.sco) report = {report, " SCO"};
    if (got.w7.slips !== want.w7.slips) report = {report, " SLIPS"};
    if (got.w7.gain !== want.w7.gain) report = {report, " GAIN"};
    if (got.w7.reserved !== want.w7.reserved) report = {report, " word7-reserved"};
    return report;
  endfunction

  task automatic wait_records(int count, int limit = 2000);
    int waited;
    waited = 0;
    while (got.size() < count) begin
      step(1);
      waited++;
      if (waited > limit)
        fail($sformatf("%0d records after %0d cycles, expected %0d", got.size(), limit, count));
    end
  endtask

  function automatic int live_packets();
    int n;
    n = 0;
    foreach (packets[i]) n += int'(!packets[i].dropped);
    return n;
  endfunction

  // Compare every written record with the scenario, in detection order
  int checked;

  task automatic check_records(string name);
    int k;
    wait_records(live_packets());
    step(20);
    if (got.size() != live_packets())
      fail($sformatf("%s: %0d records, expected %0d", name, got.size(), live_packets()));
    k = 0;
    checked = 0;
    foreach (packets[i]) begin
      record_t want;
      if (packets[i].dropped) continue;
      if (!packets[i].closed)
        fail($sformatf("%s: packet %0d never closed in the scenario", name, i));
      want = expected(packets[i]);
      if (got[k] !== want) begin
        for (int w = 0; w < RECORD_WORDS; w++) begin
          $display("%s: record %0d word %0d got %08x expected %08x", name, k, w, got[k][32*w+:32],
                   want[32*w+:32]);
        end
        fail($sformatf("%s: record %0d differs in%s", name, k, field_report(got[k], want)));
      end
      if (packets[i].left != int'(packets[i].leaves))
        fail($sformatf("%s: packet %0d saw %0d air_left strobes", name, i, packets[i].left));
      if (packets[i].flushes != (packets[i].cause == CAUSE_NONE ? 0 : 1))
        fail($sformatf("%s: packet %0d saw %0d flushes", name, i, packets[i].flushes));
      if (packets[i].params != ((packets[i].header && packets[i].crc_ok && packets[i].supported &&
                                 !packets[i].header_late) ? 1 : 0))
        fail($sformatf("%s: packet %0d saw %0d parameter broadcasts", name, i, packets[i].params));
      k++;
      checked++;
    end
  endtask

  // Counter strobes against the scenario
  task automatic check_counts(string name, int lost, int long_count);
    int causes[9];
    for (int c = 0; c < 9; c++) causes[c] = 0;
    foreach (packets[i]) begin
      if (!packets[i].dropped) causes[int'(packets[i].cause)]++;
    end
    if (count_det != live_packets()) fail($sformatf("%s: %0d detections counted", name, count_det));
    if (count_record != live_packets())
      fail($sformatf("%s: %0d records counted", name, count_record));
    for (int c = 1; c < 9; c++) begin
      if (count_cause[c] != causes[c])
        fail($sformatf(
             "%s: cause %0d counted %0d times, expected %0d", name, c, count_cause[c], causes[c]));
    end
    if (count_abort != live_packets() - causes[0] - causes[2])
      fail($sformatf("%s: abort interrupts %0d", name, count_abort));
    if (count_lost != lost) fail($sformatf("%s: %0d lost detections counted", name, count_lost));
    if (count_long != long_count)
      fail($sformatf("%s: %0d long plateaus counted", name, count_long));
  endtask

  // The detector reports a lost detection instead when not armed
  int lost_sent;
  int long_sent;

  task automatic lose();
    if (room) fail("armed where the scenario expects no room");
    lost_det = 1'b1;
    lost_sent++;
  endtask

  task automatic wait_room(int limit);
    int waited;
    waited = 0;
    while (!room) begin
      step(1);
      waited++;
      if (waited > limit) fail($sformatf("not re-armed within %0d cycles", limit));
    end
  endtask

  task automatic wait_air_done(int limit);
    int start;
    start = count_air_done;
    for (int n = 0; n < limit; n++) begin
      step(1);
      if (count_air_done != start) return;
    end
    fail("air_done missing");
  endtask

  // Scenarios
  task automatic scenario_normal();
    int a;
    detect(a);
    air(a, 5, NUM_STREAMS);
    if (stat.on_air) fail("normal: still on air after the last data window");
    finish(a);
    detect(a);
    air(a, 3, 1);
    finish(a, 1'b0);
    // figures that arrive after the close change nothing
    step(3);
    drive_figures(packets[a].tag, 55555, 555, 5);
    step(1);
    check_records("normal");
  endtask

  task automatic scenario_header_fail();
    int a;
    int b;
    detect(a);
    step(5);
    acquire(a, 1234);
    step(10);
    fine(a);
    step(40);
    header(a, 1'b0, 1'b1, 7, 2);
    expect_close(a, CAUSE_HDR_CRC);
    step(1);
    wait_air_done(4);
    wait_room(120);
    detect(b);
    step(5);
    fine(b);
    step(40);
    header(b, 1'b1, 1'b0, 7, 2);
    expect_close(b, CAUSE_UNSUPPORTED);
    step(1);
    wait_air_done(4);
    wait_room(120);
    check_records("header");
  endtask

  task automatic scenario_acq_timeout();
    int a;
    int b;
    int c;
    // a fall was latched, so the detector takes the plateau in progress right away
    detect(a);
    step(5);
    acquire(a, -5000);
    step(30);
    acq_timeout = 1'b1;
    expect_close(a, CAUSE_ACQ_TIMEOUT);
    step(3);
    if (!room) fail("acq: not armed after the timeout");
    detect(b);
    step(40);
    // the second detection lands in the timeout cycle itself
    acq_timeout = 1'b1;
    expect_close(b, CAUSE_ACQ_TIMEOUT);
    detect(c);
    step(10);
    // signal loss before the fine boundary leaves the packet to its timeout
    signal_loss = 1'b1;
    step(10);
    long_plateau = 1'b1;
    long_sent++;
    step(20);
    acq_timeout = 1'b1;
    expect_close(c, CAUSE_ACQ_TIMEOUT);
    step(1);
    check_records("acq");
  endtask

  task automatic scenario_drain_order();
    int a;
    int b;
    int c;
    int ahead;
    ahead = got.size();
    detect(a);
    air(a, 4, NUM_STREAMS);
    // false trigger while the first packet drains
    detect(b);
    step(30);
    acq_timeout = 1'b1;
    expect_close(b, CAUSE_ACQ_TIMEOUT);
    step(5);
    // weak packet with a coarse estimate only
    detect(c);
    step(8);
    acquire(c, 777);
    step(30);
    acq_timeout = 1'b1;
    expect_close(c, CAUSE_ACQ_TIMEOUT);
    step(20);
    if (got.size() != ahead) fail("drain: a record overtook the packet ahead");
    finish(a);
    check_records("drain");
  endtask

  task automatic scenario_preempt();
    int a;
    int b;
    detect(a);
    step(5);
    acquire(a, 3000);
    step(20);
    fine(a);
    step(30);
    header(a, 1'b1, 1'b1, 9, NUM_STREAMS);
    step(4);
    window(a);
    step(3);
    window(a);
    step(3);
    figures(a);
    step(3);
    detect(b, 1'b1);
    expect_close(a, CAUSE_PREEMPTED);
    air(b, 2, 1);
    finish(b);
    check_records("preempt");
  endtask

  // Preempted after a good header and before any data symbol. The header
  // symbols' SINR reports came before the header result and must not show.
  task automatic scenario_preempt_training();
    int a;
    int b;
    detect(a);
    step(5);
    acquire(a, -1500);
    step(20);
    fine(a);
    step(20);
    figures(a);
    step(2);
    header_sinr(a);
    step(6);
    header_sinr(a);
    step(20);
    header(a, 1'b1, 1'b1, 7, NUM_STREAMS);
    step(30);
    detect(b, 1'b1);
    expect_close(a, CAUSE_PREEMPTED);
    air(b, 2, 1);
    finish(b);
    check_records("preempt training");
  endtask

  task automatic scenario_signal_loss();
    int a;
    detect(a);
    step(5);
    fine(a);
    step(30);
    header(a, 1'b1, 1'b1, 6, 1);
    step(4);
    window(a);
    step(5);
    signal_loss = 1'b1;
    expect_close(a, CAUSE_SIGNAL_LOST);
    step(1);
    wait_air_done(4);
    wait_room(120);
    check_records("loss");
  endtask

  // The limit from the boundary is (288 + 80 m) x 3 + 1200 cycles before the header and
  // (288 + 80 N_LTF + N_SYM x symbol + 80 m) x 3 + 1200 after it, with margin m
  task automatic scenario_watchdog();
    int a;
    int limit;
    int took;
    cfg.watchdog_margin = 8'd1;
    detect(a);
    step(5);
    fine(a);
    step(1);
    limit = (288 + 80) * 3 + 1200;
    expect_close(a, CAUSE_PKT_TIMEOUT);
    wait_records(got.size() + 1, limit + 100);
    took = int'(record_time[packets[a].seq]) - int'(packets[a].boundary_time);
    if (took < limit || took > limit + 8)
      fail($sformatf("watchdog before header: closed after %0d cycles, limit %0d", took, limit));
    detect(a);
    step(5);
    fine(a);
    step(30);
    header(a, 1'b1, 1'b1, 3, 2);
    step(4);
    window(a);
    step(1);
    limit = (288 + 80 * 2 + 3 * (packets[a].fields.short_gi ? 72 : 80) + 80) * 3 + 1200;
    expect_close(a, CAUSE_PKT_TIMEOUT);
    wait_records(got.size() + 1, limit + 100);
    took = int'(record_time[packets[a].seq]) - int'(packets[a].boundary_time);
    if (took < limit || took > limit + 8)
      fail($sformatf("watchdog after header: closed after %0d cycles, limit %0d", took, limit));
    // narrow mode doubles the sample period
    cfg.narrow = 1'b1;
    cfg.watchdog_margin = 8'd0;
    detect(a);
    step(5);
    fine(a);
    step(1);
    limit = 288 * 6 + 1200;
    expect_close(a, CAUSE_PKT_TIMEOUT);
    wait_records(got.size() + 1, limit + 100);
    took = int'(record_time[packets[a].seq]) - int'(packets[a].boundary_time);
    if (took < limit || took > limit + 8)
      fail($sformatf("watchdog in narrow mode: closed after %0d cycles, limit %0d", took, limit));
    cfg.narrow = 1'b0;
    cfg.watchdog_margin = 8'd4;
    check_records("watchdog");
  endtask

  task automatic scenario_disable();
    int a;
    int b;
    detect(a);
    step(5);
    fine(a);
    step(30);
    header(a, 1'b1, 1'b1, 4, 1);
    step(4);
    window(a);
    step(3);
    // a chain mask change closes the packet on air, the search goes on
    cfg.chain_mask = cfg.chain_mask ^ MAX_CHAINS'(2);
    restart = 1'b1;
    expect_close(a, CAUSE_DISABLED);
    step(1);
    wait_air_done(4);
    wait_room(120);
    detect(b);
    step(10);
    // enable cleared, detection stays disarmed
    cfg.enable = 1'b0;
    restart = 1'b1;
    expect_close(b, CAUSE_DISABLED);
    step(1);
    if (stat.armed) fail("disable: armed while disabled");
    step(20);
    cfg.enable = 1'b1;
    cfg.chain_mask = cfg.chain_mask ^ MAX_CHAINS'(2);
    step(2);
    check_records("disable");
  endtask

  // Early closes that leave part of the record filled
  task automatic scenario_early();
    int a;
    int b;
    int c;
    // preempted during acquisition, with the coarse estimate only
    detect(a);
    step(5);
    acquire(a, -2345);
    step(10);
    detect(b, 1'b1);
    expect_close(a, CAUSE_PREEMPTED);
    air(b, 2, 1);
    finish(b);
    // signal lost after the boundary, header symbols tracked but no header yet
    detect(c);
    step(5);
    acquire(c, 4000);
    step(20);
    fine(c);
    step(20);
    figures(c);
    step(5);
    signal_loss = 1'b1;
    expect_close(c, CAUSE_SIGNAL_LOST);
    step(1);
    wait_air_done(4);
    wait_room(120);
    // a window overrun in the cycle of a good header keeps the header but
    // sends no parameters, and the SINR that follows is ignored
    detect(a);
    step(5);
    fine(a);
    step(30);
    header(a, 1'b1, 1'b1, 4, NUM_STREAMS);
    win_overrun.valid = 1'b1;
    win_overrun.tag = TAG_W'(packets[a].tag);
    win_overrun.data = 32'd3;
    packets[a].header_late = 1'b1;
    expect_close(a, CAUSE_INTERNAL);
    step(3);
    sinr(a);
    step(1);
    wait_room(120);
    check_records("early");
  endtask

  task automatic scenario_internal();
    int a;
    int b;
    detect(a);
    air(a, 3, 1);
    detect(b);
    step(5);
    fine(b);
    step(30);
    header(b, 1'b1, 1'b1, 5, 1);
    step(4);
    window(b);
    step(2);
    // the draining packet finds no FD slot, then the window unit stops the one on air
    fd_overrun.valid = 1'b1;
    fd_overrun.tag   = TAG_W'(packets[a].tag);
    fd_overrun.data  = '0;
    expect_close(a, CAUSE_INTERNAL);
    step(5);
    win_overrun.valid = 1'b1;
    win_overrun.tag   = TAG_W'(packets[b].tag);
    win_overrun.data  = 32'd2;
    expect_close(b, CAUSE_INTERNAL);
    step(1);
    wait_air_done(4);
    check_records("internal");
  endtask

  // Two causes in one cycle, the lower one is recorded
  task automatic scenario_same_cycle();
    int a;
    detect(a);
    step(5);
    fine(a);
    step(30);
    header(a, 1'b1, 1'b1, 4, 1);
    step(4);
    window(a);
    step(2);
    win_overrun.valid = 1'b1;
    win_overrun.tag = TAG_W'(packets[a].tag);
    win_overrun.data = 32'd1;
    signal_loss = 1'b1;
    expect_close(a, CAUSE_SIGNAL_LOST);
    step(1);
    check_records("same cycle");
  endtask

  // The units of a packet report until its flush, two cycles after the close.
  // A good header, a figure and a data window in those cycles must stay out of
  // the record, and the header must send no parameters, which would reach the
  // units in the cycle of the flush.
  task automatic scenario_after_close();
    int a;
    hdr_result_t r;
    detect(a);
    step(5);
    fine(a);
    step(30);
    figures(a);
    step(3);
    signal_loss = 1'b1;
    expect_close(a, CAUSE_SIGNAL_LOST);
    step(1);

    r = '0;
    r.fields = random_fields(1);
    r.crc_ok = 1'b1;
    r.supported = 1'b1;
    hdr_result.valid = 1'b1;
    hdr_result.tag = TAG_W'(packets[a].tag);
    hdr_result.data = 32'(r);
    hdr_num_sym = SYM_W'(4);
    hdr_num_ltf = ltf_count('0);
    drive_figures(packets[a].tag, 5000, 300, 2);
    step(1);

    data_window.valid = 1'b1;
    data_window.tag   = TAG_W'(packets[a].tag);
    step(1);
    wait_room(120);
    check_records("after close");
  endtask

  task automatic scenario_table_full();
    int id[MAX_PACKETS];
    for (int n = 0; n < MAX_PACKETS; n++) begin
      detect(id[n]);
      air(id[n], 2, 1);
    end
    step(2);
    if (room) fail("full: armed with four packets in flight");
    if (int'(stat.in_flight) != MAX_PACKETS) fail("full: in-flight count");
    if (stat.armed) fail("full: STATUS.ARMED set");
    lose();
    step(10);
    finish(id[0]);
    wait_room(20);
    for (int n = 1; n < MAX_PACKETS; n++) finish(id[n]);
    check_records("full");
  endtask

  task automatic scenario_no_space();
    int a;
    space_force = 1'b0;
    #1;
    lose();
    step(5);
    if (stat.armed) fail("space: armed without record space");
    space_force = 1'b1;
    #1;
    if (!room) fail("space: not armed with record space back");
    detect(a);
    air(a, 1, 1);
    finish(a);
    check_records("space");
  endtask

  // Values on both sides of every code step, and the ends of the range
  task automatic scenario_sinr_edges();
    int a;
    sinr_values = {0, 15, 16, 17, 65535};
    for (int k = 1; k < 150; k++) begin
      real x;
      x = 16.0 * (10.0 ** ((real'(k) - 0.5) / 40.0));
      if (x < 65535.0) begin
        sinr_values.push_back($rtoi($floor(x)));
        sinr_values.push_back($rtoi($floor(x)) + 1);
      end
    end
    while (sinr_values.size() != 0) begin
      detect(a);
      air(a, 1, NUM_STREAMS);
      finish(a);
    end
    check_records("sinr");
  endtask

  task automatic scenario_passed_on();
    fft_overflow = '1;
    drop_inc = 1'b1;
    step(5);
    if (count_ovf != NUM_PIPES) fail($sformatf("overflow strobes %0d", count_ovf));
    if (count_drop != 1) fail("drop strobe");
  endtask

  task automatic scenario_reset();
    int a;
    int b;
    detect(a);
    air(a, 3, 1);
    detect(b);
    step(5);
    fine(b);
    step(7);
    // reset ends both packets without a record
    rst_n = 1'b0;
    step(2);
    rst_n   = 1'b1;
    packets = {};
    got.delete();
    seq_next = 0;
    #1;
    if (!room) fail("reset: not armed in the first cycle");
    detect(a);
    if (packets[a].det_time != 0) fail("reset: time base");
    air(a, 2, 1);
    finish(a);
    check_records("reset");
  endtask

  initial begin
    idle_inputs();
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.chain_mask = MAX_CHAINS'((1 << NUM_CHAINS) - 1);
    cfg.acq_window = 8'h18;
    cfg.watchdog_margin = 8'd4;
    cfg.preempt_margin = 8'd6;
    det_gain = '0;
    det_rssi = '0;
    nco_freq = '0;
    boundary_index = '0;
    hdr_num_sym = '0;
    hdr_num_ltf = '0;
    hdr_result.tag = '0;
    hdr_result.data = '0;
    data_window.tag = '0;
    data_window.data = '0;
    win_overrun.tag = '0;
    win_overrun.data = '0;
    fd_overrun.tag = '0;
    fd_overrun.data = '0;
    pay_done.tag = '0;
    pay_done.data = '0;
    figure_tag = '0;
    figure_cfo = '0;
    figure_sco = '0;
    figure_slips = '0;
    sinr_tag = '0;
    sinr_mean = '0;
    gain = GAIN_W'(64);
    out_words = '0;
    space_force = 1'b1;
    boundary_wait = 0;
    seq_next = 0;
    lost_sent = 0;
    long_sent = 0;
    checked = 0;
    void'($urandom(17));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    step(2);

    // Scenarios run back to back, so each starts with the table as the last one left it
    scenario_normal();
    scenario_header_fail();
    scenario_acq_timeout();
    scenario_drain_order();
    scenario_preempt();
    scenario_preempt_training();
    scenario_signal_loss();
    scenario_watchdog();
    scenario_disable();
    scenario_internal();
    scenario_early();
    scenario_same_cycle();
    scenario_after_close();
    scenario_table_full();
    scenario_no_space();
    scenario_sinr_edges();
    check_counts("counts", lost_sent, long_sent);
    $display("%0d records checked before reset, %0d packets left the air at their end", checked,
             count_left);
    scenario_passed_on();
    scenario_reset();
    check_counts("after reset", 0, 0);

    $display("%0d records checked after reset", checked);
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  int cycles = 0;
  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) fail("watchdog");
  end

endmodule
