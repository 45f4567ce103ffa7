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

The builds below were synthesized and timed on this tree by a plain ``make synth``, with the
reset timed and hold repaired before timing (Microarchitecture, Synthesis), on an eight-core
machine that also ran layouts and CI. With ``SYN_JOBS=2`` and no module netlist reused, the
large build took 14 minutes of synthesis and 74 of timing, most of the timing in the hold
repair, and the small build 8 and 25. Both builds meet their budgets and every slack, and
``make synth`` passes.

.. list-table:: Builds on this tree
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Large build
     - Small build
   * - Cells, synthesized
     - 1,256,210
     - 685,024
   * - Cells without buffers
     - 1,253,326
     - 683,530
   * - Cells, timed with buffers
     - 1,354,280
     - 737,082
   * - Area with macros, synthesized (mm2)
     - 22.68
     - 12.83
   * - Area with macros, timed with buffers (mm2)
     - 24.09
     - 13.58
   * - Flops
     - 124,416
     - 71,222
   * - SRAM macros
     - 85 (52 x 2P 64x32, 23 x 2P 256x32, 4 x 2P 512x32, 6 x 2P 1024x16)
     - 48 (27 x 2P 64x32, 13 x 2P 256x32, 2 x 2P 512x32, 6 x 2P 1024x16)
   * - Multipliers
     - 264
     - 148
   * - Setup slack, slow / fast corner (ns)
     - 6.15 / 9.28
     - 5.81 / 9.33
   * - Hold slack, slow / fast corner (ns)
     - 0.004 / 0.010
     - 0.002 / 0.017

"Timed" counts the netlist after the timing step has removed ABC's few buffers and
rebuffered for fanout, slew and capacitance without wires, as the floorplan step of the layout
flow does, and repaired hold. The other counts and areas are those of the synthesized netlist.

Area
~~~~

The area budget of the large build is 2.0 million cells and 25 mm2 with its SRAM macros,
counted on the timed netlist, which carries the buffering and hold repair that layout needs.
The large build meets it with 1,354,280 cells and 24.09 mm2, of which 100,954 cells are
buffers (5,166 of them from hold repair). As synthesized it is 1,256,210 cells and 22.68 mm2.
The small build's timed netlist is 13.58 mm2.

The 96-step Viterbi window takes each decoder from 54,182 cells, as synthesized with the
64-step window, to 69,666. The prep takes 40 of the large build's 85 macros, because its
column and row stores are 64 words deep and up to 493 bits wide.

Units
~~~~~

The units of the large build in the run above are listed below with their multipliers and
the share of cycles on which those work at the top rate (four streams, MCS 7, short guard).
Each unit page lists its multipliers one by one.

.. list-table:: Units of the large build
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
     - 389,882
     - 7.22
     - 40 x 2P 64x32
     - 88
     - two product lanes 6 of 8 cycles, pivot scaler every cycle, reciprocal square root 4 of
       8, the input's sigma product 1 of 8
     - 7.30
   * - ``dvr_chest``
     - 1
     - 113,661
     - 1.37
     - none
     - 12
     - 6 of 8 cycles in the smoothing, every cycle in the sum pass
     - 7.17
   * - ``dvr_mimo_det``
     - 1
     - 86,253
     - 1.17
     - 2 x 2P 64x32
     - 46
     - filter and rotation 89%, cancellation scalers 67%, decision-loop products 44%, phasor
       22%
     - 7.96
   * - ``dvr_sync``
     - 1
     - 60,648
     - 1.13
     - 5 x 2P 64x32
     - 18
     - delay-64 products 2/3, once-per-set products 1/3
     - 8.22
   * - ``dvr_viterbi``
     - 4
     - 69,666
     - 0.83
     - none
     - 0
     -
     - 10.29
   * - ``dvr_fe``
     - 1
     - 70,064
     - 0.88
     - none
     - 24
     - derotation 2/3, half-band idle in normal mode (5/6 in narrow mode)
     - 10.34
   * - ``dvr_track``
     - 1
     - 61,675
     - 0.81
     - none
     - 9
     - under 2% each, sized by the 64-cycle latency, not the rate
     - 6.15
   * - ``dvr_agc_det``
     - 1
     - 44,416
     - 1.14
     - 2 x 2P 256x32, 5 x 2P 64x32
     - 24
     - delay products and powers 2/3, normalization squarer every cycle, once-per-set
       products 1/3
     - 6.59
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
     - 3,108
     - 0.24
     - 2 x 2P 256x32
     - 4
     - small index products
     - 11.00
   * - ``dvr_fft_win``
     - 1
     - 16,963
     - 0.63
     - 4 x 2P 256x32
     - 8
     - level pass, 32 samples twice per packet
     - 11.00
   * - ``dvr_demap``
     - 1
     - 16,484
     - 0.16
     - none
     - 9
     - every soft symbol, 89%
     - 10.52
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
     - 10,208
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
     - 10.94
   * - ``dvr_fdbuf``
     - 1
     - 5,267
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
     - 10.52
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
     - 11.43

Timing
~~~~~~

The worst setup path of both builds runs in the tracker, from ``origin`` into the drift error
of its measurement (6.15 ns in the large build, 5.81 ns in the small one). The detector's
``floor_log``, whose reset path with the port's input delay was the worst before its floor
after a mode change got a path of its own, keeps 6.59 ns in the large build. The chest's
smoothing path, which missed setup in the large build's layout before its multiplier bank
registered its products, keeps 7.17 ns.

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

``make pnr`` lays out every unit with the stock OpenROAD flow in ``FLOW_HOME`` (platform
``ihp-sg13g2``), from synthesis through detailed routing, fill and the final report. The
requirements allow a design past 40,000 cells to be laid out unit by unit or at a reduced
size, and we do both: each of the 19 units with a clock is laid out on its own, at the large
build's size, except the sync unit, the detector and the prep, which are laid out at the small
build's (``NUM_CHAINS`` and ``NUM_STREAMS`` 2). ``dvr_hdr_route`` (73 cells), the wiring of
``dvr_llr_split`` and the glue logic of ``dvr_rx`` have no layout of their own and are timed
only in the whole builds of ``make synth``.

The longest layouts start first, ``PNR_PARALLEL`` of them at a time (3 by default), each on
``PNR_JOBS`` cores (2 by default, 4 for the prep). Make runs with ``-k``, so every layout runs
to its end, and the report then fails on each unit that missed. ``make pnr
PNR_UNITS="dvr_outbuf dvr_fdbuf"`` lays out a subset. A whole run takes many hours on eight
cores: the finished runs below took 0.3 to 4.5 hours each on one to four cores, and the
detailed routing of the chest at the large build's size had not finished after three.
Every unit uses the one template ``syn/pnr/config.mk``, which takes the sources, SRAM
macros and synthesis settings of ``make synth`` from ``syn/config.mk``, so a unit's netlist
is the one ``make synth`` gives. A unit's parameters
come from ``PNR_PARAMS_<unit>`` in the Makefile and its own floorplan and hold settings from
``PNR_SETTINGS_<unit>``.

Every run is timed with the SDC of ``make synth`` at 60 MHz. Inputs arrive between 2% and 20%
of the period after the clock edge, and outputs must settle 20% of the period before the next
edge and hold until that edge. There are no timing exceptions. Timing is repaired at the slow
and fast corners, and hold is repaired after clock tree synthesis and again after global
routing with a margin of 0.2 ns. Routed hold slack at some macro inputs came out up to 0.27 ns
under the estimate of global routing, so the units whose macros came with the wrappers' rule
from 2,048 bits or moved since their first layout repair with a larger margin (0.3 to 0.5 ns,
given with its reason in the Makefile).

The floorplan differs from the flow's defaults in a few places:

- The core is sized for 50% utilization with the macros counted, and sits 20 um inside the
  die to leave room for the power ring.
- ``syn/pnr/macros.tcl`` places the macros in two rows, along the lower and the upper core
  edge, with a 10 um placement blockage around each. Every pin of these macros is on one edge,
  so the lower row is mirrored and both rows face the logic between them. The unit's pins go
  on the left and right die edges. Left to itself, the flow's macro placer stacked the macros
  of ``dvr_outbuf`` in columns with 40 um channels between them, which left no room for the
  pins' tie cells and wires, and global routing stopped with 2,967 overflows over the macros.
  The prep's 17 macros stand in four rows (``DVR_MACRO_ROWS=4``), the two edge rows and a
  pair back to back across the middle of the core, each facing a band of logic. In two rows
  they needed a core of 8.8 by 0.7 mm, whose clock tree reached a flop through 15 buffers
  (3.8 ns), and four rows give a core of about 3.9 by 1.6 mm.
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

.. list-table:: Finished layouts
   :header-rows: 1
   :widths: 14 26 60

   * - Unit
     - Parameters
     - Result
   * - ``dvr_outbuf``
     - defaults of the large build (2,048-word ring, six 2P 1024x16 macros)
     - Clean on an earlier tree. 15,793 cells and 1.15 mm2 with the macros in a 2.16 mm2 core (53%), every net
       routed, no detailed-routing violation and no antenna violation in the final report.
       Worst setup slack 6.34 ns at the slow corner and 8.95 ns at the fast one, worst hold
       slack 0.03 ns at both. The flow's steps took 2.8 hours on four cores, 2.5 of them in
       detailed routing and its antenna repairs, on a machine that also ran the tests

   * - ``dvr_viterbi``
     - defaults (96-step window)
     - Clean on an earlier tree. 83,968 cells and 0.97 mm2 in a 1.65 mm2 core (59%), every net routed, no
       detailed-routing violation. Worst setup slack 2.55 ns at the slow corner and 8.72 ns at
       the fast one, worst hold slack 0.46 ns and 0.19 ns. The flow's steps took 1.2 hours
       on four cores

   * - ``dvr_regs``
     - ``NUM_CHAINS`` 4, ``NUM_STREAMS`` 4
     - Clean on an earlier tree. 7,605 cells and 0.10 mm2 in a 0.17 mm2 core (60%), every net routed, no
       detailed-routing violation. Setup slack 4.36 / 7.79 ns and hold slack 0.24 / 0.19 ns
       (slow / fast)

   * - ``dvr_payload``
     - ``NUM_STREAMS`` 4
     - Clean on an earlier tree. 3,865 cells and 0.05 mm2 in a 0.08 mm2 core (62%), every net routed, no
       detailed-routing violation. Setup slack 7.46 / 9.01 ns and hold slack 0.25 / 0.19 ns

   * - ``dvr_hdr``
     - ``NUM_STREAMS`` 4
     - Clean on an earlier tree. 1,340 cells and 0.02 mm2 in a 0.03 mm2 core (65%), every net routed, no
       detailed-routing violation. Setup slack 8.81 / 9.51 ns and hold slack 0.34 / 0.19 ns

   * - ``dvr_track``
     - ``NUM_CHAINS`` 4, ``NUM_STREAMS`` 4
     - Clean on an earlier tree. 77,575 cells and 0.99 mm2 in a 1.59 mm2 core (62%), every
       net routed, no detailed-routing violation after two antenna repairs. Setup slack
       1.54 / 8.43 ns and hold slack 0.36 / 0.16 ns. The flow's steps took 1.6 hours on four
       cores

   * - ``dvr_fft``
     - defaults
     - Clean on an earlier tree. 39,696 cells and 0.50 mm2 in a 0.85 mm2 core, every net
       routed, no detailed-routing violation. Setup slack 6.96 / 9.28 ns and hold slack
       0.46 / 0.19 ns. 0.6 hours
   * - ``dvr_fft_win``
     - ``NUM_CHAINS`` 4, ``CORE_ASPECT_RATIO`` 0.4
     - Clean on an earlier tree. 23,163 cells and 0.69 mm2 with its four macros in a 1.26 mm2
       core (55%), every net routed, no detailed-routing violation. Setup slack 5.63 / 8.44 ns
       and hold slack 0.02 / 0.03 ns. The flow's steps took 0.3 hours on four cores

   * - ``dvr_demap``
     - none (one per stream in both builds)
     - Clean on an earlier tree. 17,679 cells and 0.17 mm2 in a 0.32 mm2 core (54%), every net
       routed, no detailed-routing violation. Setup slack 5.87 / 8.94 ns and hold slack
       0.38 / 0.19 ns. 0.4 hours

   * - ``dvr_fdbuf``
     - ``NUM_CHAINS`` 4, ``CORE_ASPECT_RATIO`` 0.55
     - Clean on an earlier tree. 8,907 cells and 0.72 mm2 with its four macros in a 1.36 mm2
       core (53%), every net routed, no detailed-routing violation. Setup slack 3.88 / 9.03 ns
       and hold slack 0.04 / 0.04 ns. 0.3 hours

   * - ``dvr_pkt_ctrl``
     - ``NUM_CHAINS`` 4, ``NUM_STREAMS`` 4
     - Clean on an earlier tree. 14,583 cells and 0.21 mm2 in a 0.33 mm2 core (63%), every net
       routed, no detailed-routing violation. Setup slack 7.57 / 9.04 ns and hold slack
       0.33 / 0.19 ns. 0.3 hours

   * - ``dvr_deint``
     - none (one per stream in both builds), aspect 0.6, hold margin 0.4 ns
     - Clean on this tree. 5,444 cells and 0.27 mm2 with its two 2P 256x32 macros in a
       0.48 mm2 core (56%), every net routed, no detailed-routing violation. Setup slack
       8.64 / 9.52 ns and hold slack 0.66 / 0.28 ns. 0.5 hours on one core
   * - ``dvr_fe``
     - ``NUM_CHAINS`` 4
     - Clean on this tree's RTL, in which ``dvr_fe_dc`` has since changed only in a comment.
       83,754 cells and 1.01 mm2 in a 1.76 mm2 core (58%), every net routed, no
       detailed-routing violation. Setup slack 4.97 / 9.33 ns and hold slack 0.44 / 0.17 ns.
       4.5 hours on four cores beside six other layouts, synthesis and CI
   * - ``dvr_coef_store``
     - ``NUM_STREAMS`` 4, core at 35% and aspect 0.15, hold margin 0.5 ns
     - Clean on this tree. 10,761 cells and 1.03 mm2 with its nine 2P 256x32 macros in a
       2.64 mm2 core (39%), every net routed, no detailed-routing violation. Setup slack
       5.42 / 10.16 ns and hold slack 0.54 / 0.28 ns. 2.4 hours on one core beside six other
       layouts
   * - ``dvr_sync``
     - ``NUM_CHAINS`` 2, aspect 0.7, hold margin 0.4 ns
     - Clean on this tree. 72,198 cells and 1.23 mm2 with its four 2P 64x32 macros in a
       1.87 mm2 core (66%), every net routed, no detailed-routing violation after four passes
       and the antenna repairs. Setup slack 0.98 / 8.44 ns and hold slack 0.40 / 0.20 ns.
       4.3 hours on two cores beside four other layouts and synthesis

The units marked "an earlier tree" were laid out before later changes that did not touch
their RTL, so their layouts hold for this tree and were not run again. The deinterleaver, the
coefficient store, the front end and the sync unit were laid out on this tree's RTL.

.. list-table:: Layouts that did not finish
   :header-rows: 1
   :widths: 14 26 60

   * - Unit
     - Parameters
     - State and best figures
   * - ``dvr_agc_det``
     - ``NUM_CHAINS`` 4, aspect 0.25, hold margin 0.3 ns
     - Laid out from the RTL of this tree, in which the floor after a mode change has a path
       of its own. After clock tree synthesis the worst setup slack was 0.03 ns and hold
       0.38 / 0.30 ns (slow / fast), and after global routing setup 0.02 / 7.46 ns and hold
       0.44 / 0.30 ns. Detailed routing went from 26,591 violations after its first pass
       through 11,039, 10,137, 645, 20 and 6 to none after its eighth, in about 3.5 hours on
       two cores, and the run was ended in the antenna repair that follows, so it has no final
       report. The worst path after global routing runs from the ``cfg`` input into
       ``floor_log``, with 0.02 ns left, so the final setup slack may still come out negative.
       A run that also keeps 0.3 ns of setup slack in the repairs and places at a density of
       0.5 had 0.29 ns of setup slack after global routing and was ended early in detailed
       routing
   * - ``dvr_chest``
     - ``NUM_CHAINS`` 4, ``NUM_STREAMS`` 4
     - Laid out from the RTL of this tree. After clock tree synthesis the worst setup slack was
       0.17 ns, and after global routing 0.04 ns with no hold violation. The first pass of
       detailed routing ended with 106,781 violations after 2.4 hours on three cores, nearly
       all on Metal2 (53,397 spacing and 36,935 shorts), and the second pass was at 97,739
       when it was stopped, 3.2 hours into detailed routing, because it could not finish in
       the time the runs had. Global routing had put 35% and 40% of the capacity on Metal2
       and Metal3 and under 5% on Metal4 and Metal5, so the next try is a layer adjustment
       that moves wires up, or a lower placement density. At the small build's size the chest was clean
       on an earlier tree (61,529 cells, setup 1.41 / 8.79 ns, hold 0.46 / 0.19 ns, 1.4 hours
       on four cores)
   * - ``dvr_mimo_det``
     - ``NUM_CHAINS`` 2, ``NUM_STREAMS`` 2
     - Laid out from the RTL of this tree, in which the cancellation terms are scaled from a
       register of the coefficient row. After clock tree synthesis the worst setup slack was
       4.89 ns and after global routing 4.29 ns, where the run before that change had 0.01 ns
       and missed by 0.21 ns, because the hold repair of the coefficient row's short paths from
       the input port put twelve delay cells on the scaling multiplier's path. Detailed
       routing went from 36,447 violations after its first pass to 18,989 after its second,
       nearly all on Metal2 (11,707 spacing and 6,892 shorts) as in the chest, with Metal4 and
       Metal5 under 1% used by global routing, and was stopped in its third at 18,563
   * - ``dvr_mimo_prep``
     - ``NUM_CHAINS`` 2, ``NUM_STREAMS`` 2, aspect 0.4, four macro rows, hold margin 0.3 ns
     - Misses setup. With its 17 macros in two rows, in a core of about 8.8 by 0.7 mm whose
       clock tree reached a flop through 15 buffers (3.8 ns), 34 endpoints missed by up to
       0.44 ns after global routing, on paths of about 16 ns from the pivot scaler's exponent
       into ``q_sum``. Four macro rows in a core of about 3.9 by 1.6 mm brought that to
       -0.27 ns (0.13 ns after clock tree synthesis). The scaler's shift decode registered
       with the exponent and its rounding through an 18-bit window took 2.8 ns out of its
       path (8.05 to 5.22 ns synthesized alone), and with both the worst setup slack was
       0.01 ns after clock tree synthesis and -0.13 ns after global routing at the slow
       corner, one endpoint on a path from the lanes' ``x2_r`` into ``row_word``. Detailed
       routing of that run was in its first pass when it was stopped
