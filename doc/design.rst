Sailor-MTP design notes
=======================

These notes describe how the block is built. What is seen at the ports and
registers is defined in ``doc/interface.rst``, and these notes do not repeat
it. We refer to the thesis "Low-latency high-bandwidth circuit and system
design for trigger systems in high energy physics" for the synchronization
scheme (Chapter 5) and the sorting networks (Sections 7.9 and 7.10), and to
"ofb_mib: Architecture and Design Description", Section 2, for the register
and event conventions.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Clock
     - Job
   * - Timing
     - ``smp_timing``
     - sys
     - phase counter and strobe, bunch counter, BCR checks, per-link
       alignment pulses and busy windows, watchdog tick
   * - Link wrapper
     - ``smp_link``
     - link and sys
     - instances only, the one place that knows the link type
   * - Link receiver
     - ``smp_link_rx``
     - link
     - input register, frame lock, field writes into the slot, error bit,
       event counters and snapshot
   * - Synchronization buffer
     - ``smp_sync_buf``
     - link and sys
     - eight slots, write side with pulse synchronizer, delay and arm
       window, read pointer, status synchronizers, auto-realign, clock
       watchdog
   * - Frame monitor
     - ``smp_frame_mon``
     - sys
     - CRC and BCID checks, ``frame_good``, BCID latch at BCR, sticky flags
   * - Overlap removal
     - ``smp_overlap``
     - sys
     - region-pair table per boundary, pair matching in cycle 0, veto
   * - Candidate decoder
     - ``smp_cand_dec``
     - sys
     - validity, records, one slice register fed to the sorter
   * - Sorter
     - ``smp_sort``
     - sys
     - selection network shared by four slices, cross-slice merges
   * - Multiplicity
     - ``smp_mult``
     - sys
     - per-slice threshold counts, saturating sum
   * - Output formatter
     - ``smp_out_fmt``
     - sys
     - TX0 and TX1 words, CRC, fixed start cycle
   * - Register file
     - ``smp_regs``
     - sys
     - APB4 slave, configuration, status, interrupt, overlap table bus
   * - Wrappers
     - ``smp_sync``, ``smp_rst_sync``, ``smp_ram_2c``, ``smp_ram_sp``
     - any
     - synchronizers, reset synchronizers, slot array, single-port RAM

Every system-domain unit follows ``tim_phase``, which counts the 11 cycles of a
crossing. Registers that must change at the strobe edge are loaded in cycle 10
(``tim_last``). Before the first BCR ``tim_run`` is low and nothing in the
trigger path or the link read sides moves.

Trigger path schedule
---------------------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - 0
     - read pointer selects the slot, CRC and BCID checks, overlap matching
       and pT compare for every boundary
   * - 1
     - ``frame_good`` and pair hits registered, slice 0 records formed
   * - 2 to 5
     - slices 0 to 3 enter the selection network, one per cycle
   * - 2 to 15
     - selection network, two compare-exchange levels per cycle
   * - 6
     - multiplicities complete
   * - 13 to 20
     - cross-slice merges, two levels per cycle
   * - 21
     - word 0 of TX0 and TX1 (large build)

The small build has a 12-level slice network, so its first output word
leaves in cycle 16.

Link path
---------

Each slot holds only what a frame carries for the trigger: the candidate
words, the flags and BCID word, the CRC byte and the error bit (57 bits for a
barrel link, 89 for an endcap link). The receiver writes each field as its word
arrives, through per-bit write enables of ``smp_ram_2c``, so a frame is never
assembled twice. The read side selects a slot with a plain multiplexer and no
register, which keeps the latency inside the 35 ns limit and makes the slot
path a constrained crossing (see the clock-domain crossing table of the
specification).

Every per-link flip-flop lives in ``smp_link_rx``, ``smp_sync_buf`` or
``smp_frame_mon``, including the reset synchronizer and all synchronizers,
so the flip-flop count of ``make synth`` covers the whole link path.
