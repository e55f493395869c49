Sailor-MTP top-level verification
=================================

The top-level testbench places ``smp_top`` among one link model per link, a TTC
model, an APB master and two TX monitors. Every test aligns the links through
the registers, as software would, and then runs traffic. The testbench writes
what it sent and what came out of the TX ports into logs, and a transaction-level
reference model in Python, written from ``doc/interface.rst`` without reading the
RTL, recomputes every TX frame of the check windows word by word. A test passes
only when the simulation reports no error and the model finds no mismatch in at
least one checked crossing.

Environment
-----------

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/top/tb_smp_top.sv``
     - top module: DUT, link models, system clock and watchdog, TTC, test start
   * - ``dv/top/smp_tb_pkg.sv``
     - shared state: link controls, TTC state, logs, time and hash helpers
   * - ``dv/top/smp_tb_link.sv``
     - link model, one instance per link, barrel or endcap
   * - ``dv/top/smp_tb_txmon.sv``
     - TX monitor and logger, reset and idle-output checks
   * - ``dv/top/smp_tb_if.sv``
     - system-domain signals seen by the test environment
   * - ``dv/top/smp_tb_env_pkg.sv``
     - test environment class: APB master, includes the three files below
   * - ``dv/top/smp_tb_regs.svh``
     - register helpers, alignment pulses, status sets, snapshots
   * - ``dv/top/smp_tb_calib.svh``
     - alignment procedure of the Calibration section
   * - ``dv/top/smp_tb_tests.svh``
     - the tests
   * - ``dv/model/smp_model.py``
     - reference model: link frame, CRC, boundary list, overlap, selection, TX frames
   * - ``dv/model/smp_regs.py``
     - register map with the refusal rules of the specification
   * - ``dv/model/smp_check.py``
     - log reader and checker, one run per test
   * - ``dv/model/test_smp_model.py``
     - self-test of the model and the checker
   * - ``mk/top.mk``
     - make targets

The tests live in a class because Verilator inlines every task call of a
module, which made the C++ of the test process too large to compile in
reasonable time. Class methods stay functions.

Clocks and link phase
~~~~~~~~~~~~~~~~~~~~~

``clk_sys`` rising edge ``k`` is placed at ``k * 25000 / 11`` ps, rounded to
1 fs, so eleven cycles are exactly one crossing. The TTC sends BCR in cycle
``10 - PHASE_ADJ`` of the last crossing of each orbit, which puts every strobe
edge on a multiple of 25 ns.

The phase of a link, in UI of 156.25 ps, is the time from the strobe edge of
crossing ``Y`` to the ``lnk_clk`` edge at which the input register samples word
0 of the frame sent in crossing ``Y``. Its remainder modulo 20 UI sets the clock
edges and its quotient the word position, so a phase may be negative or above
one crossing. A phase that is a multiple of 20 UI puts a link edge on every
strobe edge, which is the simulator's version of a metastable first sample.

Link model
~~~~~~~~~~

A link sends the frame of the specification in every crossing: candidates,
flags and BCID, CRC-8 and K29.7, then K28.5 padding. The BCID is the TTC bunch
counter less a per-link label delay, so each link has its own frame age.
Candidate content is a hash of the seed, the link and the labelled crossing,
so a stale frame never equals a fresh one, and each crossing draws one of
these scenes: empty, all equal pT, every slot filled, pT ties, overlap-rich RoIs
or sparse random. A dense mode fills nearly every slot and a straddle mode puts
equal-pT candidates on given barrel-endcap boundaries.

.. list-table:: Per-link controls (``lk_*`` in ``smp_tb_pkg``)
   :header-rows: 1

   * - Control
     - Effect
   * - ``lk_phase``, ``lk_phase_next``
     - phase now and after the next PHY reset
   * - ``lk_label``
     - crossings subtracted from the TTC bunch counter for the frame BCID
   * - ``lk_phy_req``, ``lk_phy_stop_fs``, ``lk_phy_idle_words``
     - PHY reset: clock held low and ``lnk_rst_n`` asserted for the stop time,
       restart at ``lk_phase_next`` (same clock phase for a one-word move),
       release three edges later, then padding only for the given words
   * - ``lk_rst_req``, ``lk_rst_edges``
     - ``lnk_rst_n`` alone, asserted between edges, clock running
   * - ``lk_stop``
     - clock held low without reset
   * - ``lk_burst_fs``, ``lk_burst_len``
     - burst of code errors on both bytes from a given time
   * - ``lk_err_every``
     - one code error on one byte every N words
   * - ``lk_disp_fs``
     - one disparity error on one byte
   * - ``lk_kmis_fs``
     - K29.7 in byte 0 of candidate word 0 of the next frame (single bit error)
   * - ``lk_long_fs``, ``lk_short_fs``
     - data word at the first padding position, or end-of-frame word one word early
   * - ``lk_slip_req``
     - stream moved by one word without reset
   * - ``lk_idle``
     - padding only

A code error replaces the flagged byte with a data character. The model marks a
frame damaged when any of the eight words of its frame period carried a flag,
a fault or padding in place of data, and counts the periods with a missing or
misplaced end-of-frame word and the periods with any fault for the event
counter checks. It logs a frame at the ``lnk_clk`` edge that writes its
end-of-frame word into the slot, one edge after the input register sampled it.

TTC, APB and monitors
~~~~~~~~~~~~~~~~~~~~~

The TTC model sends BCR on the orbit grid, can suppress it or add one in a wrong
cycle, and sends ECR and L1A at random, which must have no effect. The APB
master runs one transfer at a time with random ``PPROT``. The TX monitor samples
both ports at the falling edge, logs each 11-word frame with its start edge,
and checks that the TX outputs, ``irq`` and ``PREADY`` are low in reset, that no
frame starts before the first BCR, that both ``sof`` agree and that the readout
outputs and ``busy`` stay at zero. The watchdog ends a run that passes its cycle
limit with a failure.

Alignment procedure
-------------------

``dv/top/smp_tb_calib.svh`` runs the Calibration section on all links in
parallel. It is the reference for a later calibration engine, so it keeps the
result codes of the engine.

- A step requests a pulse, waits ten crossings so that every slot was written
  after the pulse, clears the sticky flags, waits for the next BCR and reads
  ``LNK_BCID``. The sample is valid when ``VALID`` and ``FRAME_OK`` are set, the
  link shows neither ``RX_ERR`` nor ``LINK_DOWN`` and ``STICKY.BCR_PHASE`` is
  clear. An invalid step is repeated three times, then the link ends with "link
  errors". A missing BCR ends it with "no BCR".
- Write side: ``RD_OFFSET`` 4, ``WR_DELAY`` 0 to 7, ``c`` is the first step
  whose BCID differs from step 0 modulo ``ORBIT_LEN``, and ``WR_DELAY`` becomes
  ``(c + 4) mod 8``.
- Minimum latency: ``RD_OFFSET`` 6 for ``WR_DELAY`` 0 and 5 otherwise, age
  ``(BC_LOAD - BCID) mod ORBIT_LEN`` loaded as ``BCID_OFS``, then six crossings
  without CRC, BCID or receive error.
- Scan: every offset with its own age and six observed crossings. The raw window
  runs from the minimum-latency offset towards older ages while each offset is
  error-free and one crossing older than the last.
- Target mode takes the offset of the target age when that age lies between the
  minimum-latency age and one crossing short of the oldest error-free one.

Two functions predict the arm window from the Alignment section:
``predict_arm_position`` gives the window position of the arming end-of-frame
word for a pulse at a strobe edge, and ``predict_read_bunch`` the sender
crossing of the frame read in a given crossing. After the write side every
link whose phase is not a multiple of 20 UI must show position 3.

Reference model
---------------

The model takes the configuration from the logged register writes, applying
the refusal rules itself, and the frames every link sent. For each strobe it
keeps the bunch counter from the BCRs and the configuration in force.

- The frame expected from a link is the latest one with BCID
  ``(bc - BCID_OFS) mod ORBIT_LEN`` whose end-of-frame word was written by the
  end of cycle 0, and no more than eight crossings before. A frame whose slot is
  rewritten (the frame eight later, from its first word) before the end of cycle
  4 is an error in a check window.
- A link must be used when it is admitted (``MASK`` clear and ``BCID_OFS`` equal
  to ``TRIG_AGE``), its expected frame exists and is clean, and nothing below
  makes it optional. It must not be used when it is not admitted, has no such
  frame or the frame is damaged, or in the pulse crossing and the three after.
- A link is optional inside a don't-care window that the test opens around a
  disturbance it made, in a crossing whose cycles 0 to 5 meet a link reset, a
  stopped clock or an alignment request of that link (three cycles of
  synchronizer before), and after a pulse until the read pointer reaches slot 0.
  An optional link that is used must carry its expected frame. In a crossing
  with such a transition only the used-link map is checked, because the
  specification lets UP change from the cycle in which the event is seen.
- From the used links it forms the valid candidates, applies the overlap rule of
  every enabled entry of the boundary list, selects the 16 highest keys
  ``{pt, ~index}`` with ``heapq`` and checks every selection against
  ``numpy.lexsort`` on (index ascending, pT descending), counts the
  multiplicities and builds both TX frames with their CRC.
- It checks that every TX frame starts ``TX_START`` cycles after a strobe of the
  grid given by the first BCR after reset, that a frame follows every strobe,
  that the CRC of every logged frame is right, and that configuration did not
  change while a checked frame was in flight. With ``--constant-age`` every
  link must keep one frame age (read crossing less sender crossing) over the run.
- Register reads of configuration, identification, unlisted addresses and
  entries beyond the build are compared with the model's register map, and so is
  ``PSLVERR`` of every write whose rule the model holds.

Log formats
~~~~~~~~~~~

A run writes ``stim.log``, ``tx.log`` and ``sim.log`` under
``build/verif/<target>/``. Times are in fs, edges are ``clk_sys`` rising edge
numbers from time 0, and numbers are decimal unless marked hex.

.. list-table:: stim.log
   :header-rows: 1

   * - Record
     - Fields
   * - ``cfg 0 <key> <value>``
     - ``num_barrel``, ``num_endcap``, ``seed``, ``test``
   * - ``apb <fs> <edge> w|r <addr> <data> <strb> <slverr>``
     - completed transfer, hex address, data and strobes
   * - ``bcr <fs> <edge>``
     - ``ttc_bcr`` high in the cycle that starts at ``edge``
   * - ``rsys <fs> 0|1 <edge>``
     - ``rst_sys_n`` asserted or released after ``edge``
   * - ``pulse <fs> <strobe edge> all|<link>``
     - alignment request written, pulse expected at the strobe edge
   * - ``frm <fs> <link> <crossing> <bcid> <first fs> <clean> <words>``
     - frame whose end-of-frame word was written at ``fs``, word 0 written at
       ``first fs`` (-1 if not written), candidate words and flags word in hex
   * - ``chk <fs> 0|1``
     - check window closed or opened
   * - ``dc <fs> <link> 0|1``
     - don't-care window of a link closed or opened
   * - ``point <fs> <label>``
     - test point, used to report where a latency was measured
   * - ``phase <fs> <link> <ui>``
     - phase of a link from now on
   * - ``lrst <fs> <link> 0|1``, ``lstop <fs> <link>``
     - ``lnk_rst_n`` level, link clock stopped
   * - ``end <fs> <edge>``
     - end of the run

.. list-table:: tx.log
   :header-rows: 1

   * - Record
     - Fields
   * - ``tx <fs> <edge> <22 words>``
     - frame whose ``sof`` was launched at ``edge``, TX0 words 0 to 10 then TX1
       words 0 to 10, hex
   * - ``txcut <fs> <edge>``
     - frame cut by ``rst_sys_n``

``sim.log`` holds the testbench output and ends with ``SIM-PASS: <test>`` or
``SIM-FAIL: <test> <reason>``. The checker prints the final ``PASS:`` or
``FAIL:`` line of the target.

Tests
-----

All tests except ``test-top-e2e-large`` use the small build. Each target has a
fixed seed, random initial state (``+verilator+rand+reset+2`` with a Verilator
seed), assertions and the bound checkers of ``dv/checkers``, and a cycle
watchdog.

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
     - Review items
   * - ``test-top-model``
     - model self-test: CRC check value, boundary lists of both builds, selection
       against a plain sort, overlap rules, TX layout, register rules, and the
       checker on logs it writes itself, clean and with faults
     -
   * - ``test-top-e2e``
     - random phases and label delays, register rules, write side, minimum
       latency, scan and target mode for unequal ages, random overlap table,
       500 checked crossings with all links up; then no sticky flag and zero
       event counters
     - DR-10
   * - ``test-top-e2e-large``
     - large build, equal ages, dense candidates, 150 checked crossings: the
       full-size selection checked against ``numpy.lexsort``
     - DR-10
   * - ``test-top-sweep``
     - reduced phase sweep: four batches of calibration phases over the whole
       crossing (5 UI steps for barrel, 2 or 3 UI for endcap), running offsets
       of -160 to 160 UI (4 UI steps within one word, 10 UI outside), each point
       a PHY reset, a pulse and eight observed crossings; error map from
       ``LNK_STICKY``, ``LINK_UP`` and the TX used-link map, latency per point;
       then the oldest usable target age of the scan at -20 to 20 UI
     - DR-01, DR-02, DR-03
   * - ``sweep``
     - the full sweep, 20 batches (calibration phases in 1 UI steps), running
       offsets in 4 UI steps, not in CI
     - DR-01, DR-02, DR-03
   * - ``test-top-phyreset``
     - target mode one crossing above the oldest minimum age, one link realigned
       alone, then 20 rounds in which every link takes a PHY reset with a random
       move of -1, 0 or +1 word (within one word of calibration), random stop
       time and idle words; constant frame age, no CRC or BCID flag
     - DR-04
   * - ``test-top-corner``
     - write side checked step by step against the arm window (positions 0 to 7
       reached, position 0 is the pulse on the end-of-frame word), labels set so
       that the latched BCID wraps between step 0 and step ``c``, minimum-latency
       ages against the prediction, equal-pT pairs on four barrel-endcap
       boundaries, latency moves +1, -1, -1, +1 word after PHY resets with the
       latency change checked to the femtosecond
     - DR-01
   * - ``test-top-errors``
     - burst of 5 words, one error every 37 words, disparity errors, misplaced
       K29.7, short and long frames, burst of 12 words, then lock lost by a
       60-word burst, an idle line and word slips both ways; event counters,
       sticky flags and ``irq``
     - review case 4
   * - ``test-top-resets``
     - pulses of all links and of one link in mid-traffic, ``lnk_rst_n`` alone
       (long and one edge), PHY reset followed by idle words, a burst over the
       arm window with and without auto-realign, ``rst_sys_n`` with a transfer
       waiting through it and a BCR inside it, ``rst_sys_n`` followed by a write
       in the first cycle after release, same output cycle after realignment
     - DR-05
   * - ``test-top-stopclk``
     - ``ORBIT_LEN`` 16, four link clocks stopped in turn for 48 crossings at
       different points of the alive tick; no stale frame may be used, ``ALIVE``
       must clear within 32 crossings and stay clear
     - review case 2
   * - ``test-top-admit``
     - unequal ages at minimum latency, every age present set as ``TRIG_AGE`` in
       turn, ``ADMITTED`` against ``MASK`` and ``BCID_OFS``, then target mode
     - review case 1
   * - ``test-top-calerr``
     - write side with bursts over the latched frame, a link reset inside a step
       and a BCR in a wrong cycle, same result as without faults and
       ``FRAME_OK`` clear for every damaged latched frame; write side without
       BCR ends with "no BCR"
     - DR-06

Cover points
~~~~~~~~~~~~

The checker counts these over the checked crossings and a target fails when
one it requires stays at zero.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Counted when
     - Required by
   * - ``empty_crossing``
     - no valid candidate
     - ``test-top-e2e``, ``test-top-e2e-large``
   * - ``all_equal_pt``
     - two or more kept candidates, all with one pT
     - ``test-top-e2e``, ``test-top-e2e-large``
   * - ``equal_pt``
     - two kept candidates share a pT
     - ``test-top-e2e``
   * - ``over_16_candidates``
     - more than 16 valid candidates
     - ``test-top-e2e``, ``test-top-e2e-large``
   * - ``tie_at_cut``
     - candidates 16 and 17 have equal pT
     - ``test-top-e2e``, ``test-top-e2e-large``
   * - ``full_output``
     - 16 positions filled
     - ``test-top-e2e``, ``test-top-e2e-large``
   * - ``overlap_veto``, ``overlap_equal_pt``
     - a veto, a veto on equal pT
     - ``test-top-e2e`` (both), ``test-top-e2e-large`` (veto)
   * - ``overlap_equal_pt_barrel_endcap``
     - equal-pT veto on a barrel-endcap boundary
     - ``test-top-corner``
   * - ``multiplicity_saturated``
     - a count of 7
     - ``test-top-e2e``, ``test-top-e2e-large``
   * - ``damaged_frame_dropped``
     - a damaged frame of a must-use link left out
     - ``test-top-errors``
   * - ``dontcare_link_unused``
     - a link inside its don't-care window left out
     - ``test-top-phyreset``
   * - ``transition_crossing_map_only``, ``link_up_before_its_slots_refilled``
     - reported only
     -

The testbench adds its own: every arm window position 0 to 7 for both link types
and at least one calibration across the BCID wrap (``test-top-corner``), and at
least one invalid sample and one damaged latched frame (``test-top-calerr``).

Results
-------

Runs of the small and large builds of this tree, each target on its fixed seed.
Times are wall-clock seconds of the simulation alone. The two testbench builds
took 126 s (small) and 209 s (large), and all eleven CI targets together 3 min
48 s with ``make -j8`` on 8 cores shared with other work.

.. list-table::
   :header-rows: 1

   * - Target
     - Result
     - Checked crossings
     - Simulation (s)
   * - ``test-top-model``
     - pass
     - synthetic
     - 1
   * - ``test-top-e2e``
     - pass
     - 500
     - 6
   * - ``test-top-e2e-large``
     - pass
     - 150
     - 15
   * - ``test-top-sweep``
     - pass
     - 510
     - 30
   * - ``test-top-phyreset``
     - fail, sticky ``CRC_ERR`` and ``BCID_ERR`` after realignment in target mode
     - 635
     - 7
   * - ``test-top-corner``
     - pass
     - 136
     - 1
   * - ``test-top-errors``
     - fail, ``FRAME_ERR`` counts every faulty frame period
     - 119
     - 3
   * - ``test-top-resets``
     - pass
     - 137
     - 3
   * - ``test-top-stopclk``
     - fail, a stopped link replays old frames and rejoins the trigger
     - 313
     - 2
   * - ``test-top-admit``
     - pass
     - 150
     - 6
   * - ``test-top-calerr``
     - pass
     - 20
     - 9
   * - ``sweep``
     - pass
     - 2558
     - 134 (with the model)

.. list-table:: Measured figures
   :header-rows: 1

   * - Figure
     - Value
     - Target
     - Measured by
   * - synchronization latency, minimum-latency setting, running phase within one word
     - 2.273 to 33.366 ns, worst at barrel link 3 (calibration 61 UI, running -20 UI)
       and endcap link 10 (calibration 21 UI, running -20 UI)
     - at most 35 ns
     - ``sweep``
   * - the same, reduced sweep
     - 2.273 to 33.210 ns, worst at endcap link 10 (calibration 22 UI, running -20 UI)
     - at most 35 ns
     - ``test-top-sweep``
   * - BCID and CRC errors, running phase within one word (-20 to 20 UI)
     - none at any of 480 calibration points per running offset
     - none
     - ``sweep``
   * - running offsets free of errors at every calibration phase
     - -60 to 32 UI; errors from -64 UI and from 36 UI on
     - one word either way
     - ``sweep``
   * - BCID and CRC errors within one word, reduced sweep
     - none at 1056 points
     - none
     - ``test-top-sweep``
   * - oldest usable target age, running phase within one word
     - no error at 480 points
     - none
     - ``test-top-sweep``
   * - trigger-path latency on every crossing
     - 16 cycles (small), 21 cycles (large, 47.73 ns)
     - at most 22 cycles
     - ``test-top-e2e``, ``test-top-e2e-large``
   * - output BCID and frame age over 20 PHY resets per link
     - one age per link over 635 crossings
     - identical
     - ``test-top-phyreset``

Open failures
~~~~~~~~~~~~~

- ``test-top-errors``: ``FRAME_ERR`` counts every frame period whose slot error
  bit is set (6 for six code errors in data words, 3 for three disparity
  errors, 1 for a long frame). The Frame lock rule counts only periods whose
  end-of-frame word is missing or misplaced, and the test expects that.
- ``test-top-phyreset``: a link realigned alone at 4 crossings above its
  minimum age (``RD_OFFSET`` 2) is up from the fourth crossing after its pulse,
  but slot 0, the first written after the pulse, is read only in crossing
  ``8 - RD_OFFSET`` = 6. Crossings 4 and 5 read slots 6 and 7, still holding frames
  from before the pulse, the link is left out of TX1 and ``BCID_ERR`` is set.
  The PHY reset rounds leave ``CRC_ERR`` and ``BCID_ERR`` on 14 of 24 links the
  same way. The output frames are right, because those frames fail the BCID
  check.
- ``test-top-stopclk``: with ``ORBIT_LEN`` 16 a link whose clock stopped is used
  with frames 16 crossings old from 10 crossings after the stop, because their
  BCID matches the bunch counter again. After ``ALIVE`` clears, auto-realign
  pulses the link, the pulse sets ``ALIVE`` again and the link is up and used
  with its clock still stopped, every 25 crossings or so.

Questions on the specification raised by these runs:

- UP changes from the cycle in which a link reset or an alignment request is
  seen. In such a crossing the used-link map shows the link used while slices
  2 and 3 already leave its candidates out. The checker accepts any outcome
  for that crossing and checks the map of the other links only.
- A stopped clock is detected within 32 crossings, but old frames come round
  with a matching BCID after the least common multiple of 8 and ``ORBIT_LEN``
  crossings, which is within that bound for ``ORBIT_LEN`` up to 40.
- The frame BCID of TX0 and TX1 uses ``TRIG_AGE`` as it is when the frame is
  sent, not when its crossing was read. The tests avoid configuration writes
  while a checked frame is in flight.

Not covered
~~~~~~~~~~~

- The level-1 pipeline and readout are not built. The tests check only that
  their outputs stay at zero and that ``ttc_l1a``, ``ttc_ecr`` and
  ``ro_tready`` have no effect on the trigger output.
- The calibration engine is not built. ``dv/top/smp_tb_calib.svh`` holds the
  procedure it will be compared with.
- Metastability is not modelled. Phases that put a link edge on the strobe edge
  are run, and the simulator resolves them in one fixed way.
- ``SNAP_PEND`` with a stopped clock, a snapshot meeting a counter clear, and
  ``irq`` for the BCR flags are not tested at the top level.
- Code coverage is not collected for these tests yet.
