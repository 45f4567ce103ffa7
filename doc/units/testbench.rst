Testbench
=========

The top-level testbench is built around ``dvr_rx_harness``, a module without ports that
instantiates ``dvr_rx`` with its two build parameters and connects it by name to a
transceiver model, an AXI4-Stream host model, an APB driver and a cycle watchdog. The bound
checker ``dvr_rx_chk`` watches the ports of ``dvr_rx`` in every test that compiles it. A
top-level test is a small module ``tb_<test>`` that instantiates the harness and calls its
tasks. The stimulus and the expected records come from the reference model, which writes one
folder per case, and a plan file lists the folders a test plays in order. Everything is plain
SystemVerilog with classes, mailboxes and tasks, and random numbers come from ``$urandom`` on
fixed seeds.

.. list-table:: Components
   :header-rows: 1
   :widths: 28 72

   * - File
     - Contents
   * - ``dv/lib/dvr_tb_pkg.sv``
     - record decoding, readers for ``wave.txt`` and ``expect.txt``, the scoreboard, random
       helpers and the ``TEST PASSED``/``TEST FAILED`` verdict
   * - ``dv/lib/dvr_xcvr_model.sv``
     - transceiver model
   * - ``dv/lib/dvr_axis_host.sv``
     - AXI4-Stream host model
   * - ``dv/lib/dvr_apb_driver.sv``
     - APB4 requester
   * - ``dv/lib/dvr_watchdog.sv``
     - cycle watchdog
   * - ``dv/lib/dvr_rx_harness.sv``
     - the harness
   * - ``dv/chk/dvr_rx_chk.sv``
     - port checker of ``dvr_rx`` and its ``bind``
   * - ``model/dvr_model/cases.py``
     - named cases of the model and the writers of the case files
   * - ``dv/tb/top_e2e/``
     - the top-level bench, its scenarios (``gen.py``) and the runner for long scenarios
       (``extra.py``)

A top-level test that plays a plan looks like this::

    dvr_rx_harness #(.NUM_CHAINS(NUM_CHAINS), .NUM_STREAMS(NUM_STREAMS)) harness ();

    initial begin
      int mismatches;
      harness.reset();
      harness.run_plan(outdir(), mismatches);
      if (mismatches != 0) test_fail("packets differ from the model");
      test_pass();
    end

Every case switches the receiver on through its own ``config.txt``, so the test does not
write ``CTRL`` itself.

Clocking convention
-------------------

The clock runs at 60 MHz. Every signal that the testbench drives into ``dvr_rx`` changes on
the falling edge of ``clk`` with a blocking assignment, and the testbench samples outputs on
the rising edge. We do it this way because Verilator 5.052 showed two problems with timing
processes that drive on the rising edge: concurrent assertions saw a half-updated set of
signals, and nonblocking assignments made on the falling edge reached the design late. Tasks
that drive the bus start on a falling edge and return on one, so they can be called back to
back.

Harness tasks
-------------

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Task
     - Action
   * - ``reset(cycles, align_strobe)``
     - ``assert_reset`` then ``release_reset``
   * - ``assert_reset()``
     - drives ``rst_n`` low on the next falling edge
   * - ``release_reset(cycles, align_strobe)``
     - releases ``rst_n`` after the given cycles and returns on that edge, so an access
       started right after the call lands in the first cycle out of reset. With
       ``align_strobe`` that cycle also carries a sample strobe. The record tallies of the
       counter check start again from zero.
   * - ``run_case(dir, mismatches, drain_cycles, tail_cycles)``
     - applies ``config.txt`` if present, loads ``expect.txt`` and ``wave.txt``, plays the
       wave and scores every packet the host collects. It stops once all expected packets
       have arrived and ``tail_cycles`` (2,000) more have passed, or ``drain_cycles``
       (20,000 by default) plus the tail after the wave. It returns the number of
       mismatches.
   * - ``run_plan(dir, mismatches)``
     - runs every case folder of ``dir/plan.txt`` in order through ``run_case``, then
       ``check_counters``, and adds the mismatches of both and one more if the host saw framing
       errors
   * - ``check_counters(mismatches)``
     - reads ``STATUS``, the counters and ``IRQ_STATUS`` and compares them with the records
       seen since the last reset
   * - ``wait_cycles(n)``
     - waits n falling edges

The harness also keeps the time base of the record. Cycle 0 is the first cycle out of reset,
and ``run_case`` converts the STF start of every expected packet into a cycle for the
detection time check. Sequence numbers are expected to start at the number of records since
the last reset. ``run_case`` stops the test if the wave has a different number of chains
from the build.

Besides the scoreboard, ``run_case`` checks two things on every record. The record's
``GAIN`` must have been driven on ``rf_gain``, either as the gain in effect at the detection
or as a change between the detection and the first beat of the packet. The detection cycle
is taken from ``DET_TIME`` of the record. A change noted up to four cycles ahead of it still
counts, because the transceiver notes a new index only at its next sample set. Each failure
adds one mismatch. For a decoded packet with payload, ``run_case`` also measures the latency
(see below).

Case files
----------

``cases.write_sequence`` in the model builds each case of a scenario with a fixed seed, runs
the model receiver on it, and writes one folder per case (``case00``, ``case01`` and so on)
and a ``plan.txt`` that lists them. Generation stops with an error if the model does not
give the causes the scenario asks for, by default one decoded packet with the sent payload for
every packet sent. A folder holds three files.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - File
     - Contents
   * - ``config.txt``
     - ``write <address> <data>`` lines in hex, performed in order by ``apply_config``. The
       model writes ``CTRL`` with ``ENABLE``, ``NARROW`` and ``CHAIN_MASK`` because
       ``ENABLE`` resets to 0. Lines starting with ``#`` are skipped.
   * - ``wave.txt``
     - the capture, described under the transceiver model below
   * - ``expect.txt``
     - one block per record the model receiver gives, in detection order

Here is the ``smoke`` scenario of the small build. Its ``plan.txt`` reads::

    case00 1000 0 20000 0.000707107 0
    case01 1000 0 20000 0.000707107 0

``case00/config.txt`` switches the receiver on with chains 0 and 1 enabled::

    write 004 00000031

and ``case00/expect.txt`` reads as follows, with the 100 payload bytes left out::

    packets 1
    packet 0 start 400
    fields 100 0 1 0 0 4 0
    result 0 1 1 100
    rssi -28 -30 -128 -128
    sinr 139 0 0 0
    cfo -50 sco 17
    header 02000064
    symbols 34
    slips 0
    gain 72
    air 400 3679
    payload 100
    ...
    end

A block of ``expect.txt`` starts with ``packet <index> start <sample>``, where the start is
the first sample of the short training in ``wave.txt``. Then come six fixed lines: ``fields``
(LENGTH, MCS, N_ss, SGI, BF, SEED and the narrow flag), ``result`` (cause, header CRC ok,
payload CRC ok and delivered bytes), ``rssi`` for four chains, ``sinr`` for four streams and
``cfo <n> sco <n>`` in record units. Optional lines follow, and then ``payload <bytes>`` with
up to 32 bytes in hex per line and ``end``. A ``result`` line that carries a fifth word
(``transmitter``) comes from a prediction made without the model receiver, and such files
have no optional lines. The reader skips the optional lines that are absent, and the checks
that need them are left out.

.. list-table:: Optional lines of ``expect.txt``
   :header-rows: 1
   :widths: 26 74

   * - Line
     - Meaning
   * - ``header <hex>``
     - record word 2 as the model decoded it, 0 when the header was never reached
   * - ``symbols <n>``
     - data symbols the model counted (``DATA_SYMS``)
   * - ``slips <n>``
     - net sample slips of the model (``SLIPS``)
   * - ``gain <n>``
     - the gain index that puts the strongest chain of the model's RSSI at ``AGC.TARGET``
       (20 dB) below full scale, limited to 0 to 127
   * - ``air <first> <last>``
     - first and last sample of the packet in ``wave.txt``
   * - ``truncated <min> <max>``
     - the packet must be flagged truncated with ``min`` to ``max`` payload bytes. A
       scenario adds it where the buffer rule predicts truncation.
   * - ``reach <n>``
     - a signal-loss record may deliver up to n bytes, of which only the expected payload
       is compared, as the Interface page gives for cause 5
   * - ``flush <point>``
     - where the record must show the packet was closed: ``acquisition`` (no header),
       ``header`` (cause 2 or 3), ``training`` (header and no data symbol), ``payload``, or
       ``none`` for a packet that decodes. The harness counts any other point as a mismatch.
       ``preempt_phases`` writes it for its stream-training arrival.

A packet block may be followed by ``alternate <index> start <sample>`` blocks of the same
index, laid out as the packet block. Each holds the model's record of that packet with its
fine boundary forced to another candidate, written where the model's own boundary sits on a
tie of the matched filter (Test plan, Boundary ties). They carry the packet's ``truncated``
and ``flush`` lines as well.

After the last block the file may end with ``lost <n>``, the detections that the scenario's
buffer rule loses for lack of record space. Such a detection leaves no record, so it has no
block. ``run_case`` adds n to the lost detections since the last reset, and
``check_counters`` then expects that sum in ``CNT_LOST_DET``. The ``stall_2ms`` and
``stall_full`` scenarios write the line, and a file without it means no lost detection.

A line of ``plan.txt`` holds the folder, the host's ready probability in 1/1000, a stall in
cycles from the start of the case, the drain limit in cycles, the noise sigma of the case and
the half-band phase of its wave (0 or 1, see the Test plan page). Lines with fewer than four
fields are skipped, a phase other than 0 or 1 fails the test, and a plan without a case fails
the test.

Plans, noise and counters
-------------------------

``run_plan`` sets the host's backpressure for each case, seeded with the case number, starts
the stall and calls ``run_case``. When the plan line gives a sigma, the transceiver plays
noise of that sigma between and after the captures. The capture already carries noise at the
same level, and we keep the air noisy between cases because exact zeros never reach a real
receiver. The noise stays on for the rest of the test.

After the last case, ``run_plan`` lets the host take every beat and calls
``check_counters``, which reads the registers below and counts one mismatch for each that
differs. The records are those the host collected since the last reset.

.. list-table:: Counter check
   :header-rows: 1
   :widths: 36 64

   * - Register
     - Expected
   * - ``STATUS``
     - ``IN_FLIGHT`` and ``OUT_WORDS`` 0
   * - ``CNT_DET``, ``CNT_RECORD``
     - the number of records
   * - ``CNT_ACQ_TIMEOUT`` to ``CNT_INTERNAL``
     - the records with causes 1 to 8
   * - ``CNT_PAY_CRC``
     - records with cause 0 whose payload CRC was checked and failed
   * - ``CNT_TRUNC``
     - records flagged truncated
   * - ``CNT_LOST_DET``
     - the sum of the ``lost`` lines
   * - ``CNT_DROP``
     - 0
   * - ``CNT_FFT_OVF``
     - 0, read only with ``+no_fft_overflow``
   * - ``CNT_LONG_PLATEAU``
     - N, read only with ``+long_plateaus=N``
   * - ``IRQ_STATUS``
     - ``RECORD``, ``HDR_CRC``, ``PAY_CRC`` and ``TRUNCATED`` set exactly when a matching
       record was seen, ``ABORT`` exactly when a record has a cause other than 0 and 2,
       ``LOST_DET`` exactly when ``CNT_LOST_DET`` is expected above 0, and ``DROPPED``
       clear. ``FFT_OVERFLOW`` is not predicted and is masked, except that
       ``+no_fft_overflow`` requires it clear.

Latency
-------

The latency of a packet runs from its last sample to its last payload byte. It ends in the
host cycle in which the last payload beat was taken. It starts one cycle after the transceiver
launched the sample ``last`` of the ``air`` line, which happens ``3 x last`` cycles after the
first set of the wave, because the design takes a set on the edge after its launch. The harness
finds the expected packet by comparing record word 2 with the ``header`` line of the expected
packets that have cause 0 and an ``air`` line, so an extra or missing record ahead of a packet
does not shift its figure. Records with another cause, without payload or without a match are
not measured.

Every figure is printed as ``latency <case> packet <n>: <cycles> cycles, <us> us`` and kept
in the harness. ``tb_top_e2e`` compares them with the limit in the ``latency``,
``latency_full`` and ``max_packet`` scenarios, 1,200 cycles (20 us) unless
``+latency_limit`` is given. A figure above the limit is a mismatch, and a run without any
figure fails.

Transceiver model
-----------------

A wave is read from a ``wave.txt`` by ``dvr_wave``. The file starts with the line
``chains N samples M`` and then holds M lines of 2N numbers, the real and imaginary parts of
chains 0 to N-1 for one sample set, in units of ADC full scale at gain 64 (the Air interface
page gives the levels). The model writes it with ``cases.write_wave``, and every bench that
plays model waveforms reads it through ``dvr_wave`` and plays it through this model, so the
benches and the top-level tests share one reader and one gain law. ``dvr_wave.read`` rejects a
file without the first line. Set n of the wave is the n-th set the model launches after
``play`` starts, so a bench that numbers the sets of its unit from reset finds the wave's set
0 as the set launched while ``play_index`` is 0.

The model plays queued sources one after the other and fills the gaps with silence, or with
noise when ``idle_sigma`` is set, so the air never stops. A sample set is launched every third
cycle with the strobes of all chains in the same cycle. For every chain and sample it computes

  code = clip(round(2048 x 10^((g - 64) / 20) x), -2048, 2047)

for I and Q, where round() goes half away from zero. The gain g is read from ``rf_gain`` on
the edge that launches a set. A new index starts a ramp from the gain applied to the previous
set, linear in dB over 16 sets, so the first set after the change has moved 1/16 of the way
and the 16th is at the new gain. A change during a ramp starts a new ramp from where the gain
is.

A bench can set a DC offset per chain and rail in LSB (``dc_i``, ``dc_q``, 0 by default),
which is added to 2048 x 10^((g - 64) / 20) x before rounding and clipping, so it does not
scale with the gain, as the offset of a real converter path would not. A slope per chain and
rail (``dc_slope_i``, ``dc_slope_q``, in LSB per gain step, 0 by default) adds
slope x (g - 64) to it, with g the gain of the set as it ramps, which is how the LO leakage of
a real transceiver moves with its gain. ``+dc_offset=N`` sets up to N LSB on every rail and
``+dc_slope=N`` up to N/10 LSB per step, each rail with its own sign and size from a fixed
pattern.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Member
     - Use
   * - ``play(wave)``, ``play_file(path)``
     - plays a ``wave.txt``. Chains beyond ``NUM_CHAINS`` are left out, missing chains are
       silent.
   * - ``play_noise(samples, sigma)``
     - complex Gaussian noise, sigma per real dimension in full-scale units at gain 64
   * - ``play_silence(samples)``
     - zeros
   * - ``skew[c]``, ``jitter``
     - strobe cycle of chain c within the three-cycle slot (0 to 2), and a random offset of
       up to ``jitter`` cycles added per set and chain, limited to the slot
   * - ``set_cycles``
     - cycles per set, 3 by default. A unit bench that feeds the narrow-mode rate after an
       ideal decimator sets 6 before it plays, and the gain ramp then takes 8 sets, which is
       still 0.8 us.
   * - ``clipped[c]``
     - sets in which I or Q was clipped
   * - ``railed[c]``
     - sets in which I or Q is at -2048 or 2047, the count ``CNT_SAT`` should show
   * - ``gain_history``
     - cycle, set index and new index of every gain change
   * - ``play_index``, ``play_start_cycle``
     - position in the current source and the cycle of its first set

AXI4-Stream host model
----------------------

The host drives ``tready`` from a random draw with probability ``ready_permille`` / 1000 in
every cycle, set with ``set_backpressure(permille, seed)``. ``stall(n)`` holds ``tready`` low
for n cycles before the random draws resume. Every accepted beat goes to the packet being
collected, and a packet is handed to the ``packets`` mailbox when its eighth record word or
any beat with ``tlast`` arrives. Each packet carries its payload bytes, its record words, the
decoded record, a list of framing errors and the host cycles of its first beat, its last payload
beat and its last beat. The host flags these cases:

- a payload beat after a record word,
- a payload ``tkeep`` that is not 0x1, 0x3, 0x7 or 0xF, or a payload beat after a partial one,
- ``tlast`` on a payload beat or on any record word but the eighth,
- an eighth record word without ``tlast``,
- a record word with ``tkeep`` other than 0xF.

A reset drops the packet being collected, as the Interface page requires of the host, and
beats seen while ``rst_n`` is low are counted in ``reset_beats`` and not used.

APB driver
----------

``access`` drives the setup phase at once, the access phase one cycle later, and takes the
response on the first rising edge with ``pready`` high. An access waits through a reset of the
receiver, and cycles in reset are not counted as wait states. More than 64 wait states fail the
test. ``write`` and ``read`` fail the test on ``PSLVERR``, ``write_expect_error`` and
``read_expect_error`` fail it without one, and ``read_check`` compares under a mask.
``apply_config(path)`` performs the ``write`` lines of a ``config.txt`` in order. Reads drive
``pstrb`` to 0.

Scoreboard
----------

``dvr_scoreboard`` compares collected packets with ``expect.txt`` in order and counts every
difference as a mismatch. ``report`` adds one mismatch for missing packets and prints the
summary. The part of a rule that names an optional line applies only when the packet has
that line. A packet with alternate blocks is compared with the one block, its own or an
alternate, whose SCO lies nearest the record's, the packet's own on equal distance, and every
rule below then applies to that block alone. The scoreboard prints the choice and counts
such packets in its summary.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Field
     - Rule
   * - framing
     - no framing error on the packet
   * - mark, reserved bits
     - 0xA, and 0 in every reserved field
   * - sequence number
     - consecutive from the first expected value
   * - cause, header CRC ok, payload CRC ok
     - exact
   * - payload CRC checked
     - set exactly when the expected cause is 0
   * - truncated
     - set when the packet has a ``truncated`` line and clear otherwise. With
       ``allow_truncation`` any packet may be truncated.
   * - header fields
     - LENGTH, MCS, N_ss, SGI, BF and SEED exact when the model's header CRC passed
   * - word 2
     - 0 for cause 1, and equal to the ``header`` line for every other cause
   * - DATA_SYMS
     - N_SYM of LENGTH, MCS and N_ss for a complete packet with cause 0, and 0 for causes 1
       to 3. A truncated packet with cause 0 must show the ``symbols`` line exactly, and
       causes 4 to 8 must be within 1 of it.
   * - BYTES
     - equal to the payload bytes delivered
   * - payload
     - for causes 0 to 3 exactly the expected bytes, with BYTES equal to the count of the
       ``result`` line. After causes 4 to 8 any whole-word prefix of the expected bytes is
       accepted, that is a multiple of 4 bytes and no more than expected (no more than the
       ``reach`` line where it is given). A truncated packet
       must deliver a multiple of 4 bytes within the bounds of its ``truncated`` line, and
       with ``allow_truncation`` any prefix. The delivered bytes must equal the expected ones
       as far as both go.
   * - RSSI
     - within ``rssi_tol`` (2 dB), 0x80 exactly for absent and disabled chains
   * - SINR
     - 0 for causes 1 to 3 and for unused streams, otherwise within ``sinr_tol`` (2 units)
       when the header CRC passed
   * - CFO, SCO
     - within ``cfo_tol_hz`` (2 kHz, converted with the mode's sample rate) and ``sco_tol``
       (33 units, 2 ppm) when the header CRC passed or the packet has a ``header`` line,
       because the model receiver gives its estimates for every cause. An
       acquisition-timeout record carries the coarse CFO alone and is held to
       ``coarse_cfo_tol_hz`` instead (2.6 kHz with four chains, 4.6 kHz with two, from the
       test plan)
   * - SLIPS
     - within ``slips_tol`` (1) of the ``slips`` line
   * - GAIN
     - within ``gain_tol`` (2) of the ``gain`` line. If that holds, GAIN must also be within 1
       of the same rule applied to the record's own RSSI (64 - 20 - the strongest RSSI,
       limited to 0 to 127), which is skipped when every chain is absent.
   * - detection time
     - between ``det_early`` (48) cycles before and ``det_late`` cycles after the STF start.
       ``det_late`` is 960 by default, the length of the short and long training, and 0
       turns the check off.

For example, a record with cause 4 whose model delivered 1,200 bytes passes with 0, 4 or
1,196 bytes matching the start of the expected payload, and fails with 1,201 or with 1,204.

Port checker
------------

``dvr_rx_chk`` is bound into every ``dvr_rx``. A failing property prints ``TEST FAILED`` and
stops the simulation.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Group
     - Properties
   * - reset
     - ``m_axis_tvalid`` and ``irq`` low and ``rf_gain`` 64 after a cycle with ``rst_n`` low
   * - known values
     - no X on ``m_axis_tvalid``, ``irq``, ``rf_gain``, on a valid beat, or on the APB response
       after the first reset
   * - gain range
     - ``rf_gain`` within ``GAIN_MIN`` to ``GAIN_MAX`` (0 to 127)
   * - AXI4-Stream
     - ``tvalid`` held and ``tdata``, ``tkeep``, ``tuser``, ``tlast`` stable until a transfer,
       ``tkeep`` 0xF on record words and contiguous on payload beats, ``tlast`` only with
       ``tuser``
   * - APB4 requester
     - setup followed by access, ``penable`` only with ``psel``, request stable during wait
       states, ``pstrb`` 0 on reads, ``penable`` low after a transfer
   * - APB4 completer
     - ``pready`` equal to ``rst_n``, ``pslverr`` only in an access phase, ``prdata`` 0 outside
       a read access phase and on a failed read
   * - DC relearn
     - after a detection or a lost detection, the internal ``dc_relearn`` by the second cycle
       with neither a packet on air nor a tail, or earlier on ``air_quiet``
       (``relearn_after_packet``), and otherwise only with a change of ``rf_gain``
       (``relearn_on_change``)

Note that X checks only bite in a four-state simulator. Verilator is two-state and replaces X
by random values, so there the reset values are what catches a missing reset.

Run-time options
----------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Option
     - Meaning
   * - ``+outdir=DIR``
     - folder of the case files (set by the runner)
   * - ``+scenario=NAME``
     - scenario of ``top_e2e``, also passed to ``gen.py``
   * - ``+chains=N``, ``+streams=N``
     - chains and streams of the model cases. The runner hands every option of a ``runs``
       line to ``gen.py``, and only ``gen.py`` reads these two.
   * - ``+max_cycles=N``
     - watchdog limit in cycles
   * - ``+host_ready=N``, ``+host_seed=S``
     - host ``tready`` probability in 1/1000 and its seed. ``run_plan`` sets the host for
       every case, so these have no effect in ``top_e2e``.
   * - ``+rssi_tol``, ``+sinr_tol``, ``+cfo_tol_hz``, ``+sco_tol``, ``+det_late``
     - scoreboard tolerances
   * - ``+latency_limit=N``
     - latency limit of ``top_e2e`` in cycles, 1,200 by default
   * - ``+no_fft_overflow``
     - the counter check also requires ``CNT_FFT_OVF`` at 0 and ``IRQ_STATUS.FFT_OVERFLOW``
       clear, for scenarios in which no FFT may overflow (``beamformed``, ``cover_cancel``)
   * - ``+long_plateaus=N``
     - the counter check also requires ``CNT_LONG_PLATEAU`` at N, the plateaus rejected for
       their length (``tone`` passes 1)
   * - ``+dc_offset=N``
     - DC offset of the transceiver model, N LSB scaled on each chain and rail by a fixed
       pattern of 0.5 to 1 with mixed signs (``interferer_dc`` passes 60)
   * - ``+records``
     - every record is printed with its fields, for scripts that gather figures over many
       packets (``sco_study`` in ``extra.py``)

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 14 70 16

   * - Test
     - Checks
     - Result
   * - xcvr
     - the transceiver model against codes from ``gen.py`` (NumPy): 480 sets of 4 chains at
       gains 0, 40, 58, 64, 70, 76 and 127, gain steps down, up twice, and during a ramp, every
       code exact, clipped and railed counts, gain history, strobes every 3 cycles on all
       chains, fixed skew, jitter, noise mean and power, silence. Then a 400-set wave written
       by the model's ``cases.write_wave`` (short training, a stretch through full scale,
       noise) is read by ``dvr_wave`` and played at gain 58 with a step to 76 at set 150 and
       at gain 70, and every code is compared with codes computed from the same file.
     - passes
   * - host
     - 300 random packets of 1 to 64 bytes under 60% ready and stalls, payload and every
       record field against the packed record they were built from; nine framing faults each
       flagged, with a clean packet after each; 40 packets from ``expect.txt`` through the
       scoreboard with no mismatch, then again with one fault per packet, where a fault at
       the edge of a tolerance must not count and every other fault must count once
     - passes
   * - top_reset
     - both builds: outputs after reset, stream idle and ``irq`` low, an APB access, a sample
       strobe and ``tready`` in the first cycle after each of three resets, a reset in the
       access phase of a read under noise and backpressure, and an empty case through
       ``run_case``. Reset values of ``ID``, ``CTRL``, ``STATUS``, ``AGC``, ``IRQ_STATUS``,
       ``IRQ_ENABLE`` and ``CNT_DROP`` and ``PSLVERR`` on unmapped offsets and read-only
       registers are checked against the register map.
     - passes in both builds
   * - top_e2e
     - the top-level scenarios below, 25 in CI, all but ``max_packet`` in both builds
     - ``order``, ``cover_cancel``, ``stray``, ``signal_loss`` and ``slip`` fail in both
       builds, ``latency`` and ``false_trigger_drain`` in one, for the reasons the test plan
       gives, and the others pass.

The tests run with ``python3 dv/run_tests.py xcvr host top_reset top_e2e top_targets``.

Top-level scenarios
-------------------

The top-level scenarios share one bench, ``dv/tb/top_e2e``, so that each build is compiled
once. ``tb_top_e2e`` resets the receiver, runs the plan that ``gen.py`` wrote for
``+scenario`` and then checks the latency figures of the latency scenarios and
``max_packet``. A case is named ``top_e2e.<scenario>_<build>`` with the build ``large``
(4 chains, 4 streams) or ``small`` (2 chains, 2 streams), for example
``top_e2e.order_small``. The CI scenarios are
listed in ``dv/tb/top_e2e/runs``. Unless the table says otherwise, every packet is sent with
one stream, the long guard and 100 bytes at MCS 4 in normal mode, at -30 dBFS per chain and
30 dB above the noise in 50 ns multipath, with 400 samples of noise on either side, and the
host takes every beat.

.. list-table::
   :header-rows: 1
   :widths: 16 14 70

   * - Scenario
     - Run by
     - Contents
   * - ``smoke``
     - CI
     - one 100-byte packet at MCS 0 and one at MCS 7
   * - ``mcs``
     - CI
     - nine packets covering every MCS, both guards and both modes, from 5 to 4,095 bytes
   * - ``mcs_full``
     - ``make sweep``
     - every MCS, guard and mode at 5, 100, 1,500 and 4,095 bytes, 128 packets, every
       narrow-mode one on both half-band phases, 192 cases in all. A draw that the
       model itself cannot decode is redrawn with another seed, up to three times, because the
       payload is compared with the model.
   * - ``short_guard``
     - CI
     - six packets with the short guard, whose first data windows lie ahead of the header
       result, from one data symbol at MCS 7 and MCS 3 to 700 bytes at MCS 1, in both modes
   * - ``header_errors``
     - CI
     - a header CRC failure and four unsupported headers (MCS 9, LDPC, SEED 0 and one stream
       more than the two enabled chains), each followed by a packet that decodes
   * - ``back_to_back``
     - CI
     - three bursts with packets 40 samples (2 us, the re-arm time) apart. Six 300-byte
       packets at MCS 5 are taken at 35% ready, four 1,000-byte packets at MCS 2 with the
       short guard at full rate, and four 120-byte packets at MCS 6 in narrow mode at 50%
       ready.
   * - ``stall_8k``
     - CI
     - three 4,095-byte packets at MCS 7, 2,000 samples apart, with the host stalled until
       600 samples after the end of the second. The second must be truncated to exactly 4,000
       bytes, which is what the 2,048-word buffer leaves once the first packet and its record,
       the second's record and the 8 spare words are taken. The third must be complete.
   * - ``stall_2ms``
     - CI
     - forty 64-byte packets at MCS 4, 40 samples apart, while the host holds off for 120,000
       cycles (2 ms). Every packet must arrive complete.
   * - ``stall_full``
     - CI
     - five 4,095-byte packets at MCS 7, 2,000 samples apart, with the host stalled until 600
       samples after the end of the fourth. The buffer rule of the test plan truncates the
       second to 4,000 bytes, leaves the third its record without payload and loses the
       fourth's detection (``lost 1``). The fifth must be complete.
   * - ``order``
     - CI
     - a packet, a 160-sample burst of short training that times out, a packet, a short
       training 8 dB above the noise without long training that times out, and a packet, in
       normal and narrow mode. The records must show causes 0, 1, 0, 1 and 0. The small build
       uses other seeds because with two chains the model finds a fine boundary in the noise
       after a lone short training on most draws.
   * - ``high_snr``
     - CI
     - three packets at MCS 5, 1,000 samples apart, and one 300-byte packet at MCS 7 with the
       short guard in narrow mode, all 40 dB above the noise, one record each
   * - ``latency``
     - CI
     - MCS 7 at 40 dB with the short guard in normal mode, with 1 and ``NUM_STREAMS``
       streams, each as one data symbol and as 4,095 bytes. Draws the model
       cannot decode are redrawn up to five times, because the figure is about timing.
   * - ``latency_full``
     - ``make latency``
     - as ``latency`` for every stream count from 1 to ``NUM_STREAMS``, both guards and both
       modes, every narrow-mode packet on both half-band phases, 48 cases in the large build
       and 24 in the small one
   * - ``reset``
     - CI
     - three 600-byte packets at MCS 3, 200 samples apart, in noise with 60% ready, and a
       reset once 8 payload bytes of the second packet have reached the host. Then come the
       checks listed below, followed by one 100-byte packet at MCS 2 played through the plan.
   * - ``preempt``
     - CI
     - a packet preempted halfway through its payload by one 10 dB stronger, and a 600-byte
       packet at MCS 2 preempted by one 20 dB stronger that clips the converter. Each gives a
       cause-4 record with the bytes so far, then the stronger packet decodes.
   * - ``tone``
     - CI
     - a 1 ms tone at 1 MHz, 10 dB above the noise, then a packet. The tone must give one
       acquisition-timeout record and one rejected plateau (``+long_plateaus=1``), and the
       packet must decode.
   * - ``beamformed``
     - CI
     - beamformed packets from four transmit antennas, one stream at MCS 7 and MCS 3 and two
       streams at MCS 7 and MCS 5, with ``+no_fft_overflow``. Draws the model cannot decode
       are redrawn up to three times.
   * - ``cover_cancel``
     - CI
     - 400-byte 16-QAM packets with 2 and ``NUM_STREAMS`` streams on a channel with one path
       per antenna pair, delayed to undo the stream shifts and signed by the cover rows. The
       first stream-training symbol cancels on every chain whose cover row differs from the
       first, while the later training and the data add up there. Run with
       ``+no_fft_overflow``.
   * - ``max_packet``
     - CI, large build
     - one 4,095-byte packet with four streams at MCS 7 and the short guard, bit-exact and
       within the latency limit. Draws the model cannot decode are redrawn up to 20 times.
   * - ``late_detect``
     - CI
     - a stray burst at 30 dB that times out 140 and then 120 samples into a 300-byte packet's
       short training, so the packet is detected that late. Each case must give an
       acquisition-timeout record and the decoded packet.
   * - ``stray``
     - CI
     - the model's stray-trigger seeds 1 to 6 at 3 dB, a burst that times out followed by a
       packet. Every record is taken from the model receiver, which loses some packets for
       lack of a plateau in their own short training. The runs hold the record SCO to the 3 dB
       tolerance of the test plan (``+sco_tol=352`` with four chains, 554 with two).
   * - ``false_trigger_drain``
     - CI
     - the ``order`` sequence led by a 1,000-byte ``NUM_STREAMS``-stream packet at MCS 7 with
       the short guard, 40 dB above the noise (30 dB in the small build), with the false
       trigger's short training right after its end, so it is detected as soon as detection
       re-arms. The records must show causes 0, 1, 0, 1 and 0, or 0, 5, 0, 1 and 0 in the
       small build, where the model closes the false trigger on signal loss.
   * - ``saturation``
     - CI
     - a packet 30 dB over the AGC target followed by one at the usual level, in normal and
       narrow mode. Every enabled chain's ``CNT_SAT`` must be above 0, and all four packets
       must decode.
   * - ``singular``
     - CI
     - 300-byte packets at MCS 1 with 2 and ``NUM_STREAMS`` streams on a channel whose second
       column nearly equals the first on subcarriers 9 to 15, records and CRC results as the
       model's.
   * - ``signal_loss``
     - CI
     - the signal vanishes half way through an 800-byte MCS 3 payload and a third of the way
       through a 1,500-byte MCS 6 payload in narrow mode, each followed 2 us after the close
       by a packet that must decode. The first record has cause 5 with the bytes so far.
   * - ``slip``
     - CI
     - 1,500-byte BPSK packets at every combination of +-40 ppm and +-200 kHz, each with
       slips in its guard intervals, bit-exact with SLIPS and the other fields as the model's.
   * - ``header_rules``
     - CI
     - headers naming MCS 8, STBC, 40 MHz and LENGTH 4, each a cause-3 record with no
       payload followed by a packet that decodes.

The ``reset`` scenario checks, in order:

- an APB read of ``STATUS``, a sample strobe and ``tready`` in the first cycle after the
  reset, and ``STATUS`` at its reset value with no wait state,
- no partial packet kept by the host,
- the packets completed before the reset against the start of the expected packets, without
  the detection time check,
- no stream beat while the rest of the capture plays into the receiver, which is disabled
  after the reset,
- a record with sequence number 0 for the packet after the reset.

Long runs
---------

Scenarios too long for CI are run by ``extra.py``, which compiles both builds, runs every
scenario it is given in both and prints a ``PASS`` or ``FAIL`` line per case. It takes
``--build``, ``--jobs`` (2 by default) and ``--seed``, for example
``python3 dv/tb/top_e2e/extra.py --build build/extra latency_full``. Two make targets use it,
and neither runs in CI.

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - Target
     - Runs
     - Prints
   * - ``make latency``
     - ``latency_full`` in ``$(BUILD)/latency``
     - the case results and a table with the streams, guard, mode, bytes, MCS, cycles,
       microseconds and ``ok`` or ``OVER`` against 20 us for every case. A case without a
       figure shows ``none`` because its packet did not decode in order.
   * - ``make sweep``
     - ``mcs_full`` in ``$(BUILD)/sweep``
     - the case results

Both use ``JOBS`` parallel jobs, half the cores by default.

Target bench
------------

``dv/tb/top_targets`` measures the requirements' targets through the same harness. Its
``gen.py`` writes model captures with a ``sent.txt`` of packet starts, and
``tb_top_targets`` plays them, logs every record in ``got.txt`` and counts a record as a
packet's detection when it was detected between 16 samples before that packet's short
training and the end of its long training, and as a false trigger otherwise. Every run also
requires ``CNT_DET`` and ``CNT_RECORD`` equal to the records received, ``CNT_LOST_DET`` at 0
and no framing error. CI runs two cases per build, ``false_alarm`` with at most 5 false
triggers on 10 ms of noise and ``detect`` with at least 19 of 20 short MCS 0 packets detected
at 3 dB. The make targets ``detect``, ``offsets`` and ``impl_loss`` run ``extra.py`` in
``$(BUILD)/targets`` and print the detected fraction at 3 dB against 99%, the loss of
4,095-byte BPSK packets at +-200 kHz and +-40 ppm against zero offsets (0.5 dB allowed), and
the SNR at 10% PER of 200-byte MCS 7 packets with all streams against the model (1.0 dB
allowed).
