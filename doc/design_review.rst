Design review
=============

The architecture plan was reviewed before design work by reviewers who had no
part in it. They worked concrete cases through the plan and recomputed its
budgets. A second review of the plan and the requirements added the cases
R-1 to R-5, and reviews of the landed RTL and of the calibration and
level-1 work added R-6 to R-9. Every finding below changed the plan or the
specification, and each row names the test or run that covers it.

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
       monitors +356 ps at the slow corner, before placement)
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
