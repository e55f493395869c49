Design review
=============

The architecture plan was reviewed before design work by reviewers who had no
part in it. They worked concrete cases through the plan and recomputed its
budgets. A second review of the plan and the requirements added the cases
R-1 to R-5. Every finding below changed the plan or the specification, and
each row names the test or run that covers it. A row whose unit is not built
yet says so.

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
       so a PHY reset one word late gives CRC errors in every crossing.
     - high
     - The target must lie between the minimum-latency offset and one
       crossing short of the oldest error-free offset.
     - Calibration engine not built. ``test-top-phyreset`` runs 20 PHY resets
       per link in target mode and fails (known issue: sticky errors while
       an older offset reads slots of the old pointer sequence).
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
     - Calibration engine not built. The rule is in the specification and in
       the testbench alignment procedure (``dv/top``), and ``test-top-calerr``
       runs that procedure with bursts, a link reset and a missing BCR.
   * - DR-07
     - An L1A at latency 127 in cycle 9 or 10 read a record already
       overwritten by the next crossing's writes.
     - high
     - L1A served in the read slots of the next crossing, writes in cycles 9
       and 10.
     - Level-1 pipeline not built.
   * - DR-08
     - The lowest latency with a window of 3 read records not yet written.
     - high
     - Legal latency range derived from the trigger path and the window.
     - Level-1 pipeline not built.
   * - DR-09
     - After a system reset an L1A read records from before the reset.
     - high
     - Records-written count holds busy, events reaching unwritten records
       are flagged.
     - Level-1 pipeline not built.
   * - DR-10
     - The trigger path used all 22 cycles with no slack.
     - medium
     - First output word loaded straight from the final merge register in
       cycle 21.
     - ``test-sort-large``, ``test-out-fmt``, latency measured on every
       crossing in ``test-top-e2e``
   * - DR-11
     - Slot-to-system paths constrained to a full period leave no setup
       margin for a word written at the strobe edge.
     - medium
     - Max delay of one period less the pulse path, uncertainty and margin.
     - ``syn/smp.sdc``, timing report of ``make synth``
   * - DR-12
     - A busy threshold of 8 or more never warns before the derandomizer
       fills.
     - medium
     - Threshold legal from 1 to 7.
     - Level-1 pipeline not built.
   * - DR-13
     - The flip-flop recount left about 1% headroom under 80,000.
     - medium
     - Per-link error counters of the monitor dropped, counting done once in
       calibration.
     - Flip-flop count of ``make synth``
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
       slot number and the expected BCID match again and old frames pass.
     - high
     - Clock watchdog on the write pointer's top bit drops the link within
       32 crossings. Still open at short orbits, see below.
     - ``test-sync-buf`` passes at the LHC orbit. ``test-top-stopclk`` fails
       at ``ORBIT_LEN`` 16 and is a known issue.
   * - R-3
     - The alignment pulse path had no delay limit, yet the minimum-latency
       table depends on it.
     - medium
     - Pulse path limited to 0.30 ns, charged to the slot path constraint.
     - ``syn/smp.sdc``, timing report of ``make synth``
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
     - Calibration engine not built. ``test-link`` checks ``FRAME_OK``.

R-2 is not closed. At ``ORBIT_LEN`` 16 the slot number and the BCID come round
together after 16 crossings, before the watchdog acts, and every pulse of
auto-realign sets ``ALIVE`` again, so a link without a clock rejoins. A
four-crossing tick on pointer bit 1, with ``ALIVE`` set only by a toggle, was
tried and reverted, because the later ``UP`` broke the alignment timing that
the unit and top-level tests rely on.
