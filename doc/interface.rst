Sailor-MTP interface specification
==================================

Sailor-MTP receives the frames of up to 104 muon sector links, each on its own
recovered clock, and presents the frames of one bunch crossing together in one
cycle of the system clock. From those frames it removes overlapping
candidates, selects the 16 highest, counts multiplicities at 15 thresholds and
sends two output frames per crossing. This document defines what is seen at
the ports and registers. It is the reference for the RTL, the reference model
and the tests. Where they disagree, this document decides which is fixed.

Builds and parameters
---------------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large
     - Small
     - Meaning
   * - ``NUM_BARREL``
     - 32
     - 8
     - barrel links, two candidates each
   * - ``NUM_ENDCAP``
     - 72
     - 16
     - endcap links, four candidates each
   * - ``NL``
     - 104
     - 24
     - links, ``NUM_BARREL + NUM_ENDCAP``
   * - ``NCAND``
     - 352
     - 80
     - candidates
   * - ``KPS``
     - 88
     - 20
     - candidates per slice
   * - ``OVL_PAIRS``
     - 2
     - 2
     - region-pair entries per overlap boundary
   * - ``NBOUND``
     - 176
     - 40
     - overlap boundaries
   * - ``ISO_PAIRS``
     - 2
     - 2
     - region-pair entries per boundary in the isolation table
   * - ``ISO_SELF``
     - 2
     - 2
     - region-pair entries per link type in the same-link isolation table
   * - ``SLICE_START``
     - 1
     - 2
     - cycle in which the keys of slice 0 are formed
   * - ``TX_START``
     - 22
     - 18
     - cycle of the first output word after the strobe

Barrel links come first, so link ``l`` is a barrel link for
``l < NUM_BARREL`` and an endcap link otherwise.

Ports
-----

Multi-link ports are flattened vectors with link ``l`` at bits
``[l*W +: W]`` for a field of ``W`` bits.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Clock
     - Description
   * - ``clk_sys``
     - in
     - 1
     -
     - system clock, 440 MHz, locked to the 40 MHz bunch clock
   * - ``rst_sys_n``
     - in
     - 1
     - async
     - system reset, active low
   * - ``lnk_clk``
     - in
     - NL
     -
     - recovered word clock of each link, 320 MHz
   * - ``lnk_rst_n``
     - in
     - NL
     - async
     - reset of each link's receive side, active low
   * - ``lnk_data``
     - in
     - 16*NL
     - lnk_clk
     - decoded word, byte 0 (bits 7:0) first on the line
   * - ``lnk_charisk``
     - in
     - 2*NL
     - lnk_clk
     - K flag per byte
   * - ``lnk_code_err``
     - in
     - 2*NL
     - lnk_clk
     - 8b10b code error per byte
   * - ``lnk_disp_err``
     - in
     - 2*NL
     - lnk_clk
     - disparity error per byte
   * - ``ttc_bcr``
     - in
     - 1
     - clk_sys
     - bunch counter reset, one-cycle pulse
   * - ``ttc_ecr``
     - in
     - 1
     - clk_sys
     - event counter reset, one-cycle pulse
   * - ``ttc_l1a``
     - in
     - 1
     - clk_sys
     - level-1 accept, one-cycle pulse
   * - ``apb_paddr``
     - in
     - 16
     - clk_sys
     - APB4 address (byte address)
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1
     - clk_sys
     - APB4 control
   * - ``apb_pwdata``
     - in
     - 32
     - clk_sys
     - APB4 write data
   * - ``apb_pstrb``
     - in
     - 4
     - clk_sys
     - APB4 byte strobes
   * - ``apb_pprot``
     - in
     - 3
     - clk_sys
     - APB4 protection, ignored
   * - ``apb_prdata``
     - out
     - 32
     - clk_sys
     - APB4 read data
   * - ``apb_pready``
     - out
     - 1
     - clk_sys
     - APB4 ready
   * - ``apb_pslverr``
     - out
     - 1
     - clk_sys
     - APB4 error, refused write
   * - ``irq``
     - out
     - 1
     - clk_sys
     - OR of the masked sticky flags, registered
   * - ``tx0_data``, ``tx1_data``
     - out
     - 64
     - clk_sys
     - output frame words, one per cycle
   * - ``tx0_sof``, ``tx1_sof``
     - out
     - 1
     - clk_sys
     - first word of a frame
   * - ``ro_tdata``
     - out
     - 64
     - clk_sys
     - readout AXI4-Stream data
   * - ``ro_tvalid``, ``ro_tlast``
     - out
     - 1
     - clk_sys
     - readout AXI4-Stream valid and last
   * - ``ro_tready``
     - in
     - 1
     - clk_sys
     - readout AXI4-Stream ready
   * - ``busy``
     - out
     - 1
     - clk_sys
     - derandomizer busy
   * - ``xl_tx_data``, ``xu_tx_data``
     - out
     - 63
     - clk_sys
     - exchange word sent at the lower and the upper end (see Candidate
       exchange)
   * - ``xl_rx_data``, ``xu_rx_data``
     - in
     - 63
     - clk_sys
     - exchange word received at the lower and the upper end

Clocks and resets
-----------------

``clk_sys`` has 11 cycles per bunch crossing. Each ``lnk_clk[l]`` has the same
frequency reference, so it has exactly eight cycles per crossing, at a phase
that is unknown and that may move by one word period (3.125 ns) after each
PHY reset. We number the system cycles of a crossing 0 to 10. Cycle 0 is the
strobe cycle, and the clk_sys edge that starts it is the strobe edge. A
crossing's cycle ``n`` above 10 is cycle ``n - 11`` of the next crossing.

Resets are asserted asynchronously and released synchronously in their own
domain after two clock edges.

.. list-table::
   :header-rows: 1

   * - Reset
     - Effect while asserted and after release
   * - ``rst_sys_n``
     - Resets the whole system domain: timing unit (stopped until the next
       BCR), register file (every register to its reset value), read
       pointers, link status in the system domain (every link leaves the
       trigger), trigger path and output frames. The link domains keep
       running, including frame lock and event counters, and only the hold
       register of ``LNK_COUNT`` is cleared there. No sticky flag is set by
       this reset alone. A link rejoins the trigger only after a new
       alignment pulse.
   * - ``lnk_rst_n[l]``
     - Resets link ``l``'s receive side: input register, frame lock, write
       side and event counters. The hold register of ``LNK_COUNT`` keeps the
       last snapshot. Link ``l`` leaves the
       trigger from the cycle in which its synchronized reset is seen in the
       system domain until a new alignment pulse has restarted both pointers.
       Every other link keeps running.

No port accepts a transfer while the logic behind it is in reset:

- ``lnk_data`` and the flags of a link are ignored while its reset or its
  reset synchronizer is asserted.
- ``apb_pready`` is low while ``rst_sys_n`` is asserted, so an APB transfer
  waits. An access whose setup phase is the first cycle after the release is
  served normally.
- ``ttc_*`` pulses are ignored in reset. The TX outputs are zero with
  ``tx*_sof`` low, and ``irq`` is low.

The release is counted from the port. The second ``clk_sys`` edge that
samples ``rst_sys_n`` high releases the system domain, and the cycle that this
edge starts is the first cycle after the release. A ``ttc_*`` pulse is sampled
from that cycle on (an L1A before crossing 0 is still ignored), and one in an
earlier cycle is ignored. An APB setup phase in that cycle is served as in
normal operation, with one wait state (two for a read of the rate counter
or spy memory window), and one in an earlier cycle has one wait state more
(see Register file). ``ro_tvalid`` is low until an event is stored after the
release, so ``ro_tready`` has no effect
before then. In the same way, the third ``lnk_clk[l]`` edge that samples
``lnk_rst_n[l]`` high is the first to take a word from ``lnk_data``. A port
edge close to a clock edge can be seen one edge later.

The two resets are independent. They can be asserted and released together
or in either order, and each acts on its own domain as in the table above.
Whatever the order, a link rejoins the trigger only after a pulse that is
issued once the timing unit runs and the link's ``LNK_STATUS.RESET`` has
cleared. A pulse issued while ``RESET`` still reads 1 does not bring the link
up. With ``AUTO`` set, as after reset, auto-realign requests the pulse when
the link is locked.

Link frame
----------

A link sends one frame of eight 16-bit words per crossing. Byte 0 (bits 7:0)
of a word is sent first. K characters are used only as follows.

.. list-table::
   :header-rows: 1

   * - Word
     - Barrel
     - Endcap
   * - 0
     - candidate 0
     - candidate 0
   * - 1
     - candidate 1
     - candidate 1
   * - 2
     - flags and BCID
     - candidate 2
   * - 3
     - end of frame
     - candidate 3
   * - 4
     - padding
     - flags and BCID
   * - 5
     - padding
     - end of frame
   * - 6
     - padding
     - padding
   * - 7
     - padding
     - padding

.. list-table::
   :header-rows: 1

   * - Word type
     - Bits 15:8
     - Bits 7:0
     - ``charisk``
   * - candidate
     - ``{flags[3:0], pt[3:0]}``
     - ``roi[7:0]``
     - ``2'b00``
   * - flags and BCID
     - ``{gflags[3:0], bcid[11:8]}``
     - ``bcid[7:0]``
     - ``2'b00``
   * - end of frame
     - ``crc[7:0]``
     - K29.7 (``8'hFD``)
     - ``2'b01``
   * - padding
     - D5.6 (``8'hC5``)
     - K28.5 (``8'hBC``)
     - ``2'b01``

So a candidate word is ``{flags, pt, roi}`` and a flags word is
``{gflags, bcid}``. A candidate with ``pt = 0`` is no candidate. An idle line
sends padding words only.

The CRC-8 covers the candidate words and the flags word, taken byte by byte in
the order word 0 bits 7:0, word 0 bits 15:8, word 1 bits 7:0 and so on (6
bytes for a barrel frame, 10 for an endcap frame). The generator polynomial is
x^8+x^2+x+1 (``8'h07``, parameter ``SMP_CRC_POLY``), the initial value is
``8'h00``, each byte is shifted in most significant bit first, and nothing is
reflected or inverted. For each byte ``b``, ``crc = crc ^ b`` and then eight
times ``crc = crc[7] ? ((crc << 1) ^ poly) : (crc << 1)`` within 8 bits. The
ASCII string "123456789" gives ``8'hF4``.

Candidate index and slices
--------------------------

Candidate slot ``s`` of barrel link ``l`` has index ``2*l + s``. Slot ``s`` of
endcap link ``l`` has index ``2*NUM_BARREL + 4*(l - NUM_BARREL) + s``. Barrel
candidates therefore have the lower indices.

The keys are formed in four slices, slice ``k`` in cycle
``SLICE_START + k``. The links of each type are listed in link order with the
four edge links of that type (see Candidate exchange) moved to the end, and
slice ``k`` takes the ``k``-th quarter of each list. The edge keys are then in
slice 3 in the large build and in slices 2 and 3 in the small one, so they
are formed in cycle 4 or later, when the cross-chip vetoes are known. Slices
are an internal schedule and have no effect on results.

.. list-table:: Slices, large build
   :header-rows: 1

   * - Slice
     - Barrel links
     - Endcap links
   * - 0
     - 1 to 8
     - 33 to 50
   * - 1
     - 9 to 14, 17, 18
     - 51 to 66, 69, 70
   * - 2
     - 19 to 26
     - 71 to 88
   * - 3
     - 27 to 30, 0, 15, 16, 31
     - 89 to 102, 32, 67, 68, 103

.. list-table:: Slices, small build
   :header-rows: 1

   * - Slice
     - Barrel links
     - Endcap links
   * - 0
     - 1, 2
     - 9 to 12
   * - 1
     - 5, 6
     - 13, 14, 17, 18
   * - 2
     - 0, 3
     - 19 to 22
   * - 3
     - 4, 7
     - 8, 15, 16, 23

Link receiver
-------------

The receiver registers the PHY outputs once in the link clock. A free-running
counter gives each word a position 0 to 7.

Frame lock
   Lock is declared when K29.7 (``8'hFD`` with ``charisk[0]`` set, in bits
   7:0) has been seen at the same position in four consecutive frame periods.
   Once locked, the end-of-frame word is expected every eight words at the
   locked position. A frame period whose end-of-frame word is missing or
   misplaced is marked bad (its slot error bit is set). A K29.7 in bits 7:0
   at any other position of the period counts as a misplaced end-of-frame
   word, also when the locked position holds one. Lock is lost only after
   ``LOCK_LOSS`` consecutive frame periods with a missing or misplaced
   end-of-frame word (register ``LINK_CFG``, default 4). A single bit error
   that turns a data byte into K29.7 therefore costs one frame, except that
   with ``LOCK_LOSS`` 1 one in bits 7:0 loses lock.

   A ``LOCK_LOSS`` write reaches the link domain without a synchronizer,
   within one word period of the edge that ends its completing cycle (see
   Clock-domain crossings). The bad periods that a link has already counted
   are kept and compared with the new value at its next bad period. A bad
   period judged in the link cycle in which the value changes can be compared
   with either value or with a mix of their bits, so that link can lose lock
   early. It then goes down and rejoins, like any link that lost lock, after
   it locks again and a new pulse (auto-realign or ``LNK_CMD.ALIGN``).

Frame period and error bit
   The frame period of a locked link is the eight words that end with the
   end-of-frame position. Its data positions are the ``2+1`` (barrel) or
   ``4+1`` (endcap) words before the end-of-frame position, and the rest are
   padding positions. The frame's slot error bit is set when any of these
   holds in the period: a code or disparity error flag on any byte of any
   word, the end-of-frame word missing at its position, K29.7 anywhere else, a
   K character at a data position, or a word other than padding at a padding
   position (wrong length).

Event counters
   Two 8-bit counters in the link domain saturate at 255: ``CODE_ERR`` counts
   words with any code or disparity error flag, whether or not the link is
   locked, and ``FRAME_ERR`` counts the frame periods of a locked link whose
   error bit is set, whatever the cause, so it counts the frames lost to the
   trigger. They
   are read through a snapshot and cleared by a write (see ``LNK_COUNT``).
   In PRBS mode the two counters form the errored-word count (see PRBS
   test).

Alignment
---------

Both pointers of a link are started by one alignment pulse. A pulse is
requested by ``LNK_CMD.ALIGN``, ``CMD.ALIGN_ALL`` or auto-realign. Requests
that meet are merged into one pending request per link.

Pulse
   At the first strobe edge after a link's request has been registered, the
   pulse register of that link is asserted for cycles 0 to 3 (four system
   cycles, so that at least two link edges see it), its read pointer is
   loaded with ``RD_OFFSET``, and the request is no longer pending. While the
   timing unit is stopped (no BCR since reset), requests stay pending.

   The read pointer takes the ``RD_OFFSET`` held in cycle 10 before that
   strobe edge, and the write side takes ``WR_DELAY`` when it detects the
   pulse, at least two word periods after the edge. An ``LNK_CFG`` write
   stored at the strobe edge (completing cycle 10) therefore gives the pulse
   its new ``WR_DELAY`` but the old ``RD_OFFSET``. The pointer runs with the
   old offset until the next pulse while ``LNK_CFG`` reads the new one, so
   software requests another pulse to load it.

   The ``ALIGN_BUSY`` rule of ``LNK_CFG`` is checked in the first access
   cycle. A request raised in that cycle or in the completing cycle, by
   auto-realign or the engine, does not refuse a ``WR_DELAY`` change, and the
   pulse of that request uses the new ``WR_DELAY``.

Write side
   Let ``E`` be the first ``lnk_clk`` edge at which the first register of the
   pulse synchronizer samples the pulse high, and ``d`` the link's
   ``WR_DELAY`` (0 to 7), sampled in the link domain when the pulse is
   detected. The arm window contains the end-of-frame words that the input
   register samples at the eight edges ``E + 2 + d + j``, ``j = 0..7``. The
   first end-of-frame word of a locked link at its locked position inside
   the window starts the write side. The next frame is written to slot 0, the
   one after to slot 1, and so on. An end-of-frame word sampled at edge
   ``E + 2 + d`` (the pulse landing exactly on the end-of-frame word) is
   inside the window.

Start missed
   If the window passes without such a word (idle line, no lock, error
   burst), the write side stays stopped and ``START_MISSED`` is set until the
   next pulse.

Running write side
   Every field is written into the current slot as its word arrives. At each
   locked end-of-frame position the write pointer advances, whether or not a
   good frame arrived, and the slot's error bit records any fault of the frame
   period. The write side stops when lock is lost or the link is reset. A
   running write side stops when it detects a pulse, so ``RUN`` reads 0 from
   that detection until the arming word starts it again, or until the next
   pulse when the window passes without one.

Read side
   The read pointer advances at every strobe edge, so crossing ``P + n`` after
   the pulse's crossing ``P`` reads slot ``(RD_OFFSET + n) mod 8``. The slot is
   read for the whole crossing with no register between the slot and its
   users. It is in use until the end of cycle ``SLICE_START + 3`` (cycle 4
   in the large build and 5 in the small one), when the last slice of the
   sorter takes its keys.

A link is *up* (``LNK_STATUS.UP``) when all of the following hold, and only an
up link can contribute candidates:

- a pulse has been issued since the link's last reset was seen and since it
  was last down,
- the write side runs (``RUN``), its clock is alive (``ALIVE``), the link is not
  in reset, and
- no alignment is busy (``ALIGN_BUSY``).

``ALIGN_BUSY`` is set while a request is pending, and from the pulse until the
first strobe edge, at least two crossings after the pulse, at which the read
pointer advances onto slot 0, the slot that the write side starts with. That
edge comes ``2 + (6 - RD_OFFSET) mod 8`` crossings after the pulse (eight for
offset 0, nine for offset 7). The advance one crossing after the pulse is not
taken, because slot 0 is first written about two crossings after the pulse.
Offset 7 is six crossings older than the minimum-latency offset when
``WR_DELAY`` is not 0, which is inside the usable window. The link therefore
never checks or contributes a slot written before the pulse, for every offset
of the usable window, and is not judged before its write side can run.

From the clearing of ``ALIGN_BUSY`` on, a link that had a pulse issued is
judged in every cycle until it goes down. It goes down if ``RUN`` is low,
``START_MISSED`` is set, or its write side never detected the pulse (the
pulse is echoed back from the link domain). ``ALIVE`` is not part of this
judgement. If it is still clear, ``UP`` waits for it.

Auto-realign
   With ``LNK_CFG.AUTO`` set, a link that is not up, not in reset, not busy
   and locked requests a pulse by itself. This restarts a link after its
   reset, after a start missed and after lock was lost and regained.

Stopped clock
   Bit 0 of the write pointer crosses to the system domain, where it toggles
   once per crossing while the write side runs. The timing unit gives a
   shared tick every second crossing. ``ALIVE`` is set by an observed toggle
   and by nothing else, and a tick interval without a toggle clears it. A
   link that is alive or has a pulse issued goes down at such a tick, so it
   leaves the trigger within four crossings (plus the synchronizer delay) of
   its last pointer toggle. Busy time counts as toggled, because the write
   side pauses while it restarts. A pulse issued while the clock is stopped
   is not echoed, so the link goes down again when the pulse stops being
   busy, and a clock that returns later brings back neither ``UP`` nor the
   old pointer sequence. This keeps frames that were left in the slots from
   being replayed when the read pointer and the bunch counter come round to
   them again, which takes 16 crossings at the shortest orbit.

Minimum-latency offsets
~~~~~~~~~~~~~~~~~~~~~~~

The pulse is launched at strobe edge ``t0`` and reaches the first
synchronizer register of every link within the pulse path budget ``B`` =
0.30 ns, which includes the setup time of that register (see Clock-domain
crossings). A link edge ``B`` or more after ``t0`` therefore takes the pulse.
An earlier edge may take it or leave it to the next edge. The first edge
``E`` that samples the pulse high lies in ``t0 < E <= t0 + T_w`` (``T_w`` =
3.125 ns), or in ``t0 + T_w < E < t0 + T_w + B`` for a link edge less than
``B`` after ``t0`` that leaves the pulse to the next edge. The bins below are
taken from ``t0``, and the budget is charged to the slot path. A metastable
first sample moves ``E`` by one edge and the arming word by one window
position, but not the frame itself.

Write-side calibration (see Calibration) leaves the arming end-of-frame word
at window position ``j = 3`` of the ``E`` seen in its border step, for every
link phase. The frame written to slot 0 then has its end-of-frame word
written at ``E + (14 + d) * T_w``, that is in the bin
``(t0 + (14 + d) * T_w, t0 + (15 + d) * T_w]``, or less than ``B`` past its
late edge when calibration saw ``E`` one edge late. A link that saw the late
edge stores a ``WR_DELAY`` one lower, modulo 8, for the same frame. Both
results are correct. They differ in ``RD_OFFSET`` when one of the two delays
is 0, and the late result reads one crossing younger (``BCID_OFS`` one lower)
when its delay is 0 and the other is 1. A PHY reset moves the arming word by
one word either way, to ``j = 2`` or ``j = 4``, which stays inside the
window. The minimum-latency offset reads slot 0 at the earliest strobe
edge not before the late edge of the bin plus one word period,
``t0 + (16 + d) * T_w``, with no further term for the synchronizer because the
bin already contains it. With ``n`` crossings from ``t0`` to that strobe,
``RD_OFFSET = (8 - n) mod 8``.

The synchronization latency is measured from the ``lnk_clk`` edge that writes
the end-of-frame word into its slot (one edge after the input register
samples it from the port) to the ``clk_sys`` edge that ends cycle 0 of the
crossing that reads the slot (``T_sys`` = 2.273 ns after the strobe edge).

.. list-table::
   :header-rows: 1

   * - ``WR_DELAY`` d
     - ``n``
     - ``RD_OFFSET``
     - Latency at calibration (ns)
     - Latency after ±1 word (ns)
   * - 0
     - 2
     - 6
     - 5.10 to 8.52
     - 1.97 to 11.65
   * - 1
     - 3
     - 5
     - 26.97 to 30.40
     - 23.85 to 33.52
   * - 2
     - 3
     - 5
     - 23.85 to 27.27
     - 20.72 to 30.40
   * - 3
     - 3
     - 5
     - 20.72 to 24.15
     - 17.60 to 27.27
   * - 4
     - 3
     - 5
     - 17.60 to 21.02
     - 14.47 to 24.15
   * - 5
     - 3
     - 5
     - 14.47 to 17.90
     - 11.35 to 21.02
   * - 6
     - 3
     - 5
     - 11.35 to 14.77
     - 8.22 to 17.90
   * - 7
     - 3
     - 5
     - 8.22 to 11.65
     - 5.10 to 14.77

The low ends include an ``E`` one edge late. The worst case is 33.52 ns,
inside the 35 ns limit of the requirements.

At calibration the end-of-frame word is written at least one word period
before the strobe edge that reads it, less ``B`` when ``E`` came one edge
late. With a PHY one word late and ``d = 0`` it can therefore be written up
to ``B`` after that strobe edge, into the slot being read. This is the only
write that may meet the slot being read. Nothing takes the slot at the strobe
edge itself, the first capture is at the end of cycle 0, and the
slot-to-system constraint below leaves ``B`` of the system period for this
write, so the word is still captured correctly. The margin of one word period
is thus kept against that capture, which is what a PHY shift of one word
needs. Keeping it against the strobe edge as well would move the ``d = 0`` row
to ``n = 3`` and its worst case to 36.65 ns, over the limit. Any other write
to the slot being read in cycles 0 to ``SLICE_START + 3``, including an
end-of-frame word
written later than ``B`` after the strobe edge, is a fault.

The slot being read is rewritten eight crossings after it was written, from
its first data word on. Offsets are usable only while that rewrite, with the
PHY one word early, comes after the end of cycle ``SLICE_START + 3`` (4 in
the large build, 5 in the small one). This is one crossing less
at the old edge of the window than a check in cycle 0 alone would accept.

Clock-domain crossings
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Path
     - Constraint
     - Reason
   * - slot registers (``lnk_clk``) to ``clk_sys`` registers
     - max delay 1.77 ns, data path only
     - The pointer distance keeps the slot stable while it is read, except
       that a word written at the strobe edge must be captured at the next
       edge. 2.273 ns less 0.30 ns pulse path, 0.10 ns clock uncertainty and
       0.10 ns margin. Setup of the capture register is checked in addition.
   * - alignment pulse register to first synchronizer register
     - max delay 0.30 ns, data path only
     - The minimum-latency table assumes the pulse reaches every link within
       this delay of the strobe edge.
   * - ``LOCK`` and ``RUN`` bits of the link status to their synchronizer
     - false path into a two-register synchronizer
     - The only synchronizer inputs with logic on the link side. ``LOCK`` is
       the receiver's lock flag in frame mode, and ``RUN`` is the write
       side's run flag or the lock flag in PRBS mode. The lock flag and the
       mode register never change at the same link edge, because a locked
       receiver drops its lock one cycle before it changes mode (see PRBS
       test). The run flag is low from the second link edge of PRBS mode
       until a pulse starts the write side after frame lock has returned, so
       it is never high together with the PRBS lock and never changes at the
       same edge. Each input thus changes at most once per edge and cannot
       glitch, except at a link reset of a locked checker, which clears the
       lock flag and the mode at once. A pulse on ``LOCK`` from unequal reset
       arrival, taken by the synchronizer before the reset is seen in the
       system domain, would with ``AUTO`` set ask for one alignment pulse. That
       pulse finds the link in reset or before frame lock, so
       ``START_MISSED`` reads 1 until the next pulse. ``LINK_DOWN`` and
       ``irq`` are set by the reset itself, and the link rejoins by
       auto-realign as after any link reset.
   * - every other synchronizer input (status, toggles, reset)
     - false path into a two-register synchronizer
     - Single bits or toggles, resolved by the synchronizer.
   * - ``WR_DELAY``, ``LOCK_LOSS`` to the link domain
     - max delay 3.125 ns (one word period), data path only
     - Quasi-static. Apart from software pulses of a link under
       calibration (see Calibration), ``WR_DELAY`` changes at the latest at
       the strobe edge that issues a pulse, and the link samples it once,
       when it detects that pulse at least two word periods later. The
       other word period is left for the pulse path and clock uncertainty.
       ``LOCK_LOSS`` is covered under Frame lock.
   * - ``LNK_CFG.PRBS`` to the link domain
     - false path into a two-register synchronizer
     - A level, resolved by the synchronizer. The link acts on the change
       one or two cycles after the synchronizer output (see PRBS test).
   * - ``LNK_CFG.PRBS15`` to the link domain
     - max delay 3.125 ns (one word period), data path only
     - Quasi-static. A change arrives within one word period of the edge
       that writes it and is used from the next word on, and the word
       checked in the cycle of the change can see a mix of both patterns
       (see PRBS test).
   * - ``LNK_COUNT`` hold register (``lnk_clk``) to the read data register
     - max delay 2.273 ns (one system period), data path only
     - The hold register changes at the link edge that toggles the
       snapshot acknowledge, and ``SNAP_PEND`` clears at the earliest two
       ``clk_sys`` edges later, so a read that finds ``SNAP_PEND`` clear
       samples it more than two periods after the change. The other period
       is margin for setup, clock uncertainty and a late first synchronizer
       stage. Only ``rst_sys_n`` clears the register (see ``LNK_COUNT``).

PRBS test
---------

A link can be switched from frames to a pseudo-random bit sequence to
measure its error ratio. With ``LNK_CFG.PRBS`` set, the receiver checks every
word of the link against PRBS-7 or PRBS-15 (``LNK_CFG.PRBS15``), counts the
errored words, and the link is out of the trigger. Every other link keeps
running. The checker reuses the receiver registers that the frame path
leaves idle, so frame lock, the frame write side and the two event counters
are stopped while the link is in PRBS mode.

Sequences
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Pattern
     - ``PRBS15``
     - Recurrence
     - Polynomial
   * - PRBS-7
     - 0
     - ``b[n] = b[n-7] ^ b[n-6]``
     - x^7+x^6+1
   * - PRBS-15
     - 1
     - ``b[n] = b[n-15] ^ b[n-14]``
     - x^15+x^14+1

Neither sequence is inverted. Sequence bit ``b[16*w + i]`` is bit ``i`` of
word ``w``, so bit 0 of byte 0 is the first bit on the line. The checker
takes the decoded word, its K flags and its code and disparity error flags.
PRBS-31 is not built.

Checking
~~~~~~~~

The checker keeps one 16-bit history word. For each word it predicts the
next 16 sequence bits from the history with the recurrence of the pattern.
A word is *errored* when any of the following holds:

- it differs from the prediction in any bit,
- a K flag is set on either byte,
- a code or disparity error flag is set on either byte,
- the history holds the all-zero state, that is bits 15:9 (PRBS-7) or 15:1
  (PRBS-15) of the history are all zero. This state repeats itself, and it
  would otherwise lock onto a line of zero words.

A word that is not errored *matches*. The checker is either unlocked or
locked:

- Unlocked, the history takes each received word, so the checker
  synchronizes itself from the line and needs no seed. After 8 matching
  words in a row it locks. An errored word restarts that run.
- Locked, the history takes the predicted word instead of the received one,
  so the checker runs as a generator. A line bit error makes exactly one
  errored word and does not reach the prediction of the next word. Lock is
  lost after ``LINK_CFG.LOCK_LOSS`` errored words in a row (1 to 15,
  default 4), and a matching word restarts that run. The history then takes
  received words again.

The lock state used for a word is the one left by the word before, so the
eighth matching word is checked unlocked and the word that loses lock is
checked locked.

Counting
~~~~~~~~

The errored-word count of a link is 16 bits wide and saturates at 65535. It
counts every errored word, and every word checked while unlocked whether it
matches or not, so time out of lock never reads as error-free. The count
lives in the link domain and is read in ``LNK_COUNT`` 15:0 through the
snapshot of Per-link registers. A link whose checker is unlocked also sets
``LNK_STATUS.PRBS_UNLOCKED``, which only ``CMD.PRBS_CLEAR`` and
``rst_sys_n`` clear.

``PRBS_UNLOCKED`` and ``PRBS_LOCK`` are kept in the system domain. The
checker's lock state passes a two-register synchronizer, and
``PRBS_UNLOCKED`` is set at the end of every system cycle in which the link
is in PRBS mode and ``PRBS_LOCK`` reads 0. The checker needs at least eight
words to lock, so every unlocked stretch sets the flag. Both bits read 0
while ``LNK_CFG.PRBS`` is clear. The lock state crosses on the same
synchronizer bit as ``RUN``, so until the link domain has changed mode (see
below) and for three system cycles after, ``PRBS_LOCK`` can show the old
``RUN`` after ``PRBS`` is set, and ``RUN`` the old ``PRBS_LOCK`` after it is
cleared.

The number of words is the same for every link, because every link carries
exactly eight words per crossing. One 48-bit time base in the system domain
therefore stands for all of them. It is increased by 8 at the end of every
strobe cycle in which at least one link has ``LNK_CFG.PRBS`` set, and it
saturates at ``2^48 - 8``. The word error ratio of a link is its count over
the time base, and for sparse errors the bit error ratio is the count over
16 times the time base.

A link whose clock stops checks no words, so it adds nothing to its count
while the time base runs, and ``PRBS_LOCK`` keeps its last value. Its
snapshot then stays pending (``SNAP_PEND``), which is how software sees it.

Commands
~~~~~~~~

Two commands in ``CMD`` act on every link in PRBS mode at once, so that all
links are measured over one interval. A link is in PRBS mode for a command
when its ``LNK_CFG.PRBS`` reads 1 in the first access cycle of the ``CMD``
write.

``PRBS_CLEAR``
   Clears the time base at the end of the first access cycle, and the
   ``PRBS_UNLOCKED`` flag of every link in PRBS mode at the same edge. The
   count of every link in PRBS mode is cleared in the link domain, through
   the clear crossing of ``LNK_COUNT``.

``PRBS_SNAP``
   Copies the time base into ``PRBS_TIME_LO`` and ``PRBS_TIME_HI`` at the end
   of the first access cycle, and requests a snapshot of every link in PRBS
   mode, as ``LNK_CMD.SNAP`` does. ``LNK_COUNT`` of a link is valid once its
   ``SNAP_PEND`` is clear.

Neither command touches a link that is not in PRBS mode, so its code and
frame error counts and its snapshot are kept. A clear or snapshot reaches a
link domain within four link cycles of the first access cycle, while the
time base acts at once. An interval from a clear to a snapshot of ``n``
crossings therefore covers ``8*n`` words of each link to within four words.

Entering and leaving PRBS mode
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``LNK_CFG.PRBS`` reaches the link domain through a two-register
synchronizer. An unlocked link changes mode in the link cycle after the
synchronizer output changes, which is at most five link cycles after the
``LNK_CFG`` write reaches the link configuration. A locked link (frame lock
in frame mode, checker lock in PRBS mode) takes one cycle more. Its first
cycle only drops the lock, and the mode changes in the next, so that the
lock flag and the mode never change in one cycle (see Clock-domain
crossings). In each of these cycles the checker and frame lock are set to
unlocked with their run counts at zero, and both event counters, which hold
the count in PRBS mode, are cleared. The words received in these cycles are
not checked. The word of the cycle in which the mode changes enters the
history, and the next word is the first one checked.

In the system domain the link leaves the trigger as soon as ``PRBS`` is
set. It stops being up, its write pointer stops once the link domain
changes mode, and the clock watchdog later clears ``ALIVE``. ``LINK_DOWN``
is not set while ``PRBS`` is set, whatever the cause, so no ``irq`` is
raised for the link. While the link is in PRBS mode:

- ``LOCK``, ``RUN`` and ``UP`` read 0, and auto-realign requests no pulse,
- a pulse from ``LNK_CMD.ALIGN``, ``CMD.ALIGN_ALL`` or the calibration
  engine finds no end-of-frame word, so ``START_MISSED`` is set and the link
  stays down,
- the BCID latch does not capture, and ``LNK_BCID`` reads 0,
- the link's sticky flags are not set, because the link is never up.

When ``PRBS`` is cleared, the link domain returns to frames as above,
frame lock starts from unlocked, and the link rejoins the trigger as it does
after its own reset: frame lock after four frames, and then a pulse from
auto-realign (``AUTO`` set) or from ``LNK_CMD.ALIGN``. A pulse issued before
``LOCK`` reads 1 misses its start, and then ``START_MISSED`` and
``LINK_DOWN`` are set as for any link. ``LNK_BCID`` reads 0 until the first
BCR latch after ``PRBS`` is cleared.

A change of ``PRBS15`` while the link is in PRBS mode does not restart the
checker. A locked checker goes on as a generator of the new pattern, which
no longer matches the line, so it loses lock after ``LOCK_LOSS`` errored
words and synchronizes again. Every word until it locks again is counted.

Resets
~~~~~~

``lnk_rst_n[l]`` clears the checker, the count and the link's copy of the
mode, and leaves the snapshot hold register. After the release the link changes to PRBS
mode again as above, so its first checked word comes a few cycles after the
first word taken from ``lnk_data``, and it starts unlocked. The time base
and the other links are not affected, and ``LINK_DOWN`` is not set.

``rst_sys_n`` clears ``LNK_CFG.PRBS`` of every link, the time base,
``PRBS_TIME``, the flags and the hold registers. Each link domain leaves
PRBS mode at most five link cycles after the reset is asserted (six with
the checker locked), which clears its counters, and the link rejoins as
after any system reset.

Timing unit
-----------

The timing unit is stopped after ``rst_sys_n`` until the first BCR: there is
no strobe, no pulse and no output frame. A BCR sampled in cycle ``t`` makes
cycle ``t + 1 + PHASE_ADJ`` the first strobe cycle (``TIM_CFG.PHASE_ADJ``, 0 to
10). The crossing that starts there has bunch counter ``BC_LOAD``. From then
on, the strobe comes every 11 cycles and cannot move until the next
``rst_sys_n``. Output timing depends only on the number of strobes since the
first BCR.

The 12-bit bunch counter advances at each strobe edge and wraps from
``ORBIT_LEN - 1`` to 0. A BCR loads ``BC_LOAD`` at the next strobe edge. The
first BCR fixes the expected BCR cycle, ``10 - PHASE_ADJ``. A later BCR in
another cycle sets ``STICKY.BCR_PHASE``. A later BCR in a crossing whose
bunch counter plus one, modulo ``ORBIT_LEN``, is not ``BC_LOAD`` sets
``STICKY.BCR_ORBIT``. Neither moves the strobe. ``ttc_ecr`` and ``ttc_l1a``
are used by the level-1 pipeline.

Some cases follow from these rules and are listed here because tests meet them:

- ``TIM_STATUS.RUN`` is set in the cycle after the first BCR, and the bunch
  counter shows ``BC_LOAD`` from then on, before the first strobe.
- A BCR between the first BCR and the first strobe is a later BCR in the wrong
  cycle, so it sets ``BCR_PHASE``.
- If ``ORBIT_LEN`` is lowered below the current count, the bunch counter goes
  to 0 at the next strobe, and the orbit check uses that next value.
- A request is issued at a strobe edge only if it was pending in the running
  cycle 10 before that edge. With ``PHASE_ADJ`` = 0 the first strobe has no
  such cycle, so requests pending before it are issued at the second strobe.
- A request that arrives in the cycle 10 in which a pending request of the same
  link is issued stays pending and gives a second pulse one crossing later.
- A BCR's load takes the ``BC_LOAD`` held in cycle 10 before the loading
  strobe edge, while the orbit check of a later BCR uses the ``BC_LOAD`` and
  ``ORBIT_LEN`` held in the BCR's own cycle. A ``BC_LOAD`` write applied
  between the two is loaded without being checked, and the next BCR is checked
  against it. After a first BCR with ``PHASE_ADJ`` above 0, the bunch counter
  shows the ``BC_LOAD`` of the BCR's cycle until the first strobe edge loads
  the value of the cycle before that edge.
- The first BCR takes the ``PHASE_ADJ`` held in its own cycle, so a
  ``TIM_CFG`` write applied at the edge that ends that cycle is not used.
  ``PHASE_ADJ`` is used only by the first BCR after ``rst_sys_n``, which also
  clears it, so it must be written between the release and that BCR.

Frame monitor
-------------

In cycle 0 of every crossing the monitor of each link checks the slot being
read:

- ``crc_ok``: the CRC recomputed over the candidate and flags fields equals
  the stored CRC,
- ``bcid_ok``: the 13-bit sum ``bcid + BCID_OFS`` equals the bunch counter
  ``bc`` or ``bc + ORBIT_LEN`` (the sum modulo the orbit for BCIDs inside the
  orbit), with the ``ORBIT_LEN`` held in cycle 10 before the strobe edge,
- ``frame_good = crc_ok & ~error_bit & bcid_ok & UP``, registered at the end
  of cycle 0.

A CRC error means that reading and writing overlapped. A BCID error with a
good CRC means a whole frame from the wrong crossing.

A failed check of an up link sets its sticky flags ``CRC_ERR``
(``~crc_ok``), ``BCID_ERR`` (``crc_ok & ~error_bit & ~bcid_ok``) and ``RX_ERR``
(error bit set) at the end of cycle 2, and only if the link is still up in
cycle 2. A PHY reset can cut the end-of-frame write of a frame that is read
in the next cycle 0 (``WR_DELAY`` 0 with the PHY one word late), and the
system domain sees that reset two edges later. The torn frame is dropped like
every failed frame, and the wait keeps it from setting a flag of a link that
is going down. ``LINK_DOWN`` is set while the link's reset is seen, at a
watchdog tick without a pointer toggle for a link that is alive or has a
pulse issued, and in the first cycle without ``ALIGN_BUSY`` in which a link
that had a pulse issued shows ``RUN`` low, ``START_MISSED`` set or no pulse
echo, so a running link that loses lock sets it as soon as ``RUN`` reads 0.
A system reset alone sets no flag, because ``LINK_DOWN`` is not taken from
the two cycles in which ``RESET`` reads 1 while the status crosses again.
It is never set while the link's ``LNK_CFG.PRBS`` is set.

In the crossing that starts at the first strobe after a BCR, the monitor
latches the BCID of the slot being read into ``LNK_BCID`` together with
``FRAME_OK = crc_ok & ~error_bit``. The BCID check is not part of
``FRAME_OK``, because calibration uses the latch to find BCIDs that are not
yet expected.

Trigger path
------------

Valid candidates
   A candidate is valid when its ``pt`` is not zero, its link is admitted
   (``MASK`` clear and ``BCID_OFS`` equal to ``TRIG_AGE``), its link is up,
   and its frame is good. A link whose ``BCID_OFS`` differs from ``TRIG_AGE``
   shows ``ADMITTED`` clear, so frames of different crossings never meet in
   one selection. Invalid candidates contribute nothing anywhere.

   Admission (``UP`` and ``ADMITTED``, and no calibration of the link) is
   sampled once per crossing, at the end of cycle 10 before the crossing's
   strobe edge. That one value is used for the overlap vetoes, the exchange
   word, all four slices and the used-link map of TX1, so a link is used for a whole
   crossing or not at all. ``frame_good`` also needs ``UP`` in cycle 0. A link
   whose ``UP`` rises therefore contributes from the crossing after the one in
   which it rose, one crossing later than ``UP`` alone would allow.

   ``ADMITTED`` is taken from ``TRIG_AGE`` and from the link configuration's
   ``MASK`` and ``BCID_OFS`` held in cycle 9, while the frame check of the
   crossing uses the link configuration's ``BCID_OFS`` of its cycle 0. An
   ``LNK_CFG`` write reaches the link configuration at the edge that ends its
   completing cycle (see Register file), so a ``MASK`` write that completes
   in cycle 9 or 10 is used from the crossing after next. An ``LNK_CFG`` write with ``PSTRB[2]`` or ``PSTRB[3]`` set
   (the bytes of ``BCID_OFS``) therefore holds the link's admission low in its
   completing cycle and in the cycle after it, and ``ADMITTED`` reads 0 in
   that next cycle. A write that completes in cycle 9 or 10 leaves the link
   out of the next crossing, whatever value it writes. A ``TRIG_AGE`` write
   needs no such rule, because the frame BCID of a crossing is computed with
   the ``TRIG_AGE`` of its admission (see Output frames).

Overlap removal
   Each boundary ``b`` names a link pair ``(A, B)`` and has ``OVL_PAIRS``
   entries ``(ROI_A, ROI_B, EN)``. For every enabled entry and every pair of
   valid candidates, one in link A with ``roi == ROI_A`` and one in link B with
   ``roi == ROI_B``, the candidate with the lower ``pt`` is vetoed. On equal
   ``pt`` the one with the higher index is vetoed. Pairs are evaluated
   independently, so a vetoed candidate still vetoes. Vetoed candidates are
   neither sorted nor counted. A table write is used from the first cycle 0
   at or after its completing cycle. The candidates of the edge links can
   also be vetoed, and marked not isolated, by a neighbouring chip (see
   Candidate exchange).

Isolation
   A candidate is *not isolated* when an enabled isolation entry pairs it
   with another candidate that is valid and has ``pt >= ISO_PT_MIN``. Such a
   candidate has its ``NOT_ISO`` flag set in TX0 and in the level-1 record.
   Pairs are evaluated independently, so a vetoed partner still counts. The
   flag of a vetoed candidate is never sent. ``NOT_ISO`` is not part of the
   key, so the selection and the multiplicities do not depend on it.
   ``ISO_PT_MIN`` 0 counts every valid partner, the same as 1, because a
   valid candidate has a ``pt`` above zero.

   Two tables give the pairs. The boundary table has ``ISO_PAIRS`` entries
   ``(ROI_A, ROI_B, EN)`` for every boundary ``b`` of the boundary list. An
   enabled entry pairs every candidate of link A with ``roi == ROI_A`` with
   every candidate of link B with ``roi == ROI_B``. The same-link table has
   ``ISO_SELF`` entries ``(ROI_1, ROI_2, EN)`` for the barrel links and as
   many for the endcap links. An enabled entry pairs two different candidate
   slots of one link of its type when one has ``roi == ROI_1`` and the other
   ``roi == ROI_2``. With ``ROI_1 == ROI_2`` it pairs two candidates that
   both have that ``roi``.

   Software leaves the pairs of the overlap table out of the isolation
   tables. Otherwise the duplicate that the overlap removal takes away marks
   its survivor as not isolated. The block does not check this. A table
   write or an ``ISO_PT_MIN`` write is used from the first cycle 0 at or
   after its completing cycle.

Boundary list
   With ``HB = NUM_BARREL/2`` and ``HE = NUM_ENDCAP/2`` sectors per side,
   barrel link ``l`` is sector ``l mod HB`` of side ``l / HB``, and endcap link
   ``NUM_BARREL + e`` is sector ``e mod HE`` of side ``e / HE``. The boundaries
   are numbered in this order:

   - ``b = l`` for ``l = 0..NUM_BARREL-1``: A = barrel link ``l``, B = the next
     barrel sector of the same side (sector ``(l + 1) mod HB``).
   - ``b = NUM_BARREL + e`` for ``e = 0..NUM_ENDCAP-1``: A = endcap link
     ``NUM_BARREL + e``, B = the next endcap sector of the same side.
   - ``b = NUM_BARREL + NUM_ENDCAP + e``: A = the barrel link of sector
     ``(e mod HE) * HB / HE`` (integer division) on side ``e / HE``, B = endcap
     link ``NUM_BARREL + e``.

Selection
   The key of a valid, not vetoed candidate is ``{pt, ~index}``. The 16
   highest keys are sent in descending order, so equal ``pt`` goes to the
   lower index. Positions beyond the number of such candidates are empty.

Multiplicity
   For each threshold ``k = 1..15`` the count of valid, not vetoed candidates
   with ``pt >= k``, saturated at 7.

Cycles
   Cycle 0: slots read, CRC and BCID checks, overlap, isolation and
   cross-chip matching. Cycle 1: ``frame_good`` and pair hits registered.
   The keys of slice ``k`` are formed in cycle ``SLICE_START + k`` and enter
   the selection network in the cycle after. The cross-chip vetoes and marks
   are known from cycle 4. The first output word leaves in cycle
   ``TX_START``. A new crossing is accepted every 11 cycles.

Output frames
-------------

Both TX ports send one frame of 11 words per crossing, word 0 in cycle
``TX_START`` after the strobe of the crossing whose frames were read, with
``tx*_sof`` high in that cycle only. Every bit of ``tx0_data``, ``tx1_data``,
``tx0_sof`` and ``tx1_sof`` is driven by a register with no logic after it,
so a word changes only at a ``clk_sys`` edge. The trigger-path latency, from
the strobe edge that presents a crossing's slots to the edge at which word 0
of its TX0 frame appears, is ``TX_START`` cycles (22 in the large build and
18 in the small one, at most 22 by the requirements). After the first BCR the
first frame starts ``TX_START`` cycles after the first strobe, and a frame
follows every crossing, whether or not it has candidates. Before that, and
in reset, the TX outputs are zero.

The frame BCID is ``(bc - TRIG_AGE) mod ORBIT_LEN``, with ``bc`` the bunch
counter of the crossing whose frames were read, the ``TRIG_AGE`` against which
that crossing's admission was sampled (held in cycle 9 of the crossing before)
and the ``ORBIT_LEN`` held in cycle 10 of the crossing before, which the frame
check of the crossing uses too. It equals the BCID of every frame used, also
when ``TRIG_AGE``, ``ORBIT_LEN`` or a ``BCID_OFS`` is written in traffic. The
level-1 record of the crossing carries the same BCID.

A sorted-candidate field has 32 bits: ``roi`` in 7:0, ``pt`` in 11:8,
``flags`` in 15:12, the candidate index in 24:16, ``NOT_ISO`` in 25 and zero
in 31:26. An empty position is all zero.

.. list-table:: TX0
   :header-rows: 1

   * - Word
     - Bits 63:32
     - Bits 31:0
   * - 0 to 7
     - sorted candidate ``2w + 1``
     - sorted candidate ``2w``
   * - 8
     - zero
     - frame BCID in 11:0, number of non-empty positions (0 to 16) in 16:12
   * - 9
     - zero
     - zero
   * - 10
     - zero
     - CRC-8 in 7:0

.. list-table:: TX1
   :header-rows: 1

   * - Word
     - Content
   * - 0
     - frame BCID in 63:52, playback bit in 47, exchange used at the upper
       end in 46 and at the lower end in 45 (see Candidate exchange),
       multiplicity of threshold ``k`` in bits ``3k-1 : 3k-3`` (44:0), zero
       elsewhere
   * - 1
     - used-link map of links 0 to 63, bit ``l`` set when link ``l`` was up,
       admitted and its frame good
   * - 2
     - used-link map of links 64 to 127, zero above ``NL``
   * - 3 to 9
     - zero
   * - 10
     - CRC-8 in 7:0

The CRC of an output frame uses the link CRC algorithm over the 80 bytes of
words 0 to 9, bits 7:0 of word 0 first.

The *playback bit* of a crossing marks a crossing that carried played data,
so that test data is never taken for collisions downstream. It is set when
the crossing was played on this chip (see Snapshot and playback memory), or
when the word of either end was used in the crossing (exchange used) and
carries ``PLAYED``, because the neighbour's played candidates can then have
vetoed or marked our real ones. The level-1 record and the event header carry it
as well. It is 0 in every crossing while playback is not used.

Candidate exchange
------------------

A chip can cover part of each ring of sectors and exchange the candidates of
its ends with the chips beside it in phi. Without the exchange every ring
closes inside the chip (sector ``H-1`` neighbours sector 0 of the same side
through the wrap boundaries of the boundary list).

Geometry
~~~~~~~~

The *lower end* of the chip is sector 0 and its *upper end* is sector
``H-1`` of the barrel and the endcap ring of both sides (``H`` is ``HB`` or
``HE``). Each end has four *edge boundaries* ``k``, each with one *edge
link*:

.. list-table::
   :header-rows: 1

   * - ``k``
     - Ring
     - Edge link at the lower end
     - Edge link at the upper end
     - Edge candidates (lower end, upper end is 12 higher)
   * - 0
     - barrel, side 0
     - ``0``
     - ``HB - 1``
     - 0, 1
   * - 1
     - barrel, side 1
     - ``HB``
     - ``NUM_BARREL - 1``
     - 2, 3
   * - 2
     - endcap, side 0
     - ``NUM_BARREL``
     - ``NUM_BARREL + HE - 1``
     - 4 to 7
   * - 3
     - endcap, side 1
     - ``NUM_BARREL + HE``
     - ``NUM_BARREL + NUM_ENDCAP - 1``
     - 8 to 11

Edge candidate ``j`` (0 to 23) is slot ``s`` of the edge link of end ``x``
(0 lower, 1 upper) and boundary ``k`` with ``j = 12*x + {0, 2, 4, 8}[k] + s``.
The large build's edge links are 0, 15, 16, 31, 32, 67, 68 and 103, and the
small build's 0, 3, 4, 7, 8, 15, 16 and 23.

The upper end of one chip faces the lower end of the next chip in phi, and
the sector numbering continues from chip to chip. Edge boundary ``k`` of an
upper end faces edge boundary ``k`` of the lower end it meets. The board
connects ``xu_tx_data`` of each chip to ``xl_rx_data`` of the next, and
``xl_tx_data`` of the next to ``xu_rx_data`` of the first. Any number of
chips can form a ring this way. Two chips form a ring with the upper port of
each connected to the lower port of the other. An end with no neighbour is
left with ``XCH_EN`` clear. In a system of chips that exchange, software
disables the entries of the wrap boundaries (barrel and endcap ring, from
sector ``H-1`` to sector 0), because those sectors are no longer neighbours
inside the chip. Barrel-to-endcap pairs never cross an end.

Both chips of an exchange must see the same BCR in the same cycle and have
the same ``PHASE_ADJ``, ``TRIG_AGE``, ``ORBIT_LEN``, ``BC_LOAD`` and
``ISO_PT_MIN``. A difference in any of them makes the words of that end bad
(see Exchange good), except ``ISO_PT_MIN``, which only changes the marks.

Cross-chip tables
~~~~~~~~~~~~~~~~~

Each edge boundary ``k`` of each end has ``OVL_PAIRS`` overlap entries and
``ISO_PAIRS`` isolation entries, each ``(ROI_LOCAL, EN)``. Our edge candidate
*matches* an enabled entry of its edge boundary when its ``roi`` equals the
entry's ``ROI_LOCAL``. Entry ``e`` of edge boundary ``k`` pairs our
candidates that match it with the neighbour's candidates that match the
neighbour's own entry ``e`` of the facing edge boundary. A pair exists only
when both chips enable the entry, because a chip sends nothing for a
disabled entry and uses nothing that it receives for one. Each chip stores
only its own side of a pair.

The rules are those of the local tables, across the end:

- Overlap. For an enabled overlap entry and a pair of valid candidates, one
  on each chip, the one with the lower ``pt`` is vetoed. On equal ``pt`` the
  candidate at the upper end is vetoed, so the chip below in phi loses the
  tie. Pairs are independent, so a vetoed candidate still vetoes, and a
  candidate that matches several entries can be vetoed by any of them.
- Isolation. A candidate that matches an enabled isolation entry is not
  isolated when a valid candidate of the neighbour with
  ``pt >= ISO_PT_MIN`` matches the neighbour's entry.

Both hold only in a crossing in which the word of that end is good.

Exchange word
~~~~~~~~~~~~~

Each end sends one word and receives one word of 63 bits per crossing.
Group A, bits 54:0, carries what the receiver compares. Group B, bits 62:55,
is the CRC of group A.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Content
   * - ``4*(k*OVL_PAIRS + e) + 3 : 4*(k*OVL_PAIRS + e)`` (31:0)
     - ``PT`` of overlap entry ``e`` of edge boundary ``k``
     - highest ``pt`` among our valid candidates of the edge link that match
       the entry, zero if there is none or the entry is disabled
   * - ``32 + k*ISO_PAIRS + e`` (39:32)
     - ``ISO`` of isolation entry ``e`` of edge boundary ``k``
     - 1 when a valid candidate of the edge link with
       ``pt >= ISO_PT_MIN`` matches the entry
   * - 51:40
     - ``BCID``
     - frame BCID of the crossing, as sent in TX0 word 8
   * - 52
     - ``MARK``
     - 1 in every word sent
   * - 53
     - ``END``
     - the sending end, 0 lower and 1 upper
   * - 54
     - ``PLAYED``
     - 1 when the crossing is played on the sending chip and the played
       group holds at least one of the four edge links of the sending end
   * - 62:55
     - ``CRC``
     - CRC-8 of bits 54:0

The CRC uses the link CRC algorithm (polynomial ``0x07``, initial value 0,
each byte most significant bit first) over seven bytes, byte ``i`` being bits
``8i+7 : 8i`` of group A with bit 55 taken as zero, byte 0 first.

The played group holds edge links of the lower end when it is group 0, 2, 4
or 8 and of the upper end when it is group 1, 3, 8 or 12 in the large build.
In the small build every group holds edge links of both ends.

A candidate is valid here as in the trigger path: ``pt`` not zero, the link
admitted by the sample of cycle 10 before the crossing, and the frame good
as formed in cycle 0. The sender applies its own admission and frame check,
so no frame-good bit crosses.

Timing
~~~~~~

Edges are numbered from the strobe edge of the crossing (edge ``n`` ends
cycle ``n - 1``).

- Cycle 0. Our edge candidates are matched against our cross-chip entries
  on the slot reads of the crossing, and qualified by admission and the
  frame check.
- Edge 1. Group A is launched from registers. Edge 2. Group B is launched.
  Each group is held until the same edge of the next crossing.
- Edges 3 and 4. The receiver takes group A at edge 3, and at edge 4 it
  checks group A at the port against that capture and group B against its
  CRC. The registers of both steps load only at those edges.
- Cycle 3. The received ``PT`` and ``ISO`` fields of the capture of edge 3
  are compared with our edge candidates, and the cross-chip vetoes and marks
  are registered at edge 4.
- Cycle 4. They are qualified by the word being good and join the local
  veto and isolation mark of the candidate when its key is formed (slice 3
  in the large build, slices 2 and 3 in the small one).

The board budget, from the launch edge of one chip to the capture edge of
the other, is two ``clk_sys`` periods, including the skew between the two
chips' clocks. We split it into half a period inside the sender (from the
clock to the port), one period on the board and half a period inside the
receiver (from the port to the capture register). The unit and top-level
SDC therefore set an output delay of 1.5 periods and an input delay of 1.5
periods on the exchange ports, with a multicycle of two for setup (and one
for hold) on the paths to and from them. The multicycle holds because each
group is held for the whole crossing and captured two edges after its launch
edge. Nothing else is relaxed.

Exchange good
~~~~~~~~~~~~~

The word of an end is *good* in a crossing when all of these hold:

- ``XCH_EN`` of that end is set,
- the crossing is not the first after the release of ``rst_sys_n``,
- ``MARK`` is 1 and ``END`` is the opposite end (1 at our lower end, 0 at our
  upper end),
- ``BCID`` equals our frame BCID of the crossing,
- group A at edge 4 equals group A at edge 3,
- ``CRC`` at edge 4 equals the CRC of group A.

The ``MARK``, ``END`` and ``BCID`` checks use group A of edge 3, which the
second check makes equal to that of edge 4. When the
word of an end is not good, no cross-chip veto or mark of that end is applied
in that crossing. A muon at that end can then be kept by both chips, and an
edge candidate can be flagged isolated wrongly. A neighbour in reset or not
yet running, a neighbour at another ``TRIG_AGE`` or bunch count, a board
that connects two upper ends, a strobe one cycle late and a bit error on the
board all end here. A neighbour whose strobe is one cycle early gives good
words, because both captures fall inside its held word.

Each end reports its state:

- *Exchange used*, set when the word is good, in TX1 word 0 (bit 45 lower
  end, bit 46 upper end) and in the level-1 record of the crossing.
- *Played*, the ``PLAYED`` bit of a word that is used, which sets the
  playback bit of the crossing (see Output frames). ``PLAYED`` is not
  checked itself, and the bit of a word that is not used is ignored.
- ``STICKY.XL_ERR`` or ``XU_ERR``, set in every crossing in which ``XCH_EN``
  is set and the word is not good, except the first crossing after the
  release of ``rst_sys_n``. The flags are in ``IRQ_STATUS`` bits 11 and 12.
- ``XCH_CNT``, a 16-bit count per end of those crossings, saturating at
  65535.

A bad crossing is counted, and its flag set, at the edge that ends its
cycle 4. While the neighbour starts up, both chips count bad crossings, so
software clears ``XCH_CNT`` and the flags once both chips run.

Control
~~~~~~~

``XCH_CFG.XL_EN`` and ``XU_EN`` enable the ends. The value held in cycle 0
of a crossing is used for the whole crossing. With it clear, that end's
output is zero from the launch edges of that crossing, its input is ignored,
its exchange-used bit is 0 and nothing is counted.

``xl_tx_data`` and ``xu_tx_data`` are zero in reset and until the launch
edges of the first crossing after the first BCR. The inputs are ignored
while ``rst_sys_n`` is asserted and in the first crossing after its release.

Rate counters
-------------

The rate counters count what the trigger path used, over intervals of whole
orbits, for online monitoring. Each counter has 32 bits and saturates at
``2^32 - 1``. The block has ``NCNT = 2 * NL + 51`` counters (259 in the large
build, 99 in the small one). Software reads a snapshot of one interval while
the next interval is counted.

.. list-table::
   :header-rows: 1

   * - Index
     - Counter
     - Added in each crossing of the interval
   * - ``l``
     - ``USED[l]``
     - the used candidates of link ``l`` (valid and not vetoed, the
       candidates that enter the selection)
   * - ``NL + l``
     - ``REMOVED[l]``
     - the candidates of link ``l`` that are valid and vetoed by the overlap
       removal or by a neighbouring chip
   * - ``2 NL + k - 1``
     - ``MULT1[k]``, ``k = 1..15``
     - 1 when the multiplicity at threshold ``k`` is at least 1
   * - ``2 NL + 14 + k``
     - ``MULT2[k]``
     - 1 when the multiplicity at threshold ``k`` is at least 2
   * - ``2 NL + 29 + p``
     - ``PT[p]``, ``p = 1..15``
     - the used candidates with ``pt == p`` of the link chosen by
       ``RATE_CFG.LINK`` for the interval
   * - ``2 NL + 45``
     - ``XINGS``
     - 1
   * - ``2 NL + 46``
     - ``REMOVED_ONE``
     - 1 when the crossing has exactly one removed candidate
   * - ``2 NL + 47``
     - ``REMOVED_MANY``
     - 1 when it has two or more
   * - ``2 NL + 48``
     - ``NOT_ISO``
     - the used candidates with ``NOT_ISO`` set
   * - ``2 NL + 49``
     - ``XL_USED``
     - 1 when the exchange word of the lower end was used (TX1 word 0 bit 45)
   * - ``2 NL + 50``
     - ``XU_USED``
     - 1 when the exchange word of the upper end was used (bit 46)

A veto matches on the RoI alone and can hit an empty slot or a link that is
not used. Such a veto removes nothing and is not counted. The multiplicity is
the saturated count that TX1 sends. The counts of a crossing are those of
the frames read at its strobe, which are the contents of its TX0 and TX1
frames.

Crossings and boundaries
   A crossing is counted in cycles 0 to 10 after its strobe, and its bunch
   counter ``bc`` is the one of those cycles (the frame BCID plus
   ``TRIG_AGE``, modulo ``ORBIT_LEN``). An *orbit boundary* is a crossing
   whose ``bc`` equals the ``BC_LOAD`` held in its cycle 0. A BCR loads
   ``BC_LOAD``, and the bunch counter also reaches it once per orbit without
   one. Every decision about a crossing is taken in its cycle 0, with the
   ``RATE_CFG`` fields and the pending ``SNAP`` held in that cycle. A write is
   applied at the edge that ends its first access cycle, so a write whose
   completing cycle is cycle 0 of a crossing or earlier is seen by that
   crossing, and one that completes in cycle 1 or later by the next one.

Intervals
   With ``RATE_CFG.EN`` clear nothing is counted. The first interval starts
   at the first orbit boundary whose cycle 0 sees ``EN`` set. An interval
   contains the crossings from the boundary that starts it up to the
   crossing before the boundary that ends it, and that boundary starts the
   next interval, so every crossing of a running interval is counted exactly
   once, in exactly one interval. An interval uses the ``ORBITS`` and
   ``LINK`` held in cycle 0 of the boundary that starts it for its whole
   length, so a write of either while an interval runs is used from the next
   interval on.

   With ``ORBITS = N`` (1 to 65535) an interval ends at the ``N``-th boundary
   after its start. ``RATE_CMD.SNAP`` ends the interval at the next boundary
   whatever ``ORBITS`` is, and with ``ORBITS = 0`` only ``SNAP`` ends an
   interval. A ``SNAP`` is pending from its write until a boundary ends an
   interval, and a second ``SNAP`` while one is pending is merged with it. A
   ``SNAP`` written while ``EN`` is clear is ignored. With ``RATE_CFG.HOLD``
   set in cycle 0 of a boundary that would end the interval, the interval goes
   on, and it ends at the first boundary whose cycle 0 sees ``HOLD`` clear.
   Nothing is lost, and ``XINGS`` shows the length.

   When a crossing's cycle 0 sees ``EN`` clear, the running interval is
   dropped and never published, and a pending ``SNAP`` is cleared. A drain in
   progress (see below) still completes. Enabling again waits for the next
   boundary. ``RATE_STATUS.ACTIVE`` and ``SNAP_PEND`` change at the edge that
   ends cycle 0 of the crossing that starts, ends or drops an interval.

Drain and skipped boundaries
   The counts of an interval are gathered in the block and added into a
   memory bank in passes. When a boundary ends an interval, the last counts
   of that interval are added in one more pass, the *drain*.
   ``RATE_STATUS.DRAIN`` is set at the edge that ends cycle 0 of the ending
   boundary and clears at the *publish edge*, the edge that ends cycle 8 of
   the 11th crossing after it in the large build and cycle 7 of the 4th
   crossing after it in the small one. A boundary in the next 11 crossings
   (large) or 4 crossings (small) after the ending boundary therefore comes
   during the drain, and one 12 (large) or 5 (small) crossings after it
   does not. A boundary whose cycle 0 comes during a drain, with ``EN`` set,
   is *skipped*. It neither ends nor starts an interval and does not count
   as an orbit, the running interval goes on and its crossings are counted,
   and ``RATE_STICKY.SKIPPED`` is set at the edge that ends its cycle 0. With
   ``EN`` clear a boundary is neither taken nor skipped. This happens
   when a BCR out of phase or one crossing late or early puts two boundaries
   a crossing apart. A ``SNAP`` moves no boundary. A ``SNAP`` written just
   after the boundary that ended an interval ends the next one at the
   following boundary, at least 16 crossings later (the smallest
   ``ORBIT_LEN``), where no drain runs any more.

BCR and reset
   The counters follow the bunch counter. A BCR out of phase or out of orbit
   moves the boundaries only where it moves the bunch counter, and may
   therefore give two boundaries a crossing apart or, for a while, none. A
   missing BCR changes nothing, because the bunch counter reaches
   ``BC_LOAD`` every orbit by itself. A system reset clears ``RATE_CFG``, the
   pending ``SNAP``, ``RATE_STATUS``, ``RATE_XINGS`` and the flags, drops the
   running interval and the published snapshot, and counter reads return 0
   until the next publish.

Snapshot
   At the publish edge the interval's counts become the snapshot in one
   cycle. ``RATE_STATUS.SEQ`` increments, ``RATE_XINGS`` takes the number of
   crossings of the interval (the same value as ``XINGS``) and
   ``RATE_STICKY.READY`` is set. Until then the previous snapshot stays
   readable, whole. A counter read returns the snapshot published before its
   first access cycle. Software reads ``RATE_STATUS``, the counters and
   ``RATE_STATUS`` again. If ``SEQ`` is the same both times, every counter
   read came from that snapshot. A held interval publishes nothing until it
   ends.

Snapshot and playback memory
----------------------------

One memory of 32 entries records or plays the candidate words of one group
of eight consecutive links, group ``g`` holding links ``8g`` to ``8g + 7``.
``SPY_CFG.GROUP`` chooses the group (0 to 12 in the large build, 0 to 2 in
the small one). Barrel links come first and their count is a multiple of
eight, so a group holds links of one type only. The memory serves snapshot
or playback, never both at once, and ``SPY_STATUS.STATE`` shows which mode
runs (0 idle, 1 recording, 2 waiting for the playback start, 3 playing).

An entry holds one crossing:

- the 64-bit candidate word of each link ``i`` of the group, with candidate
  word ``s`` in bits ``16s + 15 : 16s`` as the frame carries it. A barrel
  link uses bits 31:0, and a snapshot writes 0 into bits 63:32.
- a flags word with ``GOOD`` 7:0, ``ADMITTED`` 15:8 and ``BC`` 27:16.

The memory holds no code and no parity, because it carries test data only.
Its contents after power-up are undefined, and neither reset clears them.

Snapshot
~~~~~~~~

``SPY_CMD.ARM`` starts a recording at entry 0. From the next crossing whose
cycle 0 sees the mode, every crossing is written to the next entry, in a
circle of 32 entries. The entry holds the slot reads of the group's links as
the monitors check them in cycle 0, before any playback. ``GOOD`` bit ``i``
is the frame check of link ``i`` (``frame_good``), ``ADMITTED`` bit ``i`` its
admission for the crossing, and ``BC`` the bunch counter of the crossing.

A recorded crossing triggers the snapshot when one of these holds:

- A ``SPY_CMD.TRIG`` write was applied at or before the edge that starts its
  cycle 0. A ``TRIG`` applied at the edge that ends cycle 0 belongs to the
  next crossing.
- ``SPY_CFG.TRIG_BCID`` is set and ``BC`` equals ``SPY_BCID``.
- ``SPY_CFG.TRIG_ERR`` is set and a link of the group is admitted without a
  good frame, or was admitted in the crossing before and is not in this one
  (a link leaving the trigger, for example by a reset or a calibration).

When several meet in one crossing, ``TRIG_SRC`` takes the command first,
then the BCID, then the error. The trigger sets ``TRIGGERED``, ``TRIG_SRC``
and ``TRIG_ENTRY``, the entry of the trigger crossing. The memory then
records ``POST`` more crossings (0 to 31) and stops at the end of cycle 8 of
the last one. ``DONE`` is set at that edge, and ``STATE`` reads 0 from the
next cycle. ``LAST_ENTRY`` is the entry of the last crossing written.
``WRAPPED`` is set once entry 31 has been written, and the oldest crossing
held is then at entry ``LAST_ENTRY + 1`` modulo 32, otherwise at entry 0.

``SPY_CMD.STOP`` ends a recording after the crossing being written, without
``DONE``. A new ``ARM`` clears ``TRIGGERED``, ``WRAPPED`` and ``TRIG_SRC``
and starts again at entry 0.

Playback
~~~~~~~~

Software writes ``SPY_LEN`` entries (1 to 32) through the memory window. Bits
7:0 of an entry's flags word are the *valid* bits of the group's links in
playback, and bits 27:8 are not used. ``SPY_CMD.PLAY`` sets ``STATE`` to 2.
The *start crossing* is the first crossing whose cycle 0 sees the mode and a
bunch counter equal to ``BC_LOAD`` (an orbit boundary, ``SPY_CFG.START`` = 0)
or to ``SPY_BCID`` (``START`` = 1). Entry 0 is played in the crossing after
the start crossing, entry ``k`` in the ``k``-th crossing after that, and
with ``SPY_CFG.LOOP`` set entry 0 follows entry ``LEN - 1``. ``STATE`` is 3
from the start crossing on.

In a played crossing every link of the group presents the entry's candidate
word instead of its slot read to the overlap removal, the isolation, the
exchange and the candidate decoder. A link whose valid bit is set is taken as
admitted with a good frame, and one whose valid bit is clear as not used.
From there the crossing goes through the trigger path as live data does. The
links outside the group are not touched. The monitors, event counters, PRBS
checkers and the calibration engine keep seeing the real links, so a link of
the group can be calibrated, reset or put into PRBS mode while it is played.
The crossing carries the playback bit (see Output frames), and the exchange
words of an end whose edge link is in the group carry ``PLAYED``.

A single pass ends at the end of cycle 10 of the crossing that plays entry
``LEN - 1``. ``DONE`` is set at that edge and ``STATE`` reads 0 from the next
cycle. ``SPY_CMD.STOP`` while waiting ends the mode at once. While playing,
a ``STOP`` applied at or before the edge that ends cycle 9 of a crossing
keeps the next crossing from being played. One applied later comes after the
next crossing has been admitted, so that crossing is played whole. The mode
then ends at the end of the last played crossing. A ``STOP`` does not set
``DONE``, except that the crossing that plays entry ``LEN - 1`` of a single
pass sets it in any case.

Memory window
~~~~~~~~~~~~~

The window at ``0x8000`` to ``0x8FFF`` gives entry ``e`` at ``0x8000 + 0x80 e``.

.. list-table::
   :header-rows: 1

   * - Offset in the entry
     - Word
   * - ``8i``
     - bits 31:0 of the candidate word of link ``i``
   * - ``8i + 4``
     - bits 63:32 of the candidate word of link ``i``
   * - ``0x40``
     - flags word, bits 27:0
   * - other
     - read zero, writes ignored

The macro has no write mask, so software writes go through a 64-bit staging
register:

- A write of a low word stores it in staging bits 31:0.
- A write of a high word stores it in staging bits 63:32 and writes all 64
  staging bits to the candidate word. Software therefore writes the low word
  first.
- A write of a flags word stores it in staging bits 31:0 and writes staging
  bits 27:0 to the flags word.

``PSTRB`` applies to the staging register. Staging is cleared by a system
reset.

A window read has two wait states and a window write one. While ``STATE`` is
not 0 every window access is refused with ``PSLVERR``. A refused read returns
zero, also with two wait states, and a refused write changes nothing, the
staging register included. Window accesses and the unit's own accesses to
the memory therefore never meet.

Register file
-------------

APB4 slave on ``clk_sys`` with 32-bit registers at byte addresses;
``PADDR[1:0]`` is ignored.

- Every transfer has exactly one wait state, except a read of the rate
  counter window (``0x6400`` to ``0x6FFF``) or of the spy memory window
  (``0x8000`` to ``0x8FFF``), which has two. ``PREADY`` is
  low in the first access cycle and high in the second, which completes the
  transfer. A write is applied, and read data is sampled, at the clock edge
  that ends the first access cycle, so the completing cycle already sees the
  written value. A counter or spy window read is sampled at the edge that
  ends its second access cycle and completes in the third. An
  accepted ``LNK_CFG`` write reaches the link configuration one cycle later,
  at the edge that ends the completing cycle.
- ``PRDATA``, ``PREADY`` and ``PSLVERR`` are driven straight from registers.
- ``PSTRB`` selects the bytes written. A byte with its strobe low keeps its
  value, and is not cleared in a W1C register or taken as a command. A write
  with every strobe low changes nothing, so it does not clear ``LNK_COUNT``.
- ``PSLVERR`` is high only in the completing cycle of a refused transfer,
  together with ``PREADY``. A refused write changes nothing. The only reads
  that are refused are those of the spy memory window while a mode runs,
  and they return zero.
- Addresses not listed, and link or table entries beyond the build's size,
  read zero and ignore writes without error. Writes to read-only fields are
  ignored.
- ``PPROT`` is ignored. ``PRDATA`` keeps the last read value between reads.
- A transfer whose setup or access phase fell into reset takes its address
  in its first access cycle after the release and then has two wait states,
  or three for a read of the rate counter or spy memory window. It is
  applied or sampled at the end of its second access cycle after the
  release (its third for a read of either window) and completes in the next
  cycle. A write whose access phase was cut is applied after the release in
  this way, whether or not it was applied before the reset.
- ``irq`` is the registered OR of ``IRQ_STATUS & IRQ_MASK``.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x0000``
     - ``ID``
     - RO
     - ``0x534D0102``
     - ``SIGNATURE`` 31:16 (``0x534D``), release number ``MAJOR`` 15:8 and
       ``MINOR`` 7:0; release 1.2 reads ``0x534D0102`` (release 1.1 read
       ``0x534D0101`` and release 1.0 ``0x534D0100``)
   * - ``0x0004``
     - ``BUILD``
     - RO
     - build
     - ``NUM_BARREL`` 7:0, ``NUM_ENDCAP`` 15:8, ``OVL_PAIRS`` 23:16,
       ``ISO_PAIRS`` 27:24, ``ISO_SELF`` 31:28
   * - ``0x0008``
     - ``BUILD2``
     - RO
     - build
     - ``NBOUND`` 9:0, ``TX_START`` 20:16
   * - ``0x0010``
     - ``TIM_CFG``
     - RW
     - 0
     - ``PHASE_ADJ`` 3:0, values above 10 refused
   * - ``0x0014``
     - ``ORBIT_LEN``
     - RW
     - 3564
     - 11:0, refused below 16 or not above ``BC_LOAD`` and ``TRIG_AGE``
   * - ``0x0018``
     - ``BC_LOAD``
     - RW
     - 0
     - 11:0, refused unless below ``ORBIT_LEN``
   * - ``0x001C``
     - ``TRIG_AGE``
     - RW
     - 0
     - 11:0, frame age of the trigger in crossings, refused unless below
       ``ORBIT_LEN``
   * - ``0x0020``
     - ``LINK_CFG``
     - RW
     - 4
     - ``LOCK_LOSS`` 3:0, zero refused (frame lock and the PRBS checker)
   * - ``0x0024``
     - ``TIM_STATUS``
     - RO
     - 0
     - ``RUN`` 0 (a BCR has started the timing unit), bunch counter 27:16
   * - ``0x0028``
     - ``CMD``
     - WO
     - 0
     - ``ALIGN_ALL`` 0 (request a pulse on every link), ``SNAP_ALL`` 1
       (snapshot request on every link), ``PRBS_CLEAR`` 2 and ``PRBS_SNAP``
       3 (see PRBS test), reads zero
   * - ``0x0030``
     - ``STICKY``
     - W1C
     - 0
     - ``BCR_PHASE`` 0, ``BCR_ORBIT`` 1, ``XL_ERR`` 2 and ``XU_ERR`` 3 (a bad
       exchange word at the lower and the upper end, see Candidate exchange)
   * - ``0x0034``
     - ``IRQ_MASK``
     - RW
     - 0
     - 15:0, as ``IRQ_STATUS``
   * - ``0x0038``
     - ``IRQ_STATUS``
     - RO
     - 0
     - ``BCR_PHASE`` 0, ``BCR_ORBIT`` 1, and the OR over links of
       ``CRC_ERR`` 2, ``BCID_ERR`` 3, ``RX_ERR`` 4, ``LINK_DOWN`` 5,
       ``CAL_STICKY`` not zero 6, ``L1_STICKY.OVERFLOW`` 7,
       ``L1_STICKY.CORRECTED`` 8, ``L1_STICKY.UNCORRECTABLE`` 9,
       ``L1_STICKY.PARITY`` 10, ``STICKY.XL_ERR`` 11, ``STICKY.XU_ERR`` 12,
       ``RATE_STICKY.READY`` 13, ``RATE_STICKY.SKIPPED`` 14,
       ``SPY_STICKY.DONE`` 15
   * - ``0x0040`` to ``0x004C``
     - ``LINK_UP[0..3]``
     - RO
     - 0
     - bit ``l mod 32`` of word ``l / 32`` is ``LNK_STATUS.UP`` of link ``l``
   * - ``0x0050`` to ``0x005C``
     - ``LINK_FLAGGED[0..3]``
     - RO
     - 0
     - the same bit is set when any sticky flag of link ``l`` is set
   * - ``0x0060``
     - ``PRBS_TIME_LO``
     - RO
     - 0
     - bits 31:0 of the time base taken by the last ``PRBS_SNAP``
   * - ``0x0064``
     - ``PRBS_TIME_HI``
     - RO
     - 0
     - bits 47:32 of the same value in 15:0
   * - ``0x0068``
     - ``ISO_PT_MIN``
     - RW
     - 0
     - 3:0, lowest ``pt`` of a partner that makes a candidate not isolated
       (see Trigger path)
   * - ``0x006C``
     - ``XCH_CFG``
     - RW
     - 0
     - ``XL_EN`` 0 and ``XU_EN`` 1, exchange at the lower and the upper end
       enabled (see Candidate exchange)
   * - ``0x0070``
     - ``XCH_CNT``
     - RO, write clears
     - 0
     - crossings with a bad exchange word at the lower end 15:0 and at the
       upper end 31:16, each saturating at 65535. Any write with a strobe set
       clears both.

Per-link registers
~~~~~~~~~~~~~~~~~~

Link ``l`` has its registers at ``0x1000 + 0x20 * l``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x00``
     - ``LNK_CFG``
     - RW
     - ``0x00000542``
     - ``MASK`` 0, ``AUTO`` 1 (auto-realign), ``PRBS`` 2 (PRBS mode),
       ``PRBS15`` 3 (0 PRBS-7, 1 PRBS-15), ``WR_DELAY`` 6:4,
       ``RD_OFFSET`` 10:8, ``BCID_OFS`` 27:16. Refused if it changes
       ``WR_DELAY`` while ``ALIGN_BUSY`` (as seen in the first access
       cycle), or if ``BCID_OFS`` is not below ``ORBIT_LEN``. ``WR_DELAY``
       and ``RD_OFFSET`` take effect at the next pulse (see Pulse).
   * - ``0x04``
     - ``LNK_CMD``
     - WO
     - 0
     - ``ALIGN`` 0 (request a pulse), ``SNAP`` 1 (snapshot request), reads
       zero
   * - ``0x08``
     - ``LNK_STATUS``
     - RO
     - ``0x40``
     - ``RESET`` 0, ``LOCK`` 1, ``RUN`` 2, ``START_MISSED`` 3, ``ALIGN_BUSY``
       4, ``ALIVE`` 5, ``ADMITTED`` 6, ``UP`` 7, ``SNAP_PEND`` 8,
       ``PRBS_LOCK`` 9, ``PRBS_UNLOCKED`` 10 (see PRBS test)
   * - ``0x0C``
     - ``LNK_STICKY``
     - W1C
     - 0
     - ``CRC_ERR`` 0, ``BCID_ERR`` 1, ``RX_ERR`` 2, ``LINK_DOWN`` 3
   * - ``0x10``
     - ``LNK_COUNT``
     - RO, write clears
     - 0
     - ``CODE_ERR`` 7:0, ``FRAME_ERR`` 15:8 of the last snapshot, or the
       errored-word count 15:0 if the snapshot was taken in PRBS mode. Any
       write clears both counters in the link domain.
   * - ``0x14``
     - ``LNK_BCID``
     - RO
     - 0
     - BCID latched at BCR 11:0, ``FRAME_OK`` 12, ``VALID`` 16 (latched at
       least once since reset and since ``PRBS`` was last set). Reads 0
       while ``VALID`` is clear.

Status bits that come from the link domain (``RESET``, ``LOCK``, ``RUN``,
``START_MISSED``) pass a two-register synchronizer and lag the link by up to
three system cycles. ``RESET`` reads 1 while the link's reset is asserted, and for the two cycles
after a system reset in which the link's state crosses again. ``ADMITTED``
reads 1 after reset, because every link is unmasked and its ``BCID_OFS``
equals ``TRIG_AGE``.

A snapshot request toggles into the link domain, the counters are copied into
a hold register, and an acknowledge toggles back. ``SNAP_PEND`` is set from
the request until the acknowledge arrives, and ``LNK_COUNT`` is valid while it
is clear. A link whose clock has stopped leaves ``SNAP_PEND`` set, and no
register access ever waits for a link clock. A snapshot pending across a link
reset completes after the reset with the counter values after the reset. The
hold register is cleared by ``rst_sys_n`` alone, so ``LNK_COUNT`` reads 0
after a system reset while the counters keep counting. A link reset clears
the counters and leaves the hold register, so ``LNK_COUNT`` reads the last
snapshot, the count before the reset, until the next snapshot completes. A
read that meets a link reset therefore returns the count before the reset. A clear wins over an
event in the same link cycle, and a clear requested during a link reset is
absorbed by it.

Overlap table
~~~~~~~~~~~~~

Entry ``e`` of boundary ``b`` is at ``0x4000 + 4 * (b * OVL_PAIRS + e)``,
RW, reset 0: ``ROI_A`` 7:0, ``ROI_B`` 15:8, ``EN`` 16.

Isolation tables
~~~~~~~~~~~~~~~~

Entry ``e`` of boundary ``b`` of the boundary table is at
``0x5000 + 4 * (b * ISO_PAIRS + e)``, RW, reset 0: ``ROI_A`` 7:0,
``ROI_B`` 15:8, ``EN`` 16. Entry ``e`` of the same-link table of link type
``t`` (0 barrel, 1 endcap) is at ``0x5800 + 4 * (t * ISO_SELF + e)``, RW,
reset 0: ``ROI_1`` 7:0, ``ROI_2`` 15:8, ``EN`` 16. Both tables are read back
as written.

Cross-chip tables
~~~~~~~~~~~~~~~~~

Overlap entry ``e`` of edge boundary ``k`` of end ``x`` (0 lower, 1 upper) is
at ``0x5C00 + 4 * ((4*x + k) * OVL_PAIRS + e)``, and isolation entry ``e`` at
``0x5C80 + 4 * ((4*x + k) * ISO_PAIRS + e)``. Both are RW with reset 0:
``ROI_LOCAL`` 7:0 and ``EN`` 16. They are read back as written.

Calibration registers
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x2000``
     - ``CAL_CFG``
     - RW
     - ``0x00031000``
     - ``MODE`` 0 (0 minimum latency, 1 target), ``OBSERVE`` 15:8
       (crossings of error counting per offset), ``RETRIES`` 19:16. Refused
       with ``OBSERVE`` 0, or while ``BUSY``.
   * - ``0x2004``
     - ``CAL_CMD``
     - WO
     - 0
     - ``START`` 0, refused while ``BUSY``, reads zero
   * - ``0x2008``
     - ``CAL_STATUS``
     - RO
     - 0
     - ``BUSY`` 0, ``LINK`` 14:8 (link under calibration, or the last one),
       ``STEP`` 19:16 (write-side step 0 to 7, scan step 8 to 15)
   * - ``0x200C``
     - ``CAL_STICKY``
     - W1C
     - 0
     - ``DONE`` 0, ``FAILED`` 1
   * - ``0x2010`` to ``0x201C``
     - ``CAL_SEL[0..3]``
     - RW
     - 0
     - bit ``l mod 32`` of word ``l / 32`` selects link ``l``, refused while
       ``BUSY``
   * - ``0x2020``
     - ``CAL_LAST``
     - RO
     - 0
     - of the link finished last: ``LINK`` 6:0, result 10:8, border ``c``
       14:12, scan map 23:16 (bit ``o`` set when offset ``o`` was
       error-free), ``RESTORED`` 24 (the link got its settings from before
       the run back, see Restore)
   * - ``0x2024``
     - ``CAL_AGES``
     - RO
     - 0
     - of the link finished last: ``age_min`` 11:0, ``age_old`` 27:16
   * - ``0x2100 + 4 * l``
     - ``CAL_RESULT[l]``
     - RO
     - 0
     - result code of link ``l`` 2:0

Level-1 registers
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x3000``
     - ``L1_CFG``
     - RW
     - ``0x00006164``
     - ``LATENCY`` 6:0, ``WINDOW`` 9:8, ``BUSY_THR`` 14:12. Refused unless
       ``1 <= WINDOW <= 3``, ``WINDOW + 1 <= LATENCY`` and
       ``1 <= BUSY_THR <= 7``.
   * - ``0x3004``
     - ``L1_STATUS``
     - RO
     - 0
     - ``EVENTS`` 3:0 (stored events), ``BUSY`` 4, ``FILLED`` 5,
       ``INJ_PEND`` 6 and ``PAR_PEND`` 7 (an armed flip not yet applied)
   * - ``0x3008``
     - ``L1_EVCNT``
     - RO
     - 0
     - event number of the next L1A 23:0
   * - ``0x300C``
     - ``L1_OVF``
     - RO, write clears
     - 0
     - refused L1As 15:0, saturating at 65535. Any write with a strobe set
       clears it.
   * - ``0x3010``
     - ``L1_STICKY``
     - W1C
     - 0
     - ``OVERFLOW`` 0, ``CORRECTED`` 1, ``UNCORRECTABLE`` 2, ``PARITY`` 3
   * - ``0x3014``
     - ``L1_ECC_CNT``
     - RO, write clears
     - 0
     - codewords read with a corrected error ``CORRECTED`` 15:0 and with an
       uncorrectable error ``UNCORRECTABLE`` 31:16, each saturating at 65535.
       Any write with a strobe set clears both.
   * - ``0x3018``
     - ``L1_PAR_CNT``
     - RO, write clears
     - 0
     - derandomizer columns read with a parity error 15:0, saturating at
       65535. Any write with a strobe set clears it.
   * - ``0x301C``
     - ``L1_ECC_ADDR``
     - RO
     - 0
     - codeword of the last corrected or uncorrectable error: ``XING`` 6:0
       (crossing number of the record modulo 128), ``WORD`` 8, ``COL`` 9, and
       ``UNCORRECTABLE`` 12 (that error was uncorrectable)
   * - ``0x3020``
     - ``L1_INJ``
     - RW
     - 0
     - ``BIT`` 7:0 (column bit), ``BIT2`` 15:8 (second bit of a double flip),
       ``COL`` 16, ``WORD`` 17, ``DOUBLE`` 18. Refused while ``INJ_PEND`` or
       ``PAR_PEND`` is set, when the value written has ``DOUBLE`` set and
       ``BIT2`` equal to ``BIT``, in the small build when it has ``COL`` set,
       and in the large build when it has ``WORD`` and ``COL`` both set.
   * - ``0x3024``
     - ``L1_CMD``
     - WO
     - 0
     - ``INJ`` 0 (arm a flip of a pipeline read), ``PAR`` 1 (arm a flip of a
       derandomizer parity bit), reads zero

Rate counter registers
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x6000``
     - ``RATE_CFG``
     - RW
     - ``0x00010000``
     - ``EN`` 0, ``HOLD`` 1, ``LINK`` 14:8, ``ORBITS`` 31:16. Refused when
       ``LINK`` is ``NL`` or above.
   * - ``0x6004``
     - ``RATE_CMD``
     - WO
     - 0
     - ``SNAP`` 0 (end the interval at the next boundary), reads zero
   * - ``0x6008``
     - ``RATE_STATUS``
     - RO
     - 0
     - ``SEQ`` 15:0 (snapshots published since reset, wrapping), ``ACTIVE``
       16 (an interval runs), ``DRAIN`` 17, ``SNAP_PEND`` 18
   * - ``0x600C``
     - ``RATE_XINGS``
     - RO
     - 0
     - crossings of the published snapshot
   * - ``0x6010``
     - ``RATE_STICKY``
     - W1C
     - 0
     - ``READY`` 0 (a snapshot was published), ``SKIPPED`` 1 (a boundary was
       skipped)
   * - ``0x6400 + 4i``
     - ``RATE_CNT[i]``
     - RO
     - 0
     - counter ``i`` of the snapshot for ``i < NCNT``, zero above. Reads
       have two wait states.

Snapshot and playback registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x7000``
     - ``SPY_CFG``
     - RW
     - 0
     - ``GROUP`` 3:0, ``TRIG_BCID`` 8, ``TRIG_ERR`` 9, ``START`` 12 (0 at an
       orbit boundary, 1 at ``SPY_BCID``), ``LOOP`` 13, ``POST`` 20:16.
       Refused while ``STATE`` is not 0 and when ``GROUP`` is ``NL / 8`` or
       above.
   * - ``0x7004``
     - ``SPY_BCID``
     - RW
     - 0
     - ``BCID`` 11:0, for the BCID trigger and the playback start. Refused
       while ``STATE`` is not 0.
   * - ``0x7008``
     - ``SPY_LEN``
     - RW
     - 32
     - ``LEN`` 5:0, entries of a playback pass. Refused while ``STATE`` is
       not 0 and when ``LEN`` is 0 or above 32.
   * - ``0x700C``
     - ``SPY_CMD``
     - WO
     - 0
     - ``ARM`` 0, ``TRIG`` 1, ``PLAY`` 2, ``STOP`` 3, reads zero. ``ARM`` or
       ``PLAY`` while ``STATE`` is not 0, or both in one write, is refused.
       ``TRIG`` outside a recording or after its trigger, and ``STOP`` while
       ``STATE`` is 0, are ignored.
   * - ``0x7010``
     - ``SPY_STATUS``
     - RO
     - 0
     - ``STATE`` 1:0, ``TRIGGERED`` 2, ``WRAPPED`` 3, ``TRIG_ENTRY`` 12:8,
       ``LAST_ENTRY`` 20:16, ``TRIG_SRC`` 25:24 (1 command, 2 BCID, 3 error)
   * - ``0x7014``
     - ``SPY_STICKY``
     - W1C
     - 0
     - ``DONE`` 0 (a snapshot or a single pass of playback ended)
   * - ``0x8000`` to ``0x8FFF``
     - memory window
     - RW
     - undefined
     - see Snapshot and playback memory

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests in the same cycle or while one is in progress
     - Outcome
   * - APB write of 1 to a W1C flag and a hardware set of that flag
     - The flag stays set.
   * - Write to ``LNK_COUNT`` and counting in the link domain
     - The clear is applied in the link domain a few link cycles after the
       write. Events after it are counted, and events before it are lost.
   * - Snapshot request and clear arrive in the same link cycle
     - The hold register takes the values before the clear.
   * - Snapshot request while ``SNAP_PEND`` is set
     - Ignored without error. The pending snapshot completes.
   * - Alignment requests from software, ``ALIGN_ALL`` and auto-realign
     - Merged into one pending request, one pulse.
   * - Alignment request while the link's previous pulse is busy
     - A new pulse is issued at the next strobe and the busy time restarts.
   * - ``LNK_CFG`` write changing ``WR_DELAY`` while ``ALIGN_BUSY``
     - Refused with ``PSLVERR`` when ``ALIGN_BUSY`` is set in the first
       access cycle.
   * - Alignment request raised in the first access or the completing cycle
       of an ``LNK_CFG`` write that changes ``WR_DELAY``
     - The write is not refused, and the pulse of that request uses the new
       ``WR_DELAY``.
   * - ``LNK_CFG`` write stored at the strobe edge that issues the link's
       pulse
     - The pulse loads the old ``RD_OFFSET`` and uses the new ``WR_DELAY``.
       The new offset needs another pulse.
   * - ``LINK_CFG.LOCK_LOSS`` write while a link counts bad frame periods
     - The count is kept and compared with the new value. A link judged in
       the link cycle of the change can lose lock early (see Frame lock).
   * - Register writes that check another register (``ORBIT_LEN``,
       ``BC_LOAD``, ``TRIG_AGE``, ``BCID_OFS``)
     - Checked against the values before the write. The ``BCID_OFS`` rule is
       checked on every ``LNK_CFG`` write, even one that keeps ``BCID_OFS``.
       ``ORBIT_LEN`` writes do not check the links.
   * - ``BC_LOAD`` write between a later BCR and the strobe edge that loads
       it
     - The new value is loaded. The BCR was checked against the old one.
   * - ``TIM_CFG`` write applied at the edge that ends the cycle of the first
       BCR
     - The first BCR uses the old ``PHASE_ADJ``.
   * - ``TRIG_AGE`` write while links are admitted
     - Crossings admitted before the write keep the old ``TRIG_AGE`` in their
       TX and record BCID. Links whose ``BCID_OFS`` differs from the new
       value leave the trigger at the next admission sample.
   * - ``LNK_CFG`` write with a byte strobe over ``BCID_OFS`` completing in
       cycle 9 or 10
     - The link is not admitted for the next crossing.
   * - ``ORBIT_LEN`` write in traffic
     - The frame check and the TX and record BCID of a crossing use the
       ``ORBIT_LEN`` held in cycle 10 of the crossing before.
   * - Overlap table write and its use in cycle 0
     - The write is used from the first cycle 0 at or after its completing
       cycle.
   * - Isolation table or ``ISO_PT_MIN`` write and its use in cycle 0
     - The write is used from the first cycle 0 at or after its completing
       cycle. A write completing in cycle 0 is used by that crossing, and one
       completing in cycles 1 to 10 by the next. The marks of a crossing come
       from one set of values, those held in its cycle 0.
   * - ``XCH_CFG``, cross-chip table or ``ISO_PT_MIN`` write and the
       exchange
     - The write is used from the first cycle 0 at or after its completing
       cycle. A write completing in cycle 0 is used by that crossing, and one
       completing in cycles 1 to 10 by the next. The word sent, the use of
       the word received, the exchange-used bits and the counting of a
       crossing all come from the values held in its cycle 0.
   * - ``XCH_CNT`` write and a bad crossing counted in its first access or
       its completing cycle
     - The counter is cleared at the edge that ends the first access cycle,
       and the bad crossing is counted after the clear, so the count reads 1.
       Its ``STICKY`` flag is set. A bad crossing counted in the setup cycle
       is cleared with the count.
   * - W1C write of ``STICKY.XL_ERR`` or ``XU_ERR`` and a bad crossing counted
       in the first access or the completing cycle of the write
     - A bad crossing counted in the first access cycle keeps the flag set.
       One counted in the completing cycle sets it again at the edge that
       ends that cycle, so the flag reads 0 in the completing cycle only,
       and ``irq`` is low for one cycle, one cycle later.
   * - APB write of ``LNK_CFG`` and a calibration engine write of the same
       link in the same cycle
     - The cycle is the completing cycle of the APB write. The APB write
       wins, and the engine's write of that cycle is lost. An engine write in
       the cycle before is applied first, and the APB write then replaces
       only its strobed bytes. An engine write in the cycle after replaces
       the APB write.
   * - APB write of ``LNK_CFG`` to a link under calibration in a cycle
       without an engine write of that link
     - Accepted and stored as usual. The step in progress uses it, and the
       link can end with another result (see Calibration).
   * - ``LNK_CMD.ALIGN`` or ``CMD.ALIGN_ALL`` for a link under calibration
     - Merged with the engine's requests and not seen by the engine. The link
       can end with another result (see Calibration).
   * - ``CAL_CMD.START`` while ``CAL_STATUS.BUSY``
     - Refused with ``PSLVERR``. The running calibration goes on.
   * - ``CAL_CFG`` or ``CAL_SEL`` write while ``CAL_STATUS.BUSY``
     - Refused with ``PSLVERR``.
   * - L1A and ECR in the same cycle
     - The L1A gets event number 0.
   * - L1A while 8 events are stored and the last beat of an event
       transfers in the same cycle
     - The L1A is refused, because the event still counts as stored in that
       cycle.
   * - ``L1_OVF`` write and a refused L1A whose counting cycle (the cycle
       after the L1A is sampled) is the first access or the completing cycle
       of the write
     - The counter is cleared at the edge that ends the first access cycle,
       and the refusal is counted after the clear. ``L1_STICKY.OVERFLOW`` is
       set. A refusal counted in the setup cycle is cleared with the count.
   * - ``L1_ECC_CNT`` or ``L1_PAR_CNT`` write and an error whose counting
       cycle is the first access or the completing cycle of the write
     - The counter is cleared at the edge that ends the first access cycle,
       and the error is counted after the clear. Its ``L1_STICKY`` flag is
       set. An error counted in the setup cycle is cleared with the count.
   * - W1C write of ``L1_STICKY.OVERFLOW``, ``CORRECTED``, ``UNCORRECTABLE``
       or ``PARITY`` and an event of that kind whose counting cycle is the
       first access or the completing cycle of the write
     - An event counted in the first access cycle keeps the flag set. One
       counted in the completing cycle sets it again at the edge that ends
       that cycle, so the flag reads 0 in the completing cycle only, and
       ``irq`` is low for one cycle, one cycle later.
   * - Errors in both codewords of one read (large build, word 0)
     - Both are counted in the same cycle. ``L1_ECC_ADDR`` records column 1.
   * - Parity error in a beat that ``ro_tready`` holds
     - Counted once, at the memory read. The held beat is not read again.
   * - ``L1_CMD.INJ`` or ``L1_CMD.PAR`` completing while a copy runs
     - The flip is taken by the first pipeline read (derandomizer write) of
       its word issued in a cycle after the completing cycle, which is a
       later record of the same window or the next copy. A read in the
       completing cycle does not take it.
   * - Two ``L1_CMD`` writes arming the same flip before a copy takes it
     - One flip is applied, after the completing cycle of the second command,
       with the ``L1_INJ`` of the second command.
   * - ``L1_CMD`` with ``INJ`` and ``PAR`` both set
     - Both flips are armed. They can be taken by the same word, which is
       then written corrected with its parity bit flipped.
   * - Flip pending while a copy reads only unwritten records
     - The flip stays pending.
   * - ``L1_INJ`` write while ``INJ_PEND`` or ``PAR_PEND`` is set in the first
       access cycle
     - Refused with ``PSLVERR``. The pending flip keeps its value.
   * - ``rst_sys_n`` with a flip pending
     - The flip is dropped and never applied. ``L1_INJ`` reads 0 after the
       release.
   * - ``L1_CFG`` write and ``busy``
     - ``busy`` uses the new ``BUSY_THR`` from the cycle after the completing
       cycle of the write.
   * - APB setup phase or ``ttc_*`` pulse in the first cycle after the
       release of ``rst_sys_n``
     - The setup phase is served as in normal operation (one wait state,
       two for a read of the rate counter or spy memory window), and the
       pulse is sampled. The release is the second ``clk_sys`` edge that
       samples ``rst_sys_n`` high (see Clocks and resets).
   * - ``rst_sys_n`` and ``lnk_rst_n[l]`` asserted or released together or in
       either order
     - The order is free. Link ``l`` rejoins after a pulse issued once its
       ``RESET`` has cleared.
   * - ``LNK_CFG.PRBS`` set on a link under calibration, or on a link
       selected in ``CAL_SEL`` before or during a run
     - The engine never writes ``PRBS`` or ``PRBS15``, so the link stays in
       PRBS mode. It is never up, so every sample of its steps is invalid.
       It ends with ``LINK_ERRORS`` while BCRs come (``TIMEOUT`` when the
       last repeat times out), and its ``LNK_CFG`` fields follow the rule
       for a link that failed (see Calibration). The checker runs
       meanwhile.
   * - ``CMD.PRBS_CLEAR`` or ``CMD.PRBS_SNAP`` in the cycle in which the
       reset of a link in PRBS mode is asserted or released
     - The time base, ``PRBS_TIME`` and the flag act as usual. The link's
       clear is absorbed by the reset, and its snapshot completes after the
       reset with the count after the reset. The checker starts unlocked
       after the reset, so ``PRBS_UNLOCKED`` is set again.
   * - ``CMD.PRBS_CLEAR`` and ``CMD.PRBS_SNAP`` in one write
     - ``PRBS_TIME`` takes the time base before the clear, and each link's
       hold register takes its count before the clear.
   * - ``CMD.PRBS_CLEAR`` or ``PRBS_SNAP`` in a strobe cycle
     - The clear wins over the increment. The snapshot takes the value
       before the increment.
   * - ``CMD.PRBS_CLEAR`` while ``PRBS_LOCK`` of a link reads 0
     - The set wins, so ``PRBS_UNLOCKED`` stays set.
   * - ``CMD.PRBS_SNAP`` while a link in PRBS mode has ``SNAP_PEND`` set
     - That link's request is ignored and its pending snapshot completes.
       ``PRBS_TIME`` is taken as usual.
   * - ``LNK_COUNT`` write, ``LNK_CMD.SNAP`` or ``CMD.SNAP_ALL`` for a link
       in PRBS mode
     - Act on the errored-word count as on the event counters. The flag
       and the time base are not changed.
   * - ``LNK_CFG.PRBS`` cleared while a pulse request of the link is
       pending
     - The pulse is issued at the next strobe edge. The link has no frame
       lock yet, so ``START_MISSED`` is set and, when ``ALIGN_BUSY`` clears,
       ``LINK_DOWN``. With ``AUTO`` set the link rejoins once it is locked.
   * - ``lnk_rst_n[l]`` asserted while ``LNK_CFG.PRBS`` of link ``l`` is set
     - The checker and the count restart after the release, unlocked (see
       PRBS test). ``LINK_DOWN`` is not set.
   * - ``lnk_rst_n[l]`` asserted after ``LNK_CFG.PRBS`` of link ``l`` is
       cleared, while the link domain is still in PRBS mode with the checker
       locked
     - The reset acts as for a link in frame mode. ``LINK_DOWN`` is set, and
       ``irq`` under its mask. ``RUN`` can show the old PRBS lock until the
       reset is seen, ``PRBS_LOCK`` reads 0 and ``START_MISSED`` stays 0
       (see Clock-domain crossings for the one exception). With ``AUTO`` set
       the link rejoins by auto-realign after frame lock, as after a reset
       with ``PRBS`` never set.
   * - ``rst_sys_n`` asserted while links are in PRBS mode
     - Every link leaves PRBS mode and its counters are cleared. The time
       base, ``PRBS_TIME`` and the flags read 0 after the release.
   * - ``LNK_CFG.PRBS15`` changed while the checker is locked
     - The checker loses lock after ``LOCK_LOSS`` errored words and
       synchronizes to the line again. Every word up to the new lock
       counts.
   * - ``SPY_CMD.STOP`` and the end of a recording or of a single pass in
       the same cycle
     - The mode ends as it would without the ``STOP``, and ``DONE`` is set.
   * - ``SPY_CMD.TRIG`` and ``ARM`` in one write
     - ``ARM`` is applied and ``TRIG`` is ignored, because the recording is
       not armed before that write.
   * - ``SPY_STICKY`` write of 1 to ``DONE`` at the edge that sets it
     - ``DONE`` stays set.
   * - Memory window access while ``STATE`` is not 0
     - Refused with ``PSLVERR`` (see Snapshot and playback memory).
   * - ``rst_sys_n`` asserted while a mode runs
     - The mode ends without ``DONE``, and every spy register and the
       staging register read their reset values after the release. The
       memory keeps its contents, undefined where a write was cut.

Calibration
-----------

One calibration engine serves every link. It works on one link at a time,
in increasing link order, over the links selected in ``CAL_SEL``, and it
leaves every other link untouched. A link whose ``CAL_SEL`` bit is clear is
never written or pulsed by the engine, so a link set up by hand keeps its
settings. Software can also run the procedure below itself through the
per-link registers, and it can overwrite any ``LNK_CFG`` field that the
engine wrote. ``CAL_RESULT`` is read-only and keeps the engine's code. The
engine writes ``MASK``, ``WR_DELAY``, ``RD_OFFSET`` and ``BCID_OFS`` only, and
never changes ``AUTO``.

``CAL_CMD.START`` starts a run over the selected links. The run sets
``CAL_STATUS.BUSY``, sets ``CAL_RESULT`` of every selected link to
``PENDING`` and clears nothing else. When the last selected link is
finished, ``BUSY`` clears and ``CAL_STICKY.DONE`` is set, together with
``CAL_STICKY.FAILED`` if any link of the run ended with a code other than
``DONE``. A run with no selected link ends at once with ``DONE`` set.

While the engine works on a link, the link is *under calibration*: it is
not admitted to the trigger (``ADMITTED`` reads 0), its auto-realign
requests are ignored, and the engine requests its pulses.

The engine *takes up* a link in the last cycle before the link is under
calibration. In that cycle it keeps a copy of the link's ``MASK``,
``WR_DELAY``, ``RD_OFFSET`` and ``BCID_OFS`` as held in that cycle, and it
notes whether the link is *in use*, that is up and admitted. These are the
values that ``UP`` and ``ADMITTED`` read in that cycle, which calibration
does not yet hold low. The one exception is the completing cycle of an
``LNK_CFG`` write to that link with ``PSTRB[2]`` or ``PSTRB[3]`` set, in
which the link counts as not admitted, as for the trigger path (see Valid
candidates). An ``LNK_CFG`` write that
completes in the take-up cycle is stored in the link but not in the copy.
The engine keeps one copy, for the link it works on.

Software requests (``LNK_CMD.ALIGN``, ``CMD.ALIGN_ALL``) still reach a link
under calibration and merge with the engine's, and the engine does not see
them. A pulse issued before the engine's wait for ``ALIGN_BUSY`` ends
restarts the pointers with the settings of the step and only lengthens the
wait, which can then time out. A pulse issued after that wait does not by
itself make the sample invalid. The BCR latch can then take a frame written
before that pulse, a scan observation counts the crossings in which the link
is not up as errors, and the engine's next ``WR_DELAY`` write can meet the
link's detection of the pulse. The link can end with any result code, and a
``DONE`` link can hold values other than those of an undisturbed run.
Software that requested a pulse of a link under calibration must calibrate
that link again.

An APB write of ``LNK_CFG`` to a link under calibration is accepted under the
usual rules, and the engine does not read the fields back. A field written
between an engine write and its use changes the step: ``WR_DELAY`` is used
when the link detects a pulse, ``RD_OFFSET`` when the pulse is issued and
``BCID_OFS`` in the observation of a scan step. Such a link, too, can end
with any result code, and a ``DONE`` link keeps every field that software
wrote after the engine's last write of that field. Software must calibrate
the link again after such a write.

Steps
~~~~~

Before the first step of a link the engine waits until the link's
``ALIGN_BUSY`` is clear, so that ``WR_DELAY`` never changes while a pulse
requested before the run is in flight. If it is not clear within 16
crossings, the link ends with ``TIMEOUT`` without any step. Of its
``LNK_CFG`` only ``MASK`` is then written, or, for a link in use at
take-up, the restore of the Restore section is done.

The engine works in steps. In a step it writes the link's ``LNK_CFG`` fields
that the step needs, requests a pulse, waits until ``ALIGN_BUSY`` is clear
and then takes the BCID latch of the next BCR (the ``LNK_BCID`` value latched
at the first strobe after that BCR). A sample is valid when all of the
following hold:

- ``FRAME_OK`` of the latch is set and its BCID is below ``ORBIT_LEN``,
- ``UP`` was set when ``ALIGN_BUSY`` cleared, from the pulse request to the
  latch the link showed no ``RESET``, no receive error seen by its monitor
  and no ``LINK_DOWN`` event, and from the clearing of ``ALIGN_BUSY`` to the
  latch it showed no ``START_MISSED`` (a flag left by the previous pulse
  reads 1 until the new pulse is detected),
- no BCR phase error (``STICKY.BCR_PHASE`` event) occurred in that time.

An invalid sample repeats the step, up to ``CAL_CFG.RETRIES`` repeats. A link
whose step is still invalid after the last repeat ends with ``LINK_ERRORS``.
Every wait has a timeout: ``ALIGN_BUSY`` must clear within 16 crossings of
the request, and the BCR latch must follow within ``ORBIT_LEN + 2`` crossings
after that. A timeout counts as an invalid sample, and a link whose last
repeat timed out ends with ``TIMEOUT``. The engine never waits for anything
else, so a missing BCR, a link held in reset or a stopped link clock ends
that link and the engine goes on to the next. A link held in reset or with a
stopped clock still has its pulses issued and its ``ALIGN_BUSY`` cleared by
the read pointer, so while BCRs come every repeat has an invalid sample and
the link ends with ``LINK_ERRORS``. ``TIMEOUT`` needs the last repeat itself
to time out, as with a missing BCR.

The frame age of a latch is ``age = (BC_LOAD - BCID) mod ORBIT_LEN``. Every
BCID comparison below is taken modulo ``ORBIT_LEN``, so a BCID that wraps at
the end of the orbit during calibration is not a border.

Write side
~~~~~~~~~~

With ``RD_OFFSET`` 4 the engine runs eight steps with ``WR_DELAY`` = 0 to 7
and keeps the latched BCID ``b[d]`` of each. The border ``c`` is the first
step with ``b[c] != b[0]`` (``c = 0`` if there is none). The samples must
show one border only: ``b[d] = b[0]`` for ``d < c`` and, if ``c > 0``,
``b[d] = b[0] + 1`` for ``d >= c``. Otherwise the link ends with
``NO_BORDER`` after the eighth step. The engine then stores
``WR_DELAY = (c + 4) mod 8``.

Read side
~~~~~~~~~

The minimum-latency offset ``o_min`` comes from the table of the
Minimum-latency offsets section (6 for ``WR_DELAY`` 0, 5 otherwise). The
engine scans the offsets ``o_k = (o_min - k) mod 8`` for ``k = 0, 1, ...``,
one step each. After the latch of step ``k`` it measures ``age_k``, writes
``BCID_OFS = age_k`` and then counts the link's CRC, BCID and receive errors
over ``CAL_CFG.OBSERVE`` crossings. A crossing in which the link is not up
counts as an error. Offset ``o_k`` is error-free when it has no error and
``age_k = (age_0 + k) mod ORBIT_LEN``. The scan stops at the first offset
that is not error-free, or after ``k = 7``. An invalid sample in the scan is
repeated as in every step. A latch with ``FRAME_OK`` clear does not make a
scan sample invalid, because the read meets the write at the edges of the
window. Its offset is not error-free, and ``BCID_OFS`` is not written for it.

If ``o_min`` itself is not error-free, the link ends with ``NO_WINDOW``.
Otherwise ``age_min = age_0`` and ``age_old`` is the age of the last
error-free offset of the scan. The ages of successive steps go on from
``ORBIT_LEN - 1`` to 0 like the bunch counter, so the wrap of the age never
ends a scan, and ``age_old`` is below ``age_min`` when the window spans it.

Result
~~~~~~

.. list-table::
   :header-rows: 1

   * - Mode (``CAL_CFG.MODE``)
     - ``RD_OFFSET``
     - ``BCID_OFS``
     - Condition, else result
   * - 0, minimum latency
     - ``o_min``
     - ``age_min``
     - none
   * - 1, target
     - ``(o_min - (TRIG_AGE - age_min)) mod 8``
     - ``TRIG_AGE``
     - ``(TRIG_AGE - age_min) mod ORBIT_LEN`` below
       ``(age_old - age_min) mod ORBIT_LEN``, else ``TARGET_OUTSIDE``

The target bound leaves one crossing at the old edge of the raw window,
which the slot needs until the last slice has taken its keys, and keeps one
word period of margin at the young edge through ``o_min``.

A link whose scan succeeds gets these values and ``MASK`` clear, and the
engine requests one more pulse and waits until ``ALIGN_BUSY`` clears before
it moves on, so the link runs with its final settings when it leaves
calibration. ``CAL_RESULT`` then reads ``DONE``, and the link is admitted when
its ``BCID_OFS`` equals ``TRIG_AGE``. If ``ALIGN_BUSY`` is still set 16
crossings after that pulse, the link ends with ``TIMEOUT``. A link that
ends with any code other than ``DONE`` and was in use at take-up is
restored as described in the Restore section. Any other link that ends with
``TIMEOUT`` after the final pulse gets ``MASK`` set and keeps the values of
the table, and any other link that fails in a step gets ``MASK`` set and its
result code, and keeps the ``WR_DELAY`` and ``RD_OFFSET`` of its last step,
as in release 1.0. ``CAL_LAST`` and ``CAL_AGES`` show the border,
scan map and ages of the link finished last. The border is the first
write-side step whose BCID differed from step 0 (0 if none did). The ages
read 0 when the scan map is 0.

Result codes
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0
     - ``NONE``
     - not calibrated since reset
   * - 1
     - ``DONE``
     - calibrated
   * - 2
     - ``NO_BORDER``
     - the write-side samples show no single border
   * - 3
     - ``NO_WINDOW``
     - the minimum-latency offset is not error-free
   * - 4
     - ``TARGET_OUTSIDE``
     - target mode, ``TRIG_AGE`` outside ``age_min`` to ``age_old - 1``
   * - 5
     - ``LINK_ERRORS``
     - a step stayed invalid after the last repeat
   * - 6
     - ``TIMEOUT``
     - the last repeat of a step timed out
   * - 7
     - ``PENDING``
     - selected in the running calibration, not finished yet

Restore
~~~~~~~

A link that was in use when the engine took it up and ends with any code
other than ``DONE`` gets its settings from before the run back, so that a
failed recalibration leaves a working link as it was. In one cycle the
engine writes the copy taken at take-up into ``MASK``, ``WR_DELAY``,
``RD_OFFSET`` and ``BCID_OFS`` and requests one more pulse. It then waits
until ``ALIGN_BUSY`` is clear, with the usual timeout of 16 crossings, and
only then releases the link. The restore write replaces every value that
the run, or software, wrote to these fields during the run. The request
merges with any pulse still pending, so the pulse starts both pointers with
the restored settings.

.. list-table::
   :header-rows: 1

   * - Link at take-up
     - Result
     - ``LNK_CFG`` after the run
     - Pulses after the last step
     - ``CAL_LAST.RESTORED``
   * - any
     - ``DONE``
     - values of the Result table, ``MASK`` clear
     - one (the final pulse)
     - 0
   * - in use
     - any other code
     - the copy taken at take-up
     - one (the restore pulse), after the final pulse if there was one
     - 1
   * - not in use
     - any other code
     - ``MASK`` set, other fields as in release 1.0 (see Result)
     - none
     - 0

``CAL_RESULT`` and ``CAL_LAST`` keep the code of the failure, and
``CAL_STICKY.FAILED`` is set for the run as for every failure. ``CAL_LAST``
and ``CAL_AGES`` show the border, map and ages that the run measured, not
those of the restored settings. If ``ALIGN_BUSY`` is still set 16 crossings
after the restore request, the engine releases the link anyway. The result
code stays that of the failure (it does not become ``TIMEOUT``), the fields
stay restored and ``RESTORED`` reads 1. The link then rejoins the trigger
when it is up again, like any link after a pulse.

A link is not up after a reset of either domain until a pulse has been
issued for it, although it reads ``ADMITTED`` 1 with its reset values. In a
first calibration after reset a link that fails therefore gets ``MASK`` set,
as in release 1.0.

Recalibration in operation
~~~~~~~~~~~~~~~~~~~~~~~~~~

A single link can be recalibrated while the trigger runs. We use target mode
at the running ``TRIG_AGE``, so the link comes back at the age of the other
links and its frames line up on the same BCID. Software does the following:

- leave ``TRIG_AGE``, ``ORBIT_LEN`` and ``BC_LOAD`` unchanged,
- write ``CAL_CFG`` with ``MODE`` 1,
- write ``CAL_SEL`` so that only the link to recalibrate is selected (every
  other bit 0),
- write ``CAL_CMD.START`` and wait for ``CAL_STICKY.DONE`` (or poll
  ``CAL_STATUS.BUSY``),
- read ``CAL_RESULT`` of the link and ``CAL_LAST``, and clear the link's
  ``LNK_STICKY`` flags and ``CAL_STICKY``.

Minimum-latency mode is not used in operation, because the minimum-latency
age of a link can differ by one crossing from ``TRIG_AGE``, and a link with
``BCID_OFS`` other than ``TRIG_AGE`` is not admitted. Moving every link to a
new common age is a new start of the system and not recalibration in
operation.

A PHY reset is answered by auto-realign (``LNK_CFG.AUTO``) with the stored
settings, which keeps BCID and latency within the one word of movement that
the settings allow for. Recalibration is meant for errors at the stored
settings: a lock loss that realignment does not cure, or ``CRC_ERR`` or
``BCID_ERR`` flags of an up link. A recalibration can fail where the stored
settings still work. After a one-word PHY shift the border can move by one
step, and the minimum-latency age then moves one crossing past
``TRIG_AGE``, so the link ends with ``TARGET_OUTSIDE``. The Restore rule
covers this case. A link that was in use at take-up returns to the trigger
with its old settings and reports the code, while a link that was not in
use stays out with ``MASK`` set.

The engine works on one link at a time and writes and pulses only that link.
During the run the rest of the block shows the following:

- The link under calibration is not admitted from the cycle after take-up
  until it is released. Its candidates are dropped, and its bit of the TX1
  used-link map and of the used-link map in the level-1 records is 0 for
  every crossing in that time.
- Every other link keeps its ``LNK_CFG``, pulses, delay, offset, mask,
  status and admission. It is used in every crossing in which it would be
  used without the run.
- The output frames keep their timing, their BCID and their latency. The
  readout is not paused, and L1 accepts are served as usual.
- The link under calibration can set its own ``CRC_ERR``, ``BCID_ERR``,
  ``RX_ERR`` and ``LINK_DOWN`` flags while the engine scans offsets at the
  edges of its window or a step fails. These reach ``irq`` through
  ``IRQ_STATUS`` bits 2 to 5 when those bits are unmasked. At the end of the
  run ``CAL_STICKY.DONE`` is set, with ``FAILED`` for a code other than
  ``DONE``, and ``irq`` rises if ``IRQ_MASK`` bit 6 is set.
- A link that ends with ``DONE``, or is restored with ``MASK`` clear and
  ``BCID_OFS`` equal to ``TRIG_AGE``, reads ``ADMITTED`` 1 again from the
  second cycle after it stops being under calibration. It
  contributes from the first crossing in which it is up and admitted at the
  sampling point of the trigger path (end of cycle 10).

Time bound
~~~~~~~~~~

With ``R = CAL_CFG.RETRIES``, ``W = CAL_CFG.OBSERVE``, ``N`` selected links
and ``S = ORBIT_LEN + W + 20`` crossings, a link takes at most
``17 * (R + 1) * S + 17`` crossings (8 write-side steps, at most 8 scan
steps, the waits before the first step and for the final pulse, and the wait
for the restore pulse), and a run at most ``N * (17 * (R + 1) * S + 17) + 2``
crossings, with ``ORBIT_LEN`` unchanged during the run. The last 17 crossings
per link cover the restore write and the wait for the restore pulse.
``CAL_STATUS.BUSY`` never lasts longer. The engine needs the timing unit to
run. While no BCR has started it, the first step of each link times out.

The engine takes no value at ``START``. It uses ``BC_LOAD`` and ``ORBIT_LEN``
when it computes each age, ``ORBIT_LEN`` for each BCR timeout, and
``TRIG_AGE`` at each scan step and for the final ``BCID_OFS``. A write of one
of them during a run mixes values, so a link can end with any result code,
or ``DONE`` with ``RD_OFFSET`` found for the old ``TRIG_AGE`` and
``BCID_OFS`` set to the new one. Its frames then fail the BCID check and the
link is dropped. Every link of such a run must be calibrated again. The time
bound then holds with the largest ``ORBIT_LEN`` of the run.

Level-1 pipeline and readout
----------------------------

The block keeps a record of every crossing for 128 crossings. A level-1
accept (``ttc_l1a``) copies a window of records into the derandomizer, and
the derandomizer sends them out as one event on the AXI4-Stream readout.
The pipeline memory is protected by an error-correcting code and the
derandomizer data memory by parity (see Error protection).

Crossings are numbered from the first strobe after reset, crossing 0. An
L1A *in crossing t* is one sampled in any of the 11 cycles of crossing
``t``, cycle 0 to cycle 10. L1As sampled before crossing 0, while the timing
unit is stopped or waits for its first strobe, are ignored and have no
effect. Only the first L1A of a crossing is taken. A further L1A sampled in
the same crossing is ignored and has no effect.

Records
~~~~~~~

The record of crossing ``n`` is the content of the two output frames sent
for crossing ``n``. It is written to the pipeline memory in cycles 9 and 10
of crossing ``n + 2``. Records of crossings before crossing 0 do not exist
and are *unwritten*.

Record layout
~~~~~~~~~~~~~

A record is two memory words at pipeline address ``{n mod 128, word}``.
Word 0 is written in cycle 9 and word 1 in cycle 10. A memory word has
``MEM_W`` bits and is made of 256-bit *columns*, column 0 in bits 255:0 and
column 1 in bits 511:256.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large
     - Small
     - Meaning
   * - ``MEM_W``
     - 512
     - 256
     - bits of a memory word
   * - ``IDX_W``
     - 9
     - 7
     - bits of a candidate index
   * - ``REC_W``
     - 26
     - 24
     - bits of a candidate record, ``17 + IDX_W``
   * - ``PAIRS0``
     - 8
     - 3
     - candidate pairs in word 0

The data bits of a record word are packed from bit 0 up as follows.

.. list-table::
   :header-rows: 1

   * - Word
     - Data, from bit 0 up
     - Data bits (large)
     - Data bits (small)
   * - 0
     - candidate pairs 0 to ``PAIRS0 - 1``, the multiplicities (45 bits, laid
       out as TX1 word 0 bits 44:0), the frame BCID (12 bits), in the small
       build the used-link map (``NL`` bits, link ``l`` at bit ``l`` of the
       map), the exchange-used bits of the lower and the upper end (2
       bits, lower end first) and the playback bit
     - 476
     - 228
   * - 1
     - candidate pairs ``PAIRS0`` to 7, in the large build the used-link map
     - 104
     - 240

Pair ``p`` holds sorted candidate ``2p`` in its low ``REC_W`` bits and
sorted candidate ``2p + 1`` above it. A candidate record is ``roi`` in bits
7:0, ``flags`` in 11:8, ``NOT_ISO`` in 12, the inverted candidate index in
``13 + IDX_W - 1 : 13`` and ``pt`` in the top four bits. An empty position is
all zero.

Data bits 0 to 246 of a word are placed in column 0 bits 0 to 246, and data
bits 247 and up in column 1 from bit 0 up. Only word 0 of the large build
has such bits (229 of them). Column bits 0 to 246 beyond the data of the word
are written zero. Column bits 247 to 255 hold the check bits of the code.

Window
~~~~~~

``L1_CFG.LATENCY`` (``L``) and ``L1_CFG.WINDOW`` (``W``) select the window of
an L1A in crossing ``t``: the records of crossings ``t - L`` to
``t - L + W - 1``, oldest first. The window is read from the pipeline memory
in cycles 2 to ``2W + 1`` of crossing ``t + 1``, before the writes of that
crossing, so the oldest record is never overwritten before it is read.
Record ``r`` of the window (``r`` = 0 for the oldest) has word 0 read in
cycle ``2 + 2r`` and word 1 in cycle ``3 + 2r``. An unwritten record is not
read. The copy needs the youngest record to be written by the end of
crossing ``t`` and the oldest one not to be overwritten, which gives the
legal range ``W + 1 <= L <= 127`` with ``1 <= W <= 3``. ``L1_CFG`` writes
outside it are refused. An L1A in crossing ``t`` takes ``L`` and ``W`` as
held in cycle 0 of crossing ``t``, so a new ``L1_CFG`` applies from the first
crossing whose cycle 0 is the completing cycle of the write or later. Windows
of L1As in successive crossings may overlap, and an L1A in every crossing
with ``W`` = 3 is copied in time.

Derandomizer and busy
~~~~~~~~~~~~~~~~~~~~~

The derandomizer holds 8 events. An event is stored from the cycle after
its L1A is sampled up to and including the cycle in which its last beat
(``ro_tlast``) is transferred. An L1A sampled while 8 events are stored is
refused: the event is not stored, its event number is used up, ``L1_OVF``
counts it, ``L1_STICKY.OVERFLOW`` is set, and the next stored event carries
the ``LOST`` flag.

Each word read from the pipeline memory is registered once, decoded, and
written into the derandomizer data memory two cycles after its read. The
window of an L1A in crossing ``t`` therefore has its *copy cycles* in cycles
4 to ``2W + 3`` of crossing ``t + 1``, two per record, where ``W`` is the
window of that L1A. Word ``w`` of record ``r`` is written in cycle
``4 + 2r + w``. The copy cycles of an unwritten record write nothing. The
event is *copied* from cycle ``2W + 4`` of crossing ``t + 1`` on. A refused
L1A has no copy cycles.

``busy`` is a register. In each cycle it is high when, at the end of the
previous cycle, the stored events numbered at least ``L1_CFG.BUSY_THR`` (1 to
7) or ``L1_STATUS.FILLED`` was clear. ``BUSY_THR`` is the value held in that
previous cycle, so a new ``BUSY_THR`` is used first in the cycle after the
completing cycle of its ``L1_CFG`` write. ``FILLED`` is cleared by reset and
set at the strobe edge that starts crossing 130, after the record of
crossing 127 has been written, so from then on every window of a legal
``L`` reaches written records only. ``busy`` is high in reset.

Event numbers
~~~~~~~~~~~~~

The event number is a 24-bit count of L1As, stored or refused, that wraps
to 0. It is 0 for the first L1A after reset. An ECR sampled in a cycle makes
the next L1A sampled in that cycle or later get number 0. ``L1_EVCNT`` shows
the number that the next L1A will get.

Readout
~~~~~~~

Events leave in L1A order. An event is one header beat followed by ``W``
records of ``RB`` beats each (``RB`` = 10 small, 11 large), with ``ro_tlast``
on its last beat. The handshake is AXI4-Stream: a beat transfers in a cycle
with ``ro_tvalid`` and ``ro_tready`` both high, ``ro_tvalid`` never drops
and ``ro_tdata``/``ro_tlast`` never change while a beat waits, and
``ro_tvalid`` is low in reset.

Beats are offered at one per cycle. Let ``n`` be the number of beats
transferred since reset before cycle ``c``. Then ``ro_tvalid`` is high in
cycle ``c`` whenever, in cycle ``c - 2``, the events copied by then have
more than ``n`` beats in all, unless cycle ``c - 2`` is a copy cycle of a
written record and the next beat (beat ``n + 1``) is a record beat of a
written record that was not read before cycle ``c - 2``. It is low when they have ``n`` beats or fewer. This holds for
any ``ro_tready``. With ``ro_tready`` held high a beat therefore transfers in
every cycle while copied beats remain, and each copy cycle can cost at most
one beat, so a copy costs at most ``2W`` beats. Header beats and the zero
beats of unwritten records are never held back by a copy cycle.

Beats are issued in order, one per cycle at most, in a cycle that starts
with at most two issued beats not yet transferred. A record beat of a
written record is not issued in a copy cycle of a written record, and it is
read from the derandomizer data memory once, when it is issued, two cycles
before the first cycle in which it can be offered. While a beat waits, the
readout therefore reads up to two beats beyond it.

The header of an event is offered two cycles after the event is copied at
the earliest, in cycle ``2W + 6`` of crossing ``t + 1`` (cycle 1 of crossing
``t + 2`` for ``W`` = 3). It is offered in that cycle when every beat of the
earlier events was transferred before it.

A stored event leaves within a bound while the readout is not held back. If
``ro_tready`` is high in every cycle from the one after its L1A is sampled,
the last beat of the event is transferred at most 568 cycles (small build) or
621 cycles (large build) after the cycle in which the L1A is sampled. This
holds for every ``L1_CFG`` setting and every L1A pattern, refused L1As
included. The bound is made up as follows, with ``W`` = 3:

- The event is copied at most ``2W + 15`` cycles after its L1A (an L1A
  sampled in cycle 0 of crossing ``t`` and copied from cycle ``2W + 4`` of
  crossing ``t + 1``).
- At most eight events are left to send, its own and seven ahead of it, with
  ``1 + W * RB`` beats each.
- Only copy cycles hold a beat back, so at least ``11 - 2W`` beats are issued
  in every crossing, and ``88 * (1 + W * RB) / (11 - 2W)`` cycles, rounded
  up, issue them all (546 small, 599 large).
- The last beat is transferred one cycle after that.

This gives ``21 + 546 + 1`` = 568 cycles small and ``21 + 599 + 1`` = 621
cycles large.

.. list-table:: Header beat
   :header-rows: 1

   * - Bits
     - Field
   * - 23:0
     - event number
   * - 35:24
     - bunch counter of crossing ``t``
   * - 37:36
     - ``W``
   * - 46:40
     - ``L``
   * - 48
     - ``LOST``, one or more L1As before this one were refused
   * - 49
     - ``UNWRITTEN``, the window reaches an unwritten record
   * - 50
     - ``CORRECTED``, a codeword read by the copy of this event had a
       corrected error
   * - 51
     - ``UNCORRECTABLE``, a codeword read by the copy of this event had an
       uncorrectable error
   * - 52
     - ``PLAYBACK``, a written record of the window has its playback bit set
       as the copy read it
   * - other
     - zero

.. list-table:: Record beats
   :header-rows: 1

   * - Beat
     - Content
   * - 0 to 7
     - TX0 words 0 to 7 of the crossing
   * - 8
     - TX1 word 0 (frame BCID, playback bit, exchange-used bits and
       multiplicities)
   * - 9
     - TX1 word 1 (used-link map, links 0 to 63)
   * - 10 (large only)
     - TX1 word 2 (used-link map, links 64 to 127)

An unwritten record is sent as ``RB`` zero beats. A candidate record whose
``pt`` is 0 is sent as an empty (all-zero) field, whatever its other bits
hold. A beat of a written record is taken from the record word that holds
its data: in the small build beats 0 to 2, 8 and 9 from word 0 and beats 3
to 7 from word 1, in the large build beats 0 to 8 from word 0 and beats 9
and 10 from word 1.

Error protection
~~~~~~~~~~~~~~~~

Every column of the pipeline memory that holds data is one codeword of an
extended Hamming code (single error corrected, double error detected) with
247 data bits. These are word 0 column 0 and word 1 column 0 in the small
build, and word 0 columns 0 and 1 and word 1 column 0 in the large build.
Column 1 of word 1 in the large build holds no data. It is written zero and
never checked.

In a codeword, data bit ``d[j]`` is column bit ``j`` (0 to 246), Hamming bit
``h[i]`` is column bit ``247 + i`` (0 to 7), and the overall parity bit ``P``
is column bit 255. The code numbers the bits with positions 1 to 255.
``h[i]`` has position ``2**i``, and the data bits take the remaining
positions in increasing order (``d[0]`` at 3, ``d[1]`` at 5, ``d[2]`` at 6,
``d[3]`` at 7, ``d[4]`` at 9 and ``d[246]`` at 255). The encoder computes:

- ``h[i]``, the XOR of every ``d[j]`` whose position has bit ``i`` set.
- ``P``, the XOR of every ``d[j]`` and every ``h[i]``, so that the 256 bits
  of the column have even parity.

The decoder works on the bits as read. Syndrome bit ``s[i]`` is ``h[i]``
XOR every ``d[j]`` whose position has bit ``i`` set, and ``q`` is the XOR of
all 256 bits.

.. list-table::
   :header-rows: 1

   * - ``q``
     - ``s``
     - Result
   * - 0
     - 0
     - no error
   * - 1
     - 0
     - corrected, ``P`` was flipped
   * - 1
     - ``2**i``
     - corrected, ``h[i]`` was flipped
   * - 1
     - any other value
     - corrected, the data bit at position ``s`` is flipped back
   * - 0
     - not 0
     - uncorrectable, the data is passed on as read

Three or more flipped bits in one codeword can be miscorrected or missed.

Records are encoded when they are written, in cycles 9 and 10. Each word
read by a copy is decoded before it is written into the derandomizer. The
derandomizer data memory holds the decoded data in the same column layout,
with column bits 247 to 254 zero and one parity bit in column bit 255 that
gives the 256 bits of the column even parity. Column 1 of word 1 in the large
build is written zero and has no parity.

The readout checks the parity of each record word of a written record once
per event, at the first beat of that word (beat 0 for word 0, and beat 3
small or beat 9 large for word 1). Every column that holds data is checked,
and a column with odd parity is one parity error. The check is made on the
memory read, so a beat held by ``ro_tready`` is not checked again. The beat
is sent as read. A parity error cannot reach the header, which has left, so
it is only counted in ``L1_PAR_CNT`` and sets ``L1_STICKY.PARITY``.

Nothing is checked that is not read. There is no scrubber, and an error in a
record that no window reaches is never seen. Unwritten records are never
read, so power-up contents of the memories raise no error.

Error reports
~~~~~~~~~~~~~

Every codeword read by a copy with a corrected error counts 1 in
``L1_ECC_CNT.CORRECTED``, sets ``L1_STICKY.CORRECTED`` and sets header bit 50
of its event. An uncorrectable error does the same with
``L1_ECC_CNT.UNCORRECTABLE``, ``L1_STICKY.UNCORRECTABLE`` and header bit 51.
Both columns of word 0 in the large build can count in one cycle.
``L1_ECC_ADDR`` takes the pipeline address of the codeword (``XING`` the
record's crossing modulo 128, ``WORD``, ``COL``) and ``UNCORRECTABLE`` set
for an uncorrectable error. When both codewords of one read have errors,
column 1 is recorded.

An error is counted in its *counting cycle*. For a codeword this is the cycle
after its derandomizer write, cycle ``5 + 2r + w`` of crossing ``t + 1`` for
word ``w`` of record ``r``. For a parity error it is two cycles after the read (see Readout), which is
the cycle in which the beat is offered while ``ro_tready`` keeps up, and can
be up to two beats before it while beats wait. Counters, sticky flags and ``L1_ECC_ADDR``
change at the end of the counting cycle, so a register read whose first
access cycle is the counting cycle returns the values before.

The counters saturate at 65535. The sticky flags drive ``IRQ_STATUS`` bits
8 to 10.

Error injection
~~~~~~~~~~~~~~~

Software tests the path by arming a flip. ``L1_INJ`` holds the flip and
``L1_CMD`` arms it.

- ``L1_CMD.INJ`` arms a flip of column bit ``L1_INJ.BIT``, and also of
  ``L1_INJ.BIT2`` when ``DOUBLE`` is set, in column ``COL`` of the next
  pipeline read of record word ``WORD`` by a copy. The flip is applied to the
  bits as read, ahead of the decoder. ``L1_STATUS.INJ_PEND`` reads 1 from the
  completing cycle of the command up to and including the cycle of the read
  that takes the flip.
- ``L1_CMD.PAR`` arms a flip of column bit 255 of column ``COL`` of the next
  derandomizer write of record word ``WORD`` by a copy.
  ``L1_STATUS.PAR_PEND`` reads 1 from the completing cycle of the command up
  to and including the cycle of that write.

A flip is taken by the first read or write of its word in a cycle after the
completing cycle of the ``L1_CMD`` write, so the next stored event whose
window reaches a written record shows it. Unwritten records are not read or
written and take no flip. The pipeline memory itself is not changed. A
single flip is corrected, so the event carries the record unchanged. With
``DOUBLE`` the codeword is uncorrectable and the flipped data bits are sent
in the record beats, except in a candidate position whose ``pt`` then reads
0, which is sent empty. A parity flip is reported as one parity error when the
word is read out, and the beat is sent unchanged.

Each command uses ``L1_INJ`` as held in its completing cycle. ``L1_INJ``
cannot change while a flip is pending, because writes to it are refused
then. A command whose flip is pending arms it again, so one flip is
applied.

Resets
~~~~~~

``rst_sys_n`` clears the derandomizer, the event number, a pending
``LOST`` flag, the records written and ``FILLED``. An event that was leaving
is cut off without ``ro_tlast``. After the release ``ro_tvalid`` stays low
until the next stored event. ``rst_sys_n`` also clears ``L1_INJ``, both
pending flips (they are never applied), the error counters, the sticky flags
and ``L1_ECC_ADDR``.
