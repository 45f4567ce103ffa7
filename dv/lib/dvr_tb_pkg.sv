// Dover-RX testbench classes: records, model files, scoreboard and random helpers
package dvr_tb_pkg;
  import dvr_pkg::*;

  // Test verdict
  function automatic void test_fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endfunction

  function automatic void test_pass();
    $display("TEST PASSED");
    $finish;
  endfunction

  function automatic string outdir();
    string dir;
    if (!$value$plusargs("outdir=%s", dir)) dir = ".";
    return dir;
  endfunction

  function automatic bit file_exists(string path);
    int fd;
    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    $fclose(fd);
    return 1;
  endfunction

  function automatic int plusarg_int(string name, int default_value);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return default_value;
  endfunction

  // A full-scale code on I or Q, which the front end flags for the AGC
  function automatic bit full_scale(logic [SAMPLE_W-1:0] re, logic [SAMPLE_W-1:0] im);
    logic [SAMPLE_W-1:0] code_max;
    code_max = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
    return re == code_max || re == ~code_max || im == code_max || im == ~code_max;
  endfunction

  // Data symbols of a packet that decodes to its end
  function automatic int data_symbols(int length, int mcs, int nss);
    int dbps;
    int bits;
    if (mcs < 0 || mcs >= NUM_MCS || nss < 1 || nss > MAX_STREAMS) return 0;
    dbps = int'(MCS_TABLE[mcs].dbps);
    bits = 8 * length + TAIL_BITS * nss;
    return (bits + nss * dbps - 1) / (nss * dbps);
  endfunction

  // Seeded random numbers. Every draw seeds $urandom from the object's own seed
  // and draw count, so one component's stream never depends on how often
  // another one draws.
  class dvr_random;
    int unsigned seed;
    int unsigned count;

    function new(int unsigned first_seed = 1);
      seed  = first_seed;
      count = 0;
    endfunction

    function int unsigned next();
      int unsigned value;
      value = $urandom(seed ^ (count * 32'h9E3779B9));
      count++;
      return value;
    endfunction

    // Uniform in lo..hi, both included
    function int range(int lo, int hi);
      if (hi <= lo) return lo;
      return lo + int'(next() % (hi - lo + 1));
    endfunction

    function bit chance(int permille);
      return (next() % 1000) < permille;
    endfunction

    function real uniform();
      return (real'(next()) + 0.5) / 4294967296.0;
    endfunction

    function real gauss();
      real u1;
      real u2;
      u1 = uniform();
      u2 = uniform();
      return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
    endfunction
  endclass

  // Status record fields
  class dvr_record;
    bit [31:0] words[RECORD_WORDS];

    int seq;
    int cause;
    int hdr_crc_ok;
    int pay_crc_ok;
    int pay_crc_checked;
    int truncated;
    int w0_reserved;
    int mark;
    int det_time;
    int length;
    int mcs;
    int nss;
    int sgi;
    int bf;
    int ldpc;
    int stbc;
    int bw40;
    int seed;
    int w2_reserved;
    int bytes;
    int w3_reserved;
    int data_syms;
    int rssi[MAX_CHAINS];
    int unsigned sinr[MAX_STREAMS];
    int cfo;
    int sco;
    int slips;
    int gain;
    int w7_reserved;

    function void decode(bit [31:0] w[RECORD_WORDS]);
      words           = w;

      seq             = int'(w[0][15:0]);
      cause           = int'(w[0][19:16]);
      hdr_crc_ok      = int'(w[0][20]);
      pay_crc_ok      = int'(w[0][21]);
      pay_crc_checked = int'(w[0][22]);
      truncated       = int'(w[0][23]);
      w0_reserved     = int'(w[0][27:24]);
      mark            = int'(w[0][31:28]);

      det_time        = int'(w[1]);

      length          = int'(w[2][11:0]);
      mcs             = int'(w[2][15:12]);
      nss             = int'(w[2][17:16]) + 1;
      sgi             = int'(w[2][18]);
      bf              = int'(w[2][19]);
      ldpc            = int'(w[2][20]);
      stbc            = int'(w[2][21]);
      bw40            = int'(w[2][22]);
      seed            = int'(w[2][29:23]);
      w2_reserved     = int'(w[2][31:30]);

      bytes           = int'(w[3][12:0]);
      w3_reserved     = int'(w[3][15:13]);
      data_syms       = int'(w[3][31:16]);

      for (int i = 0; i < MAX_CHAINS; i++) rssi[i] = int'($signed(w[4][8*i+:8]));
      for (int i = 0; i < MAX_STREAMS; i++) sinr[i] = int'(w[5][8*i+:8]);

      cfo         = int'($signed(w[6]));
      sco         = int'($signed(w[7][15:0]));
      slips       = int'($signed(w[7][23:16]));
      gain        = int'(w[7][30:24]);
      w7_reserved = int'(w[7][31]);
    endfunction

    function string sprint();
      return $sformatf(
          "seq %0d cause %0d hcrc %0b pcrc %0b/%0b trunc %0b len %0d mcs %0d nss %0d bytes %0d syms %0d rssi %0d %0d %0d %0d sinr %0d %0d %0d %0d cfo %0d sco %0d gain %0d",
          seq,
          cause,
          hdr_crc_ok,
          pay_crc_ok,
          pay_crc_checked,
          truncated,
          length,
          mcs,
          nss,
          bytes,
          data_syms,
          rssi[0],
          rssi[1],
          rssi[2],
          rssi[3],
          sinr[0],
          sinr[1],
          sinr[2],
          sinr[3],
          cfo,
          sco,
          gain
      );
    endfunction
  endclass

  // One packet as collected from the stream
  class dvr_packet;
    byte unsigned payload[$];
    bit [31:0] record_words[$];
    dvr_record record;
    string errors[$];
    longint first_cycle;
    longint last_cycle;
    longint payload_cycle;

    function void add_error(string what);
      errors.push_back(what);
    endfunction
  endclass

  // One packet of expect.txt
  class dvr_expect_packet;
    int index;
    int start;
    int length;
    int mcs;
    int nss;
    int sgi;
    int bf;
    int seed;
    int narrow;
    int cause;
    int hdr_crc_ok;
    int pay_crc_ok;
    int bytes_delivered;
    int rssi[MAX_CHAINS];
    int sinr[MAX_STREAMS];
    int cfo;
    int sco;
    byte unsigned payload[$];

    // Optional lines; a check that needs one is left out when it is absent
    bit has_header = 0;
    bit [31:0] header;
    bit has_symbols = 0;
    int symbols;
    bit has_slips = 0;
    int slips;
    bit has_gain = 0;
    int gain;
    bit has_air = 0;
    int air_first;
    int air_last;
    bit has_truncated = 0;
    int truncated_min;
    int truncated_max;

    // After a signal loss, the most bytes a record may carry. Only the first
    // payload.size() of them are compared, the rest were decoded from noise.
    bit has_reach = 0;
    int reach;

    // Where the record must show the packet was closed, as the harness names it
    bit has_flush = 0;
    string flush;

    // The model's records with its fine boundary at the other candidates,
    // when its own boundary sat on a tie of the matched filter
    dvr_expect_packet alternates[$];
  endclass

  // Sample sets of wave.txt, held as re/im pairs per chain
  class dvr_wave;
    int  chains;
    int  samples;
    real values  [];

    function real re(int sample, int chain);
      return values[(sample*chains+chain)*2];
    endfunction

    function real im(int sample, int chain);
      return values[(sample*chains+chain)*2+1];
    endfunction

    // Returns an empty string on success
    function string read(string path);
      int fd;
      int count;
      fd = $fopen(path, "r");
      if (fd == 0) return {"cannot open ", path};
      count = $fscanf(fd, " chains %d samples %d", chains, samples);
      if (count != 2 || chains < 1 || chains > MAX_CHAINS || samples < 0) begin
        $fclose(fd);
        return {"bad first line in ", path};
      end
      values = new[samples * chains * 2];
      foreach (values[i]) begin
        if ($fscanf(fd, "%f", values[i]) != 1) begin
          $fclose(fd);
          return $sformatf("%s ends after %0d of %0d values", path, i, values.size());
        end
      end
      $fclose(fd);
      return "";
    endfunction
  endclass

  // Reader for expect.txt
  class dvr_expect_file;
    dvr_expect_packet packets[$];

    // Detections lost for lack of a table entry or record space, from an optional last line
    int lost;
    string path;
    int line_number;
    int fd;

    local function string next_line();
      string line;
      while (!$feof(
          fd
      )) begin
        line = "";
        if ($fgets(line, fd) == 0) break;
        line_number++;
        while (line.len() > 0 && (line[line.len()-1] == 8'd10 || line[line.len()-1] == 8'd13))
        line = line.substr(0, line.len() - 2);
        if (line.len() > 0) return line;
      end
      return "";
    endfunction

    local function string where();
      return $sformatf("%s line %0d", path, line_number);
    endfunction

    local function bit hex_digit(byte character, output int value);
      if (character >= "0" && character <= "9") value = int'(character) - int'("0");
      else if (character >= "a" && character <= "f") value = int'(character) - int'("a") + 10;
      else if (character >= "A" && character <= "F") value = int'(character) - int'("A") + 10;
      else return 0;
      return 1;
    endfunction

    // Lines from "fields" to "end" of one block
    local function string read_body(dvr_expect_packet packet);
      string line;
      int payload_bytes;

      line = next_line();
      if ($sscanf(
              line,
              "fields %d %d %d %d %d %d %d",
              packet.length,
              packet.mcs,
              packet.nss,
              packet.sgi,
              packet.bf,
              packet.seed,
              packet.narrow
          ) != 7)
        return {"expected 'fields' at ", where()};

      line = next_line();
      if ($sscanf(
              line,
              "result %d %d %d %d",
              packet.cause,
              packet.hdr_crc_ok,
              packet.pay_crc_ok,
              packet.bytes_delivered
          ) != 4)
        return {"expected 'result' at ", where()};

      line = next_line();
      if ($sscanf(
              line,
              "rssi %d %d %d %d",
              packet.rssi[0],
              packet.rssi[1],
              packet.rssi[2],
              packet.rssi[3]
          ) != 4)
        return {"expected 'rssi' at ", where()};

      line = next_line();
      if ($sscanf(
              line,
              "sinr %d %d %d %d",
              packet.sinr[0],
              packet.sinr[1],
              packet.sinr[2],
              packet.sinr[3]
          ) != 4)
        return {"expected 'sinr' at ", where()};

      line = next_line();
      if ($sscanf(line, "cfo %d sco %d", packet.cfo, packet.sco) != 2)
        return {"expected 'cfo .. sco ..' at ", where()};

      line = next_line();
      forever begin
        string key;
        if ($sscanf(line, "%s", key) != 1) break;
        if (key == "header") begin
          if ($sscanf(line, "header %h", packet.header) != 1) return {"bad header at ", where()};
          packet.has_header = 1;
        end else if (key == "symbols") begin
          if ($sscanf(line, "symbols %d", packet.symbols) != 1) return {"bad symbols at ", where()};
          packet.has_symbols = 1;
        end else if (key == "slips") begin
          if ($sscanf(line, "slips %d", packet.slips) != 1) return {"bad slips at ", where()};
          packet.has_slips = 1;
        end else if (key == "gain") begin
          if ($sscanf(line, "gain %d", packet.gain) != 1) return {"bad gain at ", where()};
          packet.has_gain = 1;
        end else if (key == "air") begin
          if ($sscanf(line, "air %d %d", packet.air_first, packet.air_last) != 2)
            return {"bad air at ", where()};
          packet.has_air = 1;
        end else if (key == "truncated") begin
          if ($sscanf(line, "truncated %d %d", packet.truncated_min, packet.truncated_max) != 2)
            return {"bad truncated at ", where()};
          packet.has_truncated = 1;
        end else if (key == "reach") begin
          if ($sscanf(line, "reach %d", packet.reach) != 1) return {"bad reach at ", where()};
          packet.has_reach = 1;
        end else if (key == "flush") begin
          if ($sscanf(line, "flush %s", packet.flush) != 1) return {"bad flush at ", where()};
          packet.has_flush = 1;
        end else begin
          break;
        end
        line = next_line();
      end

      if ($sscanf(line, "payload %d", payload_bytes) != 1)
        return {"expected 'payload' at ", where()};

      while (packet.payload.size() < payload_bytes) begin
        line = next_line();
        if (line.len() == 0 || line.len() % 2 != 0 || line.len() > 64)
          return {"bad payload line at ", where()};
        for (int i = 0; i < line.len(); i += 2) begin
          int high;
          int low;
          if (!hex_digit(line[i], high) || !hex_digit(line[i+1], low))
            return {"bad hex digit at ", where()};
          packet.payload.push_back(byte'(high * 16 + low));
        end
      end
      if (packet.payload.size() != payload_bytes)
        return {"payload longer than announced at ", where()};

      line = next_line();
      if (line != "end") return {"expected 'end' at ", where()};
      return "";
    endfunction

    // Returns an empty string on success
    function string read(string file_path);
      string line;
      string error;
      int total;

      path        = file_path;
      line_number = 0;
      lost        = 0;
      packets.delete();
      fd = $fopen(path, "r");
      if (fd == 0) return {"cannot open ", path};

      line = next_line();
      if ($sscanf(line, "packets %d", total) != 1) return {"expected 'packets P' at ", where()};

      // Each packet block may be followed by alternate blocks of the same packet
      line = next_line();
      for (int p = 0; p < total; p++) begin
        dvr_expect_packet packet = new();

        if ($sscanf(line, "packet %d start %d", packet.index, packet.start) != 2)
          return {"expected 'packet' at ", where()};
        error = read_body(packet);
        if (error != "") return error;
        packets.push_back(packet);

        line = next_line();
        while (line.len() >= 9 && line.substr(
            0, 8
        ) == "alternate") begin
          dvr_expect_packet other = new();
          if ($sscanf(
                  line, "alternate %d start %d", other.index, other.start
              ) != 2 || other.index != packet.index)
            return {"bad alternate at ", where()};
          error = read_body(other);
          if (error != "") return error;
          packet.alternates.push_back(other);
          line = next_line();
        end
      end

      if (line.len() > 0 && $sscanf(line, "lost %d", lost) != 1)
        return {"expected 'lost' or the end of the file at ", where()};

      $fclose(fd);
      return "";
    endfunction
  endclass

  // Compares collected packets with expect.txt in order
  class dvr_scoreboard;
    int num_chains;
    int num_streams;

    // Tolerances: RSSI in dB, SINR in 0.25 dB units, CFO in Hz, SCO in 2^-24 units (33 is 2 ppm)
    int rssi_tol = 2;
    int sinr_tol = 2;
    int cfo_tol_hz = 2000;
    // A timeout record carries the coarse estimate alone, held to 0.7 standard
    // deviations of that estimate at 8 dB with two and four chains
    int coarse_cfo_tol_hz[int] = '{2: 4600, 4: 2600};
    int sco_tol = 33;
    int slips_tol = 1;
    int gain_tol = 2;

    // Gain rule of the record: GAIN puts the strongest enabled chain's RSSI at
    // agc_target dB below full scale, within the rounding of both
    int agc_target = 20;

    // Detection time window around the expected STF start, in cycles; off at 0
    longint det_offset = 0;
    int det_early = 48;
    int det_late = CYCLES_PER_SAMPLE * (STF_LEN + LTF_LEN);

    // A truncated packet is accepted with a prefix of its payload when set
    bit allow_truncation = 0;

    int first_seq = 0;

    dvr_expect_packet expected[$];
    int received;
    int mismatches;
    int matched;
    int truncated;
    int alternates;
    int verbose_limit = 40;

    function new(int chains, int streams);
      num_chains  = chains;
      num_streams = streams;
    endfunction

    local function void mismatch(int index, string what);
      mismatches++;
      if (mismatches <= verbose_limit) $display("MISMATCH packet %0d: %s", index, what);
    endfunction

    local function int distance(int a, int b);
      return a > b ? a - b : b - a;
    endfunction

    // CFO tolerance in record units of fs / 2^24
    function int cfo_tolerance(bit narrow, bit coarse = 0);
      real fs;
      int  hz;
      fs = narrow ? 10.0e6 : 20.0e6;
      hz = cfo_tol_hz;
      if (coarse && coarse_cfo_tol_hz.exists(num_chains) && coarse_cfo_tol_hz[num_chains] > hz)
        hz = coarse_cfo_tol_hz[num_chains];
      return int'($floor(real'(hz) * 16777216.0 / fs));
    endfunction

    function void load(dvr_expect_packet packets[$]);
      expected   = packets;
      received   = 0;
      mismatches = 0;
      matched    = 0;
      truncated  = 0;
      alternates = 0;
    endfunction

    function bit done();
      return received >= expected.size();
    endfunction

    // Checks one collected packet; returns the number of new mismatches
    function int check(dvr_packet packet);
      dvr_expect_packet want;
      dvr_record got;
      int index;
      int previous;

      previous = mismatches;
      index = received;
      received++;

      foreach (packet.errors[i]) mismatch(index, {"framing: ", packet.errors[i]});
      if (packet.record == null) begin
        mismatch(index, "no record");
        return mismatches - previous;
      end
      got = packet.record;

      if (index >= expected.size()) begin
        mismatch(index, {"unexpected packet: ", got.sprint()});
        return mismatches - previous;
      end
      want = expected[index];

      // Several candidate records when the model's fine boundary sat on a tie.
      // The SCO picks one (the model's own on equal distance), and every field
      // is then held to that record alone.
      foreach (expected[index].alternates[i]) begin
        dvr_expect_packet other;
        other = expected[index].alternates[i];
        if (distance(got.sco, other.sco) < distance(got.sco, want.sco)) want = other;
      end
      if (want != expected[index]) begin
        $display(
            "packet %0d: SCO %0d takes the record of another boundary candidate (SCO %0d, the model's own %0d)",
            index, got.sco, want.sco, expected[index].sco);
        alternates++;
      end
      compare(index, packet, want);
      if (mismatches == previous) matched++;
      return mismatches - previous;
    endfunction

    // Every field of one collected record against one expected record
    local function void compare(int index, dvr_packet packet, dvr_expect_packet want);
      dvr_record got;
      got = packet.record;

      // Constant fields
      if (got.mark != int'(RECORD_MARK)) mismatch(index, $sformatf("mark %h", got.mark));
      if (got.w0_reserved != 0 || got.w2_reserved != 0 || got.w3_reserved != 0 || got.w7_reserved != 0)
        mismatch(index, "reserved record bits set");
      if (got.seq != ((first_seq + index) & 32'hFFFF))
        mismatch(index, $sformatf(
                 "sequence %0d, expected %0d", got.seq, (first_seq + index) & 32'hFFFF));

      // Outcome
      if (got.cause != want.cause)
        mismatch(index, $sformatf("cause %0d, expected %0d", got.cause, want.cause));
      if (got.hdr_crc_ok != want.hdr_crc_ok)
        mismatch(index, $sformatf("header CRC ok %0b, expected %0d", got.hdr_crc_ok, want.hdr_crc_ok
                 ));
      if (got.pay_crc_ok != want.pay_crc_ok)
        mismatch(index, $sformatf(
                 "payload CRC ok %0b, expected %0d", got.pay_crc_ok, want.pay_crc_ok));
      if (got.pay_crc_checked != int'(want.cause == int'(CAUSE_NONE)))
        mismatch(index, $sformatf(
                 "payload CRC checked %0b with cause %0d", got.pay_crc_checked, want.cause));
      if (got.truncated != 0) begin
        truncated++;
        if (!allow_truncation && !want.has_truncated) mismatch(index, "truncated");
      end else if (want.has_truncated) begin
        mismatch(index, "not truncated");
      end

      // Header fields
      if (want.hdr_crc_ok != 0) begin
        if (got.length != want.length || got.mcs != want.mcs || got.nss != want.nss ||
            got.sgi != want.sgi || got.bf != want.bf || got.seed != want.seed)
          mismatch(index, $sformatf(
                   "header len %0d mcs %0d nss %0d sgi %0b bf %0b seed %0d, expected %0d %0d %0d %0d %0d %0d",
                   got.length,
                   got.mcs,
                   got.nss,
                   got.sgi,
                   got.bf,
                   got.seed,
                   want.length,
                   want.mcs,
                   want.nss,
                   want.sgi,
                   want.bf,
                   want.seed
                   ));
      end
      if (want.cause == int'(CAUSE_ACQ_TIMEOUT) && got.words[2] != 0)
        mismatch(index, $sformatf("header word %h without a header", got.words[2]));
      else if (want.has_header && got.words[2] != want.header)
        mismatch(index, $sformatf("header word %h, expected %h", got.words[2], want.header));

      // Data symbols
      if (want.cause == int'(CAUSE_NONE) && got.truncated == 0 && got.data_syms != data_symbols(
              want.length, want.mcs, want.nss
          ))
        mismatch(index, $sformatf(
                 "%0d data symbols, expected %0d",
                 got.data_syms,
                 data_symbols(
                     want.length, want.mcs, want.nss
                 )
                 ));
      if ((want.cause == int'(CAUSE_ACQ_TIMEOUT) || want.cause == int'(CAUSE_HDR_CRC) ||
           want.cause == int'(CAUSE_UNSUPPORTED)) && got.data_syms != 0)
        mismatch(index, $sformatf("%0d data symbols after cause %0d", got.data_syms, want.cause));
      else if (want.has_symbols && want.cause == int'(CAUSE_NONE) && got.truncated != 0 &&
               got.data_syms != want.symbols)
        mismatch(index, $sformatf(
                 "%0d data symbols in a truncated packet, expected %0d", got.data_syms, want.symbols
                 ));
      else if (want.has_symbols && want.cause > int'(CAUSE_UNSUPPORTED) && distance(
              got.data_syms, want.symbols
          ) > 1)
        mismatch(index, $sformatf(
                 "%0d data symbols after cause %0d, expected %0d",
                 got.data_syms,
                 want.cause,
                 want.symbols
                 ));

      // Payload
      if (got.bytes != packet.payload.size())
        mismatch(index, $sformatf(
                 "record says %0d bytes, %0d delivered", got.bytes, packet.payload.size()));
      if (got.truncated != 0 && want.has_truncated) begin
        if (packet.payload.size() < want.truncated_min || packet.payload.size() > want.truncated_max ||
            packet.payload.size() % 4 != 0)
          mismatch(index, $sformatf(
                   "truncated to %0d bytes, expected a multiple of 4 from %0d to %0d",
                   packet.payload.size(),
                   want.truncated_min,
                   want.truncated_max
                   ));
      end else if (got.truncated != 0 && allow_truncation) begin
        if (packet.payload.size() > want.payload.size())
          mismatch(index, "truncated payload longer than expected");
      end else if (want.cause > int'(CAUSE_UNSUPPORTED)) begin
        // An early close delivers any whole-word prefix up to the expected bytes
        int limit;
        limit = want.has_reach ? want.reach : want.payload.size();
        if (packet.payload.size() > limit || packet.payload.size() % 4 != 0)
          mismatch(index, $sformatf(
                   "%0d bytes delivered after cause %0d, expected a multiple of 4 up to %0d",
                   packet.payload.size(),
                   want.cause,
                   limit
                   ));
      end else if (got.bytes != want.bytes_delivered || packet.payload.size() != want.payload.size()) begin
        mismatch(index, $sformatf(
                 "%0d bytes delivered, expected %0d", packet.payload.size(), want.payload.size()));
      end
      // The bytes of a payload whose CRC fails in the model are not compared,
      // because its wrong bytes follow the window that each of the two placed.
      if (want.cause != int'(CAUSE_NONE) || want.pay_crc_ok != 0) begin
        for (int i = 0; i < packet.payload.size() && i < want.payload.size(); i++) begin
          if (packet.payload[i] != want.payload[i]) begin
            mismatch(index, $sformatf(
                     "payload byte %0d is %h, expected %h", i, packet.payload[i], want.payload[i]));
            break;
          end
        end
      end

      // RSSI per chain
      for (int c = 0; c < MAX_CHAINS; c++) begin
        if (c >= num_chains || want.rssi[c] == -128) begin
          if (got.rssi[c] != -128)
            mismatch(index, $sformatf("chain %0d RSSI %0d, expected absent", c, got.rssi[c]));
        end else if (distance(got.rssi[c], want.rssi[c]) > rssi_tol) begin
          mismatch(index, $sformatf("chain %0d RSSI %0d, expected %0d", c, got.rssi[c], want.rssi[c]
                   ));
        end
      end

      // Figures that need a decoded header
      if (want.cause == int'(CAUSE_ACQ_TIMEOUT) || want.cause == int'(CAUSE_HDR_CRC) || want.cause == int'(CAUSE_UNSUPPORTED)) begin
        for (int s = 0; s < MAX_STREAMS; s++)
        if (got.sinr[s] != 0)
          mismatch(index, $sformatf("stream %0d SINR %0d without data", s, got.sinr[s]));
      end else if (want.hdr_crc_ok != 0) begin
        for (int s = 0; s < MAX_STREAMS; s++) begin
          if (s >= num_streams || s >= want.nss) begin
            if (got.sinr[s] != 0)
              mismatch(index, $sformatf("unused stream %0d SINR %0d", s, got.sinr[s]));
          end else if (distance(int'(got.sinr[s]), want.sinr[s]) > sinr_tol) begin
            mismatch(index, $sformatf(
                     "stream %0d SINR %0d, expected %0d", s, got.sinr[s], want.sinr[s]));
          end
        end
      end
      // Files with the optional lines carry the model's figures for every cause
      if (want.hdr_crc_ok != 0 || want.has_header) begin
        int cfo_limit;
        cfo_limit = cfo_tolerance(want.narrow != 0, want.cause == int'(CAUSE_ACQ_TIMEOUT));
        if (distance(got.cfo, want.cfo) > cfo_limit)
          mismatch(index, $sformatf("CFO %0d, expected %0d", got.cfo, want.cfo));
        if (distance(got.sco, want.sco) > sco_tol)
          mismatch(index, $sformatf("SCO %0d, expected %0d", got.sco, want.sco));
      end
      if (want.has_slips && distance(got.slips, want.slips) > slips_tol)
        mismatch(index, $sformatf("SLIPS %0d, expected %0d", got.slips, want.slips));

      // Locked gain against the model and against the record's own RSSI
      if (want.has_gain) begin
        int strongest;
        int rule;
        strongest = -128;
        for (int c = 0; c < MAX_CHAINS; c++)
        if (got.rssi[c] != -128 && got.rssi[c] > strongest) strongest = got.rssi[c];
        rule = 64 - agc_target - strongest;
        rule = rule < 0 ? 0 : (rule > 127 ? 127 : rule);
        if (distance(got.gain, want.gain) > gain_tol)
          mismatch(index, $sformatf("GAIN %0d, expected %0d", got.gain, want.gain));
        else if (strongest != -128 && distance(got.gain, rule) > 1)
          mismatch(index, $sformatf(
                   "GAIN %0d does not put the strongest RSSI %0d at %0d dB below full scale",
                   got.gain,
                   strongest,
                   agc_target
                   ));
      end

      // Detection time
      if (det_late > 0) begin
        longint nominal;
        longint delta;
        nominal = det_offset + longint'(want.start) * CYCLES_PER_SAMPLE;
        delta   = longint'($unsigned(got.det_time)) - nominal;
        if (delta < -longint'(det_early) || delta > longint'(det_late))
          mismatch(index, $sformatf(
                   "detected at cycle %0d, STF starts at cycle %0d", got.det_time, nominal));
      end
    endfunction

    // Counts missing packets and prints the summary; returns all mismatches
    function int report(string name = "scoreboard");
      if (received < expected.size())
        mismatch(
            received, $sformatf(
            "%0d of %0d expected packets never arrived", expected.size() - received, expected.size()
            ));
      $display(
          "%s: %0d expected, %0d received, %0d matched, %0d truncated, %0d on another boundary candidate, %0d mismatches",
          name, expected.size(), received, matched, truncated, alternates, mismatches);
      return mismatches;
    endfunction
  endclass

endpackage
