Implementation results
======================

Both builds of the receiver are synthesized and timed whole in IHP SG13G2, the netlists are
simulated at gate level, and layout runs unit by unit. These runs are started by hand and are
not part of CI. How the synthesis step folds and maps the design, and how its report counts
cells, is given in the Microarchitecture page under Synthesis.

Synthesis
---------

``make synth`` takes both builds through the OpenROAD flow's elaboration and one Yosys run
per unique module, then times each netlist with OpenSTA at the slow (1.08 V, 125 C) and fast
(1.32 V, -40 C) corners. Every module keeps its hierarchy and multipliers are Booth-mapped.

The builds below were synthesized and timed on this tree, with the reset timed and hold
repaired before timing (Microarchitecture, Synthesis), on an eight-core machine that also ran
a layout, the target runs and a gate-level build. With ``SYN_JOBS=3`` and no module netlist
reused, the large build took 6 minutes of synthesis and 45 of timing, most of the timing in
the hold repair, and the small build 4 and 16. ``make synth`` fails on
the large build's area (see Area). The unit table further down is from an earlier run of the
large build.

.. list-table:: Builds on this tree
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Large build
     - Small build
   * - Cells, synthesized
     - 1,387,477
     - 798,800
   * - Cells without buffers
     - 1,384,593
     - 797,306
   * - Cells, timed with buffers
     - 1,502,268
     - 865,382
   * - Area with macros, synthesized (mm2)
     - 23.76
     - 13.73
   * - Area with macros, timed with buffers (mm2)
     - 25.39
     - 14.67
   * - Flops
     - 148,751
     - 92,909
   * - SRAM macros
     - 73 (48 x 2P 64x32, 15 x 2P 256x32, 4 x 2P 512x32, 6 x 2P 1024x16)
     - 34 (17 x 2P 64x32, 9 x 2P 256x32, 2 x 2P 512x32, 6 x 2P 1024x16)
   * - Multipliers
     - 263
     - 147
   * - Setup slack, slow / fast corner (ns)
     - 3.67 / 9.28
     - 4.55 / 9.33
   * - Hold slack, slow / fast corner (ns)
     - 0.005 / 0.010
     - 0.002 / 0.017

"Timed" counts the netlist after the timing step has removed ABC's few buffers and
rebuffered for fanout, slew and capacitance without wires, as the floorplan step of the layout
flow does, and repaired hold. The other counts and areas are those of the synthesized netlist.

Area
~~~~

The area budget of the large build is 2.0 million cells and 25 mm2 with its SRAM macros,
counted on the timed netlist, which carries the buffering and hold repair that layout needs.
The large build misses it with 1,502,268 cells and 25.39 mm2, of which 117,675 cells are
buffers (4,351 of them from hold repair). As synthesized it is 1,387,477 cells and 23.76 mm2.
The small build's timed netlist is 14.67 mm2.

The 96-step Viterbi window takes each decoder from 54,182 cells, as synthesized with the
64-step window, to 69,663. The prep takes 40 of the large build's 73 macros, because its
column and row stores are 64 words deep and up to 493 bits wide.

Units
~~~~~

The units of the large build from the first run are listed below with their multipliers and
the share of cycles on which those work at the top rate (four streams, MCS 7, short guard).
Each unit page lists its multipliers one by one.

.. list-table:: Units of the large build, first run
   :header-rows: 1
   :widths: 16 6 9 8 14 7 28 12

   * - Unit
     - Instances
     - Cells, each
     - Area, each (mm2)
     - SRAM macros, each
     - Multipliers, each
     - Busy at the top rate
     - Worst setup slack, slow (ns)
   * - ``dvr_mimo_prep``
     - 1
     - 393,625
     - 7.25
     - 40 x 2P 64x32
     - 88
     - two product lanes 6 of 8 cycles, pivot scaler every cycle, reciprocal square root 4 of
       8, the input's sigma product 1 of 8
     - 4.62
   * - ``dvr_chest``
     - 1
     - 116,269
     - 1.40
     - none
     - 12
     - 6 of 8 cycles in the smoothing, every cycle in the sum pass
     - 1.19
   * - ``dvr_mimo_det``
     - 1
     - 102,006
     - 1.31
     - none
     - 46
     - filter and rotation 89%, cancellation scalers 67%, decision-loop products 44%, phasor
       22%
     - 7.93
   * - ``dvr_sync``
     - 1
     - 79,710
     - 1.34
     - 3 x 2P 64x32
     - 17
     - delay-64 products 2/3, once-per-set products 1/3
     - 8.09
   * - ``dvr_viterbi``
     - 4
     - 69,663
     - 0.83
     - none
     - 0
     -
     - 11.92
   * - ``dvr_fe``
     - 1
     - 66,336
     - 0.84
     - none
     - 24
     - derotation 2/3, half-band idle in normal mode (5/6 in narrow mode)
     - 11.94
   * - ``dvr_track``
     - 1
     - 61,734
     - 0.82
     - none
     - 9
     - under 2% each, sized by the 64-cycle latency, not the rate
     - 6.23
   * - ``dvr_agc_det``
     - 1
     - 43,188
     - 1.12
     - 2 x 2P 256x32, 5 x 2P 64x32
     - 23
     - delay products and powers 2/3, normalization squarer every cycle, once-per-set
       products 1/3
     - 6.85
   * - ``dvr_fft``
     - 2
     - 32,518
     - 0.43
     - none
     - 4
     - twiddle product 128 of 216 cycles per symbol
     - 9.98
   * - ``dvr_deint``
     - 4
     - 24,837
     - 0.40
     - none
     - 4
     - small index products
     - 11.61
   * - ``dvr_fft_win``
     - 1
     - 16,879
     - 0.63
     - 4 x 2P 256x32
     - 8
     - level pass, 32 samples twice per packet
     - 11.00
   * - ``dvr_demap``
     - 1
     - 16,634
     - 0.16
     - none
     - 9
     - every soft symbol, 89%
     - 10.60
   * - ``dvr_pkt_ctrl``
     - 1
     - 10,470
     - 0.17
     - none
     - 0
     -
     - 8.70
   * - ``dvr_outbuf``
     - 1
     - 10,171
     - 1.09
     - 6 x 2P 1024x16
     - 0
     -
     - 8.86
   * - ``dvr_regs``
     - 1
     - 5,977
     - 0.09
     - none
     - 0
     -
     - 10.95
   * - ``dvr_fdbuf``
     - 1
     - 5,169
     - 0.68
     - 4 x 2P 512x32
     - 0
     -
     - 9.70
   * - ``dvr_payload``
     - 1
     - 2,982
     - 0.04
     - none
     - 0
     -
     - 12.39
   * - ``dvr_coef_store``
     - 1
     - 2,651
     - 0.93
     - 9 x 2P 256x32
     - 0
     -
     - 11.00
   * - ``dvr_hdr``
     - 1
     - 1,030
     - 0.01
     - none
     - 2
     - once per header
     - 13.38

Timing
~~~~~~

In the first run the worst setup path of both builds ran from the chest's training-exponent
shift through its smoothing rotator (1.19 ns). In the large build the same shift also started
the chest's only other paths under 3 ns (2.40 ns, into the smoothing window). The chest now
stores its scaled estimate at the last read of a subcarrier, which takes the scaling off those
paths, and its own synthesis (``make synth SYN_TOPS=dvr_chest``) gives 3.91 ns where it gave
1.18 ns.

On this tree the worst path of both builds runs into the chest's smoothing rows, from
the stream count with 3.67 ns in the large build and 4.55 ns in the small one. No register
pair has less than 3 ns.

These paths shrink in layout, where wires and clock skew are real. The chest laid out at the
small build's size keeps 1.41 ns on its worst setup path (Place and route). At the large
build's size it reached clock tree synthesis with a worst setup slack of -0.48 ns (total
-76 ns) on the path from ``acc_ready`` through the smoothing gain into ``out_rows``, and that
run was stopped there, so the large build's chest needs a register stage in its smoothing
path before its layout can close. The multiplier bank now registers its products, which
splits that path, and the chest's own synthesis gives 6.96 ns where it gave 3.30 ns on the
same tree (``dvr_chest`` page, Synthesis). The large build's chest has not been laid out
again, and the figures above are those of the whole builds before the stage (README, Known
issues).

Before hold repair the worst hold miss of every unit was at an SRAM macro input (-0.67 ns at
the fast corner). After it no path misses, and the reset paths, timed with the port's input
delays, have no setup path under 3 ns.

Gate level
----------

``make gate`` takes the netlist that ``make synth`` wrote for one build (``GATE_TOP``, the
small build by default) and stops with a message if it is missing. The SRAM macros are
simulated with the functional view of the PDK's own Verilog models. Verilator cannot read the
user primitives of the PDK's cell models, so for Verilator the cells are modelled from the
functions in the PDK's Liberty file (Yosys ``read_liberty``). The figures below are from the
small build's netlist of the first synthesis run, except those of ``e2e_four_state`` and
``e2e``, which are from this tree.

.. list-table:: Gate-level runs of the small build
   :header-rows: 1
   :widths: 12 16 42 30

   * - Step (``GATE_STEPS``)
     - Simulator
     - What runs
     - Result
   * - ``reset``
     - Icarus 13, PDK cell models, ``-gno-specify``
     - The whole netlist from an all-X start (``dv/gate/tb_gate_reset.sv``): 8 cycles of
       reset, 200 idle cycles with random sample strobes, a read of ``STATUS`` and 200 more
       cycles. In every cycle after the first edge ``m_axis_tvalid``, ``pready``,
       ``pslverr``, ``irq`` and ``rf_gain`` must be known, with ``m_axis_tvalid`` and ``irq``
       low, ``pready`` equal to ``rst_n`` and ``rf_gain`` at 64.
     - Passed. The outputs were unknown before the first edge, and the 409 checked cycles had
       no error. The build took 36 minutes and about 4.8 GB, the run 3 minutes.
   * - ``unit:viterbi``
     - Verilator
     - Every ``viterbi`` bench case that sets no parameter, on the netlist of ``dvr_viterbi``
     - 9 of 9 cases passed, every decoded bit against the model, built in 5.9 minutes
   * - ``unit:fft``
     - Verilator
     - Every ``fft`` bench case that sets no parameter, on the netlist of ``dvr_fft``
     - 9 of 9 cases passed (against NumPy, as in ``make test``), built in 3.4 minutes
   * - ``e2e_rtl``
     - Verilator, Icarus 13
     - ``dv/gate/tb_gate_e2e.sv`` on the RTL for each case of ``GATE_CASES``, and an Icarus
       compile of the bench against the ports of ``dvr_rx``
     - Passed for the smoke cases ``case00`` and ``case01`` in both builds
   * - ``e2e_four_state``
     - Yosys with ``read_slang``, Icarus 13
     - The same bench on the RTL with four-state values, every register and memory word
       starting unknown. Yosys elaborates the RTL with its SRAM macros as ``make synth``
       does and writes it as word-level Verilog for Icarus.
     - Passed for ``case01`` of the small build in 2 minutes. With ``dvr_payload`` changed by
       hand to leave ``column`` alone at the start of a packet, ``rf_gain`` became unknown in
       cycle 3,646 and the case failed.
   * - ``e2e``
     - Icarus 13, PDK cell models with power-up flops, ``-gno-specify``
     - One smoke packet (``GATE_CASES``, ``case01`` by default) on the whole netlist, with the
       checks of the top-level scoreboard. Every flop starts from a fixed pseudo-random state
       and every SRAM word unknown.
     - Passed on this tree's small netlist. The record, the 100 payload bytes and the 33 beats
       matched the model, and the record was word for word that of ``e2e_four_state``. The
       build took 25 minutes and 7.4 GB, the run 32 minutes and 3.2 GB, beside a layout and
       the offsets run.

The interface has no separate gain strobe, so ``rf_gain`` is checked alone. The unit benches
keep their own drivers and checks and drop only the bound checkers, which look inside the
RTL. A unit wrapper that ``dv/gate/run_gate.py`` writes into the build folder gives the
netlist the unit's RTL ports.

The whole-netlist packet runs in Icarus, because Verilator's lint of the small build's
netlist alone held 6.6 GB and had not finished after 19 minutes. ``run_gate.py`` writes the
smoke scenario with the ``top_e2e`` generator, and ``dv/gate/gate_case.py`` turns the chosen
case into one text file for the bench. The bench resets the receiver and sends the case's
register writes over APB4. It then plays the model's wave at one set every third cycle,
applies ``rf_gain`` through the transceiver's 0.8 us settling ramp and 12-bit quantization,
and takes the stream under fixed-seed backpressure. The record and the payload are compared
with the model's values with the tolerances of the top-level scoreboard. After a quiet tail
the bench reads the status, the counters and ``IRQ_STATUS`` back and checks that the gain
has returned to the search gain. The same bench runs on the RTL in Verilator (``e2e_rtl``),
so a fault of the bench shows in minutes rather than after hours of gate-level simulation.
Noise and backpressure come from a small generator of the bench's own, so both simulators
see exactly the same samples.

The packet starts the netlist's flops from a pseudo-random state, because with the PDK's flop
model the cell models keep a register unknown after the RTL has written it. The RTL resets
synchronously, so every flop of the netlist is an ``sg13g2_dfrbpq_1`` with ``RESET_B`` tied
high, and a register without reset holds its unknown start value until it is first written.
With the PDK's flop model, ``rf_gain`` became unknown in cycle 3,653 of the packet and
``m_axis_tvalid`` in cycle 3,655 on this tree's netlist, and both stayed unknown. In cycle
3,637 the first payload bit starts a packet in ``dvr_payload``, which loads ``column`` with 0.
Synthesis built the next state of ``column[0]`` as an ``a21oi`` whose two terms are
``A1 & column[0]`` and ``nor2(column[0], B)``. With ``A1`` at 1 and ``B`` at 0, as in that
cycle, the gate gives 0 for either value of ``column[0]``, but the cell models give an unknown
output, because both terms carry the unknown flop. The unknown count then reached
the symbol count, ``words.valid``, the output buffer's space and packet control's
``air_done``, from which the detector sets the gain. In the same run the FFT's overflow event
was unknown from the end of the first burst (cycle 2,494), from ``overflow_count``, which has
no reset either and is cleared at the first bin of every burst. A flop in silicon starts at 0
or 1, so this is the pessimism of the models and not a fault of the design. ``run_gate.py``
replaces the function of the PDK's flop models for the packet, and stops if the netlist places
a sequential cell it has no replacement for. The ``reset`` step keeps the PDK's models. A
register without reset whose start value reaches a control decision is found by
``e2e_four_state`` on the RTL instead, where the RTL's own assignments clear an unknown value.

Place and route
---------------

``make pnr`` lays out units one at a time with the stock OpenROAD flow in ``FLOW_HOME``
(platform ``ihp-sg13g2``), from synthesis through detailed routing, fill and the final
report, for example ``make pnr PNR_UNITS="dvr_outbuf dvr_fdbuf"``. It runs on ``PNR_JOBS``
cores (2 by default). Every unit uses the one template ``syn/pnr/config.mk``, which takes the
sources, SRAM macros and synthesis settings of ``make synth`` from ``syn/config.mk``, so a
unit's netlist is the one ``make synth`` gives. A unit's parameters come from
``PNR_PARAMS_<unit>`` in the Makefile and any floorplan setting of its own from
``PNR_SETTINGS_<unit>``. A unit is laid out at the large build's size up to about 80,000
cells, and past that (the chest, the sync unit and the detector) at the small build's.

Every run is timed with the SDC of ``make synth`` at 60 MHz. Inputs arrive between 2% and 20%
of the period after the clock edge, and outputs must settle 20% of the period before the next
edge and hold until that edge. There are no timing exceptions. Timing is repaired at the slow
and fast corners, and hold is repaired after clock tree synthesis with a margin of 0.2 ns,
which covers the SRAM macro inputs.

The floorplan differs from the flow's defaults in a few places:

- The core is sized for 50% utilization with the macros counted, and sits 20 um inside the
  die to leave room for the power ring.
- ``syn/pnr/macros.tcl`` places the macros in two rows, along the lower and the upper core
  edge, with a 10 um placement blockage around each. Every pin of these macros is on one edge,
  so the lower row is mirrored and both rows face the logic between them. The unit's pins go
  on the left and right die edges. Left to itself, the flow's macro placer stacked the macros
  of ``dvr_outbuf`` in columns with 40 um channels between them, which left no room for the
  pins' tie cells and wires, and global routing stopped with 2,967 overflows over the macros.
- ``syn/pnr/pdn.tcl`` is the platform's grid with Metal5 stripes (2 um wide, 20 um pitch)
  across every macro. They join the macros' Metal4 supply pins, ``VDD!`` and ``VDDARRAY!`` to
  VDD and ``VSS!`` to VSS, and reach the TopMetal1 stripes of the core grid.
- The floorplan's timing repair is replaced by removing synthesis buffers
  (``REMOVE_ABC_BUFFERS``). Resets and enables are still unbuffered at that point, and the
  repair sized gates against their wire-load delays for thousands of iterations without gain.
  Buffering is done after placement.

``syn/pnr/report.py`` reads each unit's final report (``6_report.json`` and its cell table),
the last violation count of the detailed router, checked against the router's DRC report, and
the file that ``syn/pnr/final.tcl`` writes from the flow's final-report hook, with the worst
setup and hold slack of each corner and the number of signal nets without a wire. It fails on
a missing file or section and on any line it cannot parse. Cells exclude fill cells and
macros, the area includes the macros, and the run time is the sum of the flow's step times.

.. list-table:: Layout runs
   :header-rows: 1
   :widths: 14 26 60

   * - Unit
     - Parameters
     - Result
   * - ``dvr_outbuf``
     - defaults of the large build (2,048-word ring, six 2P 1024x16 macros)
     - Clean. 15,793 cells and 1.15 mm2 with the macros in a 2.16 mm2 core (53%), every net
       routed, no detailed-routing violation and no antenna violation in the final report.
       Worst setup slack 6.34 ns at the slow corner and 8.95 ns at the fast one, worst hold
       slack 0.03 ns at both. The flow's steps took 2.8 hours on four cores, 2.5 of them in
       detailed routing and its antenna repairs, on a machine that also ran the tests
   * - ``dvr_viterbi``
     - defaults (96-step window)
     - Clean. 83,968 cells and 0.97 mm2 in a 1.65 mm2 core (59%), every net routed, no
       detailed-routing violation. Worst setup slack 2.55 ns at the slow corner and 8.72 ns at
       the fast one, worst hold slack 0.46 ns and 0.19 ns. The flow's steps took 1.2 hours
       on four cores
   * - ``dvr_regs``
     - ``NUM_CHAINS`` 4, ``NUM_STREAMS`` 4
     - Clean. 7,605 cells and 0.10 mm2 in a 0.17 mm2 core (60%), every net routed, no
       detailed-routing violation. Setup slack 4.36 / 7.79 ns and hold slack 0.24 / 0.19 ns
       (slow / fast)
   * - ``dvr_payload``
     - ``NUM_STREAMS`` 4
     - Clean. 3,865 cells and 0.05 mm2 in a 0.08 mm2 core (62%), every net routed, no
       detailed-routing violation. Setup slack 7.46 / 9.01 ns and hold slack 0.25 / 0.19 ns
   * - ``dvr_hdr``
     - ``NUM_STREAMS`` 4
     - Clean. 1,340 cells and 0.02 mm2 in a 0.03 mm2 core (65%), every net routed, no
       detailed-routing violation. Setup slack 8.81 / 9.51 ns and hold slack 0.34 / 0.19 ns
   * - ``dvr_chest``
     - ``NUM_CHAINS`` 2, ``NUM_STREAMS`` 2
     - Clean. 61,529 cells and 0.68 mm2 in a 1.19 mm2 core (57%), every
       net routed, no detailed-routing violation. Setup slack 1.41 / 8.79 ns and hold slack
       0.46 / 0.19 ns. The flow's steps took 1.4 hours on four cores. A run at the large
       build's size was stopped after clock tree synthesis with -0.48 ns of setup slack (see
       Timing)
   * - ``dvr_track``
     - ``NUM_CHAINS`` 4, ``NUM_STREAMS`` 4
     - Clean. 77,575 cells and 0.99 mm2 in a 1.59 mm2 core (62%), every
       net routed, no detailed-routing violation after two antenna repairs. Setup slack
       1.54 / 8.43 ns and hold slack 0.36 / 0.16 ns. The flow's steps took 1.6 hours on four
       cores
   * - ``dvr_fft_win``
     - ``NUM_CHAINS`` 4, ``CORE_ASPECT_RATIO`` 0.4
     - Clean. 23,163 cells and 0.69 mm2 with its four macros in a 1.26 mm2
       core (55%), every net routed, no detailed-routing violation. Setup slack 5.63 / 8.44 ns
       and hold slack 0.02 / 0.03 ns. The flow's steps took 0.3 hours on four cores
   * - ``dvr_deint``
     - none (one per stream in both builds)
     - Clean. 37,212 cells and 0.54 mm2 in a 0.79 mm2 core (68%), every net
       routed, no detailed-routing violation. Setup slack 6.00 / 9.17 ns and hold slack
       0.46 / 0.19 ns. 0.7 hours
   * - ``dvr_demap``
     - none (one per stream in both builds)
     - Clean. 17,679 cells and 0.17 mm2 in a 0.32 mm2 core (54%), every net
       routed, no detailed-routing violation. Setup slack 5.87 / 8.94 ns and hold slack
       0.38 / 0.19 ns. 0.4 hours
   * - ``dvr_fdbuf``
     - ``NUM_CHAINS`` 4, ``CORE_ASPECT_RATIO`` 0.55
     - Clean. 8,907 cells and 0.72 mm2 with its four macros in a 1.36 mm2
       core (53%), every net routed, no detailed-routing violation. Setup slack 3.88 / 9.03 ns
       and hold slack 0.04 / 0.04 ns. 0.3 hours
   * - ``dvr_sync``
     - ``NUM_CHAINS`` 2
     - Clean. 117,904 cells and 1.66 mm2 in a 2.60 mm2 core (64%), every
       net routed, no detailed-routing violation and no antenna violation. Setup slack
       0.11 / 8.10 ns and hold slack 0.44 / 0.18 ns. Detailed routing went from about 60,700
       violations after its first pass to none after its fifth, and with its antenna repairs
       took about 2 hours on four cores beside synthesis and the tests. Its step ended with an
       error status after it had written the routed database, and fill and the final report
       were run on that database; the flow's summary of 0.5 hours leaves that step out
   * - ``dvr_fe``
     - ``NUM_CHAINS`` 4
     - Clean. 83,669 cells and 1.01 mm2 in a 1.76 mm2 core (58%), every net routed, no
       detailed-routing violation. Setup slack 4.89 / 9.32 ns and hold slack 0.38 / 0.16 ns.
       Detailed routing went from about 50,900 violations after its first pass to none after
       eleven passes. 3.1 hours on four cores beside the offsets run and CI
   * - ``dvr_pkt_ctrl``
     - ``NUM_CHAINS`` 4, ``NUM_STREAMS`` 4
     - Clean. 14,583 cells and 0.21 mm2 in a 0.33 mm2 core (63%), every net
       routed, no detailed-routing violation. Setup slack 7.57 / 9.04 ns and hold slack
       0.33 / 0.19 ns. 0.3 hours

The first two runs of ``dvr_outbuf`` with the two-row floorplan stopped in the antenna
repairs that follow detailed routing, at about 10 minutes of pin access per routing pass on
the loaded machine. The first run found 17 antenna violations, repaired them and routed again
to zero violations, found 3 more and was stopped in its second antenna repair after about 90
minutes. A second run, continued from the global route, again reached zero detailed-routing
violations and 17 antenna violations and was stopped while it repaired them. The third run,
from synthesis on four cores, was left to finish, and its antenna repairs cleared the last
violation in a few passes.

The window unit, the FD buffer, the deinterleaver, the demapper, packet control and the sync
unit were laid out on the tree before the last mend of the DC estimates (design review row
H14), which changed only the detector, the front end and the top level. The chest and the
tracker were laid out on the tree before the mends of rows H12 and H13, and the other units in
the table above on the tree before the receive-path mends before those; none of those mends
changed them. A unit's layout holds only while its RTL does not change. The macro rows of three
units need a flatter core than the square one that 50% utilization gives (two 685 um macros of
``dvr_fdbuf`` side by side, two 703 um macros of ``dvr_fft_win``, five 703 um macros in each
row of ``dvr_coef_store``), so the Makefile gives each its ``CORE_ASPECT_RATIO`` in
``PNR_SETTINGS_<unit>``. For ``dvr_coef_store`` an aspect ratio of 0.22 or 0.15 at 50% left the
core too narrow for its 3,514 um row, and at 0.12 the band between the rows was too low for its
logic, so the macro placement stopped each time. Its core is now sized for 35% at 0.15 (2.64
mm2), and its floorplan runs through the power grid. The other two settings have not been tried
to the end.

.. list-table:: Units without a layout
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - State
   * - ``dvr_fft`` (laid out), ``dvr_coef_store``
     - ``dvr_fft`` is clean (39,696 cells, 0.50 mm2 in a 0.85 mm2 core, setup 6.96 / 9.28 ns,
       hold 0.46 / 0.19 ns, 0.6 hours). ``dvr_coef_store`` stopped in clock tree synthesis,
       where the hold repair at its macro inputs reached the flow's buffer limit (RSZ-0060)
   * - ``dvr_agc_det``
     - Its lower row of four 703 um macros needs a flat core (aspect 0.25, the Makefile's
       setting). On this tree the run finished with every net routed and no detailed-routing
       or antenna violation, 57,804 cells and 1.27 mm2 with its seven macros in a 2.25 mm2
       core (56%), setup slack 0.53 / 7.99 ns, but hold slack -0.021 ns at the slow corner
       (0.037 ns fast), on a flop's path into the data input of a 2P 256x32 macro of the
       correlator's long line, whose hold time is 0.91 ns. After global routing the worst
       setup path ran from the ``cfg`` input through two hold buffers (1.2 ns) into
       ``floor_log`` (-0.13 ns), which the unit's input delay of a fifth of the period causes,
       and the repair after routing cleared it. In the whole large build the unit keeps 5.61 ns
       of setup slack
   * - ``dvr_mimo_det``, ``dvr_mimo_prep``
     - Not run