// Register block testbench, checked cycle by cycle against a model built from the register table
module tb_regs #(
    parameter int NUM_CHAINS  = 4,
    parameter int NUM_STREAMS = 4
);
  import dvr_pkg::*;
  import dvr_tb_pkg::*;

  localparam int WORDS = 1024;
  localparam int NUM_COUNTERS = 20;
  localparam int IRQ_W = 8;
  localparam longint COUNT_MAX = 64'hFFFF_FFFF;
  localparam longint WATCHDOG_CYCLES = 2_000_000;

  // Interface signal order of the counter increments and interrupt events
  localparam string COUNTER_NAMES[NUM_COUNTERS] = '{
      "CNT_DET",
      "CNT_RECORD",
      "CNT_ACQ_TIMEOUT",
      "CNT_HDR_CRC",
      "CNT_UNSUPPORTED",
      "CNT_PREEMPT",
      "CNT_SIG_LOST",
      "CNT_PKT_TIMEOUT",
      "CNT_DISABLED",
      "CNT_INTERNAL",
      "CNT_PAY_CRC",
      "CNT_TRUNC",
      "CNT_LOST_DET",
      "CNT_LONG_PLATEAU",
      "CNT_FFT_OVF",
      "CNT_DROP",
      "CNT_SAT0",
      "CNT_SAT1",
      "CNT_SAT2",
      "CNT_SAT3"
  };
  localparam string IRQ_NAMES[IRQ_W] = '{
      "RECORD",
      "HDR_CRC",
      "PAY_CRC",
      "ABORT",
      "TRUNCATED",
      "LOST_DET",
      "DROPPED",
      "FFT_OVERFLOW"
  };
  localparam int FIRST_SAT = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // APB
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

  // Receiver side
  dvr_stat_if stat ();
  cfg_t cfg;
  cfg_t snapshot;
  logic restart;
  logic irq;

  logic [NUM_COUNTERS-1:0] count_drive = '0;
  logic [IRQ_W-1:0] irq_drive = '0;
  logic detect_drive = 1'b0;
  logic armed_drive = 1'b0;
  logic on_air_drive = 1'b0;
  logic [2:0] in_flight_drive = '0;
  logic [GAIN_W-1:0] gain_drive = '0;
  logic [11:0] out_words_drive = '0;

  assign stat.cnt_det = count_drive[0];
  assign stat.cnt_record = count_drive[1];
  assign stat.cnt_acq_timeout = count_drive[2];
  assign stat.cnt_hdr_crc = count_drive[3];
  assign stat.cnt_unsupported = count_drive[4];
  assign stat.cnt_preempt = count_drive[5];
  assign stat.cnt_sig_lost = count_drive[6];
  assign stat.cnt_pkt_timeout = count_drive[7];
  assign stat.cnt_disabled = count_drive[8];
  assign stat.cnt_internal = count_drive[9];
  assign stat.cnt_pay_crc = count_drive[10];
  assign stat.cnt_trunc = count_drive[11];
  assign stat.cnt_lost_det = count_drive[12];
  assign stat.cnt_long_plateau = count_drive[13];
  assign stat.cnt_fft_ovf = count_drive[14];
  assign stat.cnt_drop = count_drive[15];
  assign stat.cnt_sat = count_drive[FIRST_SAT+:MAX_CHAINS];
  assign stat.irq_record = irq_drive[0];
  assign stat.irq_hdr_crc = irq_drive[1];
  assign stat.irq_pay_crc = irq_drive[2];
  assign stat.irq_abort = irq_drive[3];
  assign stat.irq_truncated = irq_drive[4];
  assign stat.irq_lost_det = irq_drive[5];
  assign stat.irq_dropped = irq_drive[6];
  assign stat.irq_fft_overflow = irq_drive[7];
  assign stat.armed = armed_drive;
  assign stat.on_air = on_air_drive;
  assign stat.in_flight = in_flight_drive;
  assign stat.gain = gain_drive;
  assign stat.out_words = out_words_drive;
  assign stat.detect = detect_drive;

  dvr_regs #(
      .NUM_CHAINS (NUM_CHAINS),
      .NUM_STREAMS(NUM_STREAMS)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .psel    (psel),
      .penable (penable),
      .pwrite  (pwrite),
      .paddr   (paddr),
      .pwdata  (pwdata),
      .pstrb   (pstrb),
      .pprot   (pprot),
      .prdata  (prdata),
      .pready  (pready),
      .pslverr (pslverr),
      .stat    (stat),
      .cfg     (cfg),
      .snapshot(snapshot),
      .restart (restart),
      .irq     (irq)
  );

  dvr_watchdog #(.DEFAULT_CYCLES(WATCHDOG_CYCLES)) watchdog (.clk(clk));

  // Register table from gen.py
  typedef struct {
    string       name;
    bit          present;
    logic [31:0] reset;
    logic [31:0] ro;
    logic [31:0] rw;
    logic [31:0] w1c;
    logic [31:0] w1p;
  } reg_t;

  typedef struct {
    int    word;
    string name;
    int    lsb;
    int    width;
    string access;
    logic [31:0] reset;
    string cfg_name;
  } field_t;

  reg_t map[WORDS];
  field_t fields[$];
  int cfg_fields[$];
  int counter_word[NUM_COUNTERS];
  int irq_bit[IRQ_W];
  int ctrl_word;
  int status_word;
  int irq_status_word;
  int irq_enable_word;
  int cnt_ctrl_word;

  function automatic int word_of(string name);
    for (int word = 0; word < WORDS; word++)
    if (map[word].present && map[word].name == name) return word;
    test_fail({"register ", name, " is not in the table"});
    return -1;
  endfunction

  function automatic int field_of(string register, string name);
    foreach (fields[i]) if (fields[i].word == word_of(register) && fields[i].name == name) return i;
    test_fail({"field ", register, ".", name, " is not in the table"});
    return -1;
  endfunction

  function automatic logic [31:0] get_field(logic [31:0] value, int index);
    return (value >> fields[index].lsb) & ((64'd1 << fields[index].width) - 1);
  endfunction

  function automatic logic [31:0] put_field(logic [31:0] value, int index,
                                            logic [31:0] field_value);
    logic [31:0] mask = 32'(((64'd1 << fields[index].width) - 1) << fields[index].lsb);
    return (value & ~mask) | ((field_value << fields[index].lsb) & mask);
  endfunction

  task automatic load_table();
    string dir = outdir();
    int fd;
    string name;
    string register;
    int offset;
    reg_t entry;
    field_t fld;
    fd = $fopen({dir, "/regs.txt"}, "r");
    if (fd == 0) test_fail({"cannot open ", dir, "/regs.txt"});
    while ($fscanf(
        fd,
        "%s %h %h %h %h %h %h",
        name,
        offset,
        entry.reset,
        entry.ro,
        entry.rw,
        entry.w1c,
        entry.w1p
    ) == 7) begin
      entry.name = name;
      entry.present = 1;
      map[offset/4] = entry;
    end
    $fclose(fd);
    fd = $fopen({dir, "/fields.txt"}, "r");
    if (fd == 0) test_fail({"cannot open ", dir, "/fields.txt"});
    while ($fscanf(
        fd,
        "%s %s %d %d %s %h %s",
        register,
        fld.name,
        fld.lsb,
        fld.width,
        fld.access,
        fld.reset,
        fld.cfg_name
    ) == 7) begin
      fld.word = word_of(register);
      fields.push_back(fld);
      if (fld.cfg_name != "-") cfg_fields.push_back(fields.size() - 1);
    end
    $fclose(fd);

    foreach (COUNTER_NAMES[k]) counter_word[k] = word_of(COUNTER_NAMES[k]);
    foreach (IRQ_NAMES[k]) irq_bit[k] = fields[field_of("IRQ_STATUS", IRQ_NAMES[k])].lsb;
    ctrl_word = word_of("CTRL");
    status_word = word_of("STATUS");
    irq_status_word = word_of("IRQ_STATUS");
    irq_enable_word = word_of("IRQ_ENABLE");
    cnt_ctrl_word = word_of("CNT_CTRL");
    if (fields[field_of(
            "ID", "CHAINS"
        )].reset != NUM_CHAINS || fields[field_of(
            "ID", "STREAMS"
        )].reset != NUM_STREAMS)
      test_fail("register table was generated for another build");
    $display("table: %0d fields, %0d configuration fields", fields.size(), cfg_fields.size());
  endtask

  // Model state, advanced at every clock edge
  logic [31:0] model_value[WORDS];
  logic [31:0] model_count[NUM_COUNTERS];
  cfg_t model_snapshot;
  logic model_irq;
  logic model_restart;
  bit model_valid = 0;
  bit model_on = 1;
  longint cycle = 0;
  longint checked_reads = 0;
  longint checked_errors = 0;

  function automatic cfg_t model_cfg();
    cfg_t value = '0;
    foreach (cfg_fields[i]) begin
      int index = cfg_fields[i];
      logic [31:0] v = get_field(model_value[fields[index].word], index);
      case (fields[index].cfg_name)
        "enable": value.enable = v[0];
        "narrow": value.narrow = v[0];
        "chain_mask": value.chain_mask = v[MAX_CHAINS-1:0];
        "det_threshold": value.det_threshold = v[7:0];
        "det_plateau": value.det_plateau = v[7:0];
        "agc_target": value.agc_target = v[7:0];
        "agc_search_gain": value.agc_search_gain = v[GAIN_W-1:0];
        "sat_step": value.sat_step = v[7:0];
        "acq_window": value.acq_window = v[7:0];
        "fine_fraction": value.fine_fraction = v[3:0];
        "preempt_margin": value.preempt_margin = v[7:0];
        "loss_threshold": value.loss_threshold = v[7:0];
        "loss_time": value.loss_time = v[7:0];
        "watchdog_margin": value.watchdog_margin = v[7:0];
        "smooth_snr": value.smooth_snr = v[7:0];
        default: test_fail({"no cfg_t member for ", fields[index].cfg_name});
      endcase
    end
    return value;
  endfunction

  function automatic logic [31:0] status_value();
    logic [31:0] value = '0;
    value = put_field(value, field_of("STATUS", "ARMED"), 32'(armed_drive));
    value = put_field(value, field_of("STATUS", "ON_AIR"), 32'(on_air_drive));
    value = put_field(value, field_of("STATUS", "IN_FLIGHT"), 32'(in_flight_drive));
    value = put_field(value, field_of("STATUS", "GAIN"), 32'(gain_drive));
    value = put_field(value, field_of("STATUS", "OUT_WORDS"), 32'(out_words_drive));
    return value;
  endfunction

  function automatic logic [31:0] model_read(int word);
    foreach (counter_word[k]) if (counter_word[k] == word) return model_count[k];
    if (word == status_word) return status_value();
    return model_value[word];
  endfunction

  function automatic bit writable(int word);
    return map[word].present && (map[word].rw | map[word].w1c | map[word].w1p) != 0;
  endfunction

  function automatic bit counts(int k);
    return k < FIRST_SAT || k - FIRST_SAT < NUM_CHAINS;
  endfunction

  task automatic model_reset();
    for (int word = 0; word < WORDS; word++)
      model_value[word] = map[word].present ? map[word].reset : '0;
    foreach (model_count[k]) model_count[k] = '0;
    model_snapshot = model_cfg();
    model_irq = 1'b0;
    model_restart = 1'b0;
  endtask

  // Check the outputs of this cycle, then advance the model
  task automatic model_step();
    bit access;
    bit error;
    int word;
    logic [31:0] expected;
    cycle++;
    access = psel && penable;
    word   = int'(paddr[11:2]);
    error  = access && (!map[word].present || (pwrite && !writable(word)));

    if (pready !== rst_n) test_fail($sformatf("pready %b with rst_n %b", pready, rst_n));
    if (!rst_n) begin
      if (pslverr !== 1'b0 || prdata !== '0) test_fail("pslverr or prdata not 0 in reset");
    end else if (model_valid) begin
      if (pslverr !== error)
        test_fail(
            $sformatf(
            "pslverr %b at %s of %h, expected %b", pslverr, pwrite ? "write" : "read", paddr, error
            ));
      expected = access && !pwrite && !error ? model_read(word) : '0;
      if (prdata !== expected)
        test_fail($sformatf(
                  "prdata %h at cycle %0d (%s %h), expected %h",
                  prdata,
                  cycle,
                  access ? "read" : "idle",
                  paddr,
                  expected
                  ));
      if (access && !pwrite && !error) checked_reads++;
      if (error) checked_errors++;
    end

    if (model_valid) begin
      if (irq !== model_irq) test_fail($sformatf("irq %b, expected %b", irq, model_irq));
      if (restart !== model_restart)
        test_fail($sformatf("restart %b, expected %b", restart, model_restart));
      if (cfg !== model_cfg()) test_fail($sformatf("cfg %h, expected %h", cfg, model_cfg()));
      if (snapshot !== model_snapshot)
        test_fail($sformatf("snapshot %h, expected %h", snapshot, model_snapshot));
    end

    if (!rst_n) begin
      model_reset();
      model_valid = 1;
    end else if (model_valid) begin
      cfg_t live;
      logic [31:0] byte_mask;
      logic [31:0] old;
      logic [31:0] value;
      bit clear;
      live  = model_cfg();
      clear = 0;
      for (int lane = 0; lane < 4; lane++) byte_mask[8*lane+:8] = {8{pstrb[lane]}};
      model_restart = 1'b0;

      if (access && pwrite && !error) begin
        old   = model_value[word];
        value = (old & ~(map[word].rw & byte_mask)) | (pwdata & map[word].rw & byte_mask);
        value &= ~(pwdata & map[word].w1c & byte_mask);
        clear = (pwdata & map[word].w1p & byte_mask) != 0;
        if (word == ctrl_word) begin
          int enable;
          int narrow;
          int mask;
          enable = field_of("CTRL", "ENABLE");
          narrow = field_of("CTRL", "NARROW");
          mask = field_of("CTRL", "CHAIN_MASK");
          model_restart = get_field(value, narrow) != get_field(old, narrow) ||
              get_field(value, mask) != get_field(old, mask) ||
              (get_field(old, enable) == 1 && get_field(value, enable) == 0);
        end
        model_value[word] = value;
      end

      // Events beat a W1C in the same cycle, a clear beats an increment
      foreach (irq_bit[k]) if (irq_drive[k]) model_value[irq_status_word][irq_bit[k]] = 1'b1;
      foreach (model_count[k]) begin
        if (clear) model_count[k] = '0;
        else if (count_drive[k] && counts(k) && model_count[k] != '1) model_count[k]++;
      end
      if (detect_drive) model_snapshot = live;
      model_irq = |(model_value[irq_status_word] & model_value[irq_enable_word]);
    end
  endtask

  always @(posedge clk) if (model_on) model_step();

  // APB requester; called and returns on a falling edge
  task automatic apb(input bit write, input logic [11:0] address, input logic [31:0] data,
                     input logic [3:0] strobe, output logic [31:0] rdata, output bit error);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = write ? data : $urandom;
    pstrb = write ? strobe : 4'h0;
    pprot = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    do @(posedge clk); while (!pready);
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'($urandom);
    paddr = 12'($urandom);
    pwdata = $urandom;
    pstrb = '0;
  endtask

  task automatic write(input string name, input logic [31:0] data, input logic [3:0] strobe = 4'hF);
    logic [31:0] unused;
    bit error;
    apb(1, 12'(4 * word_of(name)), data, strobe, unused, error);
    if (error) test_fail({"write to ", name, " failed"});
  endtask

  task automatic read(input string name, output logic [31:0] data);
    bit error;
    apb(0, 12'(4 * word_of(name)), 32'h0, 4'h0, data, error);
    if (error) test_fail({"read of ", name, " failed"});
  endtask

  task automatic read_expect(input string name, input logic [31:0] expected);
    logic [31:0] data;
    read(name, data);
    if (data !== expected) test_fail($sformatf("%s read %h, expected %h", name, data, expected));
  endtask

  task automatic cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic quiet();
    count_drive = '0;
    irq_drive = '0;
    detect_drive = 1'b0;
  endtask

  // Random receiver activity while random_events is set
  bit random_events = 0;
  always @(negedge clk) begin
    if (random_events) begin
      for (int k = 0; k < NUM_COUNTERS; k++) count_drive[k] = ($urandom % 4) == 0;
      for (int k = 0; k < IRQ_W; k++) irq_drive[k] = ($urandom % 16) == 0;
      detect_drive = ($urandom % 8) == 0;
      armed_drive = 1'($urandom);
      on_air_drive = 1'($urandom);
      in_flight_drive = 3'($urandom % 5);
      gain_drive = GAIN_W'($urandom);
      out_words_drive = 12'($urandom % 2049);
    end
  end

  // Reset, with an access held through it and another whose setup phase is
  // the last reset cycle, so both complete in the first cycle after reset
  task automatic reset_with_access(input int length);
    logic [31:0] data;
    bit error;
    rst_n = 1'b0;
    fork
      apb(0, 12'(4 * word_of("ID")), 0, 0, data, error);
      begin
        cycles(length);
        rst_n = 1'b1;
      end
    join
    if (error || data !== map[word_of("ID")].reset)
      test_fail($sformatf("read through reset gave %h", data));
    rst_n = 1'b0;
    cycles(length - 1);
    fork
      begin
        apb(1, 12'(4 * word_of("DET")), 32'h0000_1234, 4'hF, data, error);
      end
      begin
        @(negedge clk);
        rst_n = 1'b1;
      end
    join
    if (error) test_fail("write in the first cycle after reset failed");
    read_expect("DET", 32'h0000_1234 & map[word_of("DET")].rw);
    rst_n = 1'b0;
    cycles(3);
    rst_n = 1'b1;
  endtask

  task automatic check_reset_values();
    logic [31:0] data;
    logic [31:0] status_reset = map[status_word].reset;
    quiet();
    armed_drive = 1'(get_field(status_reset, field_of("STATUS", "ARMED")));
    on_air_drive = 1'(get_field(status_reset, field_of("STATUS", "ON_AIR")));
    in_flight_drive = 3'(get_field(status_reset, field_of("STATUS", "IN_FLIGHT")));
    gain_drive = GAIN_W'(get_field(status_reset, field_of("STATUS", "GAIN")));
    out_words_drive = 12'(get_field(status_reset, field_of("STATUS", "OUT_WORDS")));
    rst_n = 1'b0;
    cycles(2);
    rst_n = 1'b1;
    for (int word = 0; word < WORDS; word++) begin
      if (!map[word].present) continue;
      read(map[word].name, data);
      if (data !== map[word].reset)
        test_fail($sformatf("%s reset value %h, expected %h", map[word].name, data, map[word].reset
                  ));
    end
    if (irq !== 1'b0 || restart !== 1'b0) test_fail("irq or restart set after reset");
    $display("reset values: every register checked");
  endtask

  function automatic logic [3:0] random_strobe();
    case ($urandom % 4)
      0: return 4'hF;
      1: return 4'h0;
      default: return 4'($urandom);
    endcase
  endfunction

  // Random data and strobes to every RW register, read back
  task automatic check_read_write(int rounds);
    logic [31:0] data;
    logic [31:0] previous;
    logic [31:0] value;
    logic [31:0] byte_mask;
    logic [ 3:0] strobe;
    quiet();
    for (int round = 0; round < rounds; round++) begin
      for (int word = 0; word < WORDS; word++) begin
        if (!map[word].present || map[word].rw == 0) continue;
        read(map[word].name, previous);
        value  = $urandom;
        strobe = random_strobe();
        for (int lane = 0; lane < 4; lane++) byte_mask[8*lane+:8] = {8{strobe[lane]}};
        write(map[word].name, value, strobe);
        read(map[word].name, data);
        if (data !== ((previous & ~(map[word].rw & byte_mask)) | (value & map[word].rw & byte_mask)))
          test_fail($sformatf(
                    "%s wrote %h strobe %b over %h, read %h",
                    map[word].name,
                    value,
                    strobe,
                    previous,
                    data
                    ));
      end
    end
    $display("read and write: %0d rounds over every RW register", rounds);
  endtask

  // RO writes and unmapped offsets fail and change nothing
  task automatic check_errors();
    logic [31:0] data;
    logic [31:0] previous[WORDS];
    bit error;
    quiet();
    for (int word = 0; word < WORDS; word++) begin
      if (map[word].present) read(map[word].name, previous[word]);
    end
    for (int word = 0; word < WORDS; word++) begin
      logic [11:0] address = 12'(4 * word + ($urandom % 4));
      if (writable(word)) continue;
      apb(1, address, $urandom, random_strobe(), data, error);
      if (error !== 1'b1) test_fail($sformatf("write to %h gave no pslverr", address));
      apb(0, address, 0, 0, data, error);
      if (error !== !map[word].present)
        test_fail($sformatf("read of %h: pslverr %b", address, error));
      if (error && data !== 0) test_fail($sformatf("failed read of %h returned %h", address, data));
    end
    for (int word = 0; word < WORDS; word++) begin
      if (!map[word].present) continue;
      read(map[word].name, data);
      if (data !== previous[word])
        test_fail($sformatf("%s changed to %h by a failed write", map[word].name, data));
    end
    $display("errors: every RO and unmapped word written and read");
  endtask

  // Pulse interrupt events in the access phase of a write
  task automatic write_with_events(input string name, input logic [31:0] data,
                                   input logic [3:0] strobe, input logic [IRQ_W-1:0] events,
                                   input logic [NUM_COUNTERS-1:0] increments, input bit detect);
    fork
      write(name, data, strobe);
      begin
        @(negedge clk);
        irq_drive = events;
        count_drive = increments;
        detect_drive = detect;
        @(negedge clk);
        quiet();
      end
    join
  endtask

  task automatic pulse(input logic [IRQ_W-1:0] events, input logic [NUM_COUNTERS-1:0] increments,
                       input bit detect = 0);
    irq_drive = events;
    count_drive = increments;
    detect_drive = detect;
    @(negedge clk);
    quiet();
  endtask

  task automatic check_interrupts();
    logic [31:0] data;
    quiet();
    write("IRQ_STATUS", '1);
    write("IRQ_ENABLE", '0);
    for (int k = 0; k < IRQ_W; k++) begin
      logic [31:0] bit_k = 32'd1 << irq_bit[k];

      // Set, read, clear
      pulse(1 << k, '0);
      read_expect("IRQ_STATUS", bit_k);
      if (irq !== 1'b0) test_fail("irq with the bit disabled");
      write("IRQ_ENABLE", bit_k);
      if (irq !== 1'b1) test_fail("irq low after enabling a set bit");
      write("IRQ_STATUS", bit_k, 4'h0);
      read_expect("IRQ_STATUS", bit_k);
      write("IRQ_STATUS", ~bit_k);
      read_expect("IRQ_STATUS", bit_k);

      // W1C in the cycle the event sets the bit again
      write_with_events("IRQ_STATUS", bit_k, 4'hF, 1 << k, '0, 0);
      read_expect("IRQ_STATUS", bit_k);
      if (irq !== 1'b1) test_fail("irq low after a W1C that lost to an event");

      // W1C in the cycle of another bit's event
      write_with_events("IRQ_STATUS", bit_k, 4'hF, ~(1 << k), '0, 0);
      read("IRQ_STATUS", data);
      if (data[irq_bit[k]] !== 1'b0 || data != (~bit_k & map[irq_status_word].w1c))
        test_fail($sformatf(
                  "IRQ_STATUS %h after a W1C of bit %0d beside other events", data, irq_bit[k]));
      write("IRQ_STATUS", '1);
      read_expect("IRQ_STATUS", 0);
      if (irq !== 1'b0) test_fail("irq high with status clear");
      write("IRQ_ENABLE", 0);
    end
    $display("interrupts: set, W1C, W1C against an event and irq level for %0d bits", IRQ_W);
  endtask

  task automatic check_counters();
    logic [31:0] data;
    quiet();
    write("CNT_CTRL", 1);
    foreach (COUNTER_NAMES[k]) begin
      logic [31:0] expected = 0;
      int pulses = 1 + $urandom % 40;
      for (int i = 0; i < pulses; i++) begin
        pulse(0, 1 << k);
        if ($urandom % 2) @(negedge clk);
      end
      expected = counts(k) ? pulses : 0;
      read_expect(COUNTER_NAMES[k], expected);

      // A read in the cycle of an increment sees the old value
      fork
        read(COUNTER_NAMES[k], data);
        begin
          @(negedge clk);
          count_drive = 1 << k;
          @(negedge clk);
          quiet();
        end
      join
      if (data !== expected)
        test_fail($sformatf("%s read %h in its increment cycle", COUNTER_NAMES[k], data));
      expected += counts(k);
      read_expect(COUNTER_NAMES[k], expected);

      // Clear with the strobe off does nothing, clear beats an increment
      write("CNT_CTRL", 1, 4'hE);
      read_expect(COUNTER_NAMES[k], expected);
      write_with_events("CNT_CTRL", 1, 4'h1, '0, 1 << k, 0);
      read_expect(COUNTER_NAMES[k], 0);
    end
    $display("counters: increment, read in the increment cycle, clear against an increment");
  endtask

  task automatic check_snapshot();
    logic [7:0] first = 8'($urandom);
    logic [7:0] second = ~first;
    quiet();
    write("CHEST", 32'(first));
    pulse(0, 0, 1);
    @(negedge clk);
    if (snapshot.smooth_snr !== first) test_fail("snapshot missed the live value");
    write("CHEST", 32'(second));
    if (snapshot.smooth_snr !== first) test_fail("snapshot followed a later write");
    if (cfg.smooth_snr !== second) test_fail("live configuration missed a write");
    write("CHEST", 32'(first));
    write_with_events("CHEST", 32'(second), 4'hF, 0, 0, 1);
    if (snapshot.smooth_snr !== first) test_fail("snapshot took a write of the detection cycle");
    if (cfg.smooth_snr !== second)
      test_fail("live configuration missed a write in a detection cycle");
    cycles(5);
    if (snapshot.smooth_snr !== first) test_fail("snapshot changed without a detection");
    $display("snapshot: taken at detection, not by a write in that cycle or later");
  endtask

  task automatic check_restart();
    logic [31:0] ctrl;
    int narrow = fields[field_of("CTRL", "NARROW")].lsb;
    int enable = fields[field_of("CTRL", "ENABLE")].lsb;
    int mask = fields[field_of("CTRL", "CHAIN_MASK")].lsb;
    int pulses = 0;
    quiet();
    write("CTRL", 32'h1 << enable);
    read("CTRL", ctrl);
    for (int round = 0; round < 64; round++) begin
      logic [31:0] next = ctrl;
      bit expected;
      case (round % 6)
        0: next = ctrl;
        1: next[narrow] = ~ctrl[narrow];
        2: next[mask+($urandom%MAX_CHAINS)] ^= 1'b1;
        3: next[enable] = 1'b0;
        4: next[enable] = 1'b1;
        default: next = $urandom;
      endcase
      write("CTRL", next);
      expected = ((next ^ ctrl) & map[ctrl_word].rw & ~(32'h1 << enable)) != 0 || (ctrl[enable] && !next[enable]);
      if (restart !== expected)
        test_fail($sformatf("restart %b after CTRL %h -> %h", restart, ctrl, next));
      pulses += restart;
      @(negedge clk);
      if (restart !== 1'b0) test_fail("restart longer than one cycle");
      read("CTRL", ctrl);
    end
    $display("restart: %0d pulses over 64 CTRL writes", pulses);
  endtask

  // Random accesses under random events, with resets in the middle
  task automatic random_traffic(int accesses, int resets);
    logic [31:0] data;
    bit error;
    random_events = 1;
    for (int i = 0; i < accesses; i++) begin
      int word = ($urandom % 4) != 0 ? $urandom % 40 : $urandom % WORDS;
      if (resets > 0 && i % (accesses / resets) == accesses / resets / 2) begin
        fork
          apb(1'($urandom), 12'($urandom), $urandom, random_strobe(), data, error);
          begin
            cycles($urandom % 3);
            rst_n = 1'b0;
            cycles(1 + $urandom % 3);
            rst_n = 1'b1;
          end
        join
      end
      apb(1'($urandom), 12'(4 * word + $urandom % 4), $urandom, random_strobe(), data, error);
      if ($urandom % 4 == 0) cycles($urandom % 3);
    end
    random_events = 0;
    @(negedge clk);
    quiet();
    $display("random traffic: %0d accesses", accesses);
  endtask

  // Every counter held at increment for hold cycles, then read while it
  // increments on to its limit. The model and the bound assertions sleep
  // during the hold, which has no APB traffic, because 2^32 cycles are only
  // practical near the simulator's raw speed.
  task automatic check_saturation(longint hold);
    logic [31:0] data;
    longint total;
    quiet();
    write("CNT_CTRL", 1);
    count_drive = '1;
    model_on = 0;
    $assertoff;
    #(10 * hold - 1);
    @(negedge clk);
    $asserton;
    quiet();
    total = hold < COUNT_MAX ? hold : COUNT_MAX;
    foreach (model_count[k]) model_count[k] = counts(k) ? 32'(total) : '0;
    model_on = 1;
    foreach (COUNTER_NAMES[k]) read_expect(COUNTER_NAMES[k], counts(k) ? 32'(total) : 0);
    for (int i = 0; i < 4; i++) begin
      fork
        read(COUNTER_NAMES[i], data);
        begin
          @(negedge clk);
          count_drive = '1;
          @(negedge clk);
          quiet();
        end
      join
      if (data !== 32'(total))
        test_fail($sformatf(
                  "%s read %h while incrementing, expected %h", COUNTER_NAMES[i], data, 32'(total)
                  ));
      total = total < COUNT_MAX ? total + 1 : COUNT_MAX;
    end
    foreach (COUNTER_NAMES[k]) read_expect(COUNTER_NAMES[k], counts(k) ? 32'(total) : 0);
    write_with_events("CNT_CTRL", 1, 4'hF, '0, '1, 0);
    foreach (COUNTER_NAMES[k]) read_expect(COUNTER_NAMES[k], 0);
    $display("saturation: %0d increments in a row, counters read %h", hold + 4, 32'(total));
  endtask

  initial begin
    int rounds;
    longint hold;
    rounds = plusarg_int("rounds", 20);
    load_table();
    cycles(1);
    reset_with_access(4);
    check_reset_values();
    check_read_write(rounds);
    check_errors();
    check_interrupts();
    check_counters();
    check_snapshot();
    check_restart();
    random_traffic(200 * rounds, 10);
    if ($value$plusargs("saturate=%d", hold)) check_saturation(hold);
    $display("%0d reads and %0d error responses checked against the model over %0d cycles",
             checked_reads, checked_errors, cycle);
    test_pass();
  end

endmodule
