Design review
=============

The architecture plan was reviewed before design work by reviewers who had no
part in it. They worked concrete cases through the plan and recomputed its
budgets. A second review of the plan and the requirements added the cases
R-1 to R-5, and reviews of the landed RTL and of the calibration and
level-1 work added R-6 to R-9. A review of the readout, the APB response,
the synchronizer resolution, the large-build calibration tests, the bounded
proofs and the pulse path budget added R-10 to R-16, and a review of the
requests that meet on one register added R-17 and R-18. A review of main
before release added R-19 to R-32, covering the overlap read-back timing,
the slot-to-system constraint, CI time and the verification holes, and one
before release 1.2 added R-33 to R-36, and one after the third round of
later work added R-37 to R-40 (both at the end of this page). Every
finding below changed the plan, the specification, the constraints or the
tests, and each row names the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - The minimum-latency rule took the youngest error-free frame of the
       scan and corrected it by the write-side step. The scan boundary sits
       at the cycle-0 capture, not on the bin edges, so one step needs a move
       for an end-of-frame word at 0.5 ns after the strobe and must not move
       for one at 2.0 ns.
     - high
     - The minimum-latency offset is a constant per write-side step, derived
       in the specification. The scan only confirms it.
     - ``test-sync-buf`` (phase sweep at the table offsets),
       ``test-top-sweep``
   * - DR-02
     - A synchronizer term on top of the bin edge, quantized to a whole word,
       pushed one bin a crossing older and gave 37.1 ns after a PHY reset one
       word early.
     - high
     - Table derived from closed bin edges with no further synchronizer term.
     - ``test-sync-buf``, ``test-top-sweep`` (worst latency printed with its
       phase point)
   * - DR-03
     - The oldest error-free offset passes the cycle-0 check, but later
       slices read the slot until cycle 4 while the next frame overwrites it.
     - high
     - A slot is in use until the end of cycle 4, the usable window loses one
       crossing at its old edge, and the buffer proof uses that window.
     - ``formal-sync-buf``, slot-in-use checker in ``test-sync-buf``
   * - DR-04
     - Target mode could take the youngest error-free offset with no margin,
       so a PHY reset one word late gives CRC errors in every crossing. With
       an older offset, a fixed four-crossing ``ALIGN_BUSY`` let the link up
       while the read pointer still read slots of the old pointer sequence.
     - high
     - The target must lie between the minimum-latency offset and one
       crossing short of the oldest error-free offset. ``ALIGN_BUSY`` lasts
       until the read pointer advances onto slot 0 at least two crossings
       after the pulse, so offset 7 waits nine crossings for slot 0 to be
       written.
     - ``test-top-phyreset`` (20 PHY resets per link in target mode),
       ``test-top-admit`` (read-side scan over all eight offsets with
       auto-realign on),
       ``test-sync-buf``, ``test-top-cal-phyreset`` (20 PHY resets per link
       after engine calibration in both modes) and ``test-top-cal-sweep``
       (offsets of one word either way in target mode).
   * - DR-05
     - Auto-realign after a PHY reset while the sender still sends commas
       loaded the write pointer three crossings late, and a garbage K29.7
       during lock could place the frame wrongly for good.
     - high
     - Eight-word arm window after the delayed pulse, start-missed status and
       retry, lock after four K29.7 at one position, auto-realign waits for
       lock.
     - ``test-link`` (idle after reset, burst over the end-of-frame word),
       ``test-top-resets``
   * - DR-06
     - Calibration trusted unchecked samples, and a missing BCR hung it.
     - high
     - Samples judged by ``FRAME_OK``, invalid steps retried, every wait with
       a timeout.
     - ``test-top-cal-errors`` runs the engine without BCR, with code errors
       that last and that stop, a link in reset and a link without clock, and
       every engine test checks the time bound. ``test-calib`` covers every
       result code and ``formal-calib`` proves the bound. ``test-top-calerr``
       runs the testbench procedure with bursts, a link reset and a missing
       BCR.
   * - DR-07
     - An L1A at latency 127 in cycle 9 or 10 read a record already
       overwritten by the next crossing's writes.
     - high
     - L1A served in the read slots of the next crossing, writes in cycles 9
       and 10.
     - ``test-top-l1`` (latency 127 with windows of 1 to 3, L1As in every
       cycle of the crossing, records compared with the model)
   * - DR-08
     - The lowest latency with a window of 3 read records not yet written.
     - high
     - Legal latency range derived from the trigger path and the window.
     - ``test-top-l1`` (lowest legal latency for every window),
       ``test-top-l1-regs`` (refusal at every bound)
   * - DR-09
     - After a system reset an L1A read records from before the reset.
     - high
     - Records-written count holds busy, events reaching unwritten records
       are flagged.
     - ``test-top-l1-reset``
   * - DR-10
     - The trigger path used all 22 cycles with no slack.
     - medium
     - The final merge register holds the result from cycle 21, and the TX
       output registers take the spare cycle, so word 0 leaves in cycle 22
       with no cycle left over.
     - ``test-sort-large``, ``test-out-fmt``, latency measured on every
       crossing in ``test-top-e2e``
   * - DR-11
     - Slot-to-system paths constrained to a full period leave no setup
       margin for a word written at the strobe edge.
     - medium
     - Max delay of one period less the pulse path, uncertainty and margin.
     - ``syn/smp.sdc``, timing report of ``make synth`` (slot paths into the
       monitors +308 ps at the slow corner, before placement)
   * - DR-12
     - A busy threshold of 8 or more never warns before the derandomizer
       fills.
     - medium
     - Threshold legal from 1 to 7.
     - ``test-top-l1-regs`` (refusal of 0), ``test-top-l1-full`` (busy
       checked every cycle while the derandomizer fills)
   * - DR-13
     - The flip-flop recount left about 1% headroom under 80,000.
     - medium
     - Per-link error counters of the monitor dropped, counting done once in
       calibration.
     - Flip-flop count of ``make synth``: 80,000 with the pulse echo, the
       pulse-crossing flag and the held check results of this release, at the
       limit
   * - R-1
     - In minimum-latency mode two links of unequal phase get different
       frame ages. Each monitor accepts its own BCID, so one selection mixes
       two crossings.
     - high
     - A link is admitted only when its ``BCID_OFS`` equals the global
       ``TRIG_AGE``. Per-link offsets stay for monitoring.
     - ``test-top-admit``, ``test-regs``
   * - R-2
     - A stopped link clock freezes the write pointer. After two orbits the
       slot number and the expected BCID match again and old frames pass. At
       ``ORBIT_LEN`` 16 this takes 16 crossings, and every auto-realign pulse
       set ``ALIVE`` again, so a link without a clock rejoined.
     - high
     - Watchdog on bit 0 of the write pointer with a tick every second
       crossing, so the link is out within four crossings. ``ALIVE`` is set
       only by an observed toggle. A pulse must be echoed by the write side
       before the link can be up, and an issued link that stays quiet goes
       down.
     - ``test-sync-buf`` (stopped clock at ``ORBIT_LEN`` 16, pulse while
       stopped), ``test-top-stopclk`` (``ORBIT_LEN`` 16 and 3564)
   * - R-3
     - The alignment pulse path had no delay limit, yet the minimum-latency
       table depends on it.
     - medium
     - Pulse path limited to 0.30 ns, charged to the slot path constraint.
     - ``syn/smp.sdc``, timing report of ``make synth`` (+154 ps at the slow
       corner, before placement)
   * - R-4
     - Two rules for a misplaced K29.7. One of them drops the link after a
       single bit error.
     - medium
     - One rule: the frame is bad, lock is lost only after ``LOCK_LOSS``
       consecutive bad frames. Auto-realign also acts after lock returns.
     - ``test-link``, ``test-top-errors``
   * - R-5
     - Calibration samples were judged by ``frame_good``, which requires the
       expected BCID, so the BCID changes being measured were rejected.
     - high
     - ``FRAME_OK`` of the BCR latch leaves out the BCID check. The read-side
       scan measures the age before counting errors.
     - ``test-link`` checks ``FRAME_OK``. ``test-top-cal-sweep`` and
       ``test-top-cal-corner`` compare the engine's border, scan map and ages
       with the prediction.
   * - R-6
     - Admission was read combinationally in cycles 0 to 4, so a link whose
       ``UP`` changed in mid-crossing could be in the TX1 used-link map while
       later slices had dropped its candidates.
     - medium
     - Admission is registered once per crossing at the end of cycle 10 and
       used by the overlap vetoes, all slices and the used-link map. A link
       rejoins one crossing later.
     - ``test-cand-dec`` (admission noise outside cycle 10), top-level tests
       with TX frames checked exactly in transition crossings
   * - R-7
     - At the old edge of the read-side scan the latched frame meets the
       write and has ``FRAME_OK`` clear. Taken as an invalid sample, it made
       the step repeat and ended good links with ``LINK_ERRORS``.
     - high
     - In the scan a latch with ``FRAME_OK`` clear marks its offset as not
       error-free and ends the scan. Only the other faults repeat a step.
     - ``test-calib``, ``test-top-cal-sweep``, ``test-top-cal-corner``
   * - R-8
     - With ``RD_OFFSET`` 7, ``ALIGN_BUSY`` ended one crossing after the
       pulse, before the write side could run, so a link was judged down at
       an offset inside the usable window and auto-realign pulsed it again in
       every step.
     - high
     - ``ALIGN_BUSY`` ends at the first advance onto slot 0 that comes at
       least two crossings after the pulse.
     - ``test-top-admit`` (scan over all eight offsets with auto-realign on),
       ``test-sync-buf``
   * - R-9
     - A PHY reset on the end-of-frame write just before the strobe left a
       torn frame that the monitor checked in cycle 0, two edges before the
       reset reached the system domain, so ``CRC_ERR`` was set after a
       calibration although the frame was dropped.
     - medium
     - The check results are held to the end of cycle 2 and set the sticky
       flags only for a link still up then (3 flops per link).
     - ``test-top-cal-phyreset`` (20 PHY resets per link in both modes),
       ``test-link`` (flag timing and W1C against a set)
   * - R-10
     - With ``ro_tready`` held high the readout sent at most two beats in
       three cycles. The two-entry output stage issued a beat only while at
       most one entry was taken or in flight, and its room test cannot see
       the transfer of the same cycle, so every third cycle was empty.
     - medium
     - A three-entry output queue. A beat is issued while at most two
       entries are taken or in flight, decided from registered state only,
       so ``ro_tready`` still reaches no memory control. The specification
       states when a beat must be offered, the copy cycles (3 to ``2W + 2``
       of crossing ``t + 1``) and the first header cycle.
     - ``test-l1`` (rate rule in every cycle, six segments with
       ``ro_tready`` held high), ``test-top-l1-rate`` and the offer rule in
       every level-1 top-level target, ``a_rate`` in ``smp_l1_chk`` and
       ``formal-l1``
   * - R-11
     - ``apb_pslverr`` was decoded in the access cycle from the refusal
       rules, through the link multiplexer and the refusals of the
       calibration and level-1 units, and driven to the port without a
       register, and ``apb_pready`` came from ``apb_psel`` and
       ``apb_penable`` in the same cycle. The port timing then depended on
       the master's input delay and on the slowest refusal rule.
     - medium
     - Every transfer has exactly one wait state. A write is applied at the
       end of its first access cycle, and ``PREADY`` and ``PSLVERR`` are
       registered at that edge, so every output of the block leaves from a
       register. A transfer whose setup phase fell into reset has two wait
       states after the release.
     - ``test-regs`` (cycle-exact monitor, reset in either access cycle),
       ``smp_apb_chk`` (``a_outputs_registered``, ``a_one_wait``,
       ``a_two_waits_after_reset``) in every top-level test
   * - R-12
     - Simulation resolves a sample on a clock edge one fixed way, so the
       calibration border and the pulse path were never run with the other
       resolution of the pulse synchronizer.
     - medium
     - A simulation model of ``smp_sync``, picked by the testbench file list,
       takes an input that changed within a stated window before the
       capturing edge old or new at random from the seed. The calibration
       tests run on it and fail unless the pulse synchronizers resolved both
       ways during calibration and in operation.
     - ``test-top-meta-sweep``, ``test-top-meta-phyreset``,
       ``test-top-meta-corner``, ``test-top-meta-pulse-path``,
       ``sweep-cal-meta`` in ``make sweep-cal``
   * - R-13
     - The engine's error, reset and corner cases ran on the small build
       only, while the large build's view of the link status has a second
       register stage and spreads its links over four ``CAL_SEL`` words. A
       status bit taken one stage late, or a link index wrong past word 0,
       would pass every engine test.
     - medium
     - Large-build targets select links in all four words and run the
       missing-BCR timeout, an idle line, a link in reset, a stopped clock,
       code errors, software settings over every result code, ``rst_sys_n``
       in a run with accesses in the first cycle after it, a run with the
       timing unit stopped, the BCID wrap and the pulse on the end-of-frame
       word.
     - ``test-top-cal-errors-large``, ``test-top-cal-corner-large``
   * - R-14
     - A link that fails its calibration gets ``MASK`` in the engine's last
       cycle on it, but the registered admission was rebuilt from the old
       ``MASK`` one cycle later. In the cycle after the engine let go,
       ``ADMITTED`` read 1 and the link could be admitted to the trigger for
       one crossing when that cycle was the admission sample.
     - high
     - The registered admission is held low while the engine holds the link,
       so it is rebuilt from the new ``MASK``.
     - ``test-top-cal-admit``, ``test-top-cal-admit-large`` (``LNK_STATUS``
       of the link under calibration read every third cycle)
   * - R-15
     - The sorter and buffer proofs were bounded, and the buffer proof argued
       by hand that later crossings repeat the checked pointer distance.
     - low
     - Both proofs are unbounded by k-induction with helper invariants that
       give the slice and pair registers and the pointer-path registers as
       functions of the strobe count and the time base. Each helper invariant
       that speaks about the design also runs as concurrent SVA.
     - ``formal-sort``, ``formal-sync-buf``, ``smp_sort_chk`` and
       ``smp_sync_buf_chk`` in the unit and top-level tests
   * - R-16
     - A link edge less than the 0.30 ns pulse path budget after the strobe
       edge may leave the pulse to its next edge. Calibrated on that late
       edge with ``WR_DELAY`` 0 and then run with the PHY one word late, the
       link writes the end-of-frame word of the frame being read up to
       0.30 ns after the strobe edge, into the slot being read. The
       minimum-latency bins assumed ``E`` within one word period of the
       strobe edge, and the buffer checker allowed no write to the slot
       being read in cycles 0 to 4.
     - medium
     - The specification takes both edges into the bins and names this
       write as the only one that may meet the slot being read. The
       slot-to-system constraint leaves the budget for it, so it is captured
       at the end of cycle 0. Moving the ``WR_DELAY`` 0 row one crossing
       older instead would give 36.65 ns, over the limit.
     - ``test-top-meta-pulse-path`` (fails unless such a write lands inside
       the budget), ``a_read_meets_write`` in ``smp_sync_buf_chk``, which
       accepts that write and no other, ``syn/smp.sdc``
   * - R-17
     - ``TRIG_AGE`` 9 with every link admitted, then ``TRIG_AGE`` written to
       14 in traffic. Admission of a crossing compared ``BCID_OFS`` with the
       ``TRIG_AGE`` of cycle 9 of the crossing before, while the TX and
       record BCID used the ``TRIG_AGE`` of cycle 10 of the crossing itself,
       so after every write one crossing carried the frames of BCID 180 in a
       TX frame labelled 175. An ``ORBIT_LEN`` write between the frame check
       and the label did the same to a crossing near the orbit wrap.
     - high
     - ``smp_regs`` keeps the ``TRIG_AGE`` of each admission sample and the
       ``ORBIT_LEN`` of cycle 10 as crossing copies, and the frame monitors,
       the output formatter and the level-1 records use them.
     - ``test-top-cfg-meet``, ``test-regs``
   * - R-18
     - An ``LNK_CFG`` write that moves a link's ``BCID_OFS`` from
       ``TRIG_AGE`` onto the age of the frames it reads, completing in cycle
       9 or 10. Admission had sampled the old value, the frame check of the
       next crossing took the new one, so the link entered one crossing with
       a frame of another crossing (BCID 157 in a frame labelled 158).
     - high
     - A write with a byte strobe over ``BCID_OFS`` holds the link's
       admission low in its completing cycle and the cycle after, so the
       link sits out that crossing.
     - ``test-top-cfg-meet``, ``test-regs``
   * - R-19
     - A slot path that arrives 1,760 ps after its link clock edge at a
       capture register with 30 ps of setup time. The SDC limit was one
       period less 50 ps of setup uncertainty, 100 ps of margin and the
       300 ps pulse budget (1,822.7 ps). OpenSTA takes the setup time but no
       clock uncertainty off a ``set_max_delay -ignore_clock_latency``
       limit, so the path passed with +33 ps, although the specification's
       1.77 ns with its 0.10 ns of uncertainty leaves it at -17 ps.
     - low
     - Both SDC files set 1,772.7 ps, with the 100 ps of uncertainty of the
       specification written into the figure. The timer takes the setup
       time of the capture register off it, as the specification states.
       The specification is unchanged.
     - ``syn/smp.sdc``, ``syn/unit/unit.sdc``, timing of ``make synth``
       (slot paths into the monitors, large build) and ``make pnr``
       (``pnr-link_endcap``, ``pnr-link_barrel``)
   * - R-20
     - The top-level model took every selected link as under calibration
       from ``CAL_CMD.START``, while the specification keeps a link that
       waits for its turn in the trigger. The large-build engine tests and
       the admission probes held their selected links down by a link reset
       before each run to match the model, so a design that dropped every
       selected link at ``START`` would have passed.
     - medium
     - The model follows the run through the ``CAL_STATUS`` and
       ``LNK_STATUS`` reads of the test. A waiting link is checked as any
       other, a link under calibration must be left out, and a link the
       engine has left must be used with its result. The link resets before
       the runs are removed.
     - ``test-top-cal-wait``, ``test-top-cal-wait-large``,
       ``test-top-model`` (synthetic run with a waiting link left out, a
       link used under calibration, a link left out after the engine left
       it and ``CAL_STATUS`` going back to an earlier link)
   * - R-21
     - A link whose scan ages run 14, 15, 0, 1. Nothing stated whether
       ``age_k = age_0 + k`` is taken modulo ``ORBIT_LEN``. Read without the
       modulo, the scan stops at the wrap, the window is cut short and a
       target past it is refused (``TARGET_OUTSIDE``), although every offset
       is error-free. No test scanned across the wrap.
     - medium
     - The specification states the modulo and that ``age_old`` can be
       below ``age_min``. The engine already took every age modulo
       ``ORBIT_LEN``, and the testbench prediction and procedure now reduce
       ``age_old`` and the target bound the same way.
     - ``test-top-cal-wrap`` (every link across the wrap in both modes),
       ``test-calib`` (17 scans around the wrap)
   * - R-22
     - An ``LNK_CFG`` write stored at the strobe edge that issues the
       link's pulse. The specification gives that pulse the new
       ``WR_DELAY`` and the old ``RD_OFFSET``, and no test placed such a
       write.
     - medium
     - Test: a software request with an ``RD_OFFSET`` write completing in
       cycles 9, 10 and 0, and an auto-realign request in cycle 9 with a
       write whose first access cycle is that cycle, each checked through
       the latched frame age and then a second pulse.
     - ``test-top-meet-link``, ``test-top-meet-link-large``
   * - R-23
     - An alignment request raised in the first access or completing cycle
       of an ``LNK_CFG`` write that changes ``WR_DELAY``. The specification
       has the write accepted and the pulse on the new ``WR_DELAY``, and no
       test placed such a request.
     - medium
     - Test: auto-realign requests located to the cycle, in mid-crossing and
       in cycle 9, with writes one cycle after the request (refused), in its
       cycle and one or two cycles before it, and the frame age of each
       pulse checked.
     - ``test-top-meet-link``, ``test-top-meet-link-large``
   * - R-24
     - A software alignment request, or an APB ``LNK_CFG`` write, to a link
       under calibration. The specification merges the request with the
       engine's, stores the write as usual and lets a ``DONE`` link keep
       the fields written after the engine's last write, and no test placed
       either meeting.
     - medium
     - Test: ``LNK_CMD.ALIGN`` in three steps of one link,
       ``CMD.ALIGN_ALL`` in a step of another, and ``LNK_CFG`` writes in a
       write-side step and after the final settings of a third, in one run.
       The run bound, the results, the kept fields and a clean
       recalibration are checked.
     - ``test-top-meet-link-cal``
   * - R-25
     - An APB and an engine write of ``LNK_CFG`` to the same link in the
       same cycle. The specification lets the APB write win, and
       ``test-regs`` tied the engine-write ports off.
     - medium
     - Test: engine writes of every field in the setup, first access,
       completing and following cycle of APB writes with one, three and
       four byte strobes, at three links of each build. The engine write of
       the completing cycle is lost, one before it is overwritten by the
       APB bytes only, and one after it overwrites them.
     - ``test-regs``
   * - R-26
     - A ``BC_LOAD`` write that completes between a later BCR and the
       strobe edge that loads it. The specification checks that BCR against
       the old value and loads the new one, but no test placed the write
       there, so a check or load taken from the wrong cycle would set
       ``BCR_ORBIT`` falsely or shift the bunch counter of every TX frame
       unseen.
     - medium
     - Test: writes completing in every cycle of the BCR's crossing and at
       the loading edge, with the BCR in cycle 0 and in cycle 6. The flag,
       the bunch counter and the TX BCID are checked per write.
     - ``test-top-meet-bcload``, ``test-top-meet-bcload-mid``
   * - R-27
     - ``LOCK_LOSS`` lowered from 9 to 3 after five consecutive bad periods
       of a link. The count must be kept and compared with 3 at the next
       bad period, so lock is lost at the sixth, not at the eighth (count
       restarted), the ninth (old value) or the write itself. The bound
       checker ``smp_link_rx_chk`` asserted that the count of a locked link
       is always below ``LOCK_LOSS`` and stopped the simulation at such a
       write.
     - medium
     - Test: writes down, up, and down and up again while the link counts,
       and a sweep across one judgement. ``a_loss_count`` now bounds the
       count by the value that judged the last period.
     - ``test-top-meet-lockloss``
   * - R-28
     - ``rst_sys_n`` released while ``lnk_rst_n`` of two links is held, with
       the BCR in the first cycle after the release. The top-level model
       reported any BCR within four edges of the release as a testbench
       fault, so the case could not be run, and a pulse issued while the
       links were in reset was never shown not to bring them up.
     - medium
     - Test, and the model samples a TTC pulse from the first cycle after
       the release, as the specification states.
     - ``test-top-meet-release``
   * - R-29
     - The requirement of identical output BCID and latency over 20 PHY
       resets per link ran after engine calibration on the 24 links of the
       small build only. The large build's engine sees the link status one
       register stage later and spreads the links over four ``CAL_SEL``
       words, and all 104 links were calibrated only for the phase sweep,
       with one round of resets per running offset.
     - low
     - ``sweep-cal-large`` also runs 20 rounds of PHY resets per link after
       engine calibration of all 104 links in both modes.
     - ``sweep-cal-large-phyreset`` (in ``make sweep-cal-large``)
   * - R-30
     - The overlap-table read-back ran from the register file's address
       register through the 80-entry (small) or 352-entry (large) table
       multiplexer of ``smp_overlap`` to its port ``rbus_ovl_rdata``, which
       its port budget lets leave at 45% of the period. After layout the
       unit missed setup at the slow corner by 1.2 ps on that port.
     - medium
     - ``smp_overlap`` keeps its own copy of the entry address, loaded from
       ``PADDR`` at every edge. A transfer acts in the cycle after its
       address is taken and ``PADDR`` is stable through it, so the copy then
       equals the register file's address. The multiplexer starts at a
       register of the unit, and wait states, budgets and ``smp_regs`` are
       unchanged.
     - ``make pnr`` (``overlap``, ``regs``), ``make synth``,
       ``test-overlap``, ``test-regs``, ``test-top-e2e`` (every entry read
       back)
   * - R-31
     - ``bash .ci/run`` on a clean clone with an empty HOME on an 8-core
       machine took 35 min 46 s, past the half hour of the requirements.
       ``make coverage`` built every testbench a second time with coverage
       and ran all tests again, and every mutant copy compiled its testbench
       from nothing after ``make formal`` had ended.
     - medium
     - The test step of ``make ci`` builds and runs with coverage, and the
       coverage step only reports on the data files and logs of that run,
       beside formal and mutants. Verilator compiles through
       ``ccache`` with the cache in the build folder, so it starts empty on a
       clean clone, and a mutant copy takes every object that its line leaves
       unchanged from the test step. The longest rows start first, and a
       survivor's proof waits for the exit code of the same target in
       ``make formal``. ``make test`` is one make over the runs, each of
       which depends on its own testbench build, so runs start while other
       testbenches still build, and lint and elab run beside the test step.
       No test, proof or mutant was dropped.
     - ``.ci/run`` (step times in its log and in the README). The whole
       run now takes 23 min 42 s, but lint, test and elab still take
       722 s against the ten minutes, which the README lists as a known
       issue
   * - R-32
     - The readout proof showed order, no duplicate and busy before a
       refusal, but had no progress property, so that every accepted event
       leaves rested on simulation. A copy of the design in which the head
       event of window 3 with an odd event number never becomes ready passes
       every property of that proof.
     - medium
     - The specification bounds the time from an L1A to the transfer of the
       event's last beat with ``ro_tready`` high from the next cycle on (567
       cycles small, 620 large at the time, from the derandomizer depth, the
       window, the beats per record and the copy cycles, now 568 and 621 with
       the decode stage of the copy). ``formal-l1`` proves it by
       k-induction in two further stages, and ``smp_l1_chk`` checks it as
       ``a_progress``.
     - ``formal-l1`` (tasks ``track``, ``track_large``, ``progress``,
       ``progress_large``), ``a_progress`` in ``smp_l1_chk`` in ``test-l1``
       and every top-level test

Later work, first round
-----------------------

The plan of SEC-DED on the pipeline memory, the PRBS checker and
recalibration of one link in operation was reviewed by one reviewer who saw
only the requirements, the plan and the released specification and design
notes. Every finding changed the plan before design work on it started.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-14
     - A link running at the common age has its PHY reset one word late.
       Auto-realign keeps it error-free, but a recalibration then moves the
       border one step, its minimum-latency age becomes one crossing older
       than ``TRIG_AGE``, and the result is ``TARGET_OUTSIDE`` with the link
       masked. The mirror case fails at the old edge. A working link is lost.
     - high
     - A PHY reset is answered by auto-realign with the stored settings. A
       link that is up and admitted when the engine takes it up gets its
       previous ``LNK_CFG`` fields and one more pulse back on any result
       other than ``DONE``, and ``CAL_LAST.RESTORED`` reads 1.
     - ``test-top-recal``, ``test-top-recal-large`` (PHY moved one word each
       way, recalibrated at a ``TRIG_AGE`` outside its new window),
       ``test-calib`` (restore after every failure code),
       ``sweep-recal-large``
   * - DR-15
     - PRBS-15 with one line bit error: a self-synchronizing check flags
       bits m, m+14 and m+15 in two words, so the count doubles the error
       ratio. Time out of lock counted no errors while the time base ran.
     - high
     - Once locked, the checker runs as a generator (the input register
       takes the predicted word), so a line error marks one word. Every word
       checked while unlocked counts as errored and sets ``PRBS_UNLOCKED``.
     - ``test-link`` (single, adjacent, periodic and burst errors on both
       patterns against a bit-serial reference), ``test-top-prbs``,
       ``test-top-prbs-large``
   * - DR-16
     - The flop table of the plan still said 566 and 822 per link with 3%
       headroom, while the release has 592 and 848, exactly 80,000. A new
       per-link lock flag gives 80,104, and PRBS-31 gives 81,560.
     - medium
     - PRBS-31 is not built. The checker takes its history, count and lock
       state from registers that PRBS mode leaves idle, and the three flops
       it still needs are paid for by one relative word-position counter in
       place of a free-running one and a copy of the lock position.
     - ``make synth`` (flop count step, 80,000)
   * - DR-17
     - An error injected into the next record written is read only if an
       L1A asks for that crossing. At 1 MHz L1A and window 1, 39 injections
       in 40 are overwritten unread and nothing shows.
     - medium
     - The armed flip is applied to the next pipeline read of the chosen
       record word by a copy, ahead of the decoder, and a parity flip to the
       next derandomizer word of that record word written, so the next
       stored event shows it.
     - ``test-l1`` (every bit of every codeword on both builds),
       ``test-top-l1-ecc-inj``, ``test-top-l1-ecc-inj-large``
   * - DR-18
     - A link in PRBS mode stops its write pointer, and the watchdog sets
       ``LINK_DOWN`` and ``irq``. With ``AUTO`` clear it never rejoins, and a
       shared clear wipes the code and frame error counts of the links that
       still run.
     - medium
     - PRBS mode takes the link out of the trigger without ``LINK_DOWN`` or
       ``irq``, and it rejoins by auto-realign or ``LNK_CMD.ALIGN``.
       ``PRBS_CLEAR`` and ``PRBS_SNAP`` act only on links in PRBS mode.
     - ``test-top-prbs``, ``test-top-prbs-large`` (rejoin with and without
       ``AUTO``, counts of the other links kept)

Later work, review of the RTL
-----------------------------

The RTL and tests of SEC-DED, the PRBS checker and recalibration in
operation were read on main after they landed. The same review asked for a
proof of the surviving mutant M030, which is in the table of mutant proofs
of ``doc/verification.rst``.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-19
     - The ``LOCK`` and ``RUN`` bits of the link status synchronizer are
       gates on the source side of the crossing. ``LOCK`` is the lock flag
       gated by frame mode and the PRBS lock inside ``RUN`` the lock flag
       gated by PRBS mode, and a mode change of a locked receiver moved both
       registers at one edge. Leaving PRBS mode while locked could thus put a pulse on
       ``LOCK``, and with ``AUTO`` set a captured pulse asks for an
       alignment before frame lock, which misses its start and sets
       ``LINK_DOWN`` and ``irq``. Only a comment spoke of the rule, and it
       named the wrong pair.
     - high
     - A locked receiver drops its lock one cycle before it changes mode,
       which costs no flip-flop. ``smp_link_rx_chk`` asserts that the lock
       flag and the mode never change at one link edge, and
       ``smp_sync_buf_chk`` that the run flag and the PRBS lock never do and
       are never high together, with a cover of each change alone. The rule
       is stated in the clock-domain crossing table of the specification. A
       register behind each gate would cost 104 flip-flops per bit over the
       limit of 80,000.
     - ``test-link`` (PRBS mode entered while frame-locked, left while
       locked and entered again before frame lock), ``test-top-prbs``,
       ``test-top-prbs-large``, ``test-top-prbs-reset``,
       ``test-top-prbs-reset-large``

Later work, second round
------------------------

A reviewer who saw only the requirements, the plan and the released
specification and design notes worked cases through the plan of the
isolation flags and of the candidate exchange with neighbouring ASICs.
DR-21 has a part inside one chip, built with the isolation flags, and a part
across the chip boundary, built with the exchange.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-21
     - A muon at one sector's edge and a different muon in the adjacent
       region of the neighbouring sector are both flagged isolated, where
       the lookup is meant to flag both as not isolated. Inside one chip
       this needs the isolation lookup on every boundary, not only within a
       sector (the part across the chip boundary comes with the exchange).
     - high
     - The isolation table has ``ISO_PAIRS`` entries on every boundary of
       the boundary list, beside the same-link table of each link type. A
       pair marks both of its candidates, each when the other is valid with
       ``pt`` at least ``ISO_PT_MIN``, and the partner's admission and
       ``frame_good`` qualify the mark as they qualify the veto.
     - ``test-top-iso``, ``test-top-iso-large`` (a near, different muon
       across a boundary of every kind, both flagged, every TX0 frame against
       the model), ``test-overlap``
   * - DR-20
     - Two chips each cover half of a ring. An exchange of sector ``H-1``
       alone leaves the overlap of the two chips' sector 0 (the other end of
       the ring, whose wrap boundary is disabled) unchecked, so a muon there
       is kept by both chips, in both TX0 lists and both multiplicities, with
       the exchange reported as used.
     - high
     - Both ends of every ring are edges. A lower-end port (sector 0) and an
       upper-end port (sector ``H-1``) each carry four edge links and 12
       edge candidates, and the upper end of one chip faces the lower end of
       the next, so rings of any number of chips work without mirrored
       numbering. The small build's slices start one cycle later
       (``TX_START`` 18) so that slices 2 and 3 take the 24 edge keys. The
       large build keeps 22 with all of them in slice 3.
     - ``test-top-xchg-ring`` and ``test-top-xchg-cases`` (two small-build
       chips as a ring, muons in the overlap at each end, both chips' TX
       frames and readout against the model), ``test-top-xchg-large``,
       trigger-path latency in every top-level test of both builds
   * - DR-21 (across the chip boundary)
     - A muon at one chip's edge and a different muon in the adjacent region
       of the neighbour's facing sector are both flagged isolated, where one
       chip covering the ring would flag both as not isolated.
     - high
     - Each edge boundary has ``ISO_PAIRS`` cross-chip isolation entries.
       One bit per entry crosses in the exchange word and marks the
       receiver's matching edge candidates, qualified by the word being
       good. ``ISO_PT_MIN`` must be equal on both chips.
     - ``test-top-xchg-cases`` (a near, different muon across each end,
       both flagged, and with a bad word the crossing shows the exchange
       not used), ``test-top-xchg-ring``, ``formal-xchg``
   * - DR-22
     - Candidate c (``pt`` 8) matches entries 0 and 1. The neighbour's d0
       (``pt`` 12) matches entry 0 and d1 (``pt`` 3) entry 1. c and d1 are
       both vetoed, as the independent-pairs rule demands, so a proof that
       exactly one of each pair is vetoed is false.
     - medium
     - The proof states that, with both words good, every enabled pair of
       valid candidates has at least one member vetoed, and that each chip's
       veto equals the pairwise rule.
     - ``formal-xchg`` (two exchange units of the small build as a ring),
       the several-entries case of ``test-top-xchg-cases``,
       ``test-top-model``
   * - DR-23
     - Moving the BCID to record word 1 in the small build to make room for
       the wider candidates splits readout beat 8 (BCID and multiplicities)
       across two record words, which the readout reads once from one word.
       The beat carries a wrong BCID or the readout bound breaks.
     - medium
     - The small build's word 0 holds candidate pairs 0 to 2, the
       multiplicities, the BCID, the used-link map and the exchange-used bits
       (227 bits), and word 1 holds pairs 3 to 7 (240 bits). Every beat still comes from one word,
       and the used-link map goes into word 0 only when word 1 cannot take
       it. The large build keeps its layout with 475 data bits in word 0.
     - ``test-l1`` (both builds, every column bit of every codeword),
       ``test-top-l1``, ``test-top-l1-large``, ``test-top-l1-rate``,
       ``test-top-l1-ecc-inj``, ``test-top-l1-ecc-inj-large``,
       ``formal-l1`` (order, loss, busy and the readout bound)
   * - DR-24
     - The neighbour's strobe is one cycle late (another ``PHASE_ADJ``, or the
       BCR one cycle later). BCID, marker and end all pass, but group A is
       taken one period after its launch, so a word in transition (a mix of
       two crossings) passes the CRC about once in 256 crossings and a wrong
       ``pt`` is used.
     - medium
     - Group A is taken at edges 3 and 4 and used only if both agree, and the
       CRC covers the rest. The specification requires the same BCR cycle
       and ``PHASE_ADJ`` on both chips.
     - ``test-top-xchg-cases`` (neighbour's strobe one cycle late: the word
       bad in every crossing and no cross-chip veto applied; one cycle
       early: the word used and the results equal to the model),
       ``formal-xchg``

Review before release 1.2
-------------------------

The isolation flags and the candidate exchange were read on main after they
landed, against the specification and the tests. The RTL was complete. The
findings below are in the checks and in one rule of the register file.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R-33
     - The top level reads ``IRQ_STATUS`` but never the ``irq`` pin for the
       exchange flags. A mask bit wired to the wrong flag, or an ``irq``
       that stays high after the W1C clear, passes every test.
     - medium
     - The ring test and the large build's exchange test check the pin in
       every cycle against the flags that the model predicts, with each
       end's mask bit set in turn and then clear, for a neighbour reset, a
       bit flipped on the board and ``XCH_EN`` cleared on the neighbour.
     - ``test-top-xchg-flags``, ``test-top-xchg-flags-large``
   * - R-34
     - A bad crossing counted in the completing cycle of an ``XCH_CNT``
       write was dropped from the count, and the level-1 error counts and
       ``L1_OVF`` did the same (``L1_OVF`` also dropped a refusal in the
       first access cycle, and ``L1_STICKY.OVERFLOW`` lost one). Software
       that clears a count and then reads it cannot tell a clean interval
       from one with a lost event.
     - medium
     - Every counter write clears at the edge that ends its first access
       cycle and counts the events of the first access and the completing
       cycle after the clear. ``OVERFLOW`` is set-wins like the other flags.
       The request-meeting table states the outcome, including the one
       cycle in which a flag set again after its W1C reads 0.
     - ``test-regs``, ``test-l1``, ``test-top-l1-meet``,
       ``test-top-l1-meet-large``, ``test-top-xchg-flags``,
       ``test-top-xchg-flags-large``
   * - R-35
     - The reset of the chip under test itself was not checked against its
       exchange ports: outputs before the first BCR, words received in the
       first crossing after the release, and APB accesses to the exchange
       registers in the first cycle after the release.
     - low
     - A directed case resets one chip of the ring alone in traffic and
       checks its outputs, its counts and flags and those accesses against
       the model.
     - ``test-top-xchg-flags``
   * - R-36
     - A link reset of a locked PRBS checker, in the link cycles after
       ``LNK_CFG.PRBS`` is cleared, clears the lock flag and the mode at
       once, so the ``LOCK`` gate into the status synchronizer can pulse.
       The outcome was not stated, and no test placed a reset there.
     - low
     - The specification states what software sees (the outcome of a link
       reset in frame mode) and the bounded effect of a captured pulse (one
       alignment pulse that misses, ``START_MISSED`` until the next pulse).
       A register behind the gate would cost 104 flip-flops over the limit.
     - ``test-top-prbs-reset``, ``test-top-prbs-reset-large`` (a reset at
       every link cycle from 0 to 8 after the clear, both link types, against
       resets outside the window)

Later work, third round
-----------------------

A reviewer who saw only the requirements and the plan, with the released RTL
for facts, worked cases through the plan of the rate counters and of the
snapshot and playback memory. Every finding changed the plan before design
work on it started. The table carries every row of that review.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-25
     - Two small-build chips form a ring, and chip A plays group 0, whose
       link 0 is an edge link, with ``pt`` 15 at the RoI of its lower-end
       entry. The word passes every check on chip B, B's real ``pt`` 9 muon
       on its facing edge link is vetoed and B's multiplicities drop, and
       neither B's TX1 nor its level-1 record shows playback.
     - high
     - Group A of the exchange word carries a ``PLAYED`` bit (55 bits, port
       width 63). A chip that uses a played word sets its own playback bit
       in TX1 word 0 and in the event header for that crossing.
     - ``test-top-spy-ring`` (played edge-link candidates that veto and mark
       the neighbour's real candidates, both chips' TX frames, exchange
       words, playback bits and readout against the model),
       ``test-top-spy-play`` and ``test-top-spy-play-large`` (the played bit
       sent to a neighbour model), ``formal-xchg``
   * - DR-26
     - An enabled overlap entry pairs RoI 17 on link 40 with RoI 0 on link
       41, and link 41 is admitted and idle (words ``0x0000``). Matching on
       the RoI alone vetoes all four empty slots of link 41 in every
       crossing, so link 41 counts four removals a crossing and
       ``REMOVED_MANY`` counts every crossing.
     - high
     - A removal is a valid candidate that a veto removes. The decoder
       registers one removed bit per key position beside the slice record,
       and the counters take it.
     - ``test-top-rate-idle`` (admitted idle links on one or both sides of
       enabled entries, RoI 0 on the idle side, every counter against the
       model), ``test-top-rate``, ``test-top-rate-large``,
       ``test-top-rate-ring`` (cross-chip removals)
   * - DR-27
     - With ``ORBITS`` 1 and a BCR one crossing late, the bunch counter
       equals ``BC_LOAD`` in two consecutive crossings, so two boundaries come 11
       cycles apart while the first accumulator set still drains (130
       cycles, nearly 12 crossings, in the large build). The third interval
       has no free set, and the second set would drain into the published
       snapshot. Two ``SNAP`` writes in consecutive crossings with
       ``ORBITS`` 0 fail the same way.
     - high
     - A boundary is taken only when the previous drain has ended. A
       boundary in the 11 crossings (large build) or 4 crossings (small
       build) after the one that ended an interval is skipped. It neither
       ends nor starts an interval and sets ``RATE_STICKY.SKIPPED``. A
       ``SNAP`` moves no boundary, so a second ``SNAP`` is merged while the
       first is pending, and one written after the ending boundary ends the
       next interval at the following boundary, at least 16 crossings later.
     - ``test-top-rate-bcr`` (a BCR one crossing late and one out of
       phase), ``test-top-rate-snap`` (two ``SNAP`` writes in consecutive
       crossings with ``ORBITS`` 0), ``test-rate`` and ``test-rate-large``
       (boundaries and ``SNAP`` writes in consecutive crossings at the unit).
       ``formal-rate`` proves for any one counter that no increment is lost
       or counted twice across a held boundary, a skipped boundary in the
       next crossing and the first bank swap, bounded at 62 cycles.
   * - DR-28
     - Played words substituted inside the slot read multiplexer of
       ``smp_link`` also reach the frame monitor, which checks the CRC of the
       played words against the real CRC byte, so a played link raises CRC
       errors, ``irq`` and error events, and a calibration of a group link
       during playback ends with link errors.
     - medium
     - The substitution sits in ``smp_top`` after the monitor's tap of the
       slot read and replaces ``frame_good``, the exchange pass bit and the
       admission of the group's links there. No flop is added to a link.
     - ``test-top-spy-play-links`` and ``test-top-spy-play-links-large`` (a
       group link under calibration, in PRBS mode and in reset while its
       group is played, with the engine's result against a run without
       playback, the PRBS count against the sender, and no flag or count on
       the group's other links)
   * - DR-29
     - The planned memories do not fit or are not the smallest. 259
       counters of 32 bits need 8,288 bits, more than one
       ``fakeregfile_128x64``. ``smp_ram_2c`` is a flop array, and
       ``smp_ram_sp`` would map a 256x128 memory onto ``fakeram7_256x256``
       (2,752 um2), where ``fakeram_256x64`` with ``fakeram7_64x28`` holds
       32 crossings in 763 um2 against 1,376.
     - medium
     - A counter bank is the smallest set of register-file macros that holds
       it, behind the new two-port wrapper ``smp_ram_2p``. That is a
       ``fakeregfile_128x64`` in the large build, with the three counters
       past 256 in flops, which are smaller than a ``fakeregfile_32x46``, and
       a ``fakeregfile_64x64`` in the small one. The snapshot memory takes
       ``fakeram_256x64`` for the candidate words and ``fakeram7_64x28`` for
       the flags and the bunch counter, and ``smp_ram_sp`` gains these
       shapes.
     - ``synth-unit-large-rate``, ``synth-unit-small-rate``,
       ``synth-unit-large-spy`` and ``synth-unit-small-spy`` (cells and area
       of ``smp_rate`` and ``smp_spy`` with their macros, steps of ``make
       synth`` and ``make synth-small``), ``pnr-rate`` and ``pnr-spy``, with
       the estimates of the alternatives in ``doc/design.rst`` and the
       figures in the README

Review after the third round
----------------------------

Main was read against the specification and the requirements after the rate
counters and the snapshot memory landed. The findings are in the link
status after a system reset, the constraints of the quasi-static crossings
and the coverage exclusions.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R-37
     - Every link locked, up and used, every sticky flag cleared, then
       ``rst_sys_n`` asserted and released with the links untouched.
       ``IRQ_STATUS`` reads ``0x20``, and ``LINK_FLAGGED`` and
       ``LNK_STICKY.LINK_DOWN`` are set on every link, because the status
       synchronizers read every link as in reset for two cycles after the
       release and the buffer took that as a link reset. The same happens at
       power-up when the link resets are released first.
     - medium
     - ``smp_timing`` gives one settle flag from the second edge after the
       release, and the buffer takes the reset term of its down event only
       with it. A link whose own reset is still asserted at the release
       still sets ``LINK_DOWN``. The specification says that a system reset
       alone sets no flag.
     - ``test-top-sysreset-flags``, ``test-top-sysreset-flags-large``, the
       system reset of ``test-top-prbs`` and ``test-top-prbs-large``, and
       ``test-timing`` (the flag against the cycle model and
       ``a_status_valid``)
   * - R-38
     - ``WR_DELAY``, ``LOCK_LOSS`` and ``PRBS15`` into the link domain and
       the ``LNK_COUNT`` hold register into the read data were false paths,
       although the reasons given for them hold only with a bound. A slow
       ``WR_DELAY`` path arms the write side with the old delay, and a slow
       hold bus returns a wrong count after ``SNAP_PEND`` has cleared.
       Neither ``make synth`` nor ``make pnr`` could show it.
     - medium
     - Max delays, data path only: one word period for the three
       configuration buses and one system period for the hold bus, in the
       whole-build SDC and as link port budgets, with the margin of each
       stated in the clock-domain crossing table. The run stops when a
       group is not found, and the timing check fails a limited crossing
       without a timed path.
     - ``make synth`` (``synth-timing``) and ``make pnr-link_barrel``,
       ``make pnr-link_endcap`` (the ``cdc`` lines of ``scripts/sta.sh``)
   * - R-39
     - The hold register of ``LNK_COUNT`` was cleared asynchronously by
       ``lnk_rst_n``, so a read whose sampling edge met that clear captured
       a partly cleared count with no synchronizer.
     - medium
     - Only ``rst_sys_n``, which also holds the register file, clears the
       hold register. A link reset leaves the last snapshot, and a read that
       meets it returns the count before the reset.
     - ``test-top-count-hold``, ``test-top-count-hold-large`` (reads swept
       across a link reset), and the hold register model of every top-level
       test
   * - R-40
     - Two coverage exclusions had drifted onto live logic: the slice
       select, the admission sample and the used-link map of
       ``smp_cand_dec``, and the ports and one function body of
       ``smp_xchg``. ``scripts/coverage.py`` checked only that a range held
       some point.
     - medium
     - An exclusion names the functions it leaves out, which the report
       finds between ``function`` and ``endfunction``, or its lines with the
       text of the first line. The report fails when a function or the text
       is not found, when a row removes no point, or when a point it would
       remove counts a line outside the construct.
     - ``make coverage`` (``coverage-report``)
