Dover-RX
========

Dover-RX is a MIMO-OFDM baseband receiver for a long-range drone video and telemetry link.
It decodes one to four spatial streams from up to four receive chains sampled at 20 MS/s,
runs on one 60 MHz clock, takes its configuration over APB4 and returns each packet's payload
and a status record over AXI4-Stream. The large build has four chains and four streams and
reaches 216 Mbit/s (240 Mbit/s with the short guard), and the small build has two of each.

.. toctree::
   :maxdepth: 2
   :caption: Specification

   air_interface
   microarchitecture
   interface
   design_review
   test_plan

.. toctree::
   :maxdepth: 2
   :caption: Implementation

   implementation

.. toctree::
   :maxdepth: 1
   :caption: Unit design notes
   :glob:

   units/*
