// Transceiver model: gain, settling, clipping and 12-bit ADC for every chain
module dvr_xcvr_model
  import dvr_pkg::*;
  import dvr_tb_pkg::*;
#(
    parameter int NUM_CHAINS = 4
) (
    input  logic                                clk,
    output logic [NUM_CHAINS-1:0]               adc_valid,
    output logic [NUM_CHAINS-1:0][SAMPLE_W-1:0] adc_i,
    output logic [NUM_CHAINS-1:0][SAMPLE_W-1:0] adc_q,
    input  logic [    GAIN_W-1:0]               rf_gain
);

  localparam int CODE_MAX = 2 ** (SAMPLE_W - 1) - 1;
  localparam int CODE_MIN = -(2 ** (SAMPLE_W - 1));
  localparam real FULL_SCALE = 2.0 ** (SAMPLE_W - 1);
  localparam real REFERENCE_GAIN = 64.0;

  typedef enum {
    SOURCE_WAVE,
    SOURCE_NOISE,
    SOURCE_SILENCE
  } source_e;

  typedef struct {
    longint cycle;
    longint set_index;
    int     gain;
  } gain_change_t;

  // Playback queue
  source_e queue_kind[$];
  dvr_wave queue_wave[$];
  int queue_length[$];
  real queue_sigma[$];
  longint queue_ticket[$];
  longint tickets_issued = 0;
  longint tickets_done = 0;

  // Current source
  bit playing = 0;
  source_e kind = SOURCE_SILENCE;
  dvr_wave wave;
  int play_length = 0;
  int play_index = -1;
  real play_sigma = 0.0;
  longint play_start_cycle = 0;
  longint play_start_sample = 0;
  longint play_ticket = 0;

  // Idle air between playbacks
  real idle_sigma = 0.0;

  // A wave starts only on a set whose count from align_origin is a multiple
  // of align_sets, and idle air fills the sets before it. The top-level
  // harness uses this in narrow mode, where the model decimates a wave from
  // its first sample.
  int align_sets = 1;
  longint align_origin = 0;

  // DC offset per chain in LSB, added after the gain and before quantization.
  // +dc_offset=N sets up to N LSB on every rail, with its own sign and size.
  localparam real DC_PATTERN_I[4] = '{1.0, -0.75, 0.5, -1.0};
  localparam real DC_PATTERN_Q[4] = '{-0.5, 1.0, -1.0, 0.75};
  real dc_i[NUM_CHAINS];
  real dc_q[NUM_CHAINS];

  // Offset slope per chain in LSB per gain step from gain 64, which moves the
  // offset with the gain as the LO leakage of a real transceiver does. The
  // ramp after a gain change moves it as well. +dc_slope=N sets up to N/10
  // LSB per step on every rail, with a pattern of its own.
  localparam real SLOPE_PATTERN_I[4] = '{-0.5, 1.0, 0.75, -1.0};
  localparam real SLOPE_PATTERN_Q[4] = '{1.0, 0.5, -1.0, -0.75};
  real dc_slope_i[NUM_CHAINS];
  real dc_slope_q[NUM_CHAINS];

  // Cycles between sets. A bench that feeds the narrow-mode rate directly sets
  // 6 before playing, and the gain ramp then keeps its 0.8 us in 8 sets.
  int set_cycles = CYCLES_PER_SAMPLE;

  // Strobe placement per chain within the three-cycle slot
  int skew[NUM_CHAINS];
  int jitter = 0;
  dvr_random jitter_random = new(32'h51AB_0001);
  dvr_random noise_random = new(32'h0A15_E001);

  // Gain state, in gain index units
  bit gain_known = 0;
  int gain_target = 0;
  real gain_now = 0.0;
  real ramp_from = 0.0;
  int ramp_step = SETTLE_SAMPLES;
  int ramp_sets = SETTLE_SAMPLES;

  // Statistics
  longint cycle = 0;
  longint samples_launched = 0;
  longint clipped[NUM_CHAINS];
  longint railed[NUM_CHAINS];
  gain_change_t gain_history[$];

  int phase = 0;
  int offset[NUM_CHAINS];
  logic [SAMPLE_W-1:0] pending_i[NUM_CHAINS];
  logic [SAMPLE_W-1:0] pending_q[NUM_CHAINS];

  initial begin
    int dc_offset;
    int dc_slope;
    foreach (skew[c]) skew[c] = 0;
    dc_offset = 0;
    dc_slope  = 0;
    void'($value$plusargs("dc_offset=%d", dc_offset));
    void'($value$plusargs("dc_slope=%d", dc_slope));
    foreach (dc_i[c]) dc_i[c] = real'(dc_offset) * DC_PATTERN_I[c%4];
    foreach (dc_q[c]) dc_q[c] = real'(dc_offset) * DC_PATTERN_Q[c%4];
    foreach (dc_slope_i[c]) dc_slope_i[c] = real'(dc_slope) / 10.0 * SLOPE_PATTERN_I[c%4];
    foreach (dc_slope_q[c]) dc_slope_q[c] = real'(dc_slope) / 10.0 * SLOPE_PATTERN_Q[c%4];
    if (dc_offset != 0) $display("xcvr: DC offset of up to %0d LSB on every rail", dc_offset);
    if (dc_slope != 0)
      $display("xcvr: DC offset moving by up to %.1f LSB per gain step", real'(dc_slope) / 10.0);
    foreach (offset[c]) offset[c] = 0;
    clear_statistics();
    adc_valid = '0;
    adc_i = '0;
    adc_q = '0;
  end

  // Queueing
  function automatic longint enqueue(source_e source, dvr_wave data, int length, real sigma);
    tickets_issued++;
    queue_kind.push_back(source);
    queue_wave.push_back(data);
    queue_length.push_back(length);
    queue_sigma.push_back(sigma);
    queue_ticket.push_back(tickets_issued);
    return tickets_issued;
  endfunction

  task automatic wait_ticket(longint ticket);
    while (tickets_done < ticket) @(negedge clk);
  endtask

  task automatic play(dvr_wave data);
    longint ticket;
    if (data.chains > NUM_CHAINS)
      $display("xcvr: wave has %0d chains, playing the first %0d", data.chains, NUM_CHAINS);
    ticket = enqueue(SOURCE_WAVE, data, data.samples, 0.0);
    wait_ticket(ticket);
  endtask

  task automatic play_file(string path);
    dvr_wave data = new();
    string   error;
    error = data.read(path);
    if (error != "") test_fail(error);
    play(data);
  endtask

  // Complex Gaussian noise, sigma per real dimension in full-scale units at gain 64
  task automatic play_noise(int samples, real sigma);
    longint ticket;
    ticket = enqueue(SOURCE_NOISE, null, samples, sigma);
    wait_ticket(ticket);
  endtask

  task automatic play_silence(int samples);
    longint ticket;
    ticket = enqueue(SOURCE_SILENCE, null, samples, 0.0);
    wait_ticket(ticket);
  endtask

  function automatic void clear_statistics();
    foreach (clipped[c]) clipped[c] = 0;
    foreach (railed[c]) railed[c] = 0;
    gain_history.delete();
  endfunction

  function automatic longint total_clipped();
    longint total = 0;
    foreach (clipped[c]) total += clipped[c];
    return total;
  endfunction

  function automatic void print_gain_history();
    foreach (gain_history[i])
    $display(
        "xcvr: cycle %0d set %0d gain %0d",
        gain_history[i].cycle,
        gain_history[i].set_index,
        gain_history[i].gain
    );
  endfunction

  // Next source sample, in full-scale units before gain
  function automatic void source_sample(int chain, output real re, output real im);
    re = 0.0;
    im = 0.0;
    if (playing && kind == SOURCE_WAVE) begin
      if (chain < wave.chains) begin
        re = wave.re(play_index, chain);
        im = wave.im(play_index, chain);
      end
    end else begin
      real sigma;
      sigma = (playing && kind == SOURCE_NOISE) ? play_sigma : idle_sigma;
      if (sigma > 0.0) begin
        re = sigma * noise_random.gauss();
        im = sigma * noise_random.gauss();
      end
    end
  endfunction

  function automatic logic [SAMPLE_W-1:0] quantize(real value, real scale, real dc, inout bit clip);
    real scaled;
    scaled = value * scale + dc;
    if (scaled >= real'(CODE_MAX) + 0.5) begin
      clip = 1;
      return SAMPLE_W'(CODE_MAX);
    end
    if (scaled <= real'(CODE_MIN) - 0.5) begin
      clip = 1;
      return SAMPLE_W'(CODE_MIN);
    end
    return SAMPLE_W'(int'(scaled));
  endfunction

  function automatic bit at_rail(logic [SAMPLE_W-1:0] code);
    return code == SAMPLE_W'(CODE_MAX) || code == SAMPLE_W'(CODE_MIN);
  endfunction

  // The gain is taken at the falling edge that launches a sample set. A new
  // index starts a 0.8 us ramp (16 sets at 20 MS/s) from the gain applied to the
  // previous set, so the first set after the change has moved 1/16 of the way
  // and the 16th is settled.
  function automatic void update_gain();
    ramp_sets = SETTLE_SAMPLES * CYCLES_PER_SAMPLE / set_cycles;
    if (ramp_sets < 1) ramp_sets = 1;
    if (!gain_known) begin
      gain_known  = 1;
      gain_target = int'(rf_gain);
      gain_now    = real'(gain_target);
      ramp_step   = ramp_sets;
      gain_history.push_back('{cycle, samples_launched, gain_target});
    end else if (int'(rf_gain) != gain_target) begin
      ramp_from   = gain_now;
      gain_target = int'(rf_gain);
      ramp_step   = 0;
      gain_history.push_back('{cycle, samples_launched, gain_target});
    end
    if (ramp_step < ramp_sets) begin
      ramp_step++;
      gain_now = ramp_from + (real'(gain_target) - ramp_from) * real'(ramp_step) / real'(ramp_sets);
    end else begin
      gain_now = real'(gain_target);
    end
  endfunction

  function automatic bit start_allowed();
    if (queue_kind[0] != SOURCE_WAVE || align_sets <= 1) return 1;
    return (samples_launched - align_origin) % longint'(align_sets) == 0;
  endfunction

  function automatic void next_source();
    if (playing) begin
      play_index++;
      if (play_index >= play_length) begin
        playing      = 0;
        play_index   = -1;
        tickets_done = play_ticket;
      end
    end
    if (!playing && queue_kind.size() > 0 && start_allowed()) begin
      kind              = queue_kind.pop_front();
      wave              = queue_wave.pop_front();
      play_length       = queue_length.pop_front();
      play_sigma        = queue_sigma.pop_front();
      play_ticket       = queue_ticket.pop_front();
      play_index        = 0;
      play_start_cycle  = cycle;
      play_start_sample = samples_launched;
      playing           = play_length > 0;
      if (!playing) tickets_done = play_ticket;
    end
  endfunction

  function automatic int strobe_offset(int chain);
    int position;
    position = skew[chain];
    if (jitter > 0) position += jitter_random.range(-jitter, jitter);
    if (position < 0) position = 0;
    if (position > set_cycles - 1) position = set_cycles - 1;
    return position;
  endfunction

  always @(posedge clk) cycle++;

  // Sample slots. Testbench signals change on the falling edge with blocking
  // assignments. Verilator's assertions can see a half-updated set of signals
  // that a timing process assigned on the rising edge, and nonblocking updates
  // from such a process on the falling edge were seen late by the design.
  initial begin
    forever begin
      @(negedge clk);

      if (phase == 0) begin
        real scale;
        next_source();
        update_gain();
        scale = FULL_SCALE * (10.0 ** ((gain_now - REFERENCE_GAIN) / 20.0));
        for (int c = 0; c < NUM_CHAINS; c++) begin
          real re;
          real im;
          bit  clip;
          clip = 0;
          source_sample(c, re, im);
          pending_i[c] =
              quantize(re, scale, dc_i[c] + dc_slope_i[c] * (gain_now - REFERENCE_GAIN), clip);
          pending_q[c] =
              quantize(im, scale, dc_q[c] + dc_slope_q[c] * (gain_now - REFERENCE_GAIN), clip);
          if (clip) clipped[c]++;
          if (at_rail(pending_i[c]) || at_rail(pending_q[c])) railed[c]++;
          offset[c] = strobe_offset(c);
        end
        samples_launched++;
      end

      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (offset[c] == phase) begin
          adc_valid[c] = 1'b1;
          adc_i[c] = pending_i[c];
          adc_q[c] = pending_q[c];
        end else begin
          adc_valid[c] = 1'b0;
        end
      end

      phase = (phase + 1) % set_cycles;
    end
  end

endmodule
