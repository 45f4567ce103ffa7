// Events and receiver state reported to the register block
interface dvr_stat_if;
  import dvr_pkg::*;

  localparam int IN_FLIGHT_W = 3;
  localparam int OUT_WORDS_W = 12;

  // Counter increments, one per event
  logic                   cnt_det;
  logic                   cnt_record;
  logic                   cnt_acq_timeout;
  logic                   cnt_hdr_crc;
  logic                   cnt_unsupported;
  logic                   cnt_preempt;
  logic                   cnt_sig_lost;
  logic                   cnt_pkt_timeout;
  logic                   cnt_disabled;
  logic                   cnt_internal;
  logic                   cnt_pay_crc;
  logic                   cnt_trunc;
  logic                   cnt_lost_det;
  logic                   cnt_long_plateau;
  logic                   cnt_fft_ovf;
  logic                   cnt_drop;
  logic [ MAX_CHAINS-1:0] cnt_sat;

  // Interrupt events
  logic                   irq_record;
  logic                   irq_hdr_crc;
  logic                   irq_pay_crc;
  logic                   irq_abort;
  logic                   irq_truncated;
  logic                   irq_lost_det;
  logic                   irq_dropped;
  logic                   irq_fft_overflow;

  // Receiver state
  logic                   armed;
  logic                   on_air;
  logic [IN_FLIGHT_W-1:0] in_flight;
  logic [     GAIN_W-1:0] gain;
  logic [OUT_WORDS_W-1:0] out_words;

  // Detection taken, loads the snapshot
  logic                   detect;

  modport src(
      output cnt_det,
      output cnt_record,
      output cnt_acq_timeout,
      output cnt_hdr_crc,
      output cnt_unsupported,
      output cnt_preempt,
      output cnt_sig_lost,
      output cnt_pkt_timeout,
      output cnt_disabled,
      output cnt_internal,
      output cnt_pay_crc,
      output cnt_trunc,
      output cnt_lost_det,
      output cnt_long_plateau,
      output cnt_fft_ovf,
      output cnt_drop,
      output cnt_sat,
      output irq_record,
      output irq_hdr_crc,
      output irq_pay_crc,
      output irq_abort,
      output irq_truncated,
      output irq_lost_det,
      output irq_dropped,
      output irq_fft_overflow,
      output armed,
      output on_air,
      output in_flight,
      output gain,
      output out_words,
      output detect
  );

  modport dst(
      input cnt_det,
      input cnt_record,
      input cnt_acq_timeout,
      input cnt_hdr_crc,
      input cnt_unsupported,
      input cnt_preempt,
      input cnt_sig_lost,
      input cnt_pkt_timeout,
      input cnt_disabled,
      input cnt_internal,
      input cnt_pay_crc,
      input cnt_trunc,
      input cnt_lost_det,
      input cnt_long_plateau,
      input cnt_fft_ovf,
      input cnt_drop,
      input cnt_sat,
      input irq_record,
      input irq_hdr_crc,
      input irq_pay_crc,
      input irq_abort,
      input irq_truncated,
      input irq_lost_det,
      input irq_dropped,
      input irq_fft_overflow,
      input armed,
      input on_air,
      input in_flight,
      input gain,
      input out_words,
      input detect
  );
endinterface
