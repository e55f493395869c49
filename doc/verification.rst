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
   * - ``dv/top/smp_tb_recal.svh``
     - recalibration of one link in operation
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
   * - ``dv/top/smp_tb_prbs.svh``
     - PRBS checker tests
   * - ``dv/model/smp_prbs_model.py``
     - PRBS checker model: errored-word counts and time base from the sender
       record
   * - ``mk/prbs_top.mk``
     - make targets of the PRBS tests
   * - ``dv/top/tb_smp_ring.sv``
     - two small-build chips as a ring, the board delay and its fault hooks
   * - ``dv/top/smp_tb_names.svh``
     - package and module names of the testbench files, renamed for the
       second chip of the ring
   * - ``dv/top/smp_tb_ring_pkg.svh``
     - state shared by the two chips of the ring
   * - ``dv/top/smp_tb_xchg.svh``
     - exchange tests and the neighbour model of the large build
   * - ``dv/model/smp_xchg_model.py``, ``dv/model/smp_xchg_check.py``
     - exchange model and the checks of the exchange ports and registers
   * - ``dv/models/meta/smp_sync.v``
     - simulation model of ``smp_sync`` whose first register takes an input
       that changed in the window before the edge old or new at random
   * - ``dv/top/smp_tb_meta_tests.svh``
     - tests for the resolution model
   * - ``dv/model/smp_meta_check.py``
     - resolution counts of a run, and the check that the pulse synchronizers
       resolved both ways
   * - ``mk/meta.mk``
     - make targets of the resolution model
   * - ``dv/gls/tb_smp_gls.v``
     - reset X check: ports driven directly, unknown outputs reported by cycle
   * - ``dv/gls/smp_gls_link.v``
     - link source of the X check, padding or frames with a valid CRC
   * - ``dv/gls/smp_top.v``
     - wrapper of the synthesized netlist under the RTL name of the top
   * - ``dv/gls/smp_gls_cells.v``
     - Verilator stand-ins for the two flop cells of the netlist
   * - ``mk/gls.mk``
     - gate-level make targets
   * - ``dv/top/smp_tb_rate.svh``
     - rate counter tests
   * - ``dv/model/smp_rate_model.py``, ``dv/model/smp_rate_check.py``
     - rate counter model and the checks of the rate registers, counters,
       flags and ``irq``
   * - ``mk/rate_top.mk``
     - make targets of the rate counter tests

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
   * - ``lk_prbs``, ``lk_prbs15``
     - PRBS-7 or PRBS-15 words in place of frames, from a random seed. A
       pattern change restarts the sequence.
   * - ``lk_prbs_err_fs``, ``lk_prbs_err_kind``, ``lk_prbs_err_mask``,
       ``lk_prbs_err_words``, ``lk_prbs_err_every``
     - a run of errored PRBS words from the first edge at or after the given
       time, one every N words (1 for a burst). Each word gets the bits of the
       mask inverted, K flags, code or disparity flags on the masked bytes
       (byte kept), or padding in place of the word while the sequence runs on.

In PRBS mode the sender keeps its own record. Every word that leaves it
different from the clean sequence or with a flag is logged and counted in
``lk_prbs_errored``, whatever control caused it. A code error from the frame
controls replaces the byte there as well, and only a planned code error keeps
it. PRBS words count as padding for the frame bookkeeping, so no frame is
logged while a link sends them.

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
frame starts before the first BCR and that both ``sof`` agree. The watchdog ends a run that passes its cycle
limit with a failure.

A test releases ``rst_sys_n`` a third of a period after a rising edge ``E``.
The release task returns at edge ``E + 2``, the second edge that samples
``rst_sys_n`` high, which starts the first cycle after the release. A transfer
started on return therefore has its setup phase in that cycle and completes
with one wait state, and an L1A forced for that cycle is sampled in it.

The APB checker (``dv/checkers/smp_apb_chk.sv``) is bound to the ports of
the top. It checks exactly one wait state per transfer, two for a transfer
whose setup phase fell into the reset, ``PREADY`` never high in two cycles
in a row, ``PSLVERR`` only with ``PREADY`` on a write, and that ``PREADY``,
``PSLVERR`` and ``PRDATA`` do not change between just after a rising edge
and the next falling edge out of reset, which only a combinational path
from an input could cause.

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
- In a calibration run a selected link is used as any other link while it
  waits for its turn, must not be used while it is under calibration, and is
  used with ``BCID_OFS`` equal to ``TRIG_AGE`` once the engine has left it,
  with the values of its ``calcfg`` record when that record has left it
  admitted. The run starts at the accepted ``CAL_CMD.START`` write, with the
  links of ``CAL_SEL`` as the model holds it. The moments at which the engine
  takes up and leaves each link are bounded by the ``CAL_STATUS`` and
  ``LNK_STATUS`` reads of the test (see Calibration engine).
- From the used links it forms the valid candidates, applies the overlap rule of
  every enabled entry of the boundary list, selects the 16 highest keys
  ``{pt, ~index}`` with ``heapq`` and checks every selection against
  ``numpy.lexsort`` on (index ascending, pT descending), counts the
  multiplicities and builds both TX frames with their CRC.
- It checks that every TX frame starts ``TX_START`` cycles after a strobe of the
  grid given by the first BCR after reset, that a frame follows every strobe,
  that the CRC of every logged frame is right, and that configuration did not
  change while a checked frame was in flight. A BCR counts from the first
  cycle after the release of ``rst_sys_n`` and is ignored before it. A
  ``BC_LOAD`` write is not a change in flight, because the model applies
  ``BC_LOAD`` only at the strobe edge that loads it. With ``--constant-age``
  every link must keep one frame age (read crossing less sender crossing)
  over the run.
- Register reads of configuration, identification, unlisted addresses and
  entries beyond the build are compared with the model's register map, and so is
  ``PSLVERR`` of every write whose rule the model holds.
- ``LNK_COUNT`` reads are compared with the hold register as the model keeps
  it. A snapshot request (``LNK_CMD.SNAP``, ``CMD.SNAP_ALL``, or
  ``CMD.PRBS_SNAP`` for the links whose ``LNK_CFG.PRBS`` is set) leaves the
  value open until an ``LNK_STATUS`` read shows ``SNAP_PEND`` clear, and the
  first ``LNK_COUNT`` read after that fixes it. Every later read up to the
  next request must give the same value, whatever link resets come in
  between, and ``rst_sys_n`` sets it to 0. The counts themselves are
  compared with the link model's record by the testbench.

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
   * - ``apb <fs> <edge> w|r <addr> <data> <strb> <slverr> <setup edge>``
     - completed transfer, hex address, data and strobes, and the edge that
       started its setup phase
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
   * - ``prbs <fs> <link> on <pattern> <state>``, ``prbs <fs> <link> off <words>``
     - PRBS sequence started at the edge ``fs`` from the 31 newest sequence
       bits in hex (bit ``k`` is bit ``n-1-k``), or stopped after ``words``
   * - ``prbsw <fs> <link> <index> <data> <k> <code> <disp>``
     - errored PRBS word ``index`` of the current sequence, driven at ``fs``,
       as sent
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

The tests ``test-top-e2e-large``, ``test-top-l1-large``,
``test-top-cal-large``, ``test-top-cal-errors-large``,
``test-top-cal-corner-large``, ``test-top-cal-admit-large``,
``test-top-cal-wait-large``, ``test-top-cfg-meet-large``,
``test-top-meet-link-large``, ``test-top-prbs-large``,
``test-top-recal-large``, ``test-top-l1-ecc-inj-large``, ``test-top-l1-meet-large``, ``test-top-prbs-reset-large``, ``test-top-xchg-flags-large``, ``test-top-iso-large``, ``test-top-first-access-large``,
``test-top-spy-snap-large``, ``test-top-spy-play-large``,
``test-top-spy-play-links-large``, ``test-top-spy-reset-large``,
``test-top-sysreset-flags-large``, ``test-top-count-hold-large``, ``sweep-cal-large``,
``sweep-cal-large-phyreset`` and ``sweep-recal-large`` use the large build,
and all others the small
build.
Each target has a fixed seed, random initial state
(``+verilator+rand+reset+2`` with a Verilator seed), assertions and the
bound checkers of ``dv/checkers``, and a cycle watchdog.

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
     - Review items
   * - ``test-top-model``
     - model self-test: CRC check value, boundary lists of both builds, selection
       against a plain sort, overlap rules, TX layout, register rules, and the
       checker on logs it writes itself, clean and with faults. Among these
       logs are a BCR in the first cycle after the release of ``rst_sys_n``,
       a ``BC_LOAD`` write between a later BCR and its loading edge, and a
       calibration run over two links in which a waiting link, a link under
       calibration and a link back from the engine are each checked with and
       without a fault
     - R-20, R-28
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
     - R-4
   * - ``test-top-resets``
     - pulses of all links and of one link in mid-traffic, ``lnk_rst_n`` alone
       (long and one edge), PHY reset followed by idle words, a burst over the
       arm window with and without auto-realign, ``rst_sys_n`` with a transfer
       waiting through it and a BCR inside it, ``rst_sys_n`` followed by a write
       in the first cycle after release, same output cycle after realignment
     - DR-05
   * - ``test-top-first-access``, ``test-top-first-access-large``
     - 8 checked crossings, then 22 system resets. After each release one
       register is written or read in the first cycle after it, a write in
       one and a read in the next: ``ISO_PT_MIN``, ``LNK_CFG`` of the last
       link, ``CAL_SEL`` word 0, ``L1_CFG``, an overlap entry, an entry of
       each isolation table, a cross-chip entry, ``RATE_CFG``, ``SPY_CFG``
       and the flags word of spy entry 17. Each transfer must have one wait
       state, two for the read of the spy window, and no ``PSLVERR``, since
       the spy unit is idle. A write must read back as written and a read
       must give the reset value. The spy window keeps its contents through
       the reset, so its read gives bits 27:0 of the word written before
     - R-35
   * - ``test-top-sysreset-flags``, ``test-top-sysreset-flags-large``
     - link phases inside the word period whose calibrated ``WR_DELAY`` is
       the reset value 4, minimum latency, then two rounds of ``rst_sys_n``
       held for six cycles in mid-traffic, with the TTC BCR held back until
       the registers are written again. Before each reset every link is up
       and in the used-link map of every frame, four links of both types
       count code and frame errors from bursts before and after a
       snapshot, and every ``LNK_STICKY`` is cleared so that ``IRQ_STATUS``
       reads 0. From the first cycle after the release ``IRQ_STATUS``,
       ``LINK_FLAGGED``, every ``LNK_STICKY`` and ``LNK_COUNT`` of the four
       links are read, with ``IRQ_MASK`` written to ``0xFFFF`` in the second
       transfer. All must read 0, and ``irq`` must stay low in every cycle
       to the end of the round, through auto-realign on the restored
       settings and 32 checked crossings with every link used. The counts of
       the four links then hold the bursts of both sides of the reset. In
       the second round a barrel and an endcap link (4 and 16, 16 and 68 in
       the large build) are held in ``lnk_rst_n`` from two crossings before
       the system reset. Their ``LINK_DOWN``, their ``LINK_FLAGGED`` bits and
       ``IRQ_STATUS`` bit 5 must read 1 in every read sampled from the fifth
       edge after the release on, ``RESET`` must read 1 and ``irq`` must be
       high, while every other link reads 0. Both rejoin by auto-realign
       after their release, and ``irq`` stays low once their flags are
       cleared
     - none
   * - ``test-top-count-hold``, ``test-top-count-hold-large``
     - minimum latency, then 20 link resets of 24 link cycles, a barrel and
       an endcap link for each sample edge. Before each reset a burst makes
       both counts nonzero, ``LNK_CMD.SNAP`` takes them, and a second burst
       moves the counters on. The link model asserts the reset at a falling
       link clock edge, and one ``LNK_COUNT`` read is placed to sample at an
       edge from four before to five after the first ``clk_sys`` edge after
       it. That read, a read after the release and a read after a new burst
       must all give the snapshot taken before the reset. A new snapshot
       must then give the counts of the burst after the reset
     - none
   * - ``test-top-stopclk``
     - ``ORBIT_LEN`` 16, four link clocks stopped in turn for 48 crossings at
       different points of the alive tick; no stale frame may be used, ``ALIVE``
       must clear within 32 crossings and stay clear
     - R-2
   * - ``test-top-admit``
     - unequal ages at minimum latency, every age present set as ``TRIG_AGE`` in
       turn, ``ADMITTED`` against ``MASK`` and ``BCID_OFS``, then target mode
     - R-1
   * - ``test-top-calerr``
     - write side with bursts over the latched frame, a link reset inside a step
       and a BCR in a wrong cycle, same result as without faults and
       ``FRAME_OK`` clear for every damaged latched frame; write side without
       BCR ends with "no BCR"
     - DR-06
   * - ``test-top-cfg-meet``
     - target mode with every label 0, so all links read one frame age;
       six links moved one crossing older by ``RD_OFFSET`` and a pulse. Then
       writes completing in each of the 11 cycles of the crossing:
       ``TRIG_AGE`` to the age of the moved links and back, ``BCID_OFS`` of
       one moved link onto the age of its frames and back, ``BCID_OFS`` of a
       kept link rewritten with its own value (``PSTRB`` 4'b0100 or
       4'b1000), and ``ORBIT_LEN`` from 32 to 16 and back in the crossing
       that starts an orbit under both lengths, each read back through
       ``ADMITTED`` where APB can sample it. Every TX frame of the run is
       checked by the testbench (below); the model checks 20 crossings
       before and 20 after the writes
     - R-17, R-18
   * - ``test-top-cfg-meet-large``
     - the same on the large build (104 links, used-link map over TX1 words
       1 and 2)
     - R-17, R-18
   * - ``test-top-meet-bcload``
     - ``PHASE_ADJ`` 10, so the later BCRs come in cycle 0. Minimum latency
       with equal ages, then ``BC_LOAD`` writes completing in every cycle of
       the crossing of a BCR and in cycle 0 of the next crossing, twice over
       (24 writes). Each new value moves the count forward, and the link
       labels move with it at the crossing where the specification loads it.
       ``STICKY.BCR_ORBIT`` is checked after that BCR (set only for a write
       completing in the BCR's own cycle or before) and after the next one
       (set for the write applied at the loading edge), ``TIM_STATUS`` in the
       loading crossing, and the frame BCID of every TX frame against the
       loads, with every link used in every crossing and no link flagged
     - R-26
   * - ``test-top-meet-bcload-mid``
     - the same with ``PHASE_ADJ`` 4, so the BCRs come in cycle 6 and writes
       completing in cycles 0 to 6 of that crossing are checked against the
       new value
     - R-26
   * - ``test-top-meet-lockloss``
     - minimum latency, then 29 episodes in which one link (barrel and
       endcap in turn) sends an idle line and ``LINK_CFG.LOCK_LOSS`` is
       written while it counts: lowered below the count (with and without a
       further bad period), to the count, above the count, raised, lowered
       and raised again, and a sweep of writes completing in 11 consecutive
       cycles around the judgement of the third period, lowering 8 to 3 and
       raising 3 to 8. ``LNK_STATUS.LOCK`` is read after every judgement,
       and the period at which lock is lost is compared with the rule (below).
       ``FRAME_ERR`` equals the bad periods judged while locked, ``CODE_ERR``
       is 0, ``LINK_DOWN`` is set only after a loss and no other link is
       flagged
     - R-27
   * - ``test-top-meet-release``
     - minimum latency, then a barrel link (``AUTO`` clear afterwards) and an
       endcap link (``AUTO`` set) held in ``lnk_rst_n``, and ``rst_sys_n``
       asserted and released so that the TTC BCR falls into the first cycle
       after the release. The first four TX frames start ``TX_START`` cycles after the
       strobes that this BCR sets, carry BCID 0 to 3 and use no link, and
       ``TIM_STATUS`` reads ``RUN`` with count 0. The registers are written
       again and ``CMD.ALIGN_ALL`` is issued while both links are still in
       reset, with no ``STICKY`` flag after the next BCR. After their resets
       are released the barrel link stays out until its own pulse and is used
       from the crossing after its alignment ends, and the endcap link
       rejoins by auto-realign. The used-link bits of both are checked in
       every TX frame after the release
     - R-28
   * - ``test-top-meet-link``
     - an ``RD_OFFSET`` write with ``WR_DELAY`` kept, completing in cycle 10
       or 9 before the strobe edge that issues a pulse requested by
       ``LNK_CMD.ALIGN``, or in cycle 0 after it. Only the write of cycle 9
       is loaded, and a second pulse loads the others. Then auto-realign
       requests placed to the cycle: an endcap link is taken off the line
       until it has lost lock and comes back at a strobe edge, and reads of
       ``ALIGN_BUSY`` one cycle apart over three relocks find the cycle of
       its request. PHY resets move the request into cycle 4 when it lies
       outside cycles 2 to 7, and then into cycle 9. An ``LNK_CFG`` write
       that changes ``WR_DELAY`` and ``RD_OFFSET`` has its first access
       cycle one cycle after the request (refused), in the request cycle or
       one or two cycles before it. Each
       pulse is checked through the BCID latched at the next BCR, the sticky
       flags and ``UP``, with two settings of one age whose mixes of old and
       new fields read another age. In cycle 9 the write stored at the
       strobe edge runs on the new ``WR_DELAY`` and the old ``RD_OFFSET``
       until a second pulse. Both links then return to minimum latency and
       20 crossings are checked by the model
     - R-22, R-23
   * - ``test-top-meet-link-large``
     - the same on the large build, with the auto-realign trials on link 99
       (requests in cycles 7 and 9) and the ``RD_OFFSET`` writes on link 30
     - R-22, R-23
   * - ``test-top-meet-link-cal``
     - ``ORBIT_LEN`` 16, one engine run over links 1, 5, 10, 14 and 19 with
       the others in the trigger. ``LNK_CMD.ALIGN`` to link 5 while the
       pulse of write-side step 3 is busy, while step 5 waits for its BCR
       and while the pulse of scan step 9 is busy. An ``LNK_CFG`` write of
       byte 0 (``MASK``, ``AUTO`` toggled, ``WR_DELAY``) to link 10 while
       step 2 waits for its BCR, read back at once, and a ``BCID_OFS`` write
       right after the engine's final settings of link 10 (``CAL_RESULT``
       still ``PENDING``). ``CMD.ALIGN_ALL`` while step 6 of link 14 waits
       for its BCR, with link 19 still waiting. The run ends within the
       bound, links 1, 10 and 19 end ``DONE`` with the predicted settings
       and link 10 with the ``AUTO`` and ``BCID_OFS`` that software wrote,
       and ``CAL_STICKY`` and ``CAL_LAST`` read as predicted. Links 5 and 14
       are calibrated again and must match the prediction, then all five
       run 20 checked crossings with no sticky flag and zero event counters
     - R-24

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
   * - ``waiting_link_used``
     - a selected link waiting for the engine, checked exactly, used
     - ``test-top-cal-wait``, ``test-top-cal-wait-large``
   * - ``calibrating_link_left_out``
     - a link under calibration left out
     - ``test-top-cal-wait``, ``test-top-cal-wait-large``
   * - ``calibrated_link_used``
     - a link used after the engine left it and before its ``calcfg``
       record
     - ``test-top-cal-large``, ``test-top-cal-wait``,
       ``test-top-cal-wait-large``
   * - ``scan_age_wrap``
     - a ``CAL_AGES`` read that differs from the one before shows
       ``age_old`` below ``age_min``, a scan across the wrap of the age
     - ``test-top-cal-wrap``
   * - ``transition_crossing``
     - a crossing in which a link joins or leaves, checked exactly
     - reported only
   * - ``first_access_after_reset_global``,
       ``first_access_after_reset_link``,
       ``first_access_after_reset_calib``,
       ``first_access_after_reset_l1``,
       ``first_access_after_reset_overlap``,
       ``first_access_after_reset_isolation``,
       ``first_access_after_reset_cross_chip``,
       ``first_access_after_reset_rate``,
       ``first_access_after_reset_spy``,
       ``first_access_after_reset_spy_window``,
       ``first_access_after_reset_global_read``,
       ``first_access_after_reset_link_read``,
       ``first_access_after_reset_calib_read``,
       ``first_access_after_reset_l1_read``,
       ``first_access_after_reset_overlap_read``,
       ``first_access_after_reset_isolation_read``,
       ``first_access_after_reset_cross_chip_read``,
       ``first_access_after_reset_rate_read``,
       ``first_access_after_reset_spy_read``,
       ``first_access_after_reset_spy_window_read``,
       ``first_access_after_reset_global_write``,
       ``first_access_after_reset_link_write``,
       ``first_access_after_reset_calib_write``,
       ``first_access_after_reset_l1_write``,
       ``first_access_after_reset_overlap_write``,
       ``first_access_after_reset_isolation_write``,
       ``first_access_after_reset_cross_chip_write``,
       ``first_access_after_reset_rate_write``,
       ``first_access_after_reset_spy_write``,
       ``first_access_after_reset_spy_window_write``
     - a transfer whose logged setup edge is the second edge after a
       ``rsys 1`` record, completed with one wait state or, for a read of
       the rate counters or the spy memory window, two (more or fewer is a
       mismatch), to a register of that region: global below ``0x1000``,
       then one region per ``0x1000`` up to the overlap table, isolation
       from ``0x5000``, cross-chip from ``0x5C00``, rate from ``0x6000``,
       the spy registers from ``0x7000`` and the spy memory window from
       ``0x8000``. The spy unit is idle after the release, so a window
       access there is served without ``PSLVERR``, which the spy checker
       verifies with the data read.
     - ``test-top-first-access``, ``test-top-first-access-large`` (every
       region, read and write), ``test-top-sysreset-flags``,
       ``test-top-sysreset-flags-large`` (global read)
   * - ``count_read_held``
     - an ``LNK_COUNT`` read compared with the hold register that the model
       keeps
     - reported only
   * - ``count_read_held_across_link_reset``
     - such a read sampled after a link reset that came after the value was
       fixed
     - ``test-top-count-hold``, ``test-top-count-hold-large``
   * - ``count_read_zero_after_system_reset``
     - such a read with no snapshot requested since ``rst_sys_n``
     - ``test-top-sysreset-flags``, ``test-top-sysreset-flags-large``

The testbench adds its own: every arm window position 0 to 7 for both link types
and at least one calibration across the BCID wrap (``test-top-corner``), and at
least one invalid sample and one damaged latched frame (``test-top-calerr``).

``test-top-cfg-meet`` checks every TX frame of its run itself, because the
model is switched off around the writes. A TX0 candidate must come from a
link in the used-link map and carry the candidate word that the link model
sent for the crossing whose BCID is the frame BCID, recomputed from the
model's hash of sender crossing, link and slot. Every used link must have
written a clean frame with that BCID at most eight crossings before the end
of cycle 0, and the whole selection, count and multiplicities are rebuilt
from those frames (the overlap table is left at zero for this). From the
first crossing after calibration the frame BCID is computed from the
``TRIG_AGE`` held in cycle 9 and the ``ORBIT_LEN`` held in cycle 10 of the
crossing before, and the used-link map from the register history: a link
is used when its ``BCID_OFS`` of cycle 9 equals ``TRIG_AGE``, no write over
``BCID_OFS`` completed in cycle 9 or 10 before, and its ``BCID_OFS`` of
cycle 0 equals the age of its frames. A link that a write completing in
cycle 9 or 10 left out must be absent from the next crossing. ``ADMITTED``
is read in the second cycle after each write (the first that a new APB
transfer can sample) and compared with the same rule. The test fails unless
each cycle of the crossing has, for every kind of write, a frame with
candidates in the crossing of the write or the two after, a frame whose
label a ``TRIG_AGE`` and an ``ORBIT_LEN`` write in flight could change, and,
for cycles 9 and 10, a link left out whose frame was good. It prints the
counts as ``map: meet`` lines.

``test-top-meet-lockloss`` places every ``LINK_CFG`` write and every
``LNK_STATUS`` read at a chosen ``clk_sys`` edge, from the link phase and the
link model's frame timing. It takes a write to reach the link within three
word periods of the edge that applies it, and a period to be judged within
two word periods after the input register samples the end-of-frame position.
For each period it derives the values the judgement can use: the old or new
value, and any mix of their bits when the two windows overlap. The early
loss is accepted only where a write's reach overlaps a judgement. The test
fails unless at least 10 episodes have every judgement clear of the writes
and 4 have one inside a write's reach, and it prints each episode as a
``map: lockloss`` line with the allowed and observed loss.

``test-top-meet-link`` fails unless the request cycle was found in every
relock series, and unless a write was refused in the cycle after the request
and accepted with the request in its first access and in its completing
cycle, both in mid-crossing and in cycle 9, and one write was stored at the
strobe edge of its pulse. ``test-top-meet-link-cal`` fails unless every
request and write met the engine in the step it names, and the
``BCID_OFS`` write found the link still ``PENDING``.

Calibration engine
------------------

The engine is driven only through ``CAL_CFG``, ``CAL_SEL``, ``CAL_CMD`` and
the per-link registers, and its results are compared with predictions taken
from the Calibration and Minimum-latency offsets sections. The predictions
live in ``dv/top/smp_tb_calib.svh`` (``predict_engine``) and use nothing but
the link phase, the label delay and the register values.

- ``predict_slot_age`` places the arm window from ``E`` (the first link edge
  after the strobe edge, or the edge on it for a phase that is a multiple of
  20 UI), finds the arming end-of-frame word and the frame read from a slot in
  cycle 0 long after the pulse, and says whether the next frame of that slot
  has started to overwrite it by the end of cycle 0.
- From that come the BCID of each write-side step, the border ``c``,
  ``WR_DELAY``, ``o_min``, the frame age of every scan step, the scan map,
  ``age_min``, ``age_old`` and the result in both modes. A link that fails
  in a step is expected with ``MASK`` set and the ``WR_DELAY`` and
  ``RD_OFFSET`` of its last step, and one whose final pulse times out with
  ``MASK`` set and the values of the result table.
- On a link whose edge lies on the strobe edge or less than the 0.30 ns
  pulse path budget after it, both choices of ``E`` are accepted, the one
  that matches ``WR_DELAY`` is then held to every other field.
- At every batch of ``test-top-cal-sweep`` the procedure of the testbench is
  run on the same phases and labels first, and must measure what the
  predictions say.

The predictions take the frame read long after the pulse. ``ALIGN_BUSY``
lasts until the read pointer reaches slot 0 for the first time after slot 0
has been written (for ``RD_OFFSET`` 7 that is nine crossings after the
pulse), so every latch and error count of a step sees slots written after
its pulse.

The wait before the first step of a link is exercised at the top level only
with ``ALIGN_BUSY`` already clear. ``test-calib`` starts a run with two
selected links busy from an earlier pulse, one for longer than the 16-crossing
timeout (``TIMEOUT``, no step) and one that clears inside it, and fails if the
engine pulses either link or writes its ``WR_DELAY`` before that pulse has
ended. In another run the final pulse of two fully scanned links never clears
``ALIGN_BUSY``, and ``test-calib`` expects ``TIMEOUT`` with ``MASK`` set 16
crossings after that pulse, no repeated pulse, and a normal calibration of the
link that follows. The tests run with
``ORBIT_LEN`` 16 and ``OBSERVE`` 2, so that each step takes about one orbit.
The labels are chosen from the prediction so that every link has the
minimum-latency age 4 and no age wraps at the end of the orbit, except in
``test-top-cal-wrap``.

``test-calib`` also runs 17 single-link scans at ``ORBIT_LEN`` 16 and
``BC_LOAD`` 11, so that ``CAL_LAST`` and ``CAL_AGES`` show each of them: the
wrap on the first step after ``o_min``, a window that ends on 15 and one that
ends on 0, a wrong age right after 15 and after the wrap, the write-side
BCID wrapping at the border, and in target mode ``TRIG_AGE`` 1 and 15 on
both sides of the wrap, inside the window and on its oldest offset, past it
and one crossing younger. It fails unless 13 of them crossed the wrap.

After a run the testbench writes a ``calcfg <fs> <link> <value> <care>``
record into ``stim.log`` with the ``LNK_CFG`` value that the engine must have
left, and the model takes it as the link's configuration. The bits cleared in
``care`` (``BCID_OFS`` of a failed link, and the step fields of a link that
was in reset or had no clock) are left out of the register read check. Until
that record the model takes the configuration that the engine left from the
run itself (below). The model does not hold the
calibration registers, and the testbench checks them itself. Every run checks
the time bound of the Time bound section: ``BUSY`` is polled once per crossing,
and the last cycle at which it read 1 must lie within the bound after
``START``.

Just before ``START`` the testbench also writes a ``calrun <fs> <link>``
record for every selected link, and the model fails the run unless these
are exactly the links of ``CAL_SEL`` at the ``START`` write. The model
follows the engine through the status reads, each taken at the edge before
its log edge. A ``CAL_STATUS`` read with ``BUSY`` set that names a selected
link, other than the link shown before ``START``, shows that link taken
up, every earlier link left and every later link still waiting. It does not
show that the link named is still under calibration, because ``LINK``
keeps naming a link the engine has left until the next one is taken up.
That is shown by a later read of the same link with a higher ``STEP``,
and, for a link whose ``calcfg`` record admits it, by ``LNK_STATUS`` of the
link reading ``ADMITTED`` 0 one crossing or more after the take-up.
``ADMITTED`` reading 1 then, or a ``CAL_STATUS`` read with ``BUSY`` clear,
shows the link left. The link shown before ``START`` is the last link of
the run before, or the ``LINK`` of a read with ``BUSY`` clear, or 0 after
a system reset. A read naming a lower link than the read before is an
error.

A selected link is therefore checked as any other link up to one crossing
before the last read that shows it waiting. It must be left out from one
crossing after the first read that shows it taken up until one crossing
before the last read that shows it still under calibration, and it must be
used with the frame of ``TRIG_AGE`` from one crossing after the first read
that shows it left until its ``calcfg`` record, when that record leaves it
unmasked with ``BCID_OFS`` equal to ``TRIG_AGE``. A link whose record masks
it, or gives it another ``BCID_OFS``, must be left out from the first of
these bounds on. Only the crossings between two bounds accept the link
either used or not. When the link shown before ``START`` is also the first
selected link, its reads cannot tell a waiting link from one under
calibration, and its take-up is bounded only by the first read that names
a later link.

In ``test-top-cal-large`` the engine calibrates links 0, 31, 32, 95 and 103,
the first and last link of each type, so every ``CAL_SEL`` word has one of
them. The error, reset, software and corner-case targets of the large build
select their links in all four words as well. In every large-build run the
other links take the predicted settings by hand and stay in the trigger, and
the model checks their frames in every crossing of the run. After each run
their ``LNK_CFG`` must read as written, their ``CAL_RESULT`` must read
``NONE`` and none of their sticky flags may be set. Their phases are kept off
the word edges, where the prediction cannot tell which edge takes the pulse.

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
     - Review items
   * - ``test-top-cal-sweep``
     - two batches of calibration phases over the whole crossing (10 UI steps
       for barrel, 5 UI for endcap links), each with the procedure cross-check,
       an engine run in minimum-latency mode and one in target mode with a
       common ``TRIG_AGE``; every result field against the prediction, the
       arm window at position 3, then running offsets of -20, -10, 0, 10 and
       20 UI after PHY resets in both modes with no CRC, BCID, receive or
       down flag, synchronization latency at most 35 ns in minimum-latency
       mode and the error map
     - DR-01, DR-04, R-5
   * - ``sweep-cal``
     - the same with 20 batches (calibration phases in 1 UI steps), not in CI
     - DR-01, DR-04, R-5
   * - ``test-top-cal-phyreset``
     - engine calibration at random phases, 20 rounds of PHY resets per link
       with latency moves of one word both ways, first in minimum-latency
       mode and then in target mode; every link in the used-link map after
       each round, no CRC or BCID flag, TX frames against the model
     - DR-04
   * - ``test-top-cal-corner``
     - ``ORBIT_LEN`` 16 with the step 0 BCID at ``ORBIT_LEN - 2``,
       ``ORBIT_LEN - 1`` and 0, so that the border lies on either side of the
       wrap, phases one UI after and before a word edge, the pulse on the
       end-of-frame word in the step before every border, then latency moves
       of +1, -1, -1 and +1 word after PHY resets, checked to the femtosecond
     - DR-01
   * - ``test-top-cal-errors``
     - ``CAL_CFG`` reset value and the ``OBSERVE`` 0 refusal, a run with no
       selected link, a run without BCR (``TIMEOUT`` on both links, the
       second ``PENDING`` at the start), ``START``, ``CAL_CFG`` and
       ``CAL_SEL`` writes refused while busy, code errors on every fifth word
       through a link's whole calibration (``LINK_ERRORS``) and for one and a
       half orbits on the next (step 0 repeated, then ``DONE``), a link held
       in reset and a link without clock (``LINK_ERRORS``, the next link
       still calibrated), an unselected link with hand settings and
       ``CAL_RESULT`` ``NONE`` kept, up and checked by the model while
       another link is calibrated,
       software override of every ``LNK_CFG`` field after a run with
       ``CAL_RESULT`` read-only, and ``rst_sys_n`` during a run with a read of
       ``CAL_STATUS`` in the first cycle after it
     - DR-06, R-5
   * - ``test-top-cal-large``
     - large build, one batch of calibration phases over the whole crossing
       (5 UI steps for barrel, 2 or 3 UI for endcap links), an engine run
       over the five selected links in minimum-latency mode and one in target
       mode, with the other links checked by the model during both runs and
       their settings, results and flags unchanged after them; then the
       checks of ``test-top-cal-sweep`` on all 104 links
     - DR-01, DR-04, R-5
   * - ``test-top-cal-errors-large``
     - large build, ``ORBIT_LEN`` 16, selected links in all four ``CAL_SEL``
       words, the 95 other links with hand settings and checked by the model
       through every run. A run without BCR over links 3, 40, 70 and 100
       (``TIMEOUT`` after step 0). Then an idle line (link 9), a link held in
       reset (33), a stopped clock (94) and code errors on every fifth word
       (98), each ``LINK_ERRORS`` after step 0, followed by link 103
       ``DONE``. In both runs ``CAL_STATUS`` names the links in increasing
       order, ``CAL_STICKY``, ``IRQ_STATUS`` bit 6 and ``irq`` are set and
       cleared by the W1C, and the unselected links keep their settings.
       Software settings on all nine links over ``TIMEOUT``, ``LINK_ERRORS``
       and ``DONE``, with ``CAL_RESULT`` read-only and the nine links used in
       20 checked crossings. ``rst_sys_n`` in step 2 of link 50 with
       ``CAL_STATUS`` read in the first cycle after it, a run with the timing
       unit stopped, and a second ``rst_sys_n`` while the engine works on
       link 66 with a ``CAL_SEL`` write in the first cycle after it
     - DR-06, R-13
   * - ``test-top-cal-corner-large``
     - large build, ``ORBIT_LEN`` 16, links 1, 30, 32, 63, 64, 95, 96 and 103
       with the step 0 BCID at ``ORBIT_LEN - 2``, ``ORBIT_LEN - 1`` or 0 and
       phases one UI after or before a word edge; every result field against
       the prediction, the border after the pulse on the end-of-frame word,
       then latency moves of +1, -1, -1 and +1 word on links 30 and 96
     - DR-01, R-13
   * - ``test-top-cal-admit``, ``test-top-cal-admit-large``
     - four runs without BCR and with ``RETRIES`` 0 over links 1, 9, 17 and 23
       (small) or 5, 45, 80 and 99 (large, one per ``CAL_SEL`` word), each
       link unmasked with ``BCID_OFS`` at ``TRIG_AGE`` before the run. The
       ``LNK_STATUS`` of the link that ``CAL_STATUS`` names, and of the one
       before it, is read every third cycle and must show ``ADMITTED`` 0
       until the end of the run
     - R-14
   * - ``test-top-cal-wait``, ``test-top-cal-wait-large``
     - every link on the predicted settings by hand and checked by the
       model in every crossing, then an engine run in minimum-latency mode
       over links 2, 10 and 19 (small) or 6, 47, 77 and 100 (large) and one
       in target mode over links 5, 13 and 23 or 20, 35, 64 and 103, with
       the links of both runs first on the settings of the run's mode.
       ``CAL_STATUS``, and ``LNK_STATUS`` of the link it names, are polled
       once per crossing. A selected link must be in the used-link map
       while it waits for its turn, out of it with ``ADMITTED`` 0 in
       write-side steps 1 to 7, and back in it five crossings after
       ``CAL_STATUS`` names the next link. ``CAL_RESULT`` of the links of
       the first run must still read ``DONE`` after the second. The model
       requires ``waiting_link_used``, ``calibrating_link_left_out`` and
       ``calibrated_link_used``
     - R-20
   * - ``test-top-cal-wrap``
     - ``ORBIT_LEN`` 16, ``BC_LOAD`` 9, random phases off the word edges,
       labels per link so that the ages of the scan steps pass from 15 to 0
       on every link. A minimum-latency run with ``age_min`` from 15 down to
       ``16 - last`` (age 0 on every step from 1 to the last error-free one,
       ``age_old`` 0 on some links), procedure cross-check first, and a
       target run with ``TRIG_AGE`` 1 below every ``age_min``, age 0 on
       steps 1 to 5 and the target on the step after it. ``CAL_LAST`` and
       ``CAL_AGES`` are read for every link as the engine leaves it and
       compared with the prediction, and every result field after each run.
       Then every ``BCID_OFS`` in turn as ``TRIG_AGE`` with the model
       checking the TX frames and no flag on any link, and PHY resets moving
       every link one word late and one word early. Fails unless all 24
       links scanned across the wrap in each run
     - R-21
   * - ``sweep-cal-large``
     - ``test-top-cal-sweep`` on the large build with every link selected,
       procedure cross-check included, one batch (calibration phases in
       steps of 5 UI for barrel and 2 or 3 UI for endcap links), not in CI,
       after ``sweep-cal-large-phyreset``
     - DR-01, DR-04, R-5
   * - ``sweep-cal-large-phyreset``
     - ``test-top-cal-phyreset`` on the large build: engine calibration of
       all 104 links at random phases, 20 rounds of PHY resets per link with
       latency moves of one word both ways in minimum-latency mode, then a
       target-mode run and 20 more rounds. Every link in the used-link map
       after each round, no CRC or BCID flag, TX frames against the model.
       Prerequisite of ``sweep-cal-large``, not in CI
     - DR-04, R-29

The tests print their own cover counts and fail when one stays at zero: the
wrap at the border and the pulse on the end-of-frame word for both link types
(``test-top-cal-corner``, ``test-top-cal-corner-large``), a repeated step
(``test-top-cal-errors``), a latency move in both directions for every link
(``test-top-cal-phyreset``) and every link scanned across the age wrap in
both modes (``test-top-cal-wrap``).

The specification has since settled the questions that these tests
raised:

- a latch with ``FRAME_OK`` clear ends the scan without a repeat,
- a link held in reset or without clock ends with ``LINK_ERRORS`` while
  BCRs come,
- ``CAL_RESULT`` is read-only, and the ``LNK_CFG`` fields are the results
  that software can overwrite,
- with ``c = 0`` every write-side step must latch the BCID of step 0 (one
  frame for all eight steps, as when the arming word is at window position
  7 for delay 0),
- the engine never changes ``AUTO``,
- BCID comparisons and the target bound are taken modulo ``ORBIT_LEN``,
- the scan condition is ``age_k = (age_0 + k) mod ORBIT_LEN``, so the wrap
  of the age never ends a scan and ``age_old`` can be below ``age_min``.

The prediction reduces ``age_old`` and the target bound modulo
``ORBIT_LEN``, and so does the procedure of ``smp_tb_calib.svh``.
``test-top-cal-wrap`` places the wrap of the age inside the scan of every
link, and ``test-calib`` runs 17 single-link scans around it. On a copy of
``rtl/smp_calib.v`` whose age increment leaves out the modulo, ``test-calib``
fails on an assertion and ``test-top-cal-wrap`` fails with 183 testbench
errors, 1,312 model mismatches and ``scan_age_wrap`` not hit.

Recalibration in operation
~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests recalibrate one link at a time while the trigger and the readout
run, as the Recalibration in operation section tells software to. Every link
is first calibrated by the procedure of ``smp_tb_calib.svh`` (with the
cross-check against the prediction) and set to target mode at a common
``TRIG_AGE``, the smallest of ``age_min + 2`` and ``age_old - 1`` over the
links. With the checks of the model on, we wait 132 crossings and for
``L1_STATUS.FILLED``, then set ``L1_CFG`` to latency 64, window 2 and
threshold 6 and start L1As in one crossing in four with bursts, ECRs and
``ro_tready`` low about one cycle in twelve. Every TX frame and every record
of every event is compared with the model, the testbench checks the offer
rule of the readout (``+ro_rate``), and ``--constant-age`` fails a link
whose frames are used at two ages.

Each run selects one link in ``CAL_SEL``, writes ``CAL_CFG`` with ``MODE`` 1
and ``START``, and polls ``CAL_STATUS`` and the link's ``LNK_STATUS`` once
per crossing. At every poll every other running link must be in the
used-link map of the last TX frame. In write-side steps 1 to 7 the link must
read ``ADMITTED`` 0 and be out of the map. After the run the testbench reads
``CAL_RESULT``, ``LNK_CFG``, ``CAL_LAST`` (with ``RESTORED``), ``CAL_AGES``
and ``CAL_STICKY`` and compares them with ``predict_engine`` on the link's
present phase, reads ``LNK_CFG`` and ``LINK_FLAGGED`` of every other link,
clears the link's flags and ``CAL_STICKY``, and six crossings later expects
the link in the used-link map with ``ADMITTED`` 1 (0 for a link that stays
out). ``BUSY`` must clear within ``N * (17 * (R + 1) * S + 17) + 2``
crossings of ``START``.

The one-word cases of DR-14 need a phase on which the link still runs on its
settings after the PHY moves one word, while a scan on the moved phase no
longer contains ``TRIG_AGE``. Before bring-up the testbench searches the
phases of the link from a random start for one that meets four conditions
of the prediction: the link calibrates ``DONE``, ``TRIG_AGE`` sits at the
young edge of its usable window (``age_min``, for a move one word later) or
at the old edge (``age_old - 1``, for a move one word earlier), the slot read
with the old ``WR_DELAY`` and ``RD_OFFSET`` on the moved phase holds the same
frame and is neither being written in cycle 0 nor rewritten before the end of
cycle 4, and the prediction on the moved phase gives ``TARGET_OUTSIDE``. The
link's label is then moved so that its edge of the window falls on the common
``TRIG_AGE``. A link without such a phase fails the test.

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
     - Review items
   * - ``test-top-recal``, ``test-top-recal-large``
     - with traffic, L1As and the readout running, link 13 (small) or 45
       (large) recalibrated and ``DONE`` with the predicted settings; link
       19 (small) or 77 (large) with its PHY moved one word later and link 4
       or 20 one word earlier, each realigned by ``AUTO`` with no CRC or
       BCID flag and back in the used-link map, then recalibrated at a
       ``TRIG_AGE`` that its new window excludes: ``TARGET_OUTSIDE``,
       ``RESTORED`` 1, ``LNK_CFG`` back to the values before the run, the
       border, map and ages of the run in ``CAL_LAST`` and ``CAL_AGES``,
       and the link back in the trigger; finally the late link masked and
       recalibrated again: ``TARGET_OUTSIDE``, ``RESTORED`` 0, ``MASK`` set
       with the ``WR_DELAY`` and last scan ``RD_OFFSET`` of the run, and the
       link out of the trigger
     - DR-14, R-20
   * - ``test-top-recal-down``
     - the bring-up of ``test-top-recal`` with no link moved, then link 10
       held in reset, so admitted by its registers but not up at take-up,
       and recalibrated: ``LINK_ERRORS`` in step 0, ``RESTORED`` 0,
       ``MASK`` set with ``WR_DELAY`` 0 and ``RD_OFFSET`` 4, border, map and
       ages 0, and the link out of the trigger; after its reset ends a
       second run must end ``DONE`` and bring the link back
     - DR-14
   * - ``sweep-recal-large``
     - the bring-up of ``test-top-recal-large`` with no link moved, then each
       of the 104 links recalibrated in turn (``DONE``), with the checks of
       every run above; ``RECAL_SWEEP_ARGS='+recal_first=F +recal_count=N'``
       runs a part. Not in CI, a prerequisite of ``sweep-cal-large``
     - DR-14, R-20

The model predicts the restore itself. A link is restored when it is in use
at take-up, that is up and admitted. At ``START`` the model keeps, for every
selected link, ``LNK_CFG`` and whether the link is admitted, which is the
copy the engine takes at take-up as long as neither the link's ``LNK_CFG``
nor ``TRIG_AGE`` is written during the run (a write leaves the copy open and
the model then takes the ``calcfg`` record alone).

``UP`` is known to the model only as far as the logs show it. The model
decides it in three cases, and only when no event of the link that can
change ``UP`` falls between ``START`` and the end of the run:

- a link held in reset at ``START`` is not up,
- a link with ``UP`` 1 in a ``LNK_STATUS`` or ``LINK_UP`` read, or in the
  used-link map of one of the 64 crossings before ``START``, is up when
  neither an event nor a read with ``UP`` 0 follows,
- a link with ``UP`` 0 in such a read is not up when neither an event nor a
  read with ``UP`` 1 follows and ``AUTO`` is clear at ``START``.

Events that can change ``UP`` are a link reset (either edge), a stopped
clock or PHY reset, a phase change, a logged pulse, an ``LNK_CMD.ALIGN`` or
``CMD.ALIGN_ALL`` write, a change of ``AUTO`` and a system reset.
Auto-realign pulses are not logged, which is why a link with ``AUTO`` set
that was seen down stays open. Where ``UP`` is open the model accepts either
outcome of the rule in the ``calcfg`` record and counts it
(``restore_open_restored``, ``restore_open_masked``), and a ``CAL_LAST``
read of such a link is not checked for ``RESTORED`` and is counted as
``cal_last_restore_open``. The model takes the end of the run as the latest
take-up, so an event during a run of several links leaves the later links
open even where it came after their take-up.

A ``CAL_RESULT`` read after the run fixes the code. A link in use at take-up
that ends with any code other than ``DONE`` must get ``MASK``,
``WR_DELAY``, ``RD_OFFSET`` and ``BCID_OFS`` of the copy back, and the model
fails a ``calcfg`` record that expects anything else, then checks every
later ``LNK_CFG`` read against the copy. A failed link not in use at take-up
must be expected with ``MASK`` set. A ``CAL_LAST`` read after a run must
show ``RESTORED`` 1 exactly when its link was in use at take-up and failed.

The testbench keeps its own expectation in ``eng_start``. A selected link
counts as in use when its ``MASK`` is clear, its ``BCID_OFS`` equals
``TRIG_AGE``, it is not held in reset and ``LNK_STATUS.UP`` reads 1 just
before ``START``. The state at ``START`` stands for the state at take-up.
This is not exact for a later link of a run that is disturbed before its
take-up, or for a link with ``AUTO`` set that reads down and realigns
before its take-up, and a test with such a link must set the expectation
itself. ``eng_expect_cfg`` then expects the ``LNK_CFG`` of ``START`` back for a
failed link in use. Such a link is admitted again once released, and the
reads of ``eng_probe_admission`` cannot place that moment, so the probe
checks ``ADMITTED`` 0 only in its first four rounds after ``CAL_STATUS``
names the link (12 reads, about eight crossings). Without BCRs the first
step lasts more than ``ORBIT_LEN + 2`` crossings, so these reads fall
before the release.

The level-1 record of a crossing holds what its TX frames hold. Where the
status reads leave a selected link's use open, the record model takes the
use that the TX check accepted for that crossing. A link that the TX check
left out is left out of the record, and a record whose link was used with
another ``BCID_OFS`` than the one held is not compared.

``test-top-recal`` and ``test-top-recal-large`` require every cover point
below as well as ``record_compared``, ``event_checked``,
``calibrated_link_used`` and ``calibrating_link_left_out``.
``test-top-recal-down`` requires ``restore_predicted``,
``done_admitted_at_takeup`` and ``restored_link_used``, and
``sweep-recal-large`` requires ``done_admitted_at_takeup``,
``others_used_during_run`` and ``calibrated_link_used``, each with
``record_compared`` and ``event_checked``.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Counted when
   * - ``others_used_during_run``
     - a crossing inside an engine run, checked without mismatch, in which
       every link outside the run is in the used-link map
   * - ``done_admitted_at_takeup``
     - a link admitted at take-up ends ``DONE``
   * - ``restore_predicted``
     - a link in use at take-up ends with another code and the model
       expects its copy back
   * - ``restore_open_restored``, ``restore_open_masked``
     - a failed link whose ``UP`` at take-up the logs leave open, expected
       restored or with ``MASK`` set
   * - ``restored_link_used``
     - a restored link used after its ``calcfg`` record
   * - ``cal_last_restored``, ``cal_last_failed_unrestored``
     - a ``CAL_LAST`` read of a failed link with ``RESTORED`` 1 or 0, as
       expected
   * - ``failed_not_admitted_masked``
     - a link not in use at take-up fails and is expected with ``MASK`` set
   * - ``failed_unchecked``, ``restore_open_unchecked``
     - a failed link whose ``calcfg`` record leaves ``MASK`` out of care
       (a link disturbed on purpose), with ``UP`` at take-up decided or
       open

We ran ``test-top-recal``, ``test-top-recal-down``, ``test-top-cal-errors``,
``test-top-cal-corner`` and ``test-top-meet-link-cal`` on this tree with the
present testbench except the admission probe, which only
``test-top-cal-admit`` uses. The model was changed once more afterwards,
for ``calcfg`` records that leave ``MASK`` out of care, and was run again on
the logs of these runs with the same verdicts. ``test-top-cal-admit``,
``test-top-cal-admit-large`` and ``test-top-cal-errors-large`` ran with the
present testbench and model. ``test-top-recal-down`` fails on its cover list alone and is
listed in ``dv/known_issues.txt``: ``mk/cal_top.mk`` still requires
``restore_predicted``, ``done_admitted_at_takeup`` and
``restored_link_used``, which a link that is not up at take-up cannot hit.
The figures of ``test-top-recal-large`` come from an earlier run with a
model that took ``ADMITTED`` alone as in use, and were not repeated with the
present model. Those of ``sweep-recal-large`` come from ``make
sweep-cal-large`` on release 1.1.

.. list-table::
   :header-rows: 1

   * - Target
     - Checked
     - Run time
   * - ``test-top-recal``
     - passes: 1,474 crossings and 2,527 TX frames by the model, 589
       events (712 records compared, 14 L1As refused while the
       derandomizer was full), 1,051 crossings of a run with every other
       link used, 4 runs of at most 272 crossings (bound 2,603), links 19
       (phase 2 UI, moved to 22) and 4 (155 UI, moved to 135) restored with
       ``RESTORED`` 1, link 19 masked at take-up left with ``MASK`` set
     - not timed
   * - ``test-top-recal-large``
     - 1,612 crossings and 4,839 TX frames, 1,084 events (831 records
       compared, 53 L1As refused), 1,092 crossings of a run with every
       other link used, 4 runs of at most 273 crossings (bound 2,603),
       links 77 (2 UI to 22) and 20 (155 UI to 135) restored, trigger-path
       latency 22 cycles on every frame
     - 104 to 115 s simulation (two runs), 22 s model
   * - ``test-top-recal-down``
     - simulation and model pass, the cover list fails (known issue):
       link 10 held in reset ends ``LINK_ERRORS`` with ``LNK_CFG``
       ``0x00060403`` (``MASK`` set, ``WR_DELAY`` 0, ``RD_OFFSET`` 4) and
       ``RESTORED`` 0, decided by the model as not up; the second run after
       the reset ends ``DONE`` with ``0x00060312``. 675 crossings and 1,717
       TX frames by the model, 250 records compared
     - not timed
   * - ``test-top-cal-admit``
     - passes: all 16 failed links of the four runs (``TIMEOUT``) read
       ``UP`` 1 before ``START`` and are restored (``restore_predicted``
       16, ``cal_last_restored`` 4). The admission probe reads
       ``ADMITTED`` 0 in the first four rounds of every link and checks
       nothing after them
     - not timed
   * - ``test-top-cal-errors``
     - passes: in the missing-BCR run link 0 reads ``LNK_STATUS``
       ``0x042`` (``RUN``, ``ALIVE`` and ``UP`` 0) before ``START`` and
       keeps ``MASK`` set, and link 8 reads ``0x0e6`` (``UP`` 1) and is
       restored. Links 2 and 4 are decided not in use, link 10 (stopped
       clock) is left open by the model (``restore_open_masked`` 1)
     - not timed
   * - ``test-top-cal-admit-large``
     - passes, as ``test-top-cal-admit``: 16 failed links restored, no read
       of ``ADMITTED`` 1 in the probed rounds
     - not timed
   * - ``test-top-cal-errors-large``
     - passes: 5 failed links restored (the four of the missing-BCR run and
       link 98), links 9 and 33 decided not in use, and 5 failed links left
       open by the model (link 94 after its stopped clock, and the four
       links of the run with the timing unit stopped, which read ``UP`` 0
       before ``START`` with ``AUTO`` set); the testbench expected ``MASK``
       set for all five and the design agreed
     - not timed
   * - ``test-top-cal-corner``, ``test-top-meet-link-cal``
     - pass, every link of their runs ends ``DONE``, so the restore rule is
       not exercised
     - not timed
   * - ``sweep-recal-large``
     - 104 runs, every one ``DONE`` with the predicted settings and the
       link back in the map, at most 279 crossings each (bound 2,603), no
       other link missing from the map in any poll, 32,747 crossings and
       35,962 TX frames by the model, 10,651 events (19,942 records
       compared, 788 L1As refused while the derandomizer was full), 28,164
       crossings of a run with every other link used
     - not timed (under 50 min beside the other sweeps, layouts and
       synthesis)

Synchronizer resolution
~~~~~~~~~~~~~~~~~~~~~~~

A zero-delay simulation resolves a sample on a clock edge one fixed way. The
input of a synchronizer changes on its launching edge, and when that edge
meets the capturing edge the simulator's process order decides, the same way
every time. The calibration border and the pulse path were therefore never
run with the other resolution.

We build the small testbench a second time from a file list that
``mk/meta.mk`` writes from ``rtl/smp_small.f`` with ``dv/models/meta/smp_sync.v``
in place of ``rtl/smp_sync.v``. The model keeps the ports, reset and two
registers of the wrapper. It records the time of the last change of every
input bit, and at a capturing edge a bit that changed at that edge or less
than 20 ps before it is taken old or new at random (``$urandom``, seeded by
``+verilator+seed``), or less than ``+meta_window_ps`` where a test sets
it. A change in the same time step as the edge counts as
coincident whichever process runs first. The window follows from the phase
grid of the tests: link phases are whole UI of 156.25 ps and system edges lie
on 25/11 ns, so a link edge and a system edge either coincide or are at least
3.125 ns / 220 = 14.2 ps apart. With the strobe on a multiple of 25 ns, the
pulse synchronizer of a link whose phase is a multiple of 20 UI samples the
rising pulse in the window, and no other phase reaches it. The status
synchronizers into the system domain are hit at other phases as well.

Each model instance prints its counts at the end of the run, and every
random sample of a pulse synchronizer (an instance whose path contains
``pulse``) is logged with its time. ``dv/model/smp_meta_check.py`` sorts
these samples with the bounds that the top-level model derives from the
status reads (see Calibration engine). A sample counts as calibration where
the link is certainly under calibration, as operation where no run bears on
the link or the link is certainly waiting for its turn or back in the
trigger, and as neither where the reads leave the take-up or the leave open.
The script prints the three counts and the counts per instance class, and
fails the test unless the pulse synchronizers took both the old and the new
value in each required phase. On ``test-top-meta-corner`` of this tree 72 samples
that the earlier rule (from a link's ``calrun`` record to its ``calcfg``
record) counted as calibration fall in the open stretch, and 164 old and 172
new remain as calibration. The testbench accepts either edge for ``E`` on
a link whose phase is a multiple of 20 UI (see Calibration engine), which is
exactly where the model resolves at random, and the model checks the TX
frames as in the other tests.

On a coincident link edge the engine result depends on the resolution at the
border step. With the run of plain ``rtl/smp_sync.v`` every such link of
``test-top-cal-sweep`` took the pulse at the later edge, while on the model
six of the sixteen took it at the earlier one and ended with a border one
step later, and two of them (links 3 and 10) one crossing older at minimum
latency (``BCID_OFS`` 5). The tests of ``dv/top/smp_tb_meta_tests.svh`` take
the settings as the engine left them and move the sender of a link whose age
is not the common one, so that every link runs at the common ``TRIG_AGE``.
``test-top-meta-phyreset`` moves three links in this way.

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
     - Review items
   * - ``test-top-meta-sweep``
     - ``test-top-cal-sweep`` on the model (two batches, both modes, running
       offsets of -20 to +20 UI, latency at most 35 ns); pulse samples
       resolved both ways during calibration and in operation
     - R-12, DR-01, R-5
   * - ``test-top-meta-phyreset``
     - ``test-top-cal-phyreset`` on the model with every second link moved
       onto a word edge: engine calibration and 20 rounds of PHY resets per
       link in minimum-latency mode, then in target mode; pulse samples
       resolved both ways during calibration and in operation
     - R-12, DR-04
   * - ``test-top-meta-corner``
     - engine calibration with odd links on word edges and even links 1 UI
       before one, ``ORBIT_LEN`` 16 with the step 0 BCID next to the wrap,
       the pulse on the end-of-frame word for both link types, then four
       rounds of PHY resets, all in minimum-latency mode and again in target
       mode; pulse samples resolved both ways during calibration and in
       operation
     - R-12, DR-01
   * - ``test-top-meta-pulse-path``
     - the PHY reset scenario with links 0 to 3 UI after a word edge and the
       model window set to the 0.30 ns pulse path budget, so links 1 UI after
       a word edge may take the pulse one edge late; those links are moved
       to a nominal ``WR_DELAY`` of 1 (link 21 to 0), both results of the
       specification accepted, fails unless an end-of-frame write lands
       inside the budget in cycle 0
     - R-12, R-16
   * - ``sweep-cal-meta``
     - ``test-top-cal-sweep`` with 20 batches on the model, and the phyreset
       and corner tests on other seeds, not in CI (a prerequisite of
       ``sweep-cal``)
     - R-12

The buffer checker ``smp_sync_buf_chk`` allows one write to the slot being
read: the end-of-frame field alone, in cycle 0, at most 0.30 ns after the
strobe edge, which the slot-to-system constraint covers. It counts these
writes and prints them as ``sync-buf-budget:`` lines, and
``test-top-meta-pulse-path`` fails unless one was seen.

Level-1 pipeline and readout
----------------------------

The readout is checked at the top level only, against a model written from the
Level-1 pipeline and readout, Level-1 registers and Requests that meet
sections. The RTL of ``smp_l1`` was not read for it.

Stimulus and monitors
~~~~~~~~~~~~~~~~~~~~~

- The L1A and ECR driver (``dv/top/smp_tb_l1.svh``) draws a rate per crossing,
  bursts of L1As in consecutive crossings and a random cycle in the crossing.
  It sends at most one L1A per crossing, because the specification does not
  say what a second one does. A test can force an L1A or an ECR in a given
  cycle, or put an L1A in every cycle in which a last beat transfers. It
  counts the L1As it sends, so a test can compare ``L1_OVF`` and
  ``L1_EVCNT`` with its own count as well.
- ``ro_tready`` is random per cycle, with long stalls of 50 to 2,050 cycles and
  a hold low.
- ``smp_tb_romon`` writes ``ro.log`` in the run folder: every sampled L1A and
  ECR with its cycle, every transferred beat (cycle, data, last), and every
  change of ``busy`` and ``rst_sys_n``. It samples the pulses at the rising edge
  that ends their cycle and the readout at the falling edge.
- ``smp_axis_chk`` is bound to ``smp_top``. It asserts that ``ro_tvalid`` stays
  high and ``ro_tdata`` and ``ro_tlast`` stay unchanged while a beat waits, and
  that ``ro_tvalid`` is low in reset.
- With ``+ro_rate``, which every target of this section passes,
  ``smp_tb_romon`` checks the offer rule of the Readout section in every cycle
  out of reset. It follows the stored events from the sampled L1As, takes the
  window and latency of each event from its header, and requires
  ``ro_tvalid`` in cycle ``c`` when the event holding the next beat was copied
  by cycle ``c - 2``, unless ``c - 2`` is a copy cycle of a written record and
  the next beat is a record beat of a written record. A header offered
  earlier than two cycles after its event is copied fails as well. The
  monitor prints the beats per cycle of each window over events sent with
  ``ro_tready`` high from header to last beat.
- The driver sends no L1A between the BCR that starts the timing unit and the
  first strobe. The specification says such an L1A is ignored, and the model
  counts one as ignored.

Model
~~~~~

``dv/model/smp_l1_model.py`` runs after the TX check when the target passes
``--readout``. It takes the crossing grid and bunch counter of each epoch
from the TX model, ``L1_CFG`` from the logged writes with its own refusal
rules, and the pulses, beats and resets from ``ro.log``.

- An L1A is ignored in reset and before the cycle after the BCR that starts
  the timing unit. Otherwise it uses up an event number, and it is refused when
  8 events are stored in its cycle. An event is stored from the cycle after its
  L1A until the cycle of its last beat. The last-beat cycles come from the log,
  where the beats are assigned to the events in order, ``1 + W * RB`` each.
- ``L1_OVF`` counts refused L1As up to 65,535 and stays there until a write
  with a strobe set clears it. Event number, ``LOST`` flag, ``L1_OVF`` and
  ``L1_STICKY`` start from zero in each epoch, so an L1A refused before a
  reset leaves no trace after it.
- The header of every event is compared field by field. Each record beat is
  compared with the model's own TX frames of that crossing, never with
  ``tx.log``. A record of a crossing before crossing 0 must be zero. A record
  of a crossing that the TX model cannot predict exactly (outside a check
  window, or with a link whose use is open) is counted and not compared.
- ``ro_tlast`` must be on the last beat of each event only, no beat may come
  before the cycle after its L1A, and no beat may belong to no event. An event
  in progress at a reset may stop without ``ro_tlast``. Every event must be sent
  by the end of the run, so each test drains the derandomizer.
- ``busy`` is compared in every logged cycle with the rule: high in reset and
  in the cycle after it, and otherwise high when the events stored in the
  previous cycle reach ``BUSY_THR`` or ``FILLED`` was clear in it. ``FILLED`` is
  set at the strobe of crossing 130.
- Reads of ``L1_CFG``, ``L1_STATUS``, ``L1_EVCNT``, ``L1_OVF``, ``L1_STICKY`` and
  bit 7 of ``IRQ_STATUS`` must match the model in one of the four cycles before
  the read completes. A refused L1A is counted in ``L1_OVF`` and sets
  ``OVERFLOW`` at the end of the cycle after its L1A. An ``L1_OVF`` clear or a W1C
  of ``OVERFLOW`` is applied at the end of its first access cycle, ahead of a
  refusal counted in that cycle (see Clears and W1C writes that meet an event).

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
     - Review items
   * - ``test-top-l1``
     - after ``FILLED``, windows 1 to 3, each with latency 127, the lowest legal
       latency and a random one, random ``BUSY_THR``; streams of one L1A in
       every crossing, bursts with long stalls, a slow reader and a mixed one,
       random ECRs and one forced in mid-stream, 100 crossings each
     - DR-07, DR-08
   * - ``test-top-l1-full``
     - window 3, ``BUSY_THR`` 4, an L1A in every crossing against a stream held
       low for 420 crossings; ``L1_STATUS``, ``L1_OVF``, ``L1_STICKY``,
       ``IRQ_STATUS`` and ``irq`` while full; then L1As on last beats, and
       repeated short stalls at window 2
     - DR-12
   * - ``test-top-l1-reset``
     - ``rst_sys_n`` alone while the stream is stalled in mid-event (one L1A
       with window 2 after a drain, the stall from cycle 5 of the crossing
       after its header), an L1A and
       an ``L1_CFG`` write in the first cycle after the release, L1As from the
       first crossing on at latency 127 and window 3, busy until ``FILLED``.
       Then six times: the derandomizer filled against a stalled stream, one
       more L1A refused 1, 2, 3, 6, 11 or 17 cycles before ``rst_sys_n``, reads
       of every level-1 register and ``IRQ_STATUS`` from the first cycle after
       the release, and the first events after it, with windows 1 to 3. Their
       windows reach before crossing 0, except in the last round, where the
       links are restored first and the records are compared.
     - DR-09
   * - ``test-top-l1-regs``
     - reset values, ``L1_CFG`` at every bound of window, latency and
       threshold, partial strobes and reserved bits; ``L1_EVCNT`` after L1As,
       after an ECR and after an L1A with an ECR in one cycle; ``L1_OVF`` clear
       with and without strobes, ``L1_STICKY`` W1C, ``irq`` bit 7, and a refused
       L1A counted in the completing cycle of an ``L1_OVF`` clear (read back as
       1) and of a W1C (the flag stays set)
     - DR-08, DR-12
   * - ``test-top-l1-ovf``
     - latency 2, window 1 and ``BUSY_THR`` 1, an L1A in every crossing against
       a stream held low until more than 65,600 L1As are refused. ``L1_OVF`` is
       read after 12 crossings, at 1,000, 30,000 and 65,000 refusals, at 65,533
       to 65,537 and 50 crossings later. ``L1_STICKY``, ``IRQ_STATUS``, ``irq`` and
       ``L1_EVCNT`` are read once saturated, and a write without strobes must
       leave ``L1_OVF`` at 65,535. After the release the held events and those
       that follow are checked, the first of them with ``LOST`` and its event
       number past every refused L1A. A write with one strobe then clears the
       counter, which must count three new refusals from zero.
     - none
   * - ``test-top-l1-large``
     - the ``test-top-l1`` sequence on the large build (11 beats per record),
       25 crossings per setting
     - DR-07
   * - ``test-top-l1-rate``
     - after ``FILLED``, ``ro_tready`` held high, windows 1 to 3, each with an
       L1A in every crossing at the lowest legal latency, then bursts and a
       sparse stream at random latencies, 150 crossings each and a drain; the
       offer rule in every cycle, the content against the model, beats per
       cycle per window printed. It fails unless events of every window were
       measured
     - R-10

Cover points
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Cover point
     - Counted when
     - Required by
   * - ``record_compared``, ``event_checked``
     - a record compared with the model, a whole event checked
     - ``test-top-l1``, ``test-top-l1-large``
   * - ``busy_from_threshold``, ``busy_low``
     - busy high only because of ``BUSY_THR``, busy low
     - ``test-top-l1``, ``test-top-l1-large``, ``test-top-l1-full``
   * - ``derandomizer_full``, ``l1a_refused``, ``lost_flag``
     - an L1A fills the derandomizer, an L1A refused, an event with ``LOST``
     - ``test-top-l1-full`` (``lost_flag`` also ``test-top-l1-regs``)
   * - ``l1a_refused_inside_previous_window``
     - a refused L1A whose window overlaps that of the L1A before it
     - ``test-top-l1-full``
   * - ``l1a_refused_as_last_beat_leaves``
     - a refused L1A in the cycle in which a last beat transfers
     - ``test-top-l1-full``
   * - ``event_cut_by_reset``, ``l1a_ignored_stopped``
     - an event stopped by ``rst_sys_n``, an L1A before the timing unit runs
     - ``test-top-l1-reset``
   * - ``unwritten_flag``, ``unwritten_record``, ``busy_before_filled``
     - an event with ``UNWRITTEN``, a zero record, busy high before ``FILLED``
     - ``test-top-l1-reset``
   * - ``l1_cfg_refused``, ``l1_cfg_written``, ``read_<address>``
     - a refused and an accepted ``L1_CFG`` write, a checked read
     - ``test-top-l1-regs``
   * - ``ovf_saturated``, ``read_300c_max``
     - an L1A refused with ``L1_OVF`` at 65,535, a checked read of 65,535
     - ``test-top-l1-ovf``
   * - ``lost_after_saturation``, ``ovf_cleared_at_max``
     - an event with ``LOST`` after more than 65,535 refusals, an ``L1_OVF``
       clear at 65,535
     - ``test-top-l1-ovf``
   * - ``l1a_refused_before_reset``, ``l1a_refused_last_cycle_before_reset``
     - an L1A refused at most two crossings before ``rst_sys_n``, and in the
       last cycle before it
     - ``test-top-l1-reset``
   * - ``first_event_after_reset``
     - the first event after a reset in mid-run, compared in full
     - ``test-top-l1-reset``

Open points
~~~~~~~~~~~

The specification now settles most of the questions these tests raised. A
second L1A in one crossing and an L1A before the first strobe are ignored
and use no event number (``test-l1`` checks both, the top-level driver sends
at most one per crossing), and ``rst_sys_n`` clears a pending ``LOST``. The
Register file section states that a read samples its register at the clock
edge that ends its first access cycle. Still open:

- The model does not use that edge yet. It accepts the value of any of the
  four cycles before the read completes (``READ_SPAN`` in
  ``dv/model/smp_l1_model.py``), so a read that samples a neighbouring cycle
  also passes, and it does not compare ``L1_STATUS.BUSY``. This is a limit
  of the tests.
- The cycle from which a new ``BUSY_THR`` counts is not stated. The model
  accepts either threshold from the write to the end of the next crossing.
- ``test-top-l1-ovf`` needs 65,536 refusals at one per crossing. It stops
  every link clock over that stretch to keep its run short, so the records
  of those crossings are empty and not compared, and the links realign on
  their own before the release.

Error protection
~~~~~~~~~~~~~~~~

The SEC-DED code of the pipeline memory and the parity of the derandomizer
are checked at the top level against the same readout model, extended from
the Record layout, Error protection, Error reports and Error injection
sections. The RTL bodies of ``smp_l1`` and the code units were not read for
it. The instance path of the pipeline macro was confirmed by elaborating the
testbench.

We flip bits in two ways:

- Through the registers. A test writes ``L1_INJ`` and ``L1_CMD`` and polls
  ``L1_STATUS`` until the flip is taken. The model arms the flip from the
  logged writes and gives it to the first read (or derandomizer write) of its
  word after the completing cycle, skipping unwritten records and refused
  L1As.
- In the macro model. ``tb_smp_top`` flips bit ``b`` of column ``c`` at
  address ``{n mod 128, word}`` of the pipeline macro model at the falling
  edge of a cycle that the test chooses, and writes the flip to
  ``upset.log`` (``upset <cycle> <address> <column> <bit>``). The model
  applies an upset to every copy read of that address after the record was
  written and up to the next write of it.

The model holds its own encoder and decoder, written from the code tables of
the specification, and its own map from the TX words to the record words,
columns and beats. For each codeword read it flips the column bits of the
armed flip and of the upsets, decodes, and rebuilds the record beats through
the candidate-field rule (a candidate with pt 0 is sent as zero). A single
flip must therefore leave the beats equal to the clean record, and a double
flip must send the flipped data bits. The outcome of a read sets header bits
50 and 51 of its event and is counted in the counting cycle that the
specification gives, with saturation at 65,535, the clear and W1C rules of
Requests that meet and the higher column in ``L1_ECC_ADDR`` when both
codewords of a large word 0 fail. A parity error is counted between the
derandomizer write of its word and the transfer of the beat that reads it,
so reads of ``L1_PAR_CNT`` and of the ``PARITY`` flag accept any value in that
span. In a run that writes ``pins.log`` the span starts after the last cycle
with ``ro_tready`` high before the transfer, so it is one cycle while
``ro_tready`` stays high. ``L1_INJ`` writes are checked against the refusal
rules, with either answer accepted when a flip is taken within two cycles of the write. Reads
of ``L1_ECC_CNT``, ``L1_PAR_CNT``, ``L1_ECC_ADDR``, ``L1_INJ``, ``L1_CMD``,
``L1_STATUS`` bits 6 and 7, ``L1_STICKY`` and ``IRQ_STATUS`` bits 8 to 10
follow the same four-cycle rule as the other level-1 reads. The testbench
checks ``irq`` against each ``IRQ_STATUS`` read with bits 8 to 10 unmasked.

The encoder and decoder are checked by ``test-top-model`` against a second
form built from the parity-check matrix with NumPy: every single flip of a
random codeword is corrected, and all 32,640 double flips are detected and
passed as read. The record map is checked in both builds against
``record_beats`` on random records, and three synthetic runs check an
injected single flip, an injected double flip and an upset read by two
overlapping windows, with faults that the model must catch.

The error protection tests are tests of their own in the shared
testbench (``l1_ecc_inj``, ``l1_ecc_upset``, ``l1_ecc_reset``,
``l1_ecc_sat`` and ``l1_ecc_sat_both``).

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
     - Review items
   * - ``test-top-l1-ecc-inj``
     - window 1, latency 24, an L1A in 46% of crossings and ``ro_tready`` held
       high. Every column bit 0 to 255 of word 0 and word 1 as a single flip,
       ten double flips per codeword (data and data, data and check bit,
       check and check, check bit and ``P``, data bit and ``P``), three
       parity flips per column, 24 commands completing 0 to 11 cycles into
       the crossing of a window-3 copy, one command with ``INJ`` and ``PAR``.
       Then a
       command repeated before its copy, an ``L1_INJ`` write refused while
       pending, the value rules of ``L1_INJ``, partial strobes, counter
       clears with and without strobes, W1C of the three flags and ``irq``
       low at the end
     - DR-17
   * - ``test-top-l1-ecc-inj-large``
     - the same on the large build, with word 0 columns 0 and 1 and word 1
       column 0
     - DR-17
   * - ``test-top-l1-ecc-upset``
     - macro upsets: 34 records upset four crossings after their crossing and
       read by an L1A 26 crossings later (every fifth with two flips in one
       codeword), 24 records with three upset bits in one codeword, whose
       decoding by the table of the code shows the bit positions of the code,
       20 records upset and never read, one record read by three
       overlapping windows (four times), 30 crossings of upsets and L1As
       against a stream held low (refused L1As copy nothing), and 22 rounds
       with an ``L1_ECC_CNT`` clear or a W1C of ``CORRECTED`` placed 0 to 10
       cycles into the crossing of the count
     - none
   * - ``test-top-l1-ecc-reset``
     - ``rst_sys_n`` with ``INJ`` and ``PAR`` armed, once with the trigger quiet
       and once in traffic with an L1A in every crossing. An ``L1_INJ`` read
       and an L1A in the first cycle after the release, then ``L1_STATUS``,
       the counters, ``L1_ECC_ADDR``, ``L1_STICKY`` and ``IRQ_STATUS``, and
       traffic after the links are restored, where no flip may appear
     - none
   * - ``test-top-l1-ecc-sat``
     - window 3 and an L1A in every crossing, one upset in each word of every
       record, link clocks stopped, until ``L1_ECC_CNT.CORRECTED`` has read
       65,535 for 60 crossings. Then ``L1_STICKY`` and ``IRQ_STATUS``, a clear
       at saturation and counting from zero again
     - none
   * - ``l1-ecc-sat-both`` (not in CI)
     - the same with a double upset in word 1, until both counters saturate
     - none

.. list-table::
   :header-rows: 1

   * - Cover point
     - Counted when
     - Required by
   * - ``ecc_every_single_bit_word<w>_col<c>``
     - all 256 column bits of that codeword were taken as a single injected
       flip and corrected
     - ``test-top-l1-ecc-inj``, ``test-top-l1-ecc-inj-large``
   * - ``ecc_injected_corrected``, ``ecc_injected_uncorrectable``
     - a codeword read with an injected single or double flip
     - ``test-top-l1-ecc-inj``, ``test-top-l1-ecc-inj-large``,
       ``test-top-l1-ecc-reset``
   * - ``ecc_parity_flipped``, ``read_par_cnt_nonzero``
     - a derandomizer word written with its parity flipped, a checked
       ``L1_PAR_CNT`` read above zero
     - ``test-top-l1-ecc-inj``, ``test-top-l1-ecc-inj-large``
   * - ``header_corrected``, ``header_uncorrectable``
     - an event with header bit 50 or 51
     - ``test-top-l1-ecc-inj``, ``test-top-l1-ecc-inj-large``,
       ``test-top-l1-ecc-upset``
   * - ``ecc_record_compared``
     - a record read with flips compared with the model
     - ``test-top-l1-ecc-inj``, ``test-top-l1-ecc-inj-large``,
       ``test-top-l1-ecc-upset``
   * - ``ecc_flip_taken_mid_copy``
     - an injected flip armed during a copy and taken by a later record of
       the same window
     - ``test-top-l1-ecc-inj``, ``test-top-l1-ecc-inj-large``
   * - ``l1_inj_written``, ``l1_inj_refused``, ``l1_inj_refused_pending``
     - an accepted ``L1_INJ`` write, one refused for its value, one refused
       only because a flip was pending
     - ``test-top-l1-ecc-inj``, ``test-top-l1-ecc-inj-large``
   * - ``read_irq_l1_ecc``
     - a checked ``IRQ_STATUS`` read with bit 8, 9 or 10 set
     - ``test-top-l1-ecc-inj``, ``test-top-l1-ecc-inj-large``,
       ``test-top-l1-ecc-upset``
   * - ``ecc_upset_corrected``, ``ecc_upset_uncorrectable``
     - a codeword read with one or two upset bits
     - ``test-top-l1-ecc-upset``
   * - ``ecc_three_flips``
     - a codeword read with three flipped bits
     - ``test-top-l1-ecc-upset``
   * - ``ecc_upset_read_again``
     - an upset record word read by a second copy
     - ``test-top-l1-ecc-upset``, ``test-top-l1-ecc-sat``
   * - ``ecc_upset_not_read``
     - an upset overwritten before any copy read it
     - ``test-top-l1-ecc-upset``
   * - ``ecc_cnt_clear_meets_count``, ``ecc_w1c_meets_count``
     - a codeword error counted in the first access or completing cycle of an
       ``L1_ECC_CNT`` clear, or of a W1C of its flag
     - ``test-top-l1-ecc-upset``
   * - ``ecc_pending_dropped_by_reset``
     - an epoch that ends in reset with a flip pending
     - ``test-top-l1-ecc-reset``
   * - ``ecc_corrected_saturated``, ``read_ecc_corrected_max``,
       ``ecc_cnt_cleared_at_max``
     - a corrected error counted at 65,535, a checked read of 65,535, a clear
       at saturation
     - ``test-top-l1-ecc-sat``

The figures below come from the targets run one at a time on this tree,
each on its fixed seed, and not from a ``make ci`` run. Every level-1 target
of the table in Results was run on the same tree with the new copy cycles
and header flags, and passed. ``test-top-l1-rate`` printed 0.875, 0.857 and
0.851 beats per cycle for windows 1, 2 and 3, lowest event 0.463, a beat in
each of the 10,051 cycles in which one was due and 1,643 record beats held
by copy cycles.

.. list-table::
   :header-rows: 1

   * - Target
     - Result
     - Checked
   * - ``test-top-model``
     - pass
     - synthetic runs, every single and double flip of one codeword
   * - ``test-top-l1-ecc-inj``
     - pass
     - 2,279 crossings, 898 events, 538 corrected and 20 uncorrectable
       codeword reads, all 256 bits of both codewords, 7 parity errors,
       simulation 12.8 s
   * - ``test-top-l1-ecc-inj-large``
     - pass
     - 3,160 crossings, 1,327 events, 794 corrected and 30 uncorrectable
       codeword reads, all 256 bits of the three codewords, 10 parity
       errors, simulation 147 s
   * - ``test-top-l1-ecc-upset``
     - pass
     - 1,004 crossings, 145 events, 29 L1As refused, 219 upsets, 91 upset
       codeword reads (85 corrected, 6 uncorrectable, 21 with three flips),
       10 second reads of one upset word, 90 upsets never read,
       simulation 6.9 s
   * - ``test-top-l1-ecc-reset``
     - pass
     - 522 crossings, two resets with flips pending, 42 events, simulation
       5.6 s
   * - ``test-top-l1-ecc-sat``
     - pass
     - 38,200 crossings, 11,104 events, 26,227 L1As refused, 66,587
       corrected codeword reads, 1,041 of them counted at 65,535, 60 reads of
       65,535, simulation 49 s and model 55 s
   * - ``l1-ecc-sat-both``
     - pass
     - 75,200 crossings, 22,105 events, 66,297 corrected and 66,294
       uncorrectable codeword reads, both counters read 65,535 for 60
       crossings, simulation 100 s and model about 3 minutes

Open points of error protection:

- A parity error is judged over a span of cycles, because its memory read
  is not visible at the ports. A parity count one cycle early or late passes,
  except in ``test-top-l1-meet`` and ``test-top-l1-meet-large``, which hold
  ``ro_tready`` high and log it.
- Parity is not saturated in any run. One parity error needs one
  ``L1_CMD`` and the derandomizer memory model is not flipped from the
  testbench, so 65,535 of them would take about 130,000 crossings.
- The five new CI targets take about five minutes of simulation and model
  time, most of it in ``test-top-l1-ecc-inj-large`` (147 s of simulation)
  and ``test-top-l1-ecc-sat`` (49 s and 55 s). This adds to a test step that
  already misses its ten-minute aim.
- ``test-top-l1-ecc-sat`` saturates the corrected count only. Both counters
  are saturated by ``l1-ecc-sat-both``, which runs about twice as long and is
  kept out of CI.
- The tests are selected by a plusarg on the ``l1`` test because the
  dispatcher in ``dv/top/smp_tb_tests.svh`` has no entries for them.
- Register reads are judged with the four-cycle ``READ_SPAN`` of the other
  level-1 reads, so a counting cycle one to three cycles off the
  specification passes as long as the header and the beats are right.
- The sweep of clears around a counting cycle in ``test-top-l1-ecc-upset``
  puts a corrected error once in each of the setup, first access and
  completing cycles of an ``L1_ECC_CNT`` clear and of a W1C of ``CORRECTED``.
  The full set of cases is required by ``test-top-l1-meet``.
- Macro upsets and three-flip reads run on the small build only. The large
  build gets the register injections, which reach word 0 column 1 with
  single and double flips.

Clears and W1C writes that meet an event
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A write to ``L1_OVF``, ``L1_ECC_CNT`` or ``L1_PAR_CNT`` clears the counter at the
edge that ends its first access cycle. An event whose counting cycle is the
first access or the completing cycle of the write is counted after the clear,
and one counted in the setup cycle is cleared with the count. A W1C of
``OVERFLOW``, ``CORRECTED``, ``UNCORRECTABLE`` or ``PARITY`` that meets an event of
its kind counted in the first access or completing cycle leaves the flag set.
The counting cycle is the cycle after the L1A for a refusal, cycle
``5 + 2r + w`` of the copy for a codeword error, and the first cycle in which
the beat can be offered for a parity error. These cases were checked against
the Requests that meet and Error reports sections only.

Model
^^^^^

- ``dv/model/smp_l1_model.py`` applies a clear or W1C in the first access
  cycle of its write (two cycles before the logged edge), ahead of the counts
  of that cycle. A count changes the counter and the flag at the end of its
  counting cycle. Refusals, codeword errors and parity errors follow the same
  order.
- ``test-top-model`` checks the rule against a second implementation that
  steps the counter and the flag cycle by cycle. The synthetic runs place a
  refusal, a corrected, an uncorrectable and a parity error in each of the
  three cycles of a clear and of a W1C, and two refusals in both access
  cycles of one clear. The model must catch a refusal lost with the clear of
  its first access cycle (the rule of release 1.1), a wrong count, and ``irq``
  one cycle late.
- A test that calls ``pins_start`` writes ``pins.log`` in the run folder, with
  every change of ``irq`` (sampled at the falling edge) and of ``ro_tready``.
  The model then checks ``irq`` in every cycle as the OR of the level-1 flags
  and ``IRQ_MASK`` of the cycle before. The check covers the cycles in which
  ``IRQ_MASK`` enables level-1 bits only, because the model holds no other
  flag.
- A W1C that meets an event counted in its completing cycle leaves the flag
  at 0 in that cycle, as the request-meeting table states, so ``irq`` drops
  for one cycle. The model expects exactly that, and the cover point
  ``w1c_completing_flag_cleared`` counts the rounds in which ``irq`` shows it.

Stimulus
^^^^^^^^

``test_l1_meet`` in ``dv/top/smp_tb_ecc.svh`` runs with latency 10, window 1,
``ro_tready`` high and ``IRQ_MASK`` set to the four level-1 bits. Each round
clears every level-1 flag, makes one event of its kind so that the count is
not zero and only its flag is set, and then a second event whose counting
cycle is the setup, first access or completing cycle of a write placed with
``apb_placed``.

- Corrected and uncorrectable errors come from a single and a double flip of
  word 0 armed through ``L1_INJ`` and ``L1_CMD``, with an L1A in cycle 1 of the
  crossing, so they are counted in cycle 5 of the next one.
- Parity errors come from ``L1_CMD.PAR`` on word 0. With nothing else to send,
  record beat 0 is offered in cycle 9 of the crossing after the L1A.
- A corrected error in word 0 and an uncorrectable one in word 1 of one
  record, made by macro upsets, are counted in the first access and
  completing cycles of one ``L1_ECC_CNT`` clear and of one W1C of both flags.
- With eight events held by ``ro_tready`` low, a refused L1A is placed in each
  cycle of an ``L1_OVF`` clear and of a W1C of ``OVERFLOW``. Two more refusals,
  from L1As in cycle 10 of one crossing and cycle 0 of the next, meet both
  access cycles of one write.
- The test is selected by ``+l1_meet`` on the ``l1_ecc_upset`` test, because
  the dispatcher in ``dv/top/smp_tb_tests.svh`` has no entry for it.

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
     - Review items
   * - ``test-top-l1-meet``
     - the rounds above on the small build
     - none
   * - ``test-top-l1-meet-large``
     - the same on the large build
     - none

.. list-table::
   :header-rows: 1

   * - Cover point
     - Counted when
     - Required by
   * - ``meet_<kind>_<write>_<cycle>``
     - an event of kind ``corrected``, ``uncorrectable``, ``parity`` or ``ovf``
       counted in cycle ``setup``, ``first_access`` or ``completing`` of a
       ``clear`` of its counter or a ``w1c`` of its flag (24 points)
     - ``test-top-l1-meet``, ``test-top-l1-meet-large``
   * - ``meet_ecc_clear_both``, ``meet_ecc_w1c_both``,
       ``meet_ovf_clear_both``, ``meet_ovf_w1c_both``
     - events counted in both the first access and the completing cycle of
       one write
     - ``test-top-l1-meet``, ``test-top-l1-meet-large``
   * - ``irq_checked``, ``irq_rise_checked``, ``irq_fall_checked``
     - a cycle with ``irq`` checked and ``IRQ_MASK`` not zero, a rise and a fall
       of ``irq`` where the model has one answer
     - ``test-top-l1-meet``, ``test-top-l1-meet-large``
   * - ``w1c_completing_flag_kept``, ``w1c_completing_flag_cleared``
     - ``irq`` showed the flag kept or cleared in the completing cycle of a W1C
       that met an event of that cycle (kept is an error of the model)
     - ``w1c_completing_flag_cleared`` by ``test-top-l1-meet`` and
       ``test-top-l1-meet-large``

Results
^^^^^^^

We ran every level-1 target below after the model change, each with
``make BUILD=<folder> VLT_JOBS=2 <target>`` on its fixed seed. Every target passed,
and a second run of the whole list gave the same figures.
``l1-ecc-sat-both`` was not run.

.. list-table::
   :header-rows: 1

   * - Target
     - Result
     - Checked
   * - ``test-top-model``
     - pass
     - synthetic runs, including the meeting cases above
   * - ``test-top-l1-meet``
     - pass
     - 550 crossings, 46 events, 18 L1As refused, 14 corrected, 14
       uncorrectable and 12 parity errors, every required cover point,
       ``irq`` checked in 4,593 cycles with 28 rises and 28 falls
   * - ``test-top-l1-meet-large``
     - pass
     - 550 crossings, 46 events, 18 L1As refused, the same errors and cover
       points, ``irq`` checked in 4,602 cycles with 28 rises and 28 falls
   * - ``test-top-l1``
     - pass
     - 1,189 crossings, 237 events, 243 L1As refused
   * - ``test-top-l1-full``
     - pass
     - 1,167 crossings, 56 events, 782 L1As refused
   * - ``test-top-l1-reset``
     - pass
     - 472 crossings, 174 events, 38 L1As refused
   * - ``test-top-l1-regs``
     - pass
     - 331 crossings, 18 events, 13 L1As refused
   * - ``test-top-l1-ovf``
     - pass
     - 250 crossings compared, 41 events, 65,619 L1As refused
   * - ``test-top-l1-large``
     - pass
     - 513 crossings, 65 events, 56 L1As refused
   * - ``test-top-l1-rate``
     - pass
     - 2,061 crossings, 541 events, 10,051 beats, 0.875, 0.857 and 0.851
       beats per cycle for windows 1 to 3
   * - ``test-top-l1-ecc-inj``
     - pass
     - 2,279 crossings, 898 events, 538 corrected and 20 uncorrectable
       codeword reads, 7 parity errors
   * - ``test-top-l1-ecc-inj-large``
     - pass
     - 3,176 crossings, 1,333 events, 794 corrected and 30 uncorrectable
       codeword reads, 10 parity errors
   * - ``test-top-l1-ecc-upset``
     - pass
     - 1,004 crossings, 145 events, 91 upset codeword reads, a corrected error
       in each of the three cycles of a clear and of a W1C
   * - ``test-top-l1-ecc-reset``
     - pass
     - 500 crossings, 40 events, 27 L1As refused
   * - ``test-top-l1-ecc-sat``
     - pass
     - 38,200 TX frames, 11,104 events, 66,587 corrected codeword reads

Open points
^^^^^^^^^^^

- A parity error is placed exactly only because ``ro_tready`` is held high and
  logged. With ``ro_tready`` low before the beat, the model still accepts a
  span of cycles.

PRBS checker
------------

The PRBS checker is checked at the top level only, against a model written
from the PRBS test section and the register rows of ``doc/interface.rst``.
The RTL bodies were not read for it. Expected counts come from the sender's
own record of the words it sent and from the model, never from the design.

Stimulus
~~~~~~~~

- The link model sends PRBS-7 or PRBS-15 in place of frames, from a random
  seed per link, and logs the start state and every errored word it sends
  (see Link model and Log formats). Errors are placed by word and bit: single
  inverted bits at bit 0, bit 15 or a rotating position, two bits in one
  word, runs of four words eleven words apart, a K flag, a code error and a
  disparity error on one byte, and idle gaps of two words.
- Bursts that lose lock are twelve words with three bits inverted, 20 words
  with code errors on both bytes, and idle gaps of 40 words, which is longer
  than the default ``LOCK_LOSS`` of 4. One stretch runs with ``LOCK_LOSS`` 2,
  so the two-word idle gaps lose lock as well.
- ``CMD`` writes have their first access cycle in cycle 4 of a crossing,
  except one ``PRBS_CLEAR`` and one ``PRBS_SNAP`` whose first access cycle is
  the strobe cycle.
- Two links in traffic (the witnesses) get short code-error bursts around the
  PRBS commands, so that their event counts are not zero when a command could
  touch them.
- A link reset is placed on a link clock edge. The testbench raises the
  request a quarter word after a rising edge, so the link model asserts
  ``lnk_rst_n`` at the falling edge of that link cycle, and it holds the
  reset for six link cycles. In the reset tests the sender goes back from
  PRBS to frames at the word after the reset is asserted, or at the word
  after the clear where the link is not reset.

Model
~~~~~

``dv/model/smp_prbs_model.py`` reads ``stim.log`` after ``smp_check.py`` has
checked the TX frames and the readout of the same run.

- It regenerates each sender sequence from its logged start state, applies
  the logged errored words, and runs the checker of the Checking section bit
  by bit: one 16-bit history word, eight matching words to lock with the
  eighth checked unlocked, ``LOCK_LOSS`` errored words in a row to lose lock
  with the last one checked locked, the history taking the received word
  while unlocked and the predicted word while locked, and the all-zero state
  counted as errored. A word counts when it is errored or checked unlocked.
  A frame word in PRBS mode counts and leaves the history unknown.
- The prediction uses tables built from the recurrence. A self-check at every
  run compares them with the recurrence, and the sender sequence with the
  full period of 127 and 32,767 words.
- Times that the specification gives only as a range are tried over that
  range, so a count is predicted as a range: a command reaches the link
  domain within the six link edges from the start of its first access cycle,
  a mode change within seven link edges from the cycle after the ``LNK_CFG``
  write, which includes the extra cycle of a locked link, nine after a link
  reset, and a ``PRBS15`` change within three. A
  clear wins over the word of its edge, and a snapshot takes the count before
  the word of its edge.
- ``PRBS_TIME_LO`` and ``PRBS_TIME_HI`` are compared exactly: 8 per strobe
  cycle that ends after the clear's first access cycle and before the
  snapshot's, counted when a link has ``LNK_CFG.PRBS`` set in that cycle and
  the timing unit runs. A snapshot with no clear since the last system reset
  is not predicted, and a read of it fails the run.
- A link reset that follows a write clearing ``PRBS`` within 16 link edges
  is placed against the mode change. Edges are counted from the first link
  edge at or after the end of the write's completing cycle. A locked link
  changes mode at the third edge at the earliest (two synchronizer edges, one
  that drops the lock and one that changes the mode), so a reset that takes
  effect at that edge or earlier meets the link in PRBS mode. One that takes
  effect after the seventh edge, the end of the window used for the counts,
  meets it in frame mode. Only a clear whose checker the model has locked at
  the edge before counts.
- ``smp_check.py`` treats a link with ``LNK_CFG.PRBS`` set as out of the
  trigger. It must not be used, except in the crossings around the write
  that sets or clears ``PRBS``, where its use is open and a frame it
  contributes must still be the right one. The readout model then leaves it
  out of the records.

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
     - Review items
   * - ``test-top-prbs``
     - after minimum-latency alignment and ``FILLED``, with L1As and every
       TX frame and record checked: barrel links 1 (PRBS-7) and 6 (PRBS-15)
       and endcap links 11 (PRBS-7) and 20 (PRBS-15) in PRBS mode, ``AUTO``
       kept on the first two; lock, flags, ``LNK_BCID`` and no ``LINK_DOWN``
       or ``irq``; ``PRBS_CLEAR`` and ``PRBS_SNAP`` against the counts and
       hold registers of the witness links 3 and 15; 16 rounds of errors
       that keep lock, compared with the sender record; bursts and idle gaps
       that lose lock; a reset of link 6 alone with a ``PRBS_SNAP`` whose
       setup phase is the first system cycle after the release is seen; a pulse on link 20 in PRBS mode; a
       ``PRBS15`` change on link 11 with the sender switched as well; a
       ``LNK_COUNT`` write and an ``LNK_CMD.SNAP`` on PRBS links;
       ``rst_sys_n`` alone with an ``LNK_CFG`` write in the first cycle after
       the release and no ``LINK_DOWN`` after it, then 8 more rounds; PRBS
       mode left, with the ``AUTO`` links back by auto-realign and the
       others after ``LNK_CMD.ALIGN``;
       finally both commands with no link in PRBS mode
     - DR-15, DR-18
   * - ``test-top-prbs-large``
     - the same sequence on the large build with barrel links 2 (PRBS-7)
       and 29 (PRBS-15) and endcap links 37 (PRBS-7, then PRBS-15), 72
       (PRBS-15) and 103 (PRBS-7), witnesses 3 and 73, and 8 rounds
     - DR-15, DR-18
   * - ``test-top-prbs-reset``
     - after minimum-latency alignment and ``FILLED``, with L1As and every
       TX frame and record checked and only ``LINK_DOWN`` in ``IRQ_MASK``,
       barrel link 2 (PRBS-7) and endcap link 13 (PRBS-15) with ``AUTO`` set
       go through the cases of Link reset after the PRBS clear. ``PRBS`` is
       set and cleared by writes of ``LNK_CFG`` byte 0 only. Before each
       clear a ``PRBS_CLEAR`` and ``PRBS_SNAP`` must give a count equal to
       the sender record (0), and ``PRBS_LOCK`` must read 1.
     - DR-19
   * - ``test-top-prbs-reset-large``
     - the same cases on the large build with barrel link 29 (PRBS-7) and
       endcap link 72 (PRBS-15)
     - DR-19

Cover points
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Cover point
     - Counted when
     - Required by
   * - ``prbs_link_left_out``
     - a link in PRBS mode not used in a checked crossing
     - ``test-top-prbs``, ``test-top-prbs-large``
   * - ``prbs_change_crossing``
     - a crossing around a ``PRBS`` change in which the link's use is open
     - ``test-top-prbs``, ``test-top-prbs-large``
   * - ``record_compared``, ``event_checked``
     - as for the level-1 tests
     - ``test-top-prbs``, ``test-top-prbs-large``
   * - ``status_run_change_alone``, ``status_prbs_lock_change_alone``
     - the run flag of a write side changes at a link edge at which the
       PRBS lock of its receiver does not, and the other way round; printed
       by the buffer checker of each link whose PRBS lock changed
     - ``test-link``, ``test-top-prbs``, ``test-top-prbs-large``
   * - ``prbs_reentry_before_frame_lock``
     - PRBS mode left while the receiver's PRBS lock is high and entered
       again before frame lock returned
     - ``test-link``
   * - ``mode_change_while_locked``
     - a mode change that starts while the receiver is locked; printed by
       the receiver checker of each link that had one
     - ``test-link``, ``test-top-prbs``, ``test-top-prbs-large``
   * - ``prbs_reset_before_mode_change``
     - a link reset that takes effect at the third link edge or earlier
       after a ``PRBS`` clear of a locked checker reaches the link;
       counted by ``smp_prbs_model.py``
     - ``test-top-prbs-reset``, ``test-top-prbs-reset-large``
   * - ``prbs_reset_after_mode_change``
     - the same after the seventh link edge
     - ``test-top-prbs-reset``, ``test-top-prbs-reset-large``
   * - ``prbs_reset_mode_change_open``
     - the same in between, where the specification leaves the order open;
       printed only
     - none

Status bits with gates
~~~~~~~~~~~~~~~~~~~~~~

The ``LOCK`` and ``RUN`` inputs of the status synchronizer are gates of the
receiver's lock flag, its mode register and the write side's run flag (see
the clock-domain crossing table of ``doc/interface.rst``). The checkers
assert on the link clock that no two of them that meet in a gate change at
the same edge: ``a_mode_lock_apart`` in ``smp_link_rx_chk`` for the lock
flag and the mode, and ``a_status_run_one_change`` and
``a_status_run_exclusive`` in ``smp_sync_buf_chk`` for the run flag and the
PRBS lock, which are also never high together. Every test that binds the
checkers and enters or leaves PRBS mode checks the rule: ``test-link`` and
``test-top-prbs`` on both builds. On the receiver of release 1.1, whose mode
and lock flag changed together, ``test-link`` fails on
``a_mode_lock_apart`` at its first entry into PRBS mode.

``test-link`` enters PRBS mode from frame lock and has a directed case on
both link types and both patterns: PRBS mode is left while the checker is
locked, frames run for 11 system cycles and the way into the link domain,
less than the four frame periods that frame lock takes, and PRBS mode is
entered again. The testbench fails unless the receiver was locked at the
edge of the exit and had not regained frame lock at the edge of the entry,
and it then checks the count of a clean interval against its bit-serial
reference.

Link reset after the PRBS clear
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A link reset that comes after ``LNK_CFG.PRBS`` is cleared, while the link
domain is still in PRBS mode with the checker locked, clears the lock flag
and the mode at once. This is the exception to the rule of the clock-domain
crossing table, and a pulse on ``LOCK`` there would, with ``AUTO`` set, ask
for an alignment before frame lock (DR-19). ``test-top-prbs-reset`` and
``test-top-prbs-reset-large`` show what software sees in that case and in
four others, on one barrel and one endcap link of each build:

- never: the link is reset in frame mode, with ``PRBS`` never set on it,
- window: the checker is locked, ``PRBS`` is cleared and the link is reset
  in link cycle 0 to 8, counted from the first link edge at or after the end
  of the write's completing cycle,
- exit: the checker is locked and ``PRBS`` is cleared with no reset,
- after: the link is reset four crossings after the exit case, up in frame
  mode,
- pulse: the checker is locked, ``PRBS`` is cleared and ``LNK_CMD.ALIGN``
  follows at once, which gives the pulse issued before ``LOCK`` reads 1 that
  the specification describes.

From the write, or from a random cycle where there is none, the testbench
reads ``LNK_STATUS`` back to back (one read every three cycles) until the
link is back in the used-link map of the TX frames and reads ``UP``. It
watches the ``irq`` pin with only ``LINK_DOWN`` in ``IRQ_MASK``, and reads
``LNK_STICKY`` and ``LINK_FLAGGED`` at the end. A case fails unless:

- ``LINK_DOWN`` and ``irq`` are set after every reset and after the pulse,
  and neither after the exit case. The system domain sees every reset with
  ``PRBS`` clear, so the rule of the Frame monitor section applies,
- ``START_MISSED`` reads 1 in the pulse case only, because auto-realign asks
  for a pulse only once ``LOCK`` reads 1,
- ``RESET`` reads 1 after every reset, ``PRBS_LOCK`` reads 0 and
  ``ADMITTED`` reads 1 throughout, and ``LOCK`` does not read 1 before four
  frame periods can have been sent,
- the link is back in the used-link map by auto-realign within 10 crossings
  plus its busy time ``2 + (6 - RD_OFFSET) mod 8``, counted from the
  crossing of the reset or of the write. The pulse case is allowed its busy
  time and two crossings more,
- every other link is in the used-link map of every TX frame and has no
  sticky flag.

The bound checkers run as in every top-level test. Each case prints one
``prbs: reset`` line with what software saw and one line with the changes of
``LNK_STATUS`` (bits 0 to 4, 6, 7 and 9) in cycles from the write. Both
targets passed. The crossings to rejoin of each build are given as barrel
link / endcap link.

.. list-table::
   :header-rows: 1

   * - Case
     - ``LINK_DOWN``
     - ``irq``
     - ``START_MISSED``
     - Crossings to rejoin, small (links 2 / 13)
     - Crossings to rejoin, large (links 29 / 72)
   * - never
     - 1
     - 1
     - 0
     - 10 / 9
     - 9 / 10
   * - window, offsets 0 to 8
     - 1
     - 1
     - 0
     - 10 to 11 / 9 to 10
     - 9 to 10 / 9 to 10
   * - exit
     - 0
     - 0
     - 0
     - 9 / 8
     - 9 / 9
   * - after
     - 1
     - 1
     - 0
     - 10 / 9
     - 10 / 9
   * - pulse
     - 1
     - 1
     - 1
     - 10 / 9
     - 10 / 10

- In every window case the first read, two cycles after the write, shows
  ``RUN`` 1 with ``LOCK`` 0. This is the old PRBS lock on the shared
  synchronizer bit, which the specification allows until the mode change
  and three cycles after. With the reset in link cycles 0 and 1 (and in
  cycle 2 on links 2, 29 and 72) the next change is to ``RESET``, and from
  cycle 3 on ``RUN`` reads 0 before ``RESET`` reads 1.
- A window case rejoins in the same number of crossings as a reset with
  ``PRBS`` never set, to within one crossing.
- The zero-delay simulation clears the lock flag and the mode at the same
  instant, so a pulse that unequal reset arrival times could put on the
  ``LOCK`` gate of the circuit cannot appear in it. The pulse case shows
  what software would see if such a pulse were taken: ``START_MISSED`` reads
  1 besides the ``LINK_DOWN`` and ``irq`` that the reset sets anyway, and the
  link rejoins in the same number of crossings, because the missed pulse is
  over before frame lock returns.

Open points
~~~~~~~~~~~

- A count whose interval holds a lock loss, a link reset or a pattern change
  is predicted as a range when a window above holds a counted word. The
  intervals of errors that keep lock are compared exactly, with the sender
  record in the testbench as well.
- A snapshot that can fall on either side of a mode change is predicted with
  the frame counters at zero. This holds for the PRBS link reset in these
  tests, whose line carries no code or disparity error.
- The word checked in the link cycle of a ``PRBS15`` change may see a mix of
  both patterns. The model tries the old and the new pattern for it only.
- Not covered by these tests: the saturation of the count at 65,535 and of
  the time base at ``2^48 - 8``, ``PRBS_CLEAR`` and ``PRBS_SNAP`` in one
  write, ``PRBS_SNAP`` while ``SNAP_PEND`` is set, ``CMD.SNAP_ALL`` in PRBS
  mode, ``PRBS`` set on a link under calibration or selected in ``CAL_SEL``,
  ``PRBS`` cleared while a pulse request is pending, a command in the
  link cycle in which a link reset is asserted, and a stopped link clock in
  PRBS mode.
- ``LNK_STATUS.PRBS_LOCK`` and ``PRBS_UNLOCKED`` are checked by the testbench
  at points where the test fixes them, not against the model.
- The row of Requests that meet for ``lnk_rst_n[l]`` asserted while link
  ``l`` is in PRBS mode says that ``LINK_DOWN`` is not set. The reset tests
  take PRBS mode there as ``LNK_CFG.PRBS`` set, as the Frame monitor section
  states it, so they expect ``LINK_DOWN`` after a reset that follows the
  clear even while the link domain is still in PRBS mode. The design agrees.
- Resets in link cycles 3 to 6 after the clear fall inside the range that
  the specification gives for the mode change, so whether they met the link
  in PRBS mode is not known from the outside. They are counted as
  ``prbs_reset_mode_change_open``.
- A pulse on ``LOCK`` from a link reset in the window is not reproduced by
  simulation (see Link reset after the PRBS clear).

Results
~~~~~~~

Each row comes from one run of its make target on its fixed seed. All four
targets passed. The run times are those of the run alone, with the
testbench already built.

.. list-table::
   :header-rows: 1

   * - Target
     - Result
     - Checked
   * - ``test-top-prbs``
     - pass
     - 485 crossings and 42 records against the model, 78 events; 26
       ``LNK_COUNT`` reads of PRBS links, 24 of them predicted exactly and
       12 also equal to the sender record, 14 ``PRBS_TIME`` reads; 1,479
       crossings with a PRBS link left out; 5 s
   * - ``test-top-prbs-large``
     - pass
     - 463 crossings and 49 records against the model, 81 events; 32
       ``LNK_COUNT`` reads of PRBS links, 30 of them predicted exactly and
       15 also equal to the sender record, 14 ``PRBS_TIME`` reads; 1,604
       crossings with a PRBS link left out; 40 s
   * - ``test-top-prbs-reset``
     - pass
     - 26 cases; 766 crossings and 65 records against the model, 154
       events; 22 ``LNK_COUNT`` reads, all predicted exactly and equal to
       the sender record, 44 ``PRBS_TIME`` reads; resets placed 6 before,
       4 after and 8 inside the range of the mode change; 6 s
   * - ``test-top-prbs-reset-large``
     - pass
     - 26 cases; 833 crossings and 67 records against the model, 162
       events; 22 ``LNK_COUNT`` reads, all predicted exactly and equal to
       the sender record, 44 ``PRBS_TIME`` reads; resets placed 6 before,
       4 after and 8 inside the range of the mode change; 43 s

Isolation flags
---------------

The isolation flag is checked at the top level only, against the Isolation
entry of the trigger path, the isolation tables, ``ISO_PT_MIN`` and the record
layout of ``doc/interface.rst``. The RTL bodies were not read for it.

Model
~~~~~

- ``tx_frames`` marks a valid candidate as not isolated when an enabled entry
  pairs it with another valid candidate whose pT is at least ``ISO_PT_MIN``.
  A boundary entry pairs ``ROI_A`` in link A with ``ROI_B`` in link B of its
  boundary, in that direction only. A same-link entry pairs two different
  slots of one link of its type, in either order of ``ROI_1`` and ``ROI_2``.
  Partners are taken before the overlap veto, and the flag goes to bit 25 of
  the TX0 field of every candidate that is sent.
- The register model holds both tables and ``ISO_PT_MIN`` and compares every
  read of them, including entries beyond the build, which read zero. The
  checker keeps the history of these values by completing cycle, so that each
  crossing uses the values held in its cycle 0. A write in traffic is
  therefore not a change in flight, unlike an overlap table write.
- For each write that changes the values, the checker also computes the
  crossing before its first use with the new values and its first use with
  the old ones. When either result differs from the expected frame, the write
  can tell early or late use apart, and the completing cycle is counted.
- The level-1 model packs the records of the Record layout section with
  ``NOT_ISO`` in record bit 12, three pairs and the used-link map in word 0 of
  the small build, and takes each beat from the word of the beat-to-word
  table. The parity of word 1 is checked at beat 3 in the small build. The
  error injection, upset and parity tests use this layout for every codeword
  that they disturb.
- ``test-top-model`` checks the rule on hand-worked cases (each boundary kind,
  both link types, ``ROI_1`` equal to ``ROI_2``, a partner below
  ``ISO_PT_MIN``, a vetoed partner, a partner on a link that is not used),
  against a search over every pair of candidates on random tables, the
  register map of both tables, and the write timing on logs with writes
  completing in cycles 0, 1 and 10, used on time and one crossing off.
  ``test_smp_l1_model.py`` checks the packing of a marked candidate and the
  word sizes of both builds (225 and 240 bits small, 473 and 104 bits large).

Stimulus
~~~~~~~~

- In ``MODE_ISO`` the link model draws RoIs from 0 to 7, with RoI 0 about a
  third of the time, and fills 70% of the slots, so that entries match in
  most crossings.
- The random tests that write a random overlap table also write a random
  isolation entry with RoIs 0 to 3 on half of the boundary entries, random
  same-link entries and an ``ISO_PT_MIN`` from 0 to 5. These draws come from
  the seed alone, so the rest of their stimulus is unchanged. After a system
  reset the tests write the entries again.

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
   * - ``test-top-iso``
     - after minimum-latency alignment, ``MODE_ISO`` content. An isolation
       entry on every boundary (the second one enabled at random), with an
       overlap entry that shares the candidate of link B, and same-link
       entries ``(0, 0)`` and a random pair of different RoIs for both link
       types. 80 checked crossings with ``ISO_PT_MIN`` from 2 to 6, 40 with
       ``ISO_PT_MIN`` 0, and 40 with ``ISO_PT_MIN`` 1 while a barrel link is
       masked, an endcap link has ``BCID_OFS`` one above ``TRIG_AGE`` and an
       endcap link sends a code error every 37 words. Then, checked
       throughout, writes of ``ISO_PT_MIN`` (15 and back to 1), of endcap
       same-link entry 0 and of a random boundary entry (off and back on)
       completing in each of the 11 cycles. Finally every entry of both
       tables, the entries after them, ``ISO_PT_MIN``, ``BUILD`` and ``ID``
       are read back, with byte-strobe writes
   * - ``test-top-iso-large``
     - the same on the large build with 24, 12 and 12 checked crossings, and
       per cycle the ``ISO_PT_MIN`` pair with the same-link pair in even
       cycles and the boundary pair in odd ones
   * - ``test-top-l1``, ``test-top-l1-large``
     - the level-1 tests with the random isolation entries, which now also
       require a compared record with ``NOT_ISO`` set

Cover points
~~~~~~~~~~~~

``test-top-iso`` and ``test-top-iso-large`` require all of these except
``record_not_iso``. A candidate counts as sent when it is in the TX0 frame.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Counted when
   * - ``iso_boundary_barrel``, ``iso_boundary_endcap``,
       ``iso_boundary_barrel_endcap``
     - a sent candidate is marked by an entry of a barrel ring, endcap ring
       or barrel-endcap boundary
   * - ``iso_self_barrel``, ``iso_self_endcap``
     - a sent candidate is marked by a same-link entry of that link type
   * - ``iso_self_barrel_same``, ``iso_self_endcap_same``
     - the same with ``ROI_1`` equal to ``ROI_2``
   * - ``iso_partner_below_min``
     - a sent candidate that is not marked has a paired partner below
       ``ISO_PT_MIN``
   * - ``iso_partner_vetoed``
     - every partner that marks a sent candidate is vetoed
   * - ``iso_flag_on_vetoed``
     - a marked candidate is vetoed
   * - ``iso_pt_min_zero``
     - with ``ISO_PT_MIN`` 0, a sent candidate is marked by a partner of pT 1
   * - ``iso_partner_dropped``
     - a candidate would be marked by a candidate of a link that is not used
       (masked, not admitted or with a damaged frame)
   * - ``iso_write_used_cycle_k``, ``iso_write_held_cycle_k``
     - a write completing in cycle ``k`` (0 to 10) is seen in its first
       crossing, and not in the crossing before
   * - ``record_not_iso``
     - a compared level-1 record holds a marked candidate (required by
       ``test-top-l1`` and ``test-top-l1-large``)

Open points
~~~~~~~~~~~

- The tests do not follow the note that software leaves the overlap pairs out
  of the isolation tables. The directed tables break it on purpose, and the
  model applies both tables as written.
- Isolation writes during a system reset, and an isolation write in the same
  cycle as an overlap table write, are not tested.

Candidate exchange
------------------

The exchange is checked at the top level against the section Candidate
exchange of ``doc/interface.rst``, by verifiers who did not read the RTL
bodies, and by a proof on the unit.

Model
~~~~~

- ``dv/model/smp_xchg_model.py`` builds the word a chip sends at each end
  from its valid edge candidates, its cross-chip entries and ``ISO_PT_MIN``
  held in cycle 0, with the CRC of the link algorithm over seven bytes. It
  judges a received word from the values at the chip's rx port at its edges
  3 and 4 (``XCH_EN`` of cycle 0, the first crossing after the release,
  ``MARK``, ``END``, ``BCID``, the two captures and the CRC), names the reason
  of a bad word, and forms the cross-chip vetoes and marks of a good one.
  They join the local veto and ``NOT_ISO`` before the selection, the
  multiplicities, TX1 bits 46:45 and the record.
- ``dv/model/smp_xchg_check.py`` reads the ``xtx`` and ``xrx`` lines of the
  testbench log, checks every change of a tx port against the model (group A
  only at edge 1, group B only at edge 2, each with the model's value) and
  checks ``XCH_CNT``, ``STICKY`` and ``IRQ_STATUS`` reads. A change is placed
  at the latest edge at or before its logged time, and the value at a capture
  edge is the last change before that edge.
- The frame BCID that a received word is compared with, and that a sent
  word carries, takes the ``TRIG_AGE`` held in cycle 9 of the crossing
  before. A ``TRIG_AGE`` write completing in cycle 10 therefore acts one
  crossing later than the configuration seen at the strobe edge.
- The register check replays, in edge order, the resets, the counts of bad
  crossings (at the edge that ends cycle 4), the ``XCH_CNT`` clears and the
  W1C and ``IRQ_MASK`` writes (at the edge that ends their first access
  cycle) and the reads (sampled at that edge). A clear acts before a count at
  the same edge, so a count in the first access or the completing cycle of
  the write is kept and one in its setup cycle is cleared. A flag set at the
  edge of its W1C stays set.
- Where the testbench logs the ``irq`` pin (``xirq`` lines, sampled at the
  falling edge), the check compares it in every cycle with the registered OR
  of the predicted exchange flags and ``IRQ_MASK`` of the cycle before, and
  low from the assertion of ``rst_sys_n``. The model holds no other
  ``IRQ_STATUS`` bit, so a cycle whose ``IRQ_MASK`` has other bits set is
  only checked to be high where an exchange flag calls for it. The flag tests
  never set other bits.
- Each chip of a ring is checked alone, against the words at its own rx
  ports. The words a chip receives are the other chip's tx words, which are
  checked against the model in turn, so nothing expected comes from the
  design.
- ``test_smp_xchg_model.py`` (run by ``test-top-model``) checks the DR-22
  case, ties at each end, the CRC against a bit-serial implementation of its
  own, each reason of a bad word, ``XCH_EN`` clear, the first crossing after
  a reset, writes completing in cycles 0, 1 and 10, a clear of ``XCH_CNT``
  meeting a count in each cycle of the write (a log with the old rule, a
  count in the completing cycle lost, is a mismatch), the ``irq`` pin under
  each mask with a rise one cycle late planted, a bad word in the first
  crossing, the accesses in the first cycle after a release, and faults
  planted in the checker.

Testbench
~~~~~~~~~

- ``dv/top/tb_smp_ring.sv`` holds two small-build chips, each with its own
  link models, register programming, TTC and readout monitor. The testbench
  files take their package and module names from ``smp_tb_names.svh``, so
  the second chip is a second copy of the single-chip testbench with its own
  state. The chips share the ``clk_sys`` grid and meet at common points of
  the test.
- The board delays each word by two ``clk_sys`` periods less 0.1 ns, the
  whole board budget. Hooks flip chosen bits over a time window, cable the
  two upper ends together, leave an end without a neighbour, move one
  chip's strobe by a cycle (by ``PHASE_ADJ`` or by its BCR cycle) and reset
  one chip in traffic.
- The large build runs against a neighbour model at each end that builds its
  own words (random ``PT`` and ``ISO`` fields, the right ``BCID``, ``MARK``,
  ``END`` and CRC) and bad words of each kind.
- The flag cases run in the binaries of ``test-top-xchg-cases`` and
  ``test-top-xchg-large``, chosen by the run argument ``+xchg_flags``. They
  log ``irq`` at each change. A point label ``irq <cause> ...`` names the
  cause of the bad crossings under it, which the cover points take up.
- A transfer in the first cycle after the release has its setup phase in
  the cycle that the second edge sampling ``rst_sys_n`` high starts. The
  testbench checks that it completes with one wait state, and the model
  checks the value read or written.

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
   * - ``test-top-xchg-ring``
     - two chips as a ring with random traffic, random cross-chip entries
       enabled alike on both chips with RoIs that match often, the wrap
       entries disabled, random local overlap and isolation entries and the
       same ``ISO_PT_MIN``. 600 checked crossings per chip, TX frames and
       readout
   * - ``test-top-xchg-cases``
     - directed cases on the ring, each checked against the model on both
       chips: an equal-``pt`` pair across each end, the DR-22 case, a masked
       edge link and damaged frames on one chip, cross-chip isolation at each
       end, bit errors on the board in each group, two upper ends connected,
       an end without a neighbour with ``XCH_EN`` clear and set, writes of
       ``XCH_CFG`` and the tables completing in each of the 11 cycles, the
       neighbour at another ``TRIG_AGE``, a system reset of each chip in
       traffic, and the strobe of one chip one cycle late and one cycle
       early. Frame ages are not compared, because a moved strobe moves the
       crossing the model counts them from
   * - ``test-top-xchg-large``
     - the large build against the neighbour model: good words at both ends,
       bad words of each kind, ends disabled and new tables, 200 checked
       crossings with TX frames and readout
   * - ``test-top-xchg-flags``
     - the ring with ``IRQ_MASK`` bit 11, then bit 12, then neither, on both
       chips. Under each, one word with a ``PT`` bit inverted on the board
       into each of the four ports, ``XCH_EN`` of each end of each chip
       cleared for three crossings, and a system reset of each chip in
       traffic. After each case both chips read the count and the flags and
       clear the flag of the unmasked end last. Each reset has one access in
       the reset chip's first cycle after the release (``XCH_CFG`` write and
       read, ``XCH_CNT`` write and read, a ``0x5C00`` and a ``0x5C80`` entry
       write), and the reset chip writes ``XCH_CFG`` and ``IRQ_MASK`` before
       its first BCR. Then, with the input of one end held at zero, an
       ``XCH_CNT`` write completing in cycle 4, 5 and 6 meets the count of
       cycle 4 in its completing, first access and setup cycle, after a W1C
       of both flags in cycle 0. The model checks ``irq`` in every cycle
   * - ``test-top-xchg-flags-large``
     - the same ``IRQ_MASK`` settings and ``XCH_CNT`` clears in the large
       build against the neighbour model, with zero words for three crossings
       (a neighbour in reset, or with ``XCH_EN`` clear, which sends the same
       word) and one word with a CRC bit flipped, at each end

Every top-level test checks the trigger-path latency, 18 cycles in the small
build and 22 in the large one.

Cover points
~~~~~~~~~~~~

The targets require these. ``test-top-xchg-ring`` requires the first group,
``test-top-xchg-cases`` and ``test-top-xchg-large`` the first two groups, and
``test-top-xchg-cases`` also the first crossing and the write-timing points.
``test-top-xchg-flags`` requires every point from ``xch_xl_irq_rise_c`` on.
``test-top-xchg-flags-large`` requires the ``irq`` points without the
``disabled`` cause, ``xch_irq_cycles`` and the ``XCH_CNT`` clear points.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Counted when
   * - ``xch_xl_used``, ``xch_xu_used``, ``xch_xl_veto``, ``xch_xu_veto``,
       ``xch_xl_not_iso``, ``xch_xu_not_iso``
     - a good word is used, a cross-chip veto removes a candidate that would
       be sent or counted, a cross-chip mark lands on a sent candidate
   * - ``xch_xl_tie_kept``, ``xch_xu_tie_lost``
     - an equal ``pt`` across the end (the lower end keeps a tie and the
       upper end loses it, so the other two cases cannot occur)
   * - ``xch_xl_bad_mark``, ``xch_xu_bad_mark``, ``xch_xl_bad_bcid``,
       ``xch_xu_bad_bcid``, ``xch_xl_bad_capture``, ``xch_xu_bad_capture``,
       ``xch_xl_bad_crc``, ``xch_xu_bad_crc``
     - a word is bad for that reason (``MARK`` or ``END``, ``BCID``, the two
       captures differ, CRC)
   * - ``xch_xl_disabled``, ``xch_xu_disabled``, ``xch_xl_multi_entry``,
       ``xch_xu_multi_entry``
     - an end with ``XCH_EN`` clear, a candidate on two enabled entries with
       one of them vetoing it
   * - ``xch_cnt_xl_read_nonzero``, ``xch_cnt_xu_read_nonzero``,
       ``xch_sticky_read_set``,
       ``xch_irq_status_read_set``
     - a read of ``XCH_CNT``, ``STICKY`` or ``IRQ_STATUS`` shows a bad
       crossing
   * - ``xch_xl_first_crossing``, ``xch_xu_first_crossing``
     - the first crossing after a release with ``XCH_EN`` set, its word
       ignored
   * - ``xch_write_used_cycle_k``, ``xch_write_held_cycle_k``
     - a write completing in cycle ``k`` is seen in its first crossing, and
       not in the crossing before
   * - ``xch_xl_irq_rise_c``, ``xch_xu_irq_rise_c``, with ``c`` one of
       ``reset``, ``flip``, ``disabled``
     - a bad crossing of cause ``c`` sets the flag with its mask bit set, and
       ``irq`` rises in the cycle after the edge that sets it
   * - ``xch_xl_irq_masked_c``, ``xch_xu_irq_masked_c``
     - the same with its mask bit clear, and ``irq`` stays low
   * - ``xch_xl_irq_fall``, ``xch_xu_irq_fall``
     - ``irq`` falls in the cycle after the edge that applies the W1C of an
       unmasked flag
   * - ``xch_irq_cycles``
     - cycles in which ``irq`` is checked in full
   * - ``xch_xl_cnt_clear_meets_p``, ``xch_xu_cnt_clear_meets_p``, with ``p``
       one of ``setup``, ``access``, ``completing``
     - a bad crossing is counted in that cycle of an ``XCH_CNT`` write
   * - ``xch_xl_first_ignored``, ``xch_xu_first_ignored``
     - the word received in the first crossing after a release is bad, and
       is neither counted nor flagged
   * - ``xch_xl_tx_first_launch``, ``xch_xu_tx_first_launch``
     - a tx port, zero since the reset, changes first at the launch edge of
       the first crossing after the BCR
   * - ``xch_first_cycle_cfg``, ``xch_first_cycle_cnt``,
       ``xch_first_cycle_table``
     - a transfer to ``XCH_CFG``, ``XCH_CNT`` or a cross-chip entry completes
       at the edge of a setup phase in the first cycle after the release

Proof
~~~~~

``make formal-xchg`` connects two exchange units of the small build as a
ring of two chips, one register per direction standing for the board. One
timing unit is shared, with a free first BCR and phase. Reset, BCID inputs,
candidates, admissions, frame checks, table writes, ``XCH_EN`` and
``ISO_PT_MIN`` are free in every cycle. The one assumption is that an edge
candidate's ``pt`` is unchanged from cycle 0 to cycle 3, as the slot holds
it. K-induction at depth 6 proves that every pair of valid candidates formed
by an entry enabled on both chips has at least one member vetoed when both
words are good (DR-22), that each chip's veto and mark of a valid edge
candidate equal the pairwise rules when its own received word is good, that
the table reads back as written, and the assertions of ``smp_xchg_chk`` (a
group changes only at its launch edge, nothing is applied from a bad word).
A cover task reaches a crossing with both ends of both chips used. The same
checker is bound in every top-level simulation.

Open points
~~~~~~~~~~~

- ``irq`` is checked in every cycle only in the flag targets. The other
  exchange targets check ``IRQ_STATUS`` at its reads.
- The model cannot see the setup phase of a transfer, so it places the
  first-cycle accesses by their log edge, and the one wait state that makes
  that placement exact is checked by the testbench and ``smp_apb_chk``.
- Seen at the port, a neighbour in reset and a neighbour with ``XCH_EN``
  clear send the same zero word, so the neighbour model of the large build
  has one case for both.
- Around its own ``LNK_CFG`` and ``TRIG_AGE`` writes each chip of
  ``test-top-xchg-cases`` leaves a few crossings unchecked, as for a single
  chip. A reset chip is checked in its first two crossings after the BCR and
  then not until it is aligned again.
- The two chips of the ring share one clock grid. Skew between the chips is
  covered only by the board delay, which uses the whole two-period budget.

Runs
~~~~

We ran the exchange targets below one at a time on this tree, each on its
fixed seed, with the two flag targets added. ``make test`` and ``make ci``
were not run for them. Every required cover point was hit.

.. list-table::
   :header-rows: 1

   * - Target
     - Result
     - Figures
   * - ``test-top-model``
     - pass
     - 18 self-tests of the exchange model and checker
   * - ``test-top-xchg-flags``
     - pass, both chips
     - 473 and 426 crossings checked, ``irq`` checked in 15,794 cycles of
       each chip, six first-cycle accesses with one wait state, ``XCH_CNT``
       read 1, 1 and 0 after clears meeting a count in the completing, first
       access and setup cycle
   * - ``test-top-xchg-flags-large``
     - pass
     - 107 crossings checked, ``irq`` checked in 19,900 cycles, the same
       ``XCH_CNT`` readings
   * - ``test-top-xchg-ring``
     - pass, both chips
     - 600 crossings checked per chip
   * - ``test-top-xchg-cases``
     - pass, both chips
     - 643 and 425 crossings checked
   * - ``test-top-xchg-large``
     - pass
     - 200 crossings checked

Snapshot and playback memory
----------------------------

The snapshot and playback unit is checked at the top level against the
section Snapshot and playback memory of ``doc/interface.rst``, with its
registers, the played bit of the exchange word, the playback bit of TX1 word
0 and the ``PLAYBACK`` flag of the event header, by verifiers who did not read
the RTL bodies. The model records snapshots from the frames that the link
models sent and runs played patterns through its own trigger path. Every TX frame, exchange word,
level-1 record and header of a run is compared with it, and so is every read
of the new registers and of the window.

Model
~~~~~

- ``dv/model/smp_spy_model.py`` holds the registers, the staging register,
  the memory and the mode of the unit. A write acts at the edge that ends its
  first access cycle, and a crossing sees it when its cycle 0 starts at or
  after that edge. A register read samples the state of its first access
  cycle, and a window read that of its second.
- Recording fills entry ``k mod 32`` with the ``k``-th crossing after
  ``ARM``. A system reset during a recording leaves the entry being written
  unknown. Per group link the entry holds the candidate words of the frame
  that the link model wrote for the crossing's BCID, with ``FRAME_GOOD`` and
  ``ADMITTED``, and the bunch counter. A barrel word has bits 63:32 zero.
  Where the logs leave a value open (a link reset, a stopped clock or an
  alignment in the crossing, a calibration run, a damaged or missing frame,
  or a slot that the next frame overwrites too early) those bits are not
  checked.
- The error trigger is decided from the same values. A crossing in which it
  is open, before the first certain trigger of a recording with
  ``TRIG_ERR`` set, is taken as the trigger when the first ``SPY_STATUS``
  read with ``TRIGGERED`` names its entry. Both outcomes are legal there,
  and every other entry and field is still checked. This is the case of a
  group link held in reset, because the crossing in which its admission
  falls is not known from the logs.
- A played crossing substitutes the entry's words for the group's links in
  the model's trigger path. A played link is used exactly when its
  ``VALID`` bit is set, whatever the real link does. Links outside the group
  keep the normal rules.
- ``dv/model/smp_xchg_model.py`` adds ``PLAYED`` (bit 54) to group A of the
  word sent at an end whose edge links include a link of the played group,
  with the CRC over seven bytes and group B at 62:55. A good received word
  with ``PLAYED`` sets the chip's playback bit.
- The playback bit goes to TX1 word 0 bit 47 and to beat 8 of each record,
  and the header's ``PLAYBACK`` (bit 52) is the OR over the window's
  records. Unwritten records count as 0, and a record with an uncorrectable
  word 0 leaves the header bit unchecked.
- ``STATE`` and ``DONE`` are checked at the edges of the specification. A
  recording ends, with ``DONE``, at the end of cycle 8 of its last crossing
  and a single pass at the end of cycle 10 of the crossing that plays entry
  ``LEN - 1``. ``ARM``, ``PLAY``, ``STOP`` while waiting and a ``DONE``
  clear act at the edge that applies the write. A ``STOP`` while playing
  ends the mode at the end of the crossing being played. These are exact.
- Three changes are placed in a window because the specification does not
  give their edge: ``STATE`` 3 in cycle 0 of the start crossing or from the
  next cycle, a ``STOP`` while recording at any edge up to the end of the
  crossing being written, and a ``STOP`` in the start crossing up to its
  end. A window read may be refused on the ``STATE`` of either access
  cycle, and a write is refused on that of its first.
- A ``STOP`` applied at the strobe edge of a played crossing (first access
  in cycle 10) lets that crossing play whole, and the mode ends at its end.
  An earlier ``STOP`` keeps the next crossing from being played.
- The model makes every other change at the strobe of its crossing. A write
  or window read that meets a ``STATE`` it holds otherwise is reported as an
  error, because the model would then go on from the wrong state.
- ``TRIGGERED``, ``WRAPPED``, ``TRIG_ENTRY``, ``LAST_ENTRY`` and
  ``TRIG_SRC`` change at a cycle that the specification does not give, so
  each field may show either side of a change within two crossings. The
  fields are taken one by one, because a read in the trigger crossing can
  show the new ``TRIG_ENTRY`` with the old ``LAST_ENTRY``. All other reads
  are exact.
- ``test_smp_spy_model.py`` (run by ``test-top-model``) checks the staging
  rules, the refusals, each trigger source with ``POST`` 0, 2 and 31 and the
  wrap, a single pass from an orbit boundary, a loop from a BCID and
  ``STOP``, and ``PLAYED`` at each end of both builds, each against a case
  worked by hand.

Testbench
~~~~~~~~~

- ``dv/top/smp_tb_spy.svh`` holds the tests. Commands are written with their
  first access cycle in cycle 4, away from the edge that decides which
  crossing sees them.
- Patterns draw RoIs 0 to 3, which the random overlap, isolation and
  cross-chip tables use, so played candidates meet their neighbours often.
  Every fourth entry has ``VALID`` clear. Entry 0 also places an equal-pT
  pair on a barrel-endcap boundary between a played link and a real link
  outside the group.
- The neighbour model of a single chip can mark its words ``PLAYED``
  (``nbr_played``).
- The recalibration tasks leave the map checks out for the links of a played
  group (``recal_played``), whose use the pattern sets.
- A link held in reset is logged as don't-care from before the reset until
  four crossings after it is up again.

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
   * - ``test-top-spy-snap``, ``test-top-spy-snap-large``
     - a snapshot of every group of the build, the trigger source taken in
       turn from ``SPY_CMD.TRIG``, ``SPY_BCID`` and one damaged frame on a
       group link, ``POST`` 0, 31 or random, armed 2 or 35 crossings before
       the trigger so that half of them wrap. Then an error trigger from a
       group link held in reset, a wrapped snapshot with ``POST`` 31, and a
       ``STOP`` while recording after the window, ``SPY_CFG``, ``SPY_LEN``,
       ``ARM`` and ``PLAY`` were refused. The stopped recording and entry 7,
       which the refused writes aimed at, are read back, and the unit is
       armed again. Three recordings of group 0 are then triggered by a
       ``TRIG`` whose first access cycle is cycle 0, 9 or 10 of a crossing,
       and only their ``SPY_STATUS`` is read. Every entry of the other
       recordings is read back and compared with the frames sent.
       ``irq`` is checked high with ``DONE`` set and unmasked, and low after
       its W1C
   * - ``test-top-spy-play``, ``test-top-spy-play-large``
     - a barrel and an endcap group, each played once from an orbit boundary
       and in a loop from a BCID, with the equal-pT pair in entry 0, window
       and register accesses refused while waiting and while playing, a
       single entry played once from a BCID, four passes of two entries
       with ``SPY_STATUS`` or ``SPY_STICKY`` read in the cycle before and
       the cycle of the start and of the end of the pass, three loops
       stopped by a ``STOP`` whose first access cycle is cycle 0, 9 or 10 of
       a played crossing, then group 0 in a loop while the
       exchange runs against a neighbour model that marks some words
       ``PLAYED``. TX frames and readout, drained at the end
   * - ``test-top-spy-play-links``, ``test-top-spy-play-links-large``
     - the last group played in a loop with every link valid while one of
       its links is recalibrated, one is held in reset and one runs PRBS-7.
       The calibration must give the ``CAL_LAST`` and ``LNK_CFG`` of a run
       of the same link without playback. The PRBS link must lock, and after
       a PRBS clear its count must equal the errored words that its sender
       made (none), as without playback. The group's other links must end
       without a flag or a count
   * - ``test-top-spy-ring``
     - two chips as a ring with the exchange on RoIs 0 to 3, each chip in
       turn playing group 0, whose links include edge links of both ends,
       while the other runs live edge traffic. Both chips, TX frames and
       readout
   * - ``test-top-spy-reset``, ``test-top-spy-reset-large``
     - a loop played and stopped, then nine system resets, three each during
       a recording, a playback waiting for its start and a playback running.
       Each is followed by an access in the first cycle after the release: a
       read of ``SPY_CFG``, ``SPY_BCID``, ``SPY_LEN``, ``SPY_STATUS``,
       ``SPY_STICKY`` and of the window, and a write of ``SPY_CMD``, of a
       high word of the window (which commits the cleared staging register)
       and of ``SPY_CFG``. ``SPY_STATUS`` must read 0 after each reset

Every top-level test checks that each TX frame starts ``TX_START`` cycles
after its strobe, 18 in the small build and 22 in the large one, so the
trigger-path latency of played crossings is checked in the play targets of
both builds.

Cover points
~~~~~~~~~~~~

A target fails when a point it requires stays at zero.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Counted when
     - Required by
   * - ``spy_done_cmd``, ``spy_done_bcid``, ``spy_done_err``
     - a recording ends after a trigger of that source
     - ``test-top-spy-snap``, ``test-top-spy-snap-large``
   * - ``spy_err_bad_frame``
     - an error trigger falls in a crossing in which an admitted group link
       certainly has a bad frame
     - ``test-top-spy-snap``, ``test-top-spy-snap-large``
   * - ``spy_err_link_left``, ``spy_err_open``
     - an error trigger falls in a crossing in which a group link certainly
       left the trigger, or in which the logs leave the trigger open
     -
   * - ``spy_trigger_from_status``
     - an error trigger that the logs leave open was placed by the status
     - ``test-top-spy-snap``, ``test-top-spy-snap-large``
   * - ``spy_post_0``, ``spy_post_31``, ``spy_wrapped``
     - a recording ends with that ``POST``, or after 32 or more crossings
     - ``test-top-spy-snap``, ``test-top-spy-snap-large``
   * - ``spy_snapshot_group_<g>``
     - a recording of group ``g`` wrote at least one entry
     - ``test-top-spy-snap`` (groups 0 to 2), ``test-top-spy-snap-large``
       (groups 0 to 12)
   * - ``spy_rearm``
     - ``ARM`` is accepted after an earlier recording since the last reset
     - ``test-top-spy-snap``, ``test-top-spy-snap-large``
   * - ``spy_window_read_exact``, ``spy_window_read_refused``
     - a window read matched the model on every bit, or was refused
     - the snapshot and playback targets
   * - ``spy_window_read_recording_refused``,
       ``spy_window_write_recording_refused``
     - a window read or write was refused while recording
     - ``test-top-spy-snap``, ``test-top-spy-snap-large``
   * - ``spy_window_read_waiting_refused``,
       ``spy_window_write_waiting_refused``,
       ``spy_window_read_playing_refused``,
       ``spy_window_write_playing_refused``
     - a window read or write was refused while a playback waited for its
       start, or while it played
     - ``test-top-spy-play``, ``test-top-spy-play-large``
   * - ``spy_cmd_stop_recording``, ``spy_cmd_trig_idle``
     - ``STOP`` was accepted while recording, ``TRIG`` while idle
     - ``test-top-spy-snap``, ``test-top-spy-snap-large``
   * - ``spy_cmd_stop_playing``
     - ``STOP`` was accepted while playing
     - the playback, links and ring targets
   * - ``spy_cmd_trig_recording_cycle_0``,
       ``spy_cmd_trig_recording_cycle_9``,
       ``spy_cmd_trig_recording_cycle_10``
     - a ``TRIG`` while recording had its first access cycle in that cycle
       of a crossing
     - ``test-top-spy-snap``, ``test-top-spy-snap-large``
   * - ``spy_cmd_stop_playing_cycle_0``,
       ``spy_cmd_stop_playing_cycle_9``,
       ``spy_cmd_stop_playing_cycle_10``
     - a ``STOP`` while playing had its first access cycle in that cycle of
       a crossing
     - ``test-top-spy-play``, ``test-top-spy-play-large``
   * - ``spy_cfg_refused``, ``spy_len_refused``, ``spy_cmd_refused``
     - a write of that register was refused
     - ``test-top-spy-snap``, ``test-top-spy-snap-large``
   * - ``spy_played_link_valid``, ``spy_played_link_invalid``
     - a played link was checked with ``VALID`` set or clear
     - ``test-top-spy-play`` and ``-large`` (both), ``test-top-spy-play-links``
       and ``-large`` (``valid``)
   * - ``spy_played_link_calibrating``, ``spy_played_link_dontcare``,
       ``spy_played_link_prbs``
     - a played link with ``VALID`` set was checked while its real link was
       under calibration, logged as don't-care (held in reset) or in PRBS
       mode
     - ``test-top-spy-play-links``, ``test-top-spy-play-links-large``
   * - ``spy_tx1_playback``, ``header_playback``
     - a checked TX1 frame carried the playback bit, or a checked event
       header had ``PLAYBACK`` set
     - the playback, links and ring targets
   * - ``spy_outside_group_used``
     - a played crossing used links outside the group
     - ``test-top-spy-play``, ``test-top-spy-play-large``
   * - ``spy_played_overlap``, ``spy_played_equal_pt_across_group``,
       ``spy_played_iso``
     - a played candidate met an overlap entry, an equal-pT pair met across
       the group edge, or an isolation partner counted
     - ``test-top-spy-play``, ``test-top-spy-play-large``
   * - ``spy_played_sent``, ``spy_playback_from_neighbour``
     - a word left with ``PLAYED``, or a used word with ``PLAYED`` set the
       playback bit
     - ``test-top-spy-play`` and ``-large``, ``test-top-spy-ring`` (each
       chip)
   * - ``spy_neighbour_played_veto``, ``spy_neighbour_played_mark``,
       ``spy_neighbour_played_veto_or_mark``
     - a used ``PLAYED`` word vetoed or marked a valid edge candidate of the
       chip, or a cross-chip veto or mark fell in a crossing with such a word
     - ``test-top-spy-ring`` (each chip)
   * - ``spy_play_once``, ``spy_play_loop``, ``spy_start_orbit``,
       ``spy_start_bcid``
     - a playback was started with that setting
     - ``test-top-spy-play``, ``test-top-spy-play-large``
   * - ``spy_reset_recording``, ``spy_reset_waiting``, ``spy_reset_playing``
     - ``rst_sys_n`` was asserted in that mode
     - ``test-top-spy-reset``, ``test-top-spy-reset-large``
   * - ``spy_first_cycle_cfg``, ``spy_first_cycle_bcid``,
       ``spy_first_cycle_len``, ``spy_first_cycle_cmd``,
       ``spy_first_cycle_status``, ``spy_first_cycle_sticky``,
       ``spy_first_cycle_window``, ``spy_first_cycle_window_write``
     - an access to that register, a window read or a window write had its
       setup phase in the first cycle after a release
     - ``test-top-spy-reset``, ``test-top-spy-reset-large``

The playback, links and ring targets also require ``record_compared`` and
``event_checked``, and ``test-top-spy-play-links`` requires
``calibrated_link_used``.

Runs
~~~~

We ran the targets below on this tree, up to ten at a time, each on its fixed
seed, on a shared machine with a load of 10 to 20. ``make test`` and
``make ci`` were not run. Every required cover point was hit and none of
these targets is on the known-issues list. The wall time is that of the
target (simulation and model check), the CPU time that of the simulation as
Verilator reports it. The testbench builds are not included.

.. list-table::
   :header-rows: 1

   * - Target
     - Result
     - Figures
     - CPU, wall (s)
   * - ``test-top-model``
     - pass
     - model self-tests, with the spy model cases
     - -, 4
   * - ``test-top-spy-snap``
     - pass
     - 999 crossings checked, 1,958 window reads exact
     - 4, 6
   * - ``test-top-spy-snap-large``
     - pass
     - 2,872 crossings checked, 5,889 window reads exact
     - 68, 81
   * - ``test-top-spy-play``
     - pass
     - 994 crossings checked, 250 played, 343 events
     - 5, 7
   * - ``test-top-spy-play-large``
     - pass
     - 992 crossings checked, 315 played, 542 events
     - 39, 48
   * - ``test-top-spy-play-links``
     - pass
     - 1,005 crossings checked, 362 played, 495 events
     - 6, 18
   * - ``test-top-spy-play-links-large``
     - pass
     - 1,083 crossings checked, 390 played, 935 events
     - 62, 207
   * - ``test-top-spy-reset``
     - pass
     - 54 crossings checked, 74 played
     - 4, 15
   * - ``test-top-spy-reset-large``
     - pass
     - 53 crossings checked, 70 played
     - 49, 185
   * - ``test-top-spy-ring``
     - pass, both chips
     - 128 crossings checked per chip, 28 and 44 played
     - 8, 48

With both modes off the release 1.2 and rate targets ``test-top-e2e``,
``test-top-e2e-large``, ``test-top-xchg-ring``, ``test-top-xchg-cases``,
``test-top-xchg-flags``, ``test-top-rate`` and ``test-top-rate-ring`` passed
on the same tree. ``test-top-rate`` needed the checker change for counter
reads that span two publishes.

The large snapshot and played-links targets are the longest, about a minute
of CPU each. About 43 of the 114 us simulated by ``test-top-spy-snap-large``
are the bring-up that every large test has, and most of the rest is the
read-back of every recorded entry of 13 groups, which is the check itself.
We did not shorten them.

Open points
~~~~~~~~~~~

- The tests were written before the specification section of the unit and
  we read the model against it afterwards. ``STATE`` 3 at the start, a
  ``STOP`` while recording and the status fields other than ``STATE`` keep
  the windows above.
- ``TRIG`` while recording and ``STOP`` while playing are written with
  their first access cycle in cycles 0, 9 and 10 once each per build. A
  ``STOP`` while recording and a ``STOP`` while waiting are written in
  cycle 4 only.
- The playback tests do not compare the exchange-used counters of the rate
  unit.
- A group link held in reset while played is not compared with a run
  without playback. Its flags and counts are left out of the end check of
  ``test-top-spy-play-links``, and only its use, which ``VALID`` sets, is
  checked.


Rate counters
-------------

The rate counters are checked at the top level of both builds and on the
two-chip ring against the Rate counters section and the rate registers of
``doc/interface.rst``. The model and the tests were written from the
specification, and the RTL bodies of the rate unit were not read.

Model
~~~~~

- ``dv/model/smp_rate_model.py`` takes the increments of each crossing from
  the model's own trigger path: the kept and the vetoed valid candidates of
  every link (local and cross-chip vetoes), the multiplicities, ``NOT_ISO``
  of the kept candidates and the exchange-used bits of the expected TX1
  word. Only valid candidates are vetoed, so the empty slots of an idle link
  never count as removed.
- The bunch counter of a crossing is the checker's own, which the TX check
  ties to the frame BCID. A crossing is a boundary when its bunch counter
  equals the ``BC_LOAD`` held in its cycle 0. Every BCR loads ``BC_LOAD`` at
  the first strobe edge after it is sampled, including a BCR logged at the
  strobe edge that takes the load of the BCR before it.
- Every decision is taken at cycle 0 of a crossing with the ``RATE_CFG`` and
  the pending ``SNAP`` held there. A write is held from its completing cycle.
- A boundary is skipped when it comes fewer than 12 crossings (large) or 5
  crossings (small) after the boundary that started the last drain. The
  drain is one pass of 128 or 50 words at one word a cycle, so a nearer
  boundary always meets it and a later one never does.
- The publish is placed at the publish edge, 130 edges after cycle 0 of
  the ending boundary in the large build and 52 in the small one. A read
  whose first access cycle starts at that edge or later sees the new
  ``SEQ``, ``RATE_XINGS``, ``READY`` and counters, and ``DRAIN`` clear.
  Counters read between two ``RATE_STATUS`` reads with the same ``SEQ``
  must all come from that snapshot. With different values each must come
  from a snapshot published between the two, and a read of every counter
  takes long enough to span two publishes with one-orbit intervals.
- ``ACTIVE``, ``SNAP_PEND``, ``DRAIN`` (set) and ``SKIPPED`` change at the
  edge that ends the cycle 0 that decides them, so a read whose first
  access cycle starts at that edge shows the new value and one a cycle
  earlier the old. ``SNAP_PEND`` is set at the edge that applies the
  ``SNAP`` write. A W1C write acts at the edge that ends its first access
  cycle, and a set in that cycle wins.
- ``irq`` is compared at each logged change and once per crossing with the
  registered OR of the rate flags and ``IRQ_MASK``, one cycle either way,
  where ``IRQ_MASK`` holds no other bit.
- A snapshot that holds a crossing whose frames the model did not check is
  compared by ``XINGS`` and ``RATE_XINGS`` alone, and the report names it.
  The tests keep the check on while counting, except around the overlap
  table writes of ``test-top-rate`` and in the orbit after a BCR that moves
  the bunch counter against the link senders in ``test-top-rate-bcr``.
  Every target except the two meet targets requires
  ``rate_snapshot_exact``, a read of every counter between two equal ``SEQ``
  values of a snapshot that the model knows in full.
- ``test_smp_rate_model.py`` (run by ``test-top-model``) checks the counter
  layout, the ``LINK`` refusal, vetoes of empty slots, intervals of one and
  two orbits against a sum over the crossings, a write at each offset from
  -10 to 10 cycles around a boundary, a skipped boundary, ``SNAP`` merged
  and ignored, ``HOLD``, a disable, a disable that clears a pending
  ``SNAP``, a system reset, saturation at a small
  counter width, and the edge of every status bit and flag in both builds. ``test_smp_model.py`` checks two BCRs
  in consecutive crossings and the wait states of a rate counter read in the
  first cycle after a release.

Testbench
~~~~~~~~~

- ``dv/top/smp_tb_rate.svh`` holds the tests. They run with ``ORBIT_LEN`` 24
  (16 in the meet targets, 40 on the ring) so that several intervals fit a
  run.
- Every transfer to the rate region is timed. A counter read must take
  exactly two wait states and any other access one, also with its setup
  phase in the first cycle after a release of ``rst_sys_n``.
- A whole snapshot is read with ``HOLD`` set, so that no publish meets the
  reads. Clearing ``HOLD`` then ends the running interval at the next
  boundary if it was due.
- A write placed at a boundary finds the next boundary from a ``TIM_STATUS``
  read and completes at a chosen edge, which the test checks. The meet tests
  clear ``READY`` three crossings before that boundary, after every earlier
  drain, so that the reads after the next ``READY`` show the interval that
  the write could change.
- A BCR that moves the bunch counter one crossing against the link senders
  leaves the frames one BCID off until the next BCR. The BCR test clears
  ``AUTO`` on every link so that no link realigns, and turns the frame check
  off for that orbit.

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
   * - ``test-top-rate``, ``test-top-rate-large``
     - intervals of one and then two orbits with dense candidates and
       overlap and isolation entries on every boundary, two whole snapshots
       read under ``HOLD`` for each length, two reads of every counter
       without ``HOLD`` across publishes, a whole snapshot with one overlap
       entry left (which gives crossings with exactly one removal in the
       large build too), reads in the cycle before and the cycle of each
       edge at which ``ACTIVE``, ``DRAIN``, ``SNAP_PEND``, ``SEQ`` and
       ``READY`` change, ``LINK`` refused at ``NL`` and 127,
       counters beyond the build, unlisted addresses and writes to read-only
       registers
   * - ``test-top-rate-ring``
     - two small-build chips with the exchange enabled at both ends and
       cross-chip entries, intervals of one and two orbits with two whole
       snapshots of each length read on each chip, including ``XL_USED``,
       ``XU_USED`` and the cross-chip removals
   * - ``test-top-rate-meet``, ``test-top-rate-meet-large``
     - ``ORBITS``, ``LINK`` (always to another link), ``HOLD``, ``EN`` and
       ``SNAP`` written with the write completing at every offset from -10
       to 10 cycles around cycle 0 of a boundary. ``RATE_XINGS``, ``SEQ`` and
       the ``PT`` counters are read after each publish
   * - ``test-top-rate-snap``
     - ``SNAP`` while disabled, ``ORBITS`` 0 ended by ``SNAP``, two ``SNAP``
       writes in consecutive crossings, ``SNAP`` on both sides of a boundary,
       a ``SNAP`` that ends a three-orbit interval early, a ``SNAP``
       with ``HOLD`` set that waits for ``HOLD`` to clear, and a ``SNAP``
       with ``ORBITS`` 4 followed by ``EN`` cleared for one crossing before
       the next boundary. The interval after the enable must then run all
       four orbits
   * - ``test-top-rate-bcr``
     - an extra BCR one crossing after the regular one, a BCR three cycles
       out of phase in the boundary crossing in place of the regular one, no
       BCR for two intervals, and ``BC_LOAD`` raised by one for one crossing.
       Each of the three moves gives boundaries a crossing apart, and the
       test reads ``SKIPPED`` set
   * - ``test-top-rate-idle``
     - admitted idle links on side B, and on both sides, of enabled overlap
       entries with RoI 0 on the idle side, intervals of one and two orbits
   * - ``test-top-rate-reset``
     - ``rst_sys_n`` asserted in a running interval and then nine more
       times, each release followed by one access in its first cycle (every
       rate register read, the first and last counter read, ``RATE_STICKY``,
       ``RATE_CMD`` and ``RATE_CFG`` written), then a restart and snapshots
       from ``SEQ`` 1
   * - ``test-top-rate-full``, ``test-top-rate-full-large``
     - every slot of every link valid in every crossing with no overlap
       entry, intervals of two and three orbits, the worst case of the
       accumulators
   * - ``test-top-first-access``, ``test-top-first-access-large``
     - include a ``RATE_CFG`` write and read in the first cycle after a
       release

Every run also checks every TX frame and the level-1 readout against the
model, so counting is seen to leave the trigger path unchanged.

Cover points
~~~~~~~~~~~~

The model reports these, and ``mk/rate_top.mk`` holds the list that each
target requires. It also reports ``rate_snapshot_read_whole`` (a read of every
counter between equal ``SEQ`` values, known or not), which no target
requires.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Counted when
     - Required by
   * - ``rate_boundary_taken``
     - a boundary starts or ends an interval
     - ``test-top-rate``, ``test-top-rate-large``, ``test-top-rate-ring``
   * - ``rate_boundary_skipped``
     - a boundary comes during a drain
     - ``test-top-rate-bcr``
   * - ``rate_skipped_bcr_in_phase``, ``rate_skipped_bcr_out_of_phase``,
       ``rate_skipped_no_bcr``
     - a skipped boundary was loaded by a BCR in phase, by one out of phase,
       or by no BCR
     - ``test-top-rate-bcr``
   * - ``rate_interval_one_orbit``, ``rate_interval_two_orbits``
     - an interval of that many orbits is published, ended neither by
       ``HOLD`` nor by ``SNAP``
     - ``test-top-rate``, ``test-top-rate-large``, ``test-top-rate-ring``
       (both), ``test-top-rate-full``, ``test-top-rate-full-large`` (two)
   * - ``rate_hold_kept``, ``rate_hold_extension``
     - ``HOLD`` keeps an interval from ending, and that interval is
       published
     - ``test-top-rate-meet``, ``test-top-rate-meet-large`` (both), the
       extension also ``test-top-rate``, ``test-top-rate-large``,
       ``test-top-rate-ring``, ``test-top-rate-snap``
   * - ``rate_snap_end``, ``rate_snap_merged``, ``rate_snap_ignored``
     - ``SNAP`` ends an interval, meets a pending one, or comes while
       disabled
     - ``test-top-rate-snap`` (all), ``test-top-rate-meet``,
       ``test-top-rate-meet-large`` (end)
   * - ``rate_orbits_zero``
     - an interval with ``ORBITS`` 0 is published
     - ``test-top-rate-snap``
   * - ``rate_disable_snap_cleared``, ``rate_cleared_snap_full_interval``
     - a crossing that sees ``EN`` clear clears a pending ``SNAP``, and the
       first interval after the next enable, with ``ORBITS`` above 1, is
       published at its own end and not by ``SNAP``
     - ``test-top-rate-snap``
   * - ``rate_link_change``
     - a published interval has another ``LINK`` than the one before
     - ``test-top-rate``, ``test-top-rate-large``, ``test-top-rate-meet``,
       ``test-top-rate-meet-large``
   * - ``rate_disable_drop``
     - ``EN`` clear drops a running interval
     - ``test-top-rate-meet``, ``test-top-rate-meet-large``
   * - ``rate_meet_orbits_cycle_<k>``, ``rate_meet_link_cycle_<k>``,
       ``rate_meet_hold_cycle_<k>``, ``rate_meet_en_cycle_<k>``,
       ``rate_meet_snap_cycle_<k>``
     - a write changing that field, or a ``SNAP``, completes in cycle ``k``
       of the crossing before a boundary (``k`` 1 to 10) or in the
       boundary's cycle 0 (``k`` 0)
     - ``test-top-rate-meet``, ``test-top-rate-meet-large`` (every ``k``)
   * - ``rate_meet_orbits_late_cycle_<k>``, ``rate_meet_link_late_cycle_<k>``,
       ``rate_meet_hold_late_cycle_<k>``, ``rate_meet_en_late_cycle_<k>``,
       ``rate_meet_snap_late_cycle_<k>``
     - the same write completes in cycle ``k`` (1 to 10) of the boundary
       crossing
     - ``test-top-rate-meet``, ``test-top-rate-meet-large`` (every ``k``)
   * - ``rate_read_spans_publish``
     - ``SEQ`` differs around a set of counter reads
     - ``test-top-rate``, ``test-top-rate-large``
   * - ``rate_group_one_snapshot``
     - ``SEQ`` agrees around a set of counter reads
     - ``test-top-rate``, ``test-top-rate-large``, ``test-top-rate-ring``,
       ``test-top-rate-snap``
   * - ``rate_snapshot_exact``
     - ``SEQ`` agrees around a read of every counter of a snapshot that the
       model knows in full
     - every rate target except the two meet targets
   * - ``rate_snapshot_exact_no_bcr``
     - the same for an interval without a BCR
     - ``test-top-rate-bcr``
   * - ``rate_snapshot_exact_full``
     - the same for an interval in which every slot of every link was used
       in every crossing
     - ``test-top-rate-full``, ``test-top-rate-full-large``
   * - ``rate_cnt_compared``, ``rate_xings_read``
     - a counter read equals the model, a non-zero ``RATE_XINGS`` is read
     - ``test-top-rate``, ``test-top-rate-large``, ``test-top-rate-ring``
   * - ``rate_thresholds_all``
     - every ``MULT1`` and ``MULT2`` counter read non-zero
     - ``test-top-rate``, ``test-top-rate-large``, ``test-top-rate-ring``,
       ``test-top-rate-full``, ``test-top-rate-full-large``
   * - ``rate_removed_read_nonzero``, ``rate_removed_one_read_nonzero``,
       ``rate_removed_many_read_nonzero``, ``rate_not_iso_read_nonzero``,
       ``rate_pt_read_nonzero``
     - that counter (any link or code for ``REMOVED`` and ``PT``) read
       non-zero and equal to the model
     - ``test-top-rate``, ``test-top-rate-large``, ``test-top-rate-ring``,
       the removals also ``test-top-rate-idle``, ``PT`` also
       ``test-top-rate-meet``, ``test-top-rate-meet-large``
   * - ``rate_xl_used_read_nonzero``, ``rate_xu_used_read_nonzero``
     - ``XL_USED`` or ``XU_USED`` read non-zero and equal to the model
     - ``test-top-rate-ring``
   * - ``rate_sticky_ready_read_set``, ``rate_sticky_skipped_read_set``
     - ``RATE_STICKY`` read with the flag certainly set
     - ``test-top-rate``, ``test-top-rate-large``, ``test-top-rate-ring``
       (ready), ``test-top-rate-bcr`` (skipped)
   * - ``rate_cfg_refused``
     - a ``RATE_CFG`` write with ``LINK`` at ``NL`` or above is refused
     - ``test-top-rate``, ``test-top-rate-large``
   * - ``rate_idle_entry_matched``, ``rate_idle_entry_side_a``,
       ``rate_idle_entry_side_b``, ``rate_idle_entry_beside_traffic``
     - an enabled entry matches the empty slots of a used idle link, on side
       A or B of its boundary, with candidates on the other side
     - ``test-top-rate-idle``
   * - ``rate_reset_access_r_<address>``, ``rate_reset_access_r_cnt``,
       ``rate_reset_access_w_<address>``
     - the first access after a release, with its setup phase in the first
       cycle, reads or writes that register or a counter
     - ``test-top-rate-reset`` (``RATE_CFG``, ``RATE_CMD``, ``RATE_STATUS``,
       ``RATE_XINGS``, ``RATE_STICKY`` and a counter read, ``RATE_CFG``,
       ``RATE_CMD`` and ``RATE_STICKY`` written)
   * - ``rate_irq_high``, ``rate_irq_low``
     - ``irq`` checked where the rate flags make it certain
     - ``test-top-rate``, ``test-top-rate-large``, ``test-top-rate-ring``
       (both), ``test-top-rate-bcr`` (high)

Open points
~~~~~~~~~~~

- Saturation at 32 bits is not reached in simulation. The model saturates
  at ``CNT_W`` and its self-test runs it at 3 bits.
- One APB master cannot place a read in the cycle after a write, so a
  ``SNAP_PEND`` set up to two cycles after the ``SNAP`` write would pass
  unseen.
- No test reads ``RATE_STICKY`` in the cycle of a skip, so the edge of
  ``SKIPPED`` is checked by the model but not met by a read.
- ``irq`` is still compared one cycle either way.
- Boundaries 2 to 11 (large) or 2 to 4 (small) crossings apart are not
  produced. The out-of-phase BCR gives boundaries one crossing apart.
- The specification gives one wait state to a setup phase in the first
  cycle after a release, and two to every counter read. The tests take the
  counter read in that cycle to have two, as the design gives.
- The wait states of a counter read whose setup phase falls into reset are
  not specified, and no test places one there.
- Each cover point needs one hit. The tests read several whole snapshots of
  each interval length, and the report gives their number.

Runs
~~~~

We ran the targets below one at a time on this tree, each on its fixed seed,
with the testbench already built. The large targets ran two at a time. The
time is the wall time of the make target without the build. ``make test``
and ``make ci`` were not run for them. Every required cover point was hit.
The rows of ``test-top-rate``, ``test-top-rate-large``,
``test-top-rate-snap`` and the first-access targets were measured again
after the status edge reads and the disable case were added, two targets at
a time on a shared machine with a load of about 15.

.. list-table::
   :header-rows: 1

   * - Target
     - Result
     - Figures
   * - ``test-top-model``
     - pass
     - self-tests of the model and checker, 5 s
   * - ``test-top-rate``
     - pass
     - 856 crossings checked, 23 snapshots published, 5 read whole and
       compared in full, 696 counter reads, 7 s
   * - ``test-top-rate-large``
     - pass
     - 1,383 crossings checked, 31 snapshots, 5 compared in full, 1,816
       counter reads, 53 s
   * - ``test-top-rate-ring``
     - pass, both chips
     - 520 crossings checked per chip, 7 snapshots, 4 compared in full,
       10 s
   * - ``test-top-rate-meet``
     - pass
     - 5,298 crossings checked, 245 snapshots, 2,208 counter reads, 20 s
   * - ``test-top-rate-meet-large``
     - pass
     - 4,996 crossings checked, 237 snapshots, 2,208 counter reads, 108 s
   * - ``test-top-rate-snap``
     - pass
     - 850 crossings checked, 10 snapshots, 6 compared in full, 8 s
   * - ``test-top-rate-bcr``
     - pass
     - 373 crossings checked, 11 snapshots (5 with unchecked crossings), 3
       boundaries skipped, 2 compared in full, 4 s
   * - ``test-top-rate-idle``
     - pass
     - 226 crossings checked, 4 snapshots, 2 compared in full, 3 s
   * - ``test-top-rate-reset``
     - pass
     - 263 crossings checked, 10 first-cycle accesses with the expected
       wait states, 7 snapshots, 1 compared in full, 3 s
   * - ``test-top-rate-full``
     - pass
     - 359 crossings checked, 5 snapshots, 2 compared in full, 3 s
   * - ``test-top-rate-full-large``
     - pass
     - 510 crossings checked, 5 snapshots, 2 compared in full, 35 s
   * - ``test-top-first-access``, ``test-top-first-access-large``
     - pass
     - every region including ``rate``, ``spy`` and ``spy_window``, each
       read and written, 3 s and 26 s
   * - ``test-regs-header``
     - fail (known issue)
     - the register map declares the counter indices as integers, which
       the check reads as bit positions (20 differences)

Results
-------

The counts of the test targets below come from the test step of one
``make ci`` on a clean clone of release 1.0, each target on its fixed seed.
On release 1.1 every test target passed again in ``make ci``, and these
counts were not read again from that run. The results of the tests of the
features of release 1.1 are in the sections of their features (Error
protection, PRBS checker, Recalibration in operation). The rows of
``sweep``, ``sweep-cal``, ``sweep-cal-meta``, ``sweep-cal-large`` and
``sweep-cal-large-phyreset`` come from ``make sweep``, ``make sweep-cal``
and ``make sweep-cal-large`` run on release 1.1. Every target below passed,
and none is on the known-issues list.

.. list-table::
   :header-rows: 1

   * - Target
     - Result
     - Checked
   * - ``test-top-model``
     - pass
     - synthetic runs
   * - ``test-top-e2e``
     - pass
     - 500 crossings
   * - ``test-top-e2e-large``
     - pass
     - 150 crossings
   * - ``test-top-sweep``
     - pass
     - 510 crossings
   * - ``test-top-phyreset``
     - pass
     - 654 crossings
   * - ``test-top-corner``
     - pass
     - 133 crossings
   * - ``test-top-errors``
     - pass
     - 117 crossings
   * - ``test-top-resets``
     - pass
     - 134 crossings
   * - ``test-top-stopclk``
     - pass
     - 536 crossings
   * - ``test-top-admit``
     - pass
     - 150 crossings
   * - ``test-top-calerr``
     - pass
     - 20 crossings
   * - ``test-top-cfg-meet``
     - pass
     - 2,175 TX frames, 988 of them against the register history, 77
       writes placed in all 11 cycles, 77 ``ADMITTED`` reads
   * - ``test-top-cfg-meet-large``
     - pass
     - 4,479 TX frames, 991 of them against the register history, 77
       writes placed in all 11 cycles, 77 ``ADMITTED`` reads
   * - ``test-top-meet-bcload``
     - pass
     - 815 TX frames against the loads, 819 crossings by the model, 24
       writes, 48 frames in the crossing before or at a load
   * - ``test-top-meet-bcload-mid``
     - pass
     - 815 TX frames against the loads, 819 crossings by the model, 24
       writes
   * - ``test-top-meet-lockloss``
     - pass
     - 737 crossings, 29 episodes (15 with every judgement clear of the
       writes, 14 with one inside a write's reach)
   * - ``test-top-meet-release``
     - pass
     - 89 crossings by the model, 105 TX frames after the release checked
       for the held links
   * - ``test-top-meet-link``
     - pass
     - 30 crossings, 7 relocks (2 writes refused, 2 accepted with the
       request in the first access cycle, 2 with it in the completing
       cycle, 1 stored at the strobe edge of its pulse), 3 second pulses,
       requests in cycles 4 and 9
   * - ``test-top-meet-link-large``
     - pass
     - 30 crossings, 7 relocks with the same counts, requests in cycles 7
       and 9
   * - ``test-top-meet-link-cal``
     - pass
     - 20 crossings, one engine run over 5 links (at least 1,288
       crossings, bound 12,922) and one over 2 links (522, bound 5,170)
   * - ``test-top-cal-sweep``
     - pass
     - 158 crossings, 2 x 2 engine runs over 24 links
   * - ``test-top-cal-phyreset``
     - pass
     - 1,248 crossings
   * - ``test-top-cal-corner``
     - pass
     - 71 crossings
   * - ``test-top-cal-errors``
     - pass
     - 292 crossings
   * - ``test-top-cal-admit``
     - pass
     - 396 crossings, four runs over 4 links
   * - ``test-top-cal-wait``
     - pass
     - 1,607 crossings, two runs over 3 links each
   * - ``test-top-cal-wrap``
     - pass
     - 493 crossings, 2 engine runs over 24 links, 24 of 24 links across
       the wrap in each
   * - ``test-top-cal-large``
     - pass
     - 2,696 crossings, 2 engine runs over 5 of 104 links
   * - ``test-top-cal-errors-large``
     - pass
     - 1,004 crossings, five engine runs over 4 or 5 of 104
       links, two of them cut by ``rst_sys_n``
   * - ``test-top-cal-corner-large``
     - pass
     - 2,122 crossings, 8 of 104 links
   * - ``test-top-cal-admit-large``
     - pass
     - 425 crossings, four runs over 4 of 104 links
   * - ``test-top-cal-wait-large``
     - pass
     - 2,231 crossings, two runs over 4 of 104 links
   * - ``test-top-meta-sweep``
     - pass
     - 158 crossings, 2 x 2 engine runs over 24 links, pulse
       synchronizers resolved both ways during calibration and in operation
   * - ``test-top-meta-phyreset``
     - pass
     - 1,271 crossings, resolved both ways during calibration and
       in operation
   * - ``test-top-meta-corner``
     - pass
     - 296 crossings, resolved both ways during calibration and in
       operation
   * - ``test-top-meta-pulse-path``
     - pass
     - 1,263 crossings, end-of-frame writes inside the 0.30 ns
       budget after the strobe edge, latency down to 2.116 ns
   * - ``test-top-l1``
     - pass
     - 1,189 crossings, 237 events, 243 L1As refused
   * - ``test-top-l1-full``
     - pass
     - 1,167 crossings, 56 events, 782 L1As refused
   * - ``test-top-l1-reset``
     - pass
     - 472 crossings, 159 events, 39 L1As refused
   * - ``test-top-l1-ovf``
     - pass
     - 250 crossings compared, 65,619 L1As refused
   * - ``test-top-l1-regs``
     - pass
     - 331 crossings
   * - ``test-top-l1-large``
     - pass
     - 513 crossings
   * - ``test-top-l1-rate``
     - pass
     - 2,061 crossings, 541 events, 287 L1As refused, 10,051 beats
   * - ``sweep``
     - pass
     - 2,558 crossings, 480 calibration points
   * - ``sweep-cal``
     - pass
     - 1,598 crossings, 480 calibration points per mode, and
       ``sweep-cal-meta`` below
   * - ``sweep-cal-meta``
     - pass
     - 20 batches on the resolution model, 480 calibration points
       per mode, and the PHY reset and corner runs on other seeds
   * - ``sweep-cal-large``
     - pass
     - 79 crossings, 104 calibration points per mode, engine runs of
       26,632 and 26,623 crossings over 104 links
   * - ``sweep-cal-large-phyreset``
     - pass
     - 1,335 crossings, 20 PHY resets per link in each mode (4,160 in
       all), engine runs of 26,624 and 26,628 crossings over 104 links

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
     - ``sweep``, ``sweep-cal``
   * - the same, reduced sweeps
     - at most 33.210 ns (software procedure), 32.741 ns (engine)
     - at most 35 ns
     - ``test-top-sweep``, ``test-top-cal-sweep``
   * - BCID and CRC errors after engine calibration, running phase within one word
     - none at 480 calibration points per mode
     - none
     - ``sweep-cal``
   * - the same, large build
     - none at 104 calibration points per mode, synchronization latency
       2.273 to 33.210 ns in minimum-latency mode
     - none, at most 35 ns
     - ``sweep-cal-large``
   * - running offsets free of errors at every calibration phase
     - -60 to 32 UI in minimum-latency mode
     - one word either way
     - ``sweep``
   * - trigger-path latency on every crossing
     - 17 cycles (small, release 1.0 schedule; 18 since the exchange), 22 cycles (large, 50.00 ns)
     - at most 22 cycles
     - ``test-top-e2e``, ``test-top-e2e-large``
   * - output BCID and frame age over 20 PHY resets per link
     - unchanged over 654 crossings (software alignment), 1,248 crossings
       (engine, both modes) and 1,271 crossings (engine on the resolution model)
     - identical
     - ``test-top-phyreset``, ``test-top-cal-phyreset``,
       ``test-top-meta-phyreset``
   * - the same, large build, all 104 links after engine calibration, both
       modes
     - unchanged over 4,160 PHY resets (latency moved one word both ways on
       every link), every link in the used-link map after every round, no
       CRC or BCID flag, 1,331 crossings and 54,913 TX frames against the
       model, trigger-path latency 22 cycles on every frame
     - identical
     - ``sweep-cal-large-phyreset``
   * - calibration run time
     - 6,140 to 6,154 crossings in 84 runs of 24 links at ``ORBIT_LEN`` 16,
       bound 62,426 (the runs checked 62,018, the bound without the
       restore wait)
     - within the bound
     - ``sweep-cal``
   * - calibration run time, large build
     - 1,292 and 1,318 crossings for 5 links at ``ORBIT_LEN`` 16, bound
       12,922 (release 1.0). 26,623 to 26,632 crossings in four runs of 104
       links, bound 270,506 (the runs checked 268,738)
     - within the bound
     - ``test-top-cal-large``, ``sweep-cal-large``
   * - readout with ``ro_tready`` held high
     - a beat in each of the 10,051 cycles in which one was due, 1,646 record
       beats held by copy cycles; 0.875, 0.856 and 0.851 beats per cycle for
       windows 1, 2 and 3, lowest event 0.463 (window 3 with an L1A in every
       crossing, where copies take 6 of 11 cycles)
     - one beat per cycle except in copy cycles
     - ``test-top-l1-rate``
   * - BCID and CRC errors after engine calibration on the resolution model
     - none over the reduced sweep, 20 PHY resets per link and the corner
       cases (20 ps window), and the pulse-path run (0.30 ns window)
     - none
     - ``test-top-meta-sweep``, ``test-top-meta-phyreset``,
       ``test-top-meta-corner``, ``test-top-meta-pulse-path``

Sorter and buffer proofs
~~~~~~~~~~~~~~~~~~~~~~~~

Both proofs are unbounded and are described with their helper invariants
in ``doc/design.rst`` (Sorter proof, Buffer proof). Each helper invariant
that speaks about the design also runs as a concurrent assertion in the
bound checkers, so every simulation that binds ``smp_sort_chk`` or
``smp_sync_buf_chk`` checks it as well.

.. list-table::
   :header-rows: 1

   * - Target
     - Method
     - Tasks
     - Run time
     - Simulation copies run in
   * - ``formal-sort``
     - k-induction, ``smtbmc`` with bitwuzla, depth 14
     - proof, and a cover of a full output list in crossing 1
     - 214 s in the ``make ci`` of this tree, beside ``make mutants``
     - ``test-sort-large``, ``test-sort-small``, top-level tests
   * - ``formal-sync-buf``
     - k-induction, ``smtbmc`` with yices, depth 1
     - proofs of a barrel and an endcap link, and covers of the window
       edges to depth 320
     - 469 s in the ``make ci`` of this tree, beside ``make mutants``. The
       proofs take a few seconds and the covers, which run from reset to
       the first write, the rest
     - ``test-sync-buf``, ``test-link``, top-level tests

In the same run ``formal-l1`` (Readout proof in ``doc/design.rst``) took
358 s, ``formal-calib`` 139 s, ``formal-link-rx-eqv`` 41 s,
``formal-out-timing`` 34 s and ``formal-calib-m038`` 33 s, and the whole
``make formal`` step ended 479 s after the early steps. The run shared the
machine with the synthesis of the large build.

We checked that the buffer proof is not vacuous by widening its
assumptions one step at a time: one crossing more at either end of the
offset window, the arming position at 1 or 5, and a read lasting into
cycle 5 each make the proof fail at ``a_no_meet``. The sorter proof fails
on mutant M013 with a base-case trace at step 7 (``a_slice``), and it
fails on copies of the design without the distance-one compare-exchanges
of the slice network, with the pair hold register loaded one cycle late,
and with the final merge fed from the slice register instead of the pair
hold register.

We checked that the readout progress stage is not vacuous on two copies of
the design. In one, the head event never becomes ready when its window is 3
and its event number is odd. In the other, the readout issues nothing in one
crossing of every eight. Both copies pass the order stage, the first also
passes the tracking stage, and both fail the progress stage at ``i_rank`` in
the induction step (a trace from reset to the violation would be longer than
the bound). On the first copy ``test-l1`` also fails at ``a_progress`` in
both builds. The second copy was not run in simulation. ``a_progress`` in
``smp_l1_chk`` checks the same bound in every cycle for each event whose
L1A came with ``ro_tready`` high in every cycle since, in the segments of
``test-l1`` and ``test-top-l1-rate`` that hold ``ro_tready`` high.

Counter clears in the unit tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``test-regs`` and ``test-l1`` place the events of a counter in the setup,
first access and completing cycle of the write that clears it, and of the
W1C of its flag, on the small and the large build. The expected count and
flag are computed in the testbench from the rows of Requests that meet:
the clear acts at the edge that ends the first access cycle, an event of
the setup cycle is cleared with the count, one of the first access or the
completing cycle is counted after the clear, and every event sets its flag
whatever W1C meets it.

- ``test-regs`` puts bad crossings of either end in all 64 placements over
  the three cycles of an ``XCH_CNT`` write, on counts of 4 and 2, and in the
  same 64 placements around a W1C of ``XL_ERR`` and ``XU_ERR``. The count must
  read 0 to 2 per end and ``STICKY`` every crossing placed. The register
  model of the monitor follows the same rule in every cycle, and the random
  phase places bad crossings in every cycle of its transfers.
- ``test-l1`` fills the derandomizer against a stopped stream and places
  refused L1As around an ``L1_OVF`` write and a W1C of ``OVERFLOW``, in the
  seven placements that one refusal per crossing allows (14 cases). A
  corrected and an uncorrectable error each meet an ``L1_ECC_CNT`` write and
  a W1C of their flag, and a parity error meets an ``L1_PAR_CNT`` write and a
  W1C of ``PARITY`` in both words. Two corrected errors in consecutive cycles,
  from upsets of both words of one record, meet an ``L1_ECC_CNT`` write at
  four offsets (counts 2, 2, 1 and 0). Reads of ``L1_OVF`` and of
  ``OVERFLOW`` in traffic are compared with the model in the cycle of the
  read.
- ``smp_l1_chk`` asserts in every cycle that a clear of ``L1_OVF``,
  ``L1_ECC_CNT`` or ``L1_PAR_CNT`` leaves the count of the events of its own
  cycle (``a_ovf_clear``, ``a_ecc_cnt_clear``, ``a_par_cnt_clear``), that
  ``L1_OVF`` and the uncorrectable count step by the events of the cycle
  otherwise (``a_ovf_step``, ``a_unc_step``), and that an event sets its
  ``L1_STICKY`` flag whatever W1C meets it (``a_ovf_sticky_set``,
  ``a_err_sticky_set``). It is bound in ``test-l1`` and in
  ``dv/top/tb_smp_top.sv``, and of the top-level targets
  ``test-top-l1-regs`` and ``test-top-l1-ecc-upset`` were run with these
  assertions and passed. No checker is bound into ``smp_regs``, so the
  ``XCH_CNT`` rule is checked by the testbench alone.

Both targets pass on this tree, each on its fixed seed. Over its directed
and random phases ``test-regs`` met an ``XCH_CNT`` clear with a bad crossing
in the setup cycle 51 and 53 times, in the first access cycle 56 and 53
times and in the completing cycle 56 and 51 times (small and large build),
and ``test-l1`` ran 46 placed cases on each build. On the RTL with the
earlier rule, which drops an event of the completing cycle, and with its own
checker, both testbenches fail: ``test-regs`` at the first ``XCH_CNT`` case
with a bad crossing in the completing cycle, and ``test-l1`` with 216 and
225 mismatches on the two builds.

Mutant rows of the counter clears
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rows of ``rtl/smp_regs.v`` and ``rtl/smp_l1.v`` were moved to their
lines on this tree. Row M042 was on the reset of ``l1_ecc_wr_q``, a register
that the new rule removed, so the row left the table together with its
equivalence proof and the proof's make target and harness.
``scripts/mutants.py draw --since`` over the lines that the rule changed in
the two files gave one row each, M074 and M075. Every such line is a control
line, and the script takes half of each draw from datapath lines, so a draw
of two or more rows per file finds too few lines. Lines 267 and 269 of
``rtl/smp_l1.v`` (the clear of ``L1_OVF`` and the set of ``OVERFLOW``)
therefore have no row. Each row below was run against its test with
``scripts/mutants.py run --ids``.

.. list-table::
   :header-rows: 1

   * - Row
     - Line
     - Test
     - Result
   * - M041 (moved)
     - ``rtl/smp_l1.v`` 399
     - ``test-l1``
     - killed, ``L1_STATUS`` read after reset
   * - M045 (moved)
     - ``rtl/smp_l1.v`` 364
     - ``test-l1``
     - killed, ``l1_irq`` against ``L1_STICKY``
   * - M052 (moved)
     - ``rtl/smp_regs.v`` 696
     - ``test-regs``
     - killed, ``PRBS_TIME_LO`` read
   * - M053 (moved)
     - ``rtl/smp_regs.v`` 697
     - ``test-regs``
     - killed, ``PRBS_TIME_LO`` read
   * - M058 (moved)
     - ``rtl/smp_regs.v`` 635
     - ``test-regs``
     - killed, ``cfg_admit`` against the monitor
   * - M074 (new, ``count != 16'hFFFF`` made ``==``)
     - ``rtl/smp_regs.v`` 568
     - ``test-regs``
     - killed, ``XCH_CNT`` read
   * - M075 (new, ``l1_refuse &&`` made ``||``)
     - ``rtl/smp_l1.v`` 268
     - ``test-l1``
     - killed, ``a_ovf_step`` in ``smp_l1_chk``

The other rows of the two tests were run as well, because both testbenches
changed: M017 to M020, M032 to M034, M039, M043, M044, M064, M065 and M073
were killed, and M066 survived and was accepted by its proof. The harness
of ``formal-regs-m066`` lists every register of ``smp_regs``, and
``xch_clr_r`` left that list with the new rule. The proof still applies to
line 231 and passes (k-induction at depth 2, 10 s in
``make formal-regs-m066``).

Mutant proofs
~~~~~~~~~~~~~

- M023 (reset value of ``lrx_misplaced_r`` set to 1) is proved equivalent to
  the design by ``formal-link-rx-eqv``. The eqy runs compare the barrel and
  the endcap receiver with the mutated copy from a reset of both domains in
  the first cycle, for any later input and reset sequence, in one partition
  with ``abc pdr``.
- M030 (reset value of ``fmn_latch_bcid_r`` set to 1) is proved equivalent
  to the design by ``formal-frame-mon-m030``, with an eqy set-up like that of
  M023 for both monitor types (``formal/frame_mon_eqv``): a reset in the
  first cycle, any later input sequence, one partition with ``abc pdr``. The
  latch is loaded in the cycle that sets ``fmn_latch_valid_r``, and
  ``LNK_BCID`` reads 0 until then. A copy that also sets the valid flag at
  reset fails the proof.
- M038 (reset value of ``cal_broken_r`` set to 1) is proved equivalent to the
  design by ``formal-calib-m038``. Its harness
  (``formal/calib_m038/smp_calib_m038_fv.sv``) holds a two-link engine and
  the mutated copy on the same inputs, with a reset in the first cycle and
  any later input sequence, and asserts that the outputs are equal, that
  every other register is equal in both copies, and that the two flags differ
  only in ``ST_IDLE``, ``ST_SEEK`` and ``ST_END``. The flag is cleared when a
  selected link is taken up and is read only in that link's write-side steps,
  so these assertions are inductive, and SymbiYosys proves them by
  k-induction at depth 2 in a few seconds. A copy with an output inverted
  fails the base case, and a copy that sets the flag when a link is taken up
  is not proved.
- M051 (reset value of ``lrx_prbs_r`` set to 1) is proved equivalent to the
  design by ``formal-link-rx-m051``, with the eqy set-up of M023 for both
  receiver types. The flag takes the synchronizer output, which resets to 0,
  at the first edge after a link reset, and the mode change that the mutant
  sees in that cycle clears lock state and counters that still hold their
  reset values.
- M056 and M057 (reset values of ``cal_saved_bcid_ofs_r`` and
  ``cal_saved_offset_r``) are proved equivalent to the design by
  ``formal-calib-m056`` and ``formal-calib-m057`` on the two-link miter of
  M038, with the saved fields allowed to differ only in ``ST_IDLE``,
  ``ST_SEEK`` and ``ST_END``. Take-up loads them in both copies, and only
  ``ST_RESTORE`` reads them. A copy that loads a wrong value at take-up is
  not proved.
- M066 (reset value of ``sel_iso_r`` set to 1) is proved equivalent to the
  design by ``formal-regs-m066``, on a miter of two copies of ``smp_regs`` at
  the small build (8 barrel and 16 endcap links, 2 overlap pairs, 2 isolation
  pairs and 2 self entries) with a reset in the first cycle and every input
  free. Every other register is equal in both copies, and the two selects
  differ only while ``apb_taken_r`` is low, which reloads them from the
  address at the next edge. Table writes and the sampling of the read
  multiplexer both need a taken transfer. SymbiYosys proves this by
  k-induction at depth 2 in 8 s. Without the assertion on the selects the
  induction step fails, and a copy with another reset value of
  ``apb_ready_r`` fails at step 1.
- ``make formal-calib-eqv`` proves the same equivalence as for M038 with eqy
  from the ports alone. It is not in ``make formal`` because ``abc pdr`` on that miter
  ended in 224 to 627 s in eight runs and two runs were stopped unfinished
  after 942 s and 1,715 s.

``make mutants`` accepts such a survivor only when its proof target passes,
in the ``make formal`` of the same tree or in the mutant run itself
(``dv/mutants/proofs.tsv``). In ``make ci`` the two steps run side by side,
and the mutant step waits for the exit code of the proof target in the
formal step instead of running the proof again.

Every mutant copy builds its testbench with the flags of the test step and
through ``ccache``, whose cache lies in the build folder and starts empty on
a clean clone. A copy then compiles only the C++ files that its changed line
reaches and takes the others from the objects of the test step. The rows of
one test wait until the first of them has built, and the rows with the
longest run of an earlier run (or of their test) start first.

Rate counter proof
~~~~~~~~~~~~~~~~~~

``make formal-rate`` runs ``smp_rate`` with four barrel and four endcap
links (67 counters in 34 bank words) and 4-bit counters, so that a count
saturates within one interval. The harness is
``formal/rate/smp_rate_fv.sv``.

- The timing unit is stopped until a free first strobe and phase, and
  then runs phases 0 to 10. The bunch counter and ``BC_LOAD`` are free in
  every cycle, so a boundary can fall on any crossing, and on consecutive
  crossings.
- Records, removed bits, multiplicities and the exchange bits are free in
  every cycle. Bus transfers are free, and a transfer holds its request and
  fields until the unit acks it. The system reset is asserted in the first
  cycle only.
- The register file macros are replaced by ``formal/rate/fakeregfile_64x64_fv.v``,
  which holds the words and bits that this size uses. Its content at reset is
  free, and so is the data of an idle read and of a read of the word written
  at the same edge.
- The harness models the intervals as the specification gives them, with
  the ``RATE_CFG`` fields taken from the unit's own registers. Its
  increments come from a second copy of ``smp_rate_acc`` that counts every
  crossing and is never flushed, so they do not depend on the interval
  control of the unit.
- One counter, any of the 67, is chosen freely in the first cycle, and the
  harness keeps its count per accumulator set.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - ``a_start``, ``a_end``, ``a_skip``, ``a_publish``
     - the unit starts, ends, skips and publishes an interval in exactly
       the cycles that the model does
   * - ``a_ack``
     - a register access acks in its first cycle and a counter read in its
       second
   * - ``a_counter``
     - a read of the chosen counter returns its count over the interval of
       the snapshot published before the read's first cycle, saturated, and
       0 before the first publish. A read above the last counter returns 0
   * - ``a_xings``
     - ``RATE_XINGS`` holds the number of crossings of that interval
   * - ``a_status``
     - ``SEQ``, ``ACTIVE``, ``DRAIN`` and ``SNAP_PEND`` of ``RATE_STATUS``
       follow the model
   * - ``a_irq``
     - ``rate_irq`` follows the ``READY`` and ``SKIPPED`` flags of the model

The proof is bounded at 62 cycles from reset. The prove task runs
``abc bmc3``, and the x bits that out-of-range part-selects of the unit leave
are made free values for it, which only adds behaviours. The bound holds the
shortest case with every event of the claim: an interval started at the
first boundary after ``EN`` is written, a boundary held by ``HOLD``, the
ending boundary, a skipped boundary in the next crossing, the publish 35
cycles after the end and a read of the snapshot. The second publish, which
shows the first pass of the next interval into the other bank, comes after
about 105 cycles and lies beyond the bound. The cover task (``smtbmc`` with
yices) reaches a counter read after the first publish at step 50, and that
read with a held and a skipped boundary on the way and a saturated count at
step 59.

We checked that the proof is not vacuous on a copy of the unit whose first
pass adds to the stale bank word instead of writing it. ``smtbmc`` with yices
and ``abc bmc3`` both fail it at step 50 on ``a_xings``. ``make formal-rate``
took 545 s on a machine shared with other runs, nearly all of it in the
prove task.

The interval model is ``dv/checkers/smp_rate_model.svh``, which the harness
and ``smp_rate_chk`` both include. The checker states the same properties as
concurrent assertions over every counter (``a_model_start``, ``a_model_end``,
``a_model_skip``, ``a_model_publish``, ``a_model_ack``, ``a_counter_read``,
``a_xings_read``, ``a_status_read`` and ``a_irq``), with the shadow counts
kept for all counters. It is bound in ``test-rate``, ``test-rate-large``
and the top-level tests. On the same faulty copy ``test-rate`` stops at the
existing ``a_xings_conserved``, and with that assertion removed at
``a_counter_read``. Of the top-level targets, ``test-top-rate``,
``test-top-rate-idle``, ``test-top-rate-bcr``, ``test-top-rate-snap`` and
``test-top-rate-reset`` were run with the checker bound, and none of its
assertions failed. ``test-top-rate-idle`` passes. The other four fail on
testbench or model checks, with the same messages on the tree before the
checker was bound.

Mutant rows of the rate counters
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``scripts/mutants.py draw --unit rate --count 4 --seed rate --test
test-rate`` over ``rtl/smp_rate.v``, ``rtl/smp_rate_acc.v`` and
``rtl/smp_ram_2p.v`` gave four rows, two on control lines and two on
datapath lines. Each was run against ``test-rate`` with
``scripts/mutants.py run --ids``.

.. list-table::
   :header-rows: 1

   * - Row
     - Line
     - Result
   * - M076 (``rate_publish`` inverted in the ``RATE_XINGS`` load)
     - ``rtl/smp_rate.v`` 385
     - killed, ``RATE_XINGS`` read against the model
   * - M077 (barrel test inverted in the first key position of a link)
     - ``rtl/smp_rate_acc.v`` 97
     - killed, per-link counter reads against the model
   * - M078 (reset value of ``rate_xings_q`` set to 1)
     - ``rtl/smp_rate.v`` 384
     - killed, ``RATE_XINGS`` read after reset
   * - M079 (every bit of the taken accumulator lanes set)
     - ``rtl/smp_rate_acc.v`` 352
     - killed, ``a_xings_conserved`` in ``smp_rate_chk``

Mutant rows of the snapshot and playback unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``scripts/mutants.py draw --unit spy --count 4 --seed spy --test
test-spy`` over ``rtl/smp_spy.v`` gave four rows, two on control lines and
two on datapath lines, which were committed before any run. Each was run
against ``test-spy`` with ``scripts/mutants.py run --ids``, two copies at a
time. The time is that of one copy, build and test, in the first run, as
the script reports it.

.. list-table::
   :header-rows: 1

   * - Row
     - Line
     - Result
     - Time
   * - M080 (``spy_wrd_pend_q`` dropped from ``spy_ack``)
     - ``rtl/smp_spy.v`` 193
     - killed, ``a_win_read_two_waits`` in ``smp_spy_chk``
     - 26 s
   * - M081 (``spy_arm`` inverted in the trigger registers)
     - ``rtl/smp_spy.v`` 502
     - killed, ``SPY_STATUS`` read against the testbench
     - 12 s
   * - M082 (reset value of ``spy_cmd_hit_q`` set to 1)
     - ``rtl/smp_spy.v`` 499
     - survived
     - 12 s
   * - M083 (reset value of ``spy_wrd_refuse_q`` set to 1)
     - ``rtl/smp_spy.v`` 213
     - survived
     - 11 s

M082 and M083 have neither a killing test nor an equivalence proof, so they
are listed in ``dv/known_issues.txt`` and ``make mutants`` reports them as
known survivors. We expect both to be equivalent for the reasons below, but
neither has been proved.

- M082. ``spy_cmd_hit_q`` is read only when a trigger is taken, which needs
  ``spy_cap_on_q``, and that is set only in ``RECORDING``. Only an ``ARM``
  write enters ``RECORDING``, and the same write clears the flag, so its
  reset value should never reach an output.
- M083. ``spy_wrd_refuse_q`` reaches ``rbus_spy_refuse`` in the first cycle
  of a window read, where ``spy_ack`` is low, and that cycle loads it for the
  acknowledged second cycle. ``smp_regs`` takes the refusal of a read only
  with ``spy_ack``, so the difference is seen only at the port of
  ``smp_spy``. A proof must therefore cover ``smp_regs`` with ``smp_spy``,
  or compare the refusal only where ``spy_ack`` is high.

Note that a proof of either row on a miter of two ``smp_spy`` copies must
start ``spy_shift_q`` and ``spy_pat_r`` equal in both copies, because these
registers have no reset.

Rows moved with the third round
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rate counters and the snapshot memory moved lines under 29 earlier rows
in ``smp_cand_dec``, ``smp_out_fmt``, ``smp_regs``, ``smp_l1``,
``smp_l1_rec``, ``smp_l1_copy``, ``smp_l1_ro``, ``smp_xchg`` and
``smp_rate_acc``. Their line numbers were moved with their text, which is
unchanged. M072 follows ``edge_cand`` into ``rtl/include/smp_slice_map.vh``,
where the function now lives. M065 left the table, because the line it
mutated (the word 0 concatenation of ``smp_l1_rec`` without the playback
bit) no longer exists. The proof of M066 gained the rate and spy ports and
selects of ``smp_regs`` in its miter and still passes (k-induction at depth
2, 11 s in ``make formal-regs-m066``). Every row runs again in ``make
mutants`` against its own test.

Open failures
~~~~~~~~~~~~~

None of the targets above failed in the runs recorded above. The points the
earlier runs raised are settled in the specification: ``FRAME_ERR`` counts
every frame period with its error bit set, a link is up only once its read
pointer has reached a slot written since the pulse, a stopped clock takes a
link out within four crossings of its last pointer toggle, admission is
sampled once per crossing, and the frame BCID of an output frame uses
``TRIG_AGE`` as it is when the frame is sent. The tests still avoid
configuration writes while a checked frame is in flight.

Not covered
~~~~~~~~~~~

- The readout is checked only by the targets of the level-1 section. The other
  targets run the same L1A, ECR and ``ro_tready`` traffic unchecked.
- The calibration engine is tested by the targets of its own section above.
  The large build runs its error, reset, software and corner cases on links of
  all four ``CAL_SEL`` words. The 20 PHY resets per link after engine
  calibration run on the small build in ``test-top-cal-phyreset`` and on all
  104 links of the large build in ``sweep-cal-large-phyreset``, which with
  ``sweep-cal-large`` is outside CI. The scan across the age wrap
  (``test-top-cal-wrap``) runs on the small build only.
- Metastability is modelled only for the first register of ``smp_sync``, by
  ``dv/models/meta/smp_sync.v`` in the ``test-top-meta-*`` targets, as a random
  choice of old or new value inside a stated window. Resolution time and a
  late second register are not modelled.
- ``SNAP_PEND`` with a stopped clock, a snapshot meeting a counter clear, and
  ``irq`` for the BCR flags are not tested at the top level.

Layout
------

``make pnr`` lays out the small build unit by unit, because its 188,356 cells
(``make synth-small``) are far past the 40,000 cells up to
which a block is laid out whole. Every module that ``smp_top`` instantiates is
one run of the stock ORFS flow on ASAP7, from ``syn/unit/config.mk`` and
``syn/unit/unit.sdc``: the timing unit, the register file, one barrel and one
endcap link (every link of a type is the same netlist), the calibration
engine, the candidate decoder, the overlap removal, the sorter, the
multiplicity unit, the output formatter and the level-1 unit with its two
macros. For every unit it checks that every net is routed, that the detailed
router reports no DRC violation, that no setup or hold slack is negative at
the slow (WC) and fast (BC) corners on the final database with the parasitics
extracted by OpenRCX, with reset recovery and removal timed, and that no
endpoint is unconstrained. ``scripts/pnr_table.py`` collects the results of
all units into one table and fails on a missing report or a line it cannot
parse.

For the two link units, and for the whole build in ``make synth``, the
timing check also reads the worst path of each limited crossing of the
specification (slot, alignment pulse, the quasi-static ``WR_DELAY``,
``LOCK_LOSS`` and ``PRBS15`` buses, and the ``LNK_COUNT`` hold bus) at both
corners. A crossing fails when it has no timed path, when a path on it is
timed by another check than its max delay, or when its slack is negative. A
false path over one of these buses therefore fails the run. The constraints
of release 1.2, synthesized on the link unit, fail it on the configuration
and hold crossings at both corners ("no timed path").

Every unit passes its latest layout. The tables of the README give the
figures of every unit and the commit each layout ran on.

It does not cover:

- paths between units. They are timed as whole paths only by ``make synth``,
  on the synthesized large build before placement. After layout they are
  covered only by the port budgets of ``doc/design.rst``, which assume that
  the clock tree of ``smp_top`` brings the edge to every unit at the same
  time.
- the clock tree of ``smp_top``, the reset synchronizer ``u_sys_rst_sync``
  and the gates between units, which belong to no unit and are not laid out.
- the large build, which is synthesized and timed by ``make synth`` only.
- LVS, IR drop and a floorplan of the whole block, which are not run, and
  antenna results, which the flow repairs but ``make pnr`` does not check.

Gate-level checks
-----------------

``make gls`` (``mk/gls.mk``, not in CI) runs the ORFS synthesis netlist of the
small build, the one ``make synth-small`` writes to ``1_2_yosys.v``, with the
ASAP7 standard-cell models of the platform and the macro models of
``dv/models``. Nothing of the netlist is committed. The target runs the
whole-build synthesis step in the work folder of ``synth-small``, which ORFS
redoes when an RTL file has changed, and copies the netlist with its module
renamed to ``smp_top_netlist``. ``dv/gls/smp_top.v`` wraps it under the name
and parameters of the RTL top, so both testbenches instantiate ``smp_top``
unchanged.

.. list-table::
   :header-rows: 1

   * - Target
     - Simulator
     - What it runs
   * - ``gls-x-rtl``
     - Icarus 13
     - ``dv/gls/tb_smp_gls.v`` on the RTL of ``rtl/smp_small.f``
   * - ``gls-x-netlist``
     - Icarus 13
     - the same testbench on the netlist, with every ``*RVT*`` cell file of
       the platform (flops from their UDP tables) and ``empty.v``
   * - ``gls-top``
     - Verilator 5.052
     - the top-level testbench with test ``l1`` on seed 31, as
       ``test-top-l1``, checked by ``dv/model/smp_check.py`` with
       ``--readout``

Reset from X
~~~~~~~~~~~~

In Icarus every flop, latch and memory bit starts at X, and nothing has an
initial value. The testbench drives the ports directly:

- ``clk_sys`` at 11 cycles per 25 ns and one 320 MHz clock per link, with the
  link phases spread over one word,
- both resets asserted together by an edge while the clocks run, the link
  resets released first, one after another, then ``rst_sys_n``. The
  specification leaves the order free, and we chose this one,
- links sending padding only, then from crossing 20 after the first BCR the
  frames of the specification with a valid CRC and a BCID that counts the
  crossings. The links lock and realign by themselves (``AUTO`` is set after
  reset), and the testbench then sets ``TRIG_AGE`` and every ``BCID_OFS``
  from the ``LNK_BCID`` latches, so candidates reach the TX frames,
- an APB read of every register right after the release, before the first
  BCR, and again with the links up: the global words ``0x0000`` to
  ``0x0070``, the six words of every link, the calibration words and
  ``CAL_RESULT`` of every link, the level-1 words, every overlap entry and
  the 16 entries of each cross-chip table (324 reads each),
- the exchange ports looped through the board, ``xu_tx_data`` into
  ``xl_rx_data`` and ``xl_tx_data`` into ``xu_rx_data`` through one register
  each (a ring of one chip, inside the two-period board budget). The
  registers start at X. With the links up, every cross-chip entry is
  enabled, ``ISO_PT_MIN`` is set to 4 and ``XCH_CFG`` enables both ends,
- ``ORBIT_LEN`` 40 and BCRs on its grid, then random L1As, ECRs and
  ``ro_tready`` from crossing 150 (after ``FILLED``) to crossing 220.

From the falling edge of the first cycle after ``rst_sys_n`` rises, every
control output (``tx0_sof``, ``tx1_sof``, ``ro_tvalid``, ``ro_tlast``,
``busy``, ``irq``, ``apb_pready``, ``apb_pslverr``) is sampled at each
falling edge of ``clk_sys`` and must be 0 or 1. ``tx0_data`` and
``tx1_data`` must be known in the 11 words from each ``tx0_sof``,
``ro_tdata`` in every cycle with ``ro_tvalid`` high, and ``apb_prdata`` at
the end of every read. Every unknown sample is printed with the output and
the cycle and fails the run, as do an ``ID`` other than ``0x534D0102``, a
link not locked at the end, no link up and admitted, fewer than 325 TX
frames, no frame with candidates, no TX1 frame with the exchange-used bits
of both ends set, no readout event, a hung transfer and the watchdog. The
exchange outputs ``xl_tx_data`` and ``xu_tx_data`` must be known in every
cycle. The run ends 330 crossings after the first BCR.

A run of the same testbench on a copy of the RTL without the reset of the
``sof`` register of ``smp_out_fmt`` reports ``tx0_sof`` and ``tx1_sof``
unknown in cycles 0 to 2 and fails.

Top-level test on the netlist
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``gls-top`` builds ``dv/top/tb_smp_top.sv`` with ``SMP_GLS`` defined, which
leaves out the checkers bound to units that the flat netlist does not have.
The APB and AXI4-Stream checkers on the ports of the top stay. The
combinational cells are the platform models. Verilator cannot read the UDP
tables of the sequential cell file, so ``dv/gls/smp_gls_cells.v`` stands in
for the two flop cells that the netlist uses (``DFFHQx4`` and
``DFFASRHQNx1``, set winning over reset as in the platform model). The run
starts from random values (``+verilator+rand+reset+2``), not from X.

Test ``l1`` aligns every link with the software procedure of the testbench
and then runs nine traffic settings of 100 crossings with windows 1 to 3.
The model checks every TX frame of the checked crossings and every readout
event, exactly as in ``test-top-l1``.

Results
~~~~~~~

Runs of ``make gls`` on commit 505092f, the commit that sets release 1.2,
whose X check compares ``ID`` with ``0x534D0102``. ``gls-x-rtl`` ran again,
with the same figures, on the release's level-1 unit, whose refusal output
no longer uses the bus write strobe.

.. list-table::
   :header-rows: 1

   * - Target
     - Result
     - Checked
     - Run time
   * - ``gls-x-rtl``
     - pass, no unknown sample
     - 5,117 cycles after the release, 346 crossings after the first BCR,
       698 register reads, 345 TX frames (203 with candidates, 174 with the
       words of both exchange ends used), 11 readout events, 24 links
       locked, 8 of them up and admitted at the ``TRIG_AGE`` taken from link 0
     - about 1 min
   * - ``gls-x-netlist``
     - pass, no unknown sample
     - the same figures as ``gls-x-rtl``
     - 42 min beside the layouts
   * - ``gls-top``
     - pass
     - 1,189 crossings and 1,785 TX frames, 237 readout events (243 L1As
       refused), the same figures as ``test-top-l1`` on the RTL
     - build and run about 40 min beside the layouts

The netlist had 216,608 cells (34,220 um2) with the two macros, among them
23,569 ``DFFHQx4`` and 8,150 ``DFFASRHQNx1`` flops (release 1.1: 188,356
cells, 22,697 and 6,213 flops). The runs were made beside the layouts and
the synthesis of the large build.

No control register of the RTL was found to rely on an initial value.

Not covered by the gate-level checks:

- Timing. Both simulators run the netlist with zero delay and without SDF,
  and the netlist is the one before placement, clock tree, reset buffering and
  hold repair. The layout netlist is not simulated.
- X in ``gls-top``, because Verilator has no X.
- A reset of one domain alone, link errors and link resets in the X check.
  ``test-top-resets`` covers them on the RTL with random initial state.
- The X check samples once per cycle, so a glitch between edges is not
  seen.

Coverage
--------

In ``make ci`` the test step itself builds and runs with ``COVER=1``, and
the coverage step (``make coverage-report``) only reads the data files and
logs of that run, so the suite runs once. ``make coverage`` alone runs every
target of ``make test`` with ``COVER=1`` in ``$(BUILD)/coverage``, so that its
binaries never replace those of a plain ``make test``, and then reports in
the same way. With that switch every Verilator build adds ``--coverage-line``, which
gives both line points (statement blocks and case items) and branch points
(both arms of every ``if`` and ``?:``), and ``dv/coverage/verilator.vlt``,
which turns coverage off under ``dv/``. Every run writes its own data file,
named after its target. The top-level tests share one coverage binary per
build, as they do in ``make test``, and the model check runs on each log as
usual. ``scripts/coverage.py`` then:

- fails the run when a target failed and is not a listed known issue, or wrote
  fewer data files than its recipe names (read from ``make -pq``)
- merges the points of ``rtl/`` from every data file by file, line, column
  and kind, so the two builds and the unit testbenches add up
- removes the points named in ``dv/coverage/exclusions.txt``, and fails when
  a row no longer finds its construct (see Exclusions below)
- writes ``merged.dat``, annotates the sources with ``verilator_coverage``
  into ``annotate/`` and fails unless its line and branch totals equal the
  table
- sums the ``cover:`` lines of the target logs for every name in the Cover
  points tables of this document
- writes the table and the cover counts to ``summary.txt``

The target passes when lines and branches are each at least 90 % and every
cover point with a requiring target was counted at least once. A missing
tool, a failed test, an unparsed line, a missing data file or an empty table
fails. A ``coverage`` line in ``dv/known_issues.txt`` turns a shortfall of
the figures into ``KNOWN-FAIL`` after the ``FAIL:`` line, but never a run
that could not be measured.

Note that Verilator gives continuous assignments no line point, so most of
the datapath shows only through its ``?:`` branches. Toggle, expression and
FSM coverage are not collected. ``smp_top.v`` and ``smp_link.v`` hold only
instances and assignments and have no points.

Exclusions
~~~~~~~~~~

An exclusion names the construct that it leaves out, and the script finds
that construct in the RTL as it stands, so a row cannot drift onto other
lines when the code around it moves. A row has one of two forms:

- ``<file> function <name>[,<name>...] <reason>`` names functions. Each one
  is found by its ``function`` line and the next ``endfunction``, and the
  points between the two are removed.
- ``<file> <line>[-<last>] [<kind>] "<text>" <reason>`` names lines, with the
  text of the first line as it reads in the file (indentation aside) and,
  where only one arm is meant, the kind of point (``else``, ``cond_then``,
  ``cond_else``).

A point belongs to a row when its line lies inside the construct, or when
every line that it counts does, because Verilator counts an ``else`` arm on
the line of its ``if``. The report fails when a function is not found or is
declared more than once in the file, when the first line reads differently,
when a row removes no point, and when a point that a row would remove counts
a line outside the construct.

Every function below is called only for localparams, generate conditions or
from another listed function, so it runs during elaboration and simulation
cannot reach its points.

.. list-table::
   :header-rows: 1

   * - File
     - Construct
     - Reason
   * - ``rtl/smp_sort_net.v``
     - functions ``snet_stage``, ``snet_pair``, ``mnet_stage``,
       ``mnet_pair``, ``snet_partner``, ``mnet_partner``,
       ``slice_partner``, ``mx_partner``, ``partner``, ``empty_table``,
       ``live_table``
     - build the comparator tables (``test-sort-tables`` checks the tables)
   * - ``rtl/smp_out_fmt.v``
     - functions ``crc8_word``, ``crc8_matrix``
     - build ``CRC_MATRIX``
   * - ``rtl/smp_out_fmt.v``
     - else arms of the ``?:`` on lines 193 to 195
     - the select is on ``TX1_BCID_AGE``, a localparam that is 1 in both
       builds (``LOAD_START`` 17 and 21)
   * - ``rtl/smp_out_fmt.v``
     - then arm of the ``?:`` on line 196
     - the select is on ``TX0_BCID_AGE``, a localparam that is 2 in both
       builds
   * - ``rtl/smp_calib.v``
     - else arm on lines 199 and 200, the clearing arm of the second view
       register
     - ``cal_link_r`` stops at the last link, because both of its increments
       are guarded by ``link_last``, so the group index is always below
       ``NUM_GROUPS``
   * - ``rtl/smp_link_rx.v``
     - function ``prbs_table``
     - builds the PRBS prediction tables
   * - ``rtl/include/smp_secded_code.vh``
     - functions ``smp_secded_width``, ``smp_secded_position``,
       ``smp_secded_row``
     - give the width, positions and masks of the code (``formal-secded``
       proves the code)
   * - ``rtl/include/smp_slice_map.vh``
     - functions ``slice_link``, ``edge_cand``
     - give the slice order to ``smp_cand_dec`` and ``smp_rate_acc``. The
       hits of ``slice_link`` come from the unit testbench of ``smp_rate``,
       which includes the file
   * - ``rtl/smp_xchg.v``
     - functions ``edge_link``, ``bound_slots``, ``bound_first``,
       ``link_base``
     - give the edge link, slots, first edge candidate and first candidate
       index of a boundary
   * - ``rtl/include/smp_rate.vh``
     - function ``rate_bits``
     - sizes the counters and accumulators
   * - ``rtl/smp_rate_acc.v``
     - functions ``max_increment``, ``acc_width``, ``link_slice``,
       ``link_first_pos``, ``pos_link``
     - size the accumulators and place the keys of each link. The other two
       functions of the file, ``pos_slot`` and ``ones4``, are called in the
       logic and stay measured

Results
~~~~~~~

Measured by ``make coverage`` on 8637897, with every test on its fixed seed
and all 108 test targets passing. Files without a row have no points
(``smp_top`` and ``smp_link`` only connect instances, and ``smp_secded_enc``
holds only continuous assignments).

.. list-table::
   :header-rows: 1

   * - File
     - Line points
     - Branch points
   * - ``rtl/include/smp_cand_field.vh``
     - 1 of 1
     - 2 of 2
   * - ``rtl/smp_calib.v``
     - 49 of 49
     - 108 of 108
   * - ``rtl/smp_cand_dec.v``
     - 5 of 5
     - 8 of 8
   * - ``rtl/smp_crc8.v``
     - 3 of 3
     - 2 of 2
   * - ``rtl/smp_frame_mon.v``
     - 6 of 6
     - 14 of 14
   * - ``rtl/smp_l1.v``
     - 29 of 29
     - 70 of 70
   * - ``rtl/smp_l1_copy.v``
     - 6 of 6
     - 10 of 10
   * - ``rtl/smp_l1_rec.v``
     - 5 of 5
     - 14 of 14
   * - ``rtl/smp_l1_ro.v``
     - 13 of 13
     - 42 of 42
   * - ``rtl/smp_link_rx.v``
     - 41 of 41
     - 28 of 28
   * - ``rtl/smp_mult.v``
     - 9 of 9
     - 12 of 12
   * - ``rtl/smp_out_fmt.v``
     - 12 of 12
     - 20 of 20
   * - ``rtl/smp_overlap.v``
     - 33 of 33
     - 22 of 22
   * - ``rtl/smp_ram_2c.v``
     - 1 of 1
     - 2 of 2
   * - ``rtl/smp_ram_2p.v``
     - 3 of 3
     - 6 of 6
   * - ``rtl/smp_ram_sp.v``
     - 1 of 1
     - 4 of 4
   * - ``rtl/smp_rate.v``
     - 22 of 22
     - 55 of 56
   * - ``rtl/smp_rate_acc.v``
     - 11 of 11
     - 36 of 36
   * - ``rtl/smp_regs.v``
     - 55 of 55
     - 66 of 66
   * - ``rtl/smp_rst_sync.v``
     - 1 of 1
     - 2 of 2
   * - ``rtl/smp_secded_dec.v``
     - none
     - 2 of 2
   * - ``rtl/smp_sort.v``
     - 4 of 4
     - 6 of 6
   * - ``rtl/smp_sort_net.v``
     - 1 of 1
     - 2 of 2
   * - ``rtl/smp_spy.v``
     - 31 of 31
     - 90 of 90
   * - ``rtl/smp_sync.v``
     - 1 of 1
     - 2 of 2
   * - ``rtl/smp_sync_buf.v``
     - 24 of 24
     - 38 of 38
   * - ``rtl/smp_timing.v``
     - 13 of 13
     - 26 of 26
   * - ``rtl/smp_xchg.v``
     - 21 of 21
     - 36 of 36
   * - total
     - 401 of 401 (100%)
     - 725 of 726 (99.9%)

The one branch left is the saturation arm of the orbit count of
``smp_rate`` (``rate_orbit_inc[16]``, line 157). It is live logic and is
not excluded. It is reached only when one interval runs past 65,535 orbit
boundaries, with ``HOLD`` held set or with ``ORBITS`` at 0 and no ``SNAP``
write, which no test runs.

The clearing arm of the first view register of the calibration engine's
link multiplexer is hit by ``test-top-cal-large``, whose links 31 and 95 sit
at positions that the last group of the large build (eight links) does not
have.

Every cover point that a target requires was hit in that run. Ten of them
were hit once, among them ``lost_after_saturation``, ``ovf_cleared_at_max``
and ``l1a_refused_last_cycle_before_reset`` of the readout and seven points
of the rate counter intervals (``rate_snap_merged``, the three
``rate_skipped_*`` points and others).
