Testbench
=========

The top-level testbench is built around ``dvr_rx_harness``, a module without ports that
instantiates ``dvr_rx`` with its two build parameters and connects it by name to a
transceiver model, an AXI4-Stream host model, an APB driver and a cycle watchdog. The bound
checker ``dvr_rx_chk`` watches the ports of ``dvr_rx`` in every test that compiles it. A
top-level test is a small module ``tb_<test>`` that instantiates the harness and calls its
tasks. Everything is plain SystemVerilog with classes, mailboxes and tasks, and random numbers
come from ``$urandom`` on fixed seeds.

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

A test of the integrated receiver looks like this::

    dvr_rx_harness #(.NUM_CHAINS(NUM_CHAINS), .NUM_STREAMS(NUM_STREAMS)) harness ();

    initial begin
      int mismatches;
      harness.reset();
      harness.apb.write(12'h004, 32'h0000_00F1);
      harness.run_case(outdir(), mismatches);
      if (mismatches != 0) test_fail("packets differ from the model");
      test_pass();
    end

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
       ``align_strobe`` that cycle also carries a sample strobe.
   * - ``run_case(dir, mismatches, drain_cycles)``
     - applies ``config.txt`` if present, loads ``expect.txt`` and ``wave.txt``, plays the
       wave, scores every packet the host collects until all expected packets have arrived or
       ``drain_cycles`` (20,000 by default) have passed after the wave, and returns the number
       of mismatches
   * - ``wait_cycles(n)``
     - waits n falling edges

The harness also keeps the time base of the record. Cycle 0 is the first cycle out of reset,
and ``run_case`` converts the STF start of every expected packet into a cycle for the
detection time check. Sequence numbers are expected to start at the number of records since
the last reset.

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
decoded record and a list of framing errors. The host flags these cases:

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
summary.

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
     - clear, unless ``allow_truncation`` is set, in which case the payload may be a prefix
   * - header fields
     - LENGTH, MCS, N_ss, SGI, BF and SEED exact when the header CRC passed. Word 2 is 0 for
       cause 1.
   * - data symbols
     - N_SYM for cause 0, and 0 for causes 1 to 3
   * - payload
     - BYTES equals the bytes sent, and both equal the expected bytes exactly
   * - RSSI
     - within ``rssi_tol`` (2 dB), 0x80 exactly for absent and disabled chains
   * - SINR
     - 0 for causes 1 to 3 and for unused streams, otherwise within ``sinr_tol`` (2 units)
   * - CFO, SCO
     - when the header passed, within ``cfo_tol_hz`` (2 kHz, converted with the mode's sample
       rate) and ``sco_tol`` (33 units, 2 ppm)
   * - detection time
     - between ``det_early`` (48) cycles before and ``det_late`` (960) cycles after the STF
       start. A ``det_late`` of 0 turns the check off.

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
   * - ``+max_cycles=N``
     - watchdog limit in cycles
   * - ``+host_ready=N``, ``+host_seed=S``
     - host ``tready`` probability in 1/1000 and its seed
   * - ``+rssi_tol``, ``+sinr_tol``, ``+cfo_tol_hz``, ``+sco_tol``, ``+det_late``
     - scoreboard tolerances
   * - ``+stub_top``
     - see below

``+stub_top`` is for the early top level, whose APB port answers every access with
``PSLVERR``, also in reset, and which holds ``rf_gain`` at 0. It turns off the checker's
completer rules and the reset gain, and ``top_reset`` then expects ``PSLVERR`` on every access
instead of the register map. It must be removed from ``dv/tb/top_reset/runs`` once the
registers are wired into ``dvr_rx``.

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
       ``run_case``. Register values are checked against the register map without
       ``+stub_top``.
     - passes with ``+stub_top``

The tests run with ``python3 dv/run_tests.py xcvr host top_reset``.
