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
     - region-pair tables (overlap and isolation per boundary, isolation
       per link type) with byte-masked entry writes, pair matching in cycle
       0, veto and isolation marks
   * - Candidate exchange
     - ``smp_xchg``
     - sys
     - cross-chip tables, the exchange word of each end (sender, captures,
       checks), cross-chip veto and isolation marks of the 24 edge
       candidates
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
     - APB4 slave, configuration, status, interrupt, and the internal
       register bus to the overlap table, the calibration engine, the
       level-1 unit, the rate counters and the snapshot memory, which keep
       their own registers and write the registered data into them under
       the byte strobes (the overlap table has an enable per byte of each
       entry). The rate counters and the snapshot memory can hold a
       transfer until they acknowledge it
   * - Calibration engine
     - ``smp_calib``
     - sys
     - write-side delay sweep, read-side offset scan and result of one link
       at a time, over the links selected in ``CAL_SEL``
   * - Rate counters
     - ``smp_rate``, ``smp_rate_acc``
     - sys
     - increments of each crossing, two accumulator sets, flush sequencer,
       two counter banks, intervals, snapshot and registers
   * - Snapshot and playback
     - ``smp_spy``
     - sys
     - capture and read-ahead register, pattern register, memory schedule,
       triggers, window and registers. The substitution of the played
       pattern sits in ``smp_top`` after the monitor's tap of the slot read
   * - Level-1 pipeline
     - ``smp_l1``, ``smp_l1_rec``, ``smp_l1_copy``, ``smp_l1_ro``,
       ``smp_secded_enc``, ``smp_secded_dec``
     - sys
     - record of every crossing in the pipeline macro with SEC-DED, window
       copy per L1A with decode and flip injection, derandomizer macro with
       parity, descriptors, busy, AXI4-Stream readout
   * - Wrappers
     - ``smp_sync``, ``smp_rst_sync``, ``smp_ram_2c``, ``smp_ram_sp``,
       ``smp_ram_2p``
     - any
     - synchronizers, reset synchronizers, slot array, single-port RAM,
       two-port register file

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
     - read pointer selects the slot, CRC and BCID checks, overlap and
       isolation matching and pT compares for every boundary and link,
       cross-chip matching and exchange group A
   * - 1
     - ``frame_good`` and pair hits registered, slice 0 records formed,
       exchange group B
   * - 2 to 5
     - slices 0 to 3 enter the selection network, one per cycle
   * - 3
     - received group A (captured at the end of cycle 2) compared with the
       edge candidates
   * - 4
     - cross-chip vetoes and marks, already checked, join slice 3
   * - 2 to 15
     - selection network, two compare-exchange levels per cycle
   * - 6
     - multiplicities complete
   * - 13 to 20
     - cross-slice merges, two levels per cycle
   * - 21
     - final merge register holds the result, TX words loaded into the
       output registers of smp_out_fmt
   * - 22
     - word 0 of TX0 and TX1 (large build)

The table is the large build's. The small build has a 12-level slice
network, but its slices hold only 20 keys, too few for the 24 edge keys in
slice 3. Its slices therefore start one cycle later (``SLICE_START`` 2), the
edge keys go into slices 2 and 3, formed in cycles 4 and 5, and its first
output word leaves in cycle 18. The slot of a small-build link is read until
the end of cycle 5, which the buffer proof and the usable offsets follow.

Candidate exchange
~~~~~~~~~~~~~~~~~~

``smp_xchg`` works beside ``smp_overlap`` on the slot reads of the eight edge
links. In cycle 0 each end matches the two to four slots of each of its
edge links with the cross-chip entries, takes the highest matching ``pt``
of each overlap entry in a two-level tree and the isolation bits, and gates
them with the link's admission and its frame check as formed in cycle 0
(``lnk_frame_pass``, the input of the monitor's ``frame_good`` register,
brought out of ``smp_link`` without a flop). Group A is registered at the end
of cycle 0 with the match bits of our own candidates, so the receive side
uses the tables of cycle 0. One CRC block per end computes group B from the
sent group A in cycle 1 and the CRC of the received group A in cycle 3.

The receiver captures group A at the end of cycle 2. In cycle 3 it checks the
header and the CRC of that capture, compares the received ``pt`` fields with
our candidates (read again from the slot, which holds its frame until the
last slice) and forms the vetoes and marks. At the end of cycle 3 the word
at the port is compared with the capture and its CRC byte with the CRC of the
capture, and the vetoes, marks, exchange-used bits and the bad-crossing pulse
are registered already qualified by the result. A second copy of group A is
therefore not stored (60 flops less per end), and the outputs to the decoder
leave from registers, so the key formation of cycle 4 sees only one more OR
per edge candidate. The unit has 678 flops and 880 um2 in unit synthesis of
the small build.

Isolation marks
~~~~~~~~~~~~~~~

The isolation lookup sits in ``smp_overlap`` beside the overlap matching and
works on the same slot reads in cycle 0. Each boundary block compares the
RoIs of both links with its ``ISO_PAIRS`` isolation entries as it does with
its overlap entries, and a block per link compares its candidates with the
``ISO_SELF`` entries of its link type. Whether a candidate can serve as a
partner (``pt`` not zero and at least ``ISO_PT_MIN``) is one 4-bit compare
per candidate, shared by every pair it is part of. The marks are registered
at the end of cycle 0 with the overlap hits. A boundary mark is then gated by
the partner link's admission and ``frame_good`` exactly like the veto, while
a same-link mark needs no gate because its partner sits on the candidate's
own link. The decoder puts the mark into bit 12 of the candidate record, below
the key, so the networks carry it as data and the order does not change.

All three tables share the entry format, the byte-lane registers and the
read-back copy of ``PADDR`` of the overlap table. The register file decodes
region ``0x5000`` into one more select and the unit tells the boundary and
same-link tables apart by ``PADDR[11]``. The large build adds 5,984 table
flops for the boundary entries, 68 for the same-link entries, and one
registered mark per hit bit and candidate (1,136 and 352).

Sorter proof
~~~~~~~~~~~~

``make formal-sort`` proves ``smp_sort`` with 6 keys per slice and 4
outputs, so 24 candidates to 4. At this size the slice network is Batcher's
merge exchange and the merges are the same odd-even merge by formula. The
harness ``formal/sort/smp_sort_fv.sv`` gives the design a new candidate set in
every crossing, with free pT codes and payloads. The index of a candidate is
fixed by its position, so keys are unique as the decoder makes them, and
outside the slice cycles the input carries free records. From crossing 1 on
it checks in every cycle that the final register:

- holds its keys in descending order (``a_sorted``),
- repeats no non-zero key (``a_unique``),
- holds only empty records and records of its own crossing (``a_drawn``),
- leaves out no candidate of that crossing that ranks above its last record
  (``a_complete``),
- changes only in the first cycle of a crossing (``a_hold``).

The proof is by k-induction (``smtbmc`` with bitwuzla), so it holds in every
crossing. Helper invariants check each place where one network hands its
result to the next, so the induction step needs only the last four cycles of
input. We run it at depth 14 so that the base case reaches the first output,
and a fault there gives a trace instead of a failed step. A cover task reaches
a full output list in crossing 1.

.. list-table::
   :header-rows: 1

   * - Invariant
     - States that
     - Run in simulation by ``smp_sort_chk``
   * - ``a_slice``
     - the slice network output in cycle 5 + k is the selection of slice k
       (``SLICE_START`` 1, as in the proof)
     - ``a_slice``, against the input of ``SLICE_LAT`` cycles before
   * - ``a_pair``
     - the pair merge output in cycles 7 and 9 is the selection of slices 0
       and 1, and of slices 2 and 3
     - ``a_pair``
   * - ``a_held``
     - the pair hold register holds the selection of slices 0 and 1 from its
       first load on
     - ``a_held``
   * - ``a_pair_load``, ``a_top_load``
     - the load enables are set only in the cycles that end with their
       load edges (7 and 10)
     - ``a_pair_load``, ``a_top_load``
   * - ``a_phase``, ``a_reset``, ``a_held_set``
     - the harness phase counter and its copy of the set are consistent
     - none, they hold harness registers only

A selection in the table has the meaning of the four properties above, for
the candidates named. The checker takes the candidates of each slice from a
history of the slice input, so the same invariants run in ``test-sort-large``,
``test-sort-small`` and every top-level test. The proof leaves out the tables
of the full sizes (checked by ``test-sort-tables``), resets after the first
one and a phase counter that stops.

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

The status synchronizers of every link leave a system reset together,
reading each link as in reset until their second edge. Taken as a link
reset, those two cycles set ``LINK_DOWN`` on every link. ``smp_timing``
therefore gives one settle flag, set at the second edge after the release,
and the down event of the buffer takes the reset term only with it. This
costs two flip-flops for the block and none per link. The other events
formed from the same outputs need no such flag: the pulse request and the
up flag need ``LOCK`` and ``RUN``, which read 0 in those cycles, the
watchdog waits a cycle after ``RESET`` clears before it takes a pointer
toggle, and the calibration engine leaves reset idle and reads the link
reset only in a step, which a ``START`` written in the first cycle after
the release reaches several cycles after those samples have passed through
its view registers.

The ``LNK_COUNT`` hold register is read in the system domain without a
synchronizer. Only ``rst_sys_n`` clears it, because that reset also holds
the register file, so no read can meet the clear. A link reset leaves the
last snapshot in place.

PRBS checker
~~~~~~~~~~~~

The checker sits in ``smp_link_rx`` and is built from registers that the
frame path leaves idle in PRBS mode. The flip-flop limit has no headroom,
and the checker adds no flip-flop to the count of ``make synth``.

.. list-table::
   :header-rows: 1

   * - Register
     - Frame mode
     - PRBS mode
   * - ``lrx_word_r`` (16)
     - input register
     - history: the received word while unlocked, the predicted word while
       locked
   * - ``lrx_locked_r``, ``lrx_count_r`` (1 + 4)
     - frame lock and its run count
     - checker lock and its run count
   * - ``lrx_code_cnt_r``, ``lrx_frame_cnt_r`` (8 + 8)
     - ``CODE_ERR`` and ``FRAME_ERR``
     - one 16-bit saturating errored-word count
   * - ``fmn_latch_ok_r`` (1, system domain)
     - ``FRAME_OK`` of the BCID latch
     - ``PRBS_UNLOCKED``
   * - status synchronizer bit of ``RUN``
     - write side running
     - checker lock (``PRBS_LOCK``)

The mode itself needs three new flip-flops per link, a two-register
synchronizer for ``LNK_CFG.PRBS`` and the register behind it that marks the
cycle of a mode change. We paid for them inside the receiver. In release 1.0
the word position was a free-running counter and a copy of the locked
end-of-frame position (3 + 3). It is now one counter of the position relative
to the locked end-of-frame word, set to 1 by a K29.7 seen off that position
while unlocked. The sequence of positions is the same, so frame lock is
unchanged, and this saves three flip-flops.

.. list-table::
   :header-rows: 1

   * - Flip-flops per link
     - ``smp_link_rx``
     - ``smp_sync_buf``
     - ``smp_frame_mon``
     - Total
   * - barrel, release 1.0
     - 75
     - 495
     - 22
     - 592
   * - barrel, with the checker
     - 75
     - 495
     - 22
     - 592
   * - endcap, release 1.0
     - 75
     - 751
     - 22
     - 848
   * - endcap, with the checker
     - 75
     - 751
     - 22
     - 848

The per-link figures with the checker are the module totals of
``make synth-flops`` over the 32 barrel and 72 endcap links of the large
build, and the release 1.0 figures are those of the same target in the
release. The total is given under Synthesis and layout.

Notes on the checker:

- The prediction of each bit is a constant XOR of history bits, at most four
  for PRBS-7 and three for PRBS-15, taken from a table that a constant
  function builds from the recurrence. The word from the port is compared
  with it in the cycle it enters the input register, so no register is added
  and the history mux is selected by the lock flag alone. The path from the
  port is one XOR, a 16-input OR and the lock and count enables.
- ``LNK_CFG.PRBS15`` is used without a synchronizer. A change only mixes the
  prediction of one word, which the lock rules absorb.
- The lock threshold of 8 matching words fits the 4-bit run count, and a
  false lock on random data needs 128 matching bits. The loss count reuses
  ``LINK_CFG.LOCK_LOSS``.
- The all-zero state repeats itself under both recurrences, so it never
  counts as a match. A line stuck at zero would otherwise lock the checker
  and read error-free.
- The lock state crosses on the synchronizer bit of ``RUN``, because the
  write side never runs in PRBS mode. ``LOCK`` and ``RUN`` are gates of the
  shared lock flag and the mode register, so a locked receiver clears its
  lock one cycle before the mode register takes the new mode. Were both to
  change at one edge, a static hazard could reach the synchronizer, and a
  captured ``LOCK`` pulse at the end of a PRBS test would start
  auto-realign before frame lock. The extra cycle costs no flip-flop. The system side takes a link in PRBS
  mode out of the trigger at once, gates its auto-realign and keeps
  ``LINK_DOWN`` clear. Frame lock is reported as 0 in PRBS mode, so a link
  that leaves PRBS mode asks for a pulse only after frame lock has been
  found again.
- The time base is a 45-bit crossing counter in ``smp_regs``, shown with
  three zero bits below it, next to the 48-bit snapshot. It is not part of
  the link path count.

Buffer proof
~~~~~~~~~~~~

``make formal-sync-buf`` proves for a barrel and an endcap link that no
write reaches the slot being read from the strobe edge to the edge that ends
cycle ``SLICE_START + 3``, for every read offset in the usable window
(``a_no_meet``). Each link type is proved with the read of each build, to the
end of cycle 4 for the large build and of cycle 5 for the small one, so the
target runs four proofs and four cover tasks. With the read to cycle 5 the
oldest usable offset of two settings drops by one crossing (a barrel link
at ``WR_DELAY`` 2 and an endcap link at ``WR_DELAY`` 4, ``RD_OFFSET`` 7 is no
longer usable), which calibration never chooses because it stays one
crossing short of the oldest error-free offset. The
harness ``formal/sync_buf/smp_sync_buf_fv.sv`` steps in 1/88 of a crossing,
eight steps per system cycle and eleven per link word. The system clock and the
phase are decoded from the step within the crossing, and the link clock and
word position from the same step shifted by a free constant, so every
relative phase is covered and both clocks keep their ratio. Both domains
leave reset after 12 steps, the pulse is requested in crossing 0, and the
slot model returns its write address, write enables and read address.

The write delay d, the link phase and the offset are free constants. The
offset is given as the number n of crossings from the pulse to the read of
slot 0. Edge E is the first link edge that samples the pulse, and a further
free bit lets that first sample resolve low, as a metastable synchronizer
may. The assumptions keep n within the usable window of the specification
and the first end-of-frame word at position j = 2 to 4 after E + 2 + d, the
calibrated position and one word either way.

The proof is by k-induction at depth 1 (``smtbmc`` with yices), so it holds in
every crossing after the pulse. The helper invariants give each register of
the pointer paths as a function of the time base and the constants:

.. list-table::
   :header-rows: 1

   * - Invariant
     - States that
     - Run in simulation by ``smp_sync_buf_chk``
   * - ``a_sync_meta``, ``a_sync_q``, ``a_pulse_seen``
     - the three registers of the pulse path hold the pulse as sampled at
       the last three link edges
     - ``a_pulse_sample`` (the first register takes an input that was
       stable for half a word), ``a_pulse_shift``
   * - ``a_arm_count``
     - the arm count is 8 + d less the words since the edge that loaded it,
       until the write side starts
     - ``a_arm_count``
   * - ``a_run``
     - the write side runs from the end of the end-of-frame word at
       E + 2 + d + j on
     - ``a_run``
   * - ``a_wr_ptr``
     - the write pointer counts the end-of-frame words since the start,
       modulo 8
     - ``a_wr_count``
   * - ``a_rd_ptr``
     - the read pointer is the offset plus the strobes since the alignment
       strobe
     - ``a_rd_count``
   * - ``a_time``, ``a_count``
     - the harness time base is in range
     - none, they hold harness registers only

Both pointers are thus tied to the strobe count, and the pointer distance in
every later crossing is the one the tool checks. The checker counts link
words and strobes instead of the time base, because simulation may stop a
clock or reset one domain in traffic. Cover tasks reach both ends of j, the
metastable first sample and the oldest offset of the largest delay. The
covers must run from reset to the first write, so they take nearly all of
the run time.

The proof leaves out lock loss, link resets after the first, a second pulse
and clock stops. The link clock runs at exactly eight words per crossing in
steps of 1/88 of a crossing. Widening the window by one crossing at either
end, letting j reach 1 or 5, or extending the read into cycle 5 each makes
the proof fail at ``a_no_meet``, the property itself.

Calibration engine
------------------

``smp_calib`` is one sequencer for every link. Per link it keeps only the
``CAL_SEL`` bit and the 3-bit ``CAL_RESULT``. Everything else is sized for
the one link under calibration: a 7-bit link pointer, the step and repeat
counters, a wait timer, three 12-bit ages (the current one, the reference
and the last error-free one), the border, the scan map, the take-up copy of
the link's ``LNK_CFG`` fields and the ``CAL_LAST`` and ``CAL_AGES`` copies
of the link finished last.

- The link pointer drives one multiplexer over the 21 status, latch and error
  bits that the engine uses. It selects within groups of 32 links and then
  between the groups, with a register after each stage, so the engine sees
  its link two cycles late in the large build and one cycle late in the
  small build. After a request the engine ignores the view for that many
  cycles, so a busy flag from before the request is never taken for the end
  of the new pulse.
- Timeouts count crossings of eleven system cycles from the start of each
  wait with the engine's own counter. The engine therefore also ends while
  the timing unit is stopped.
- Ages are taken modulo ``ORBIT_LEN`` by one subtraction and one conditional
  addition, and the scan compares each age with the last error-free one
  plus one. The target check needs no arithmetic of its own: the engine
  records the scan step whose age equals ``TRIG_AGE`` and whether an
  error-free offset followed it.
- ``LINK_DOWN`` events are taken from the status bits: ``RESET``, a fall of
  ``ALIVE``, or a fall of ``UP`` while ``ALIGN_BUSY`` is low.
- Unselected links are skipped one per cycle. That time, at most one cycle
  per link of the build, fits inside the per-link slack of the time bound,
  and a run with no selected link ends two cycles after ``START``.
- Before the first step of a link the engine waits, with the 16-crossing
  timeout, until that link's ``ALIGN_BUSY`` is clear, because the link
  samples ``WR_DELAY`` when it detects the pulse.
- Every timeout compares with ``>=``, so a wait ends even if its limit
  moves below the count.

Restore
~~~~~~~

The restore of a link that was in use at take-up costs 21 flip-flops in
both builds: the in-use bit, the 19 bits of ``MASK``, ``WR_DELAY``,
``RD_OFFSET`` and ``BCID_OFS``, and ``CAL_LAST.RESTORED``. We counted them
with Yosys on ``smp_calib`` alone (``proc`` and ``techmap``), 276 to 297 flops
in the small build and 680 to 701 in the large build.

- The engine reads the four fields of the register file and ``lnk_in_use``
  (the top level's ``lnk_up & cfg_admit``) through one multiplexer selected
  by the link pointer, and registers them
  in the seek cycle that takes the link up. That cycle comes before
  ``cal_active`` rises, so the admission is not yet held low by the
  calibration. The path is one cycle long. In the large build it is a
  104-way multiplexer of 20 bits, which ``make synth`` times inside the
  +661 ps worst setup slack of ``clk_sys`` before placement.
- ``cfg_admit`` is the register file's admission, which is also low in the
  completing cycle of a ``BCID_OFS`` write. The engine therefore never
  restores a value that software was overwriting at take-up. The link and
  byte lanes of that write are decoded into one register per link in the
  first access cycle, so ``cfg_admit`` leaves the register file two gates
  after its registers, as a 25% signal of the port budgets below.
- Every failure goes to ``ST_RESTORE`` instead of ``ST_LINK_END`` when the
  link was in use. ``ST_RESTORE`` writes all four fields and requests a
  pulse in one cycle, like a step. ``ST_RESTORE_WAIT`` then waits for
  ``ALIGN_BUSY`` with the 16-crossing timeout and leaves ``cal_code_r`` as it
  is, so a timeout there keeps the failure code. The ``MASK`` write of
  ``ST_LINK_END`` is skipped for such a link.
- The restore request may meet a request that is still pending after a
  ``TIMEOUT``, which happens while the timing unit is stopped. The two merge
  into one pulse, and the link takes the restored ``WR_DELAY`` when it
  detects that pulse. The unit test allows this one write and request
  under an earlier pulse, and checks that it leaves ``WR_DELAY`` as it was.
- With the two new states all 16 state codes are used.

Time bound
~~~~~~~~~~

Every wait is timed from its own start in cycles, and every other state is
left after one cycle. With ``A = 11 * (ORBIT_LEN + OBSERVE) + 204 + V``
cycles for the longest attempt of a step (``V`` is the view latency, 1 small
and 2 large), a link takes at most ``L = 177 + 16 * (R + 1) * A + 179 + 178``
cycles: the wait before the first step, 16 steps of ``R + 1`` attempts, then
the result, the wait for the final pulse, the restore write with the wait
for its pulse, and the end of the link. The bound counts the restore for
every link, because the engine learns only at the end whether it is needed.

``formal-calib`` proves the bound by k-induction (smtbmc with bitwuzla, depth
2, multiclock off) on ``smp_calib`` at two links and ``ORBIT_LEN`` 16. Every
link, timing and register input is free, except that a run starts only with
the task's configuration. The three tasks take ``RETRIES``/``OBSERVE`` 0/1,
1/2 and 3/16 (the reset value). The properties, each one boolean expression
over registered state, are in ``dv/checkers/smp_calib_bound.svh``. The proof
harness and ``smp_calib_chk`` both include it, so every simulation with the
checker bound runs the same properties at 24 links.

- The cycle count within the crossing is at most 10. Every state code is a
  state, so the code itself needs no check.
- The cycles spent in each wait stay within its timeout: 176 for the waits
  on ``ALIGN_BUSY`` (including the restore wait), ``11 * (ORBIT_LEN + 2)``
  for the BCR latch and
  ``11 * OBSERVE + V - 1`` for the observation.
- On a link, the link pointer is below the link count and selected, and the
  repeat count is at most ``RETRIES``.
- Within a run the link pointer never decreases, and on one link the pair
  (step, repeat) never decreases.
- A ghost count of the busy cycles already spent in the run, plus the most
  that the state can still take (the rest of the current wait, the rest of
  the attempt, ``A`` per attempt left, ``L`` per selected link left, one
  cycle per link index left to skip, one for the end), never exceeds
  ``11 * (N * (17 * (R + 1) * S + 17) + 2)``.

The last property gives the bound of the specification directly at the
proved sizes. For other sizes the same count decreases by at least one in
every cycle, and only its final comparison depends on the sizes. With
``S = ORBIT_LEN + OBSERVE + 20`` we have ``A <= 11 * S - 14``, so
``L <= 11 * (17 * (R + 1) * S + 17) - ((R + 1) * (11 * S + 224) - 347)``. The
term in parentheses is at least 284 cycles for ``ORBIT_LEN`` 16 and
``OBSERVE`` 1, more than the 104 cycles that skipping can take in the large
build, and a
run with no selected link takes 2 cycles. The bound therefore holds for
every legal configuration, but it is proved by the tool only at the sizes
above.

``test-calib`` runs the engine against behavioural link models at the small
build size and checks every result against its own walk of the procedure.
Its register-file stand-in forms the admission from the fields it holds, so
every run also decides per link whether a failure is restored. The restore
runs select links 0 to 8 together and then each of links 0 to 9 alone, so
that ``CAL_LAST.RESTORED`` is read for every case. They cover a restore after
``TARGET_OUTSIDE``, ``NO_WINDOW``, ``LINK_ERRORS``, ``TIMEOUT`` (in the scan
and before the first step) and ``NO_BORDER``, a restore pulse that stays
busy, a ``DONE`` link, and links masked or at another age before the run
that fail as in release 1.0. For every selected link the test also counts
the pulse requests against its walk.

Level-1 pipeline
----------------

The pipeline memory is one single-port macro of 128 crossings with two words
per record: one ``fakeram7_256x256`` in the small build and two side by side
(512-bit words) in the large build. A record keeps the sorter records without
their zero bits, the frame BCID, the multiplicities and the used-link map. The
readout rebuilds each TX word from them with a multiplexer.

Each 256-bit column that holds data carries at most 247 data bits and the
nine check bits of an extended Hamming code in bits 247 to 255, so no macro
grows. In the large build word 0 has 473 data bits, and the bits from 247 up
continue in column 1. The unit chooses the word width and the pairs in word 0
against 247 bits per column rather than 256. The used-link map goes into
word 0 when word 1 cannot take it beside the other pairs, which is the case
in the small build since the isolation bit made a pair 48 bits wide.

.. list-table::
   :header-rows: 1

   * - Word
     - Small build (256 bits)
     - Large build (512 bits)
   * - 0
     - candidates 0 to 5, multiplicities, frame BCID and used-link map (225
       data bits, one codeword)
     - candidates 0 to 15, multiplicities and frame BCID (473 data bits, two
       codewords)
   * - 1
     - candidates 6 to 15 (240 data bits, one codeword)
     - used-link map (104 data bits, one codeword, column 1 written zero)

The TTC pulses reach the unit one cycle after the port sample, and the unit
works in that delayed time. An L1A seen in cycle 0 belongs to the previous
crossing, the bunch counter is delayed by one register for the header, and
the stored count that decides a refusal lags by one cycle to match. The
window start for an L1A is taken at the strobe from ``L1_CFG``, so a write
applies from the next crossing.

We copy a window in cycles 2 to ``2W + 1`` of the next crossing from the
pipeline memory and write each word two cycles later into the derandomizer
data memory (``fakeram7_64x256``, two columns in the large build), at
``{slot, record, word}``. The descriptor of each event sits in an 8-entry
flop FIFO with three pointers: push on accept, copy and pop when the last beat
is issued. The readout waits until an event is copied, then issues one beat
per cycle in which the copy does not write. A memory beat is read, formed by
the multiplexer in the next cycle and placed in a three-entry output queue
whose entry 0 drives the port. Unwritten records are neither read nor
written, and they and the header need no read, so they are issued in copy
cycles too.

We issue a beat only while at most two entries of the queue are taken or in
flight. The decision uses registered state alone, so ``ro_tready`` never
reaches the memory control, and the beat that lands one cycle after its read
always finds a free entry. With ``ro_tready`` high one entry holds the beat
on the port and one the beat in flight, so issue never waits for room and the
stream carries one beat per cycle. The only gaps are the cycles in which the
copy writes the data memory, each of which shows two cycles later at the
port. Two entries would be enough for correctness but give two beats in three
cycles, because the room test cannot see the transfer of the same cycle.

Error protection
~~~~~~~~~~~~~~~~

The encoder and decoder (``smp_secded_enc``, ``smp_secded_dec``) are
combinational and parameterized by the data width. Every column uses them at
247 data bits, so both builds share one code.

- Write. ``smp_l1_rec`` selects word 0 or word 1 of the staged record and
  encodes each column in the write cycle itself, between the staging
  registers and the macro. A column without data encodes to all zero, which
  is what large word 1 column 1 needs, so it has no special case.
- Copy. ``smp_l1_copy`` registers the macro output once, with the armed flip
  applied on the way in, and decodes the registered word in the next cycle
  straight into the derandomizer write. The stage register has no load
  enable (a valid bit beside it qualifies the content), so the added stage
  costs 256 or 512 plain flops and the control bits.
- Parity. The parity bit of a column is the parity of the data as read,
  turned over when the decoder flipped a data bit back (an OR over the
  corrected-bit differences). The parity tree then runs beside the syndrome
  trees and not after the correction.
- Readout. ``smp_l1_ro`` checks the parity of every data-carrying column of
  the landing memory read at the first beat of each word and registers the
  result, so the count is made one cycle after the read lands.

The copy path is the longest path the feature adds: the stage register, the
syndrome trees of 8 bits over about 128 inputs each and the overall parity
over 256, the position compare that fans out to 247 bits, one XOR and the
macro setup. We register the macro output once and decode in the following
cycle, so the specification moves the copy schedule and the readout bound by
one cycle. The timing of this path is reported with the unit in
``make synth`` and ``make pnr``. On release 1.1 the layout of ``l1`` met
WC setup by 11 ps, on the ``rbus_l1_refuse`` output, not on this path. That
output is now decoded from the address and the data alone, without the
write strobe of the bus, which arrives at 65% of the period. The register
file takes a refusal only together with its own write strobe, so nothing
changes at its ports, and the layout of release 1.2 meets WC setup by
104 ps.

Every read of a written record yields error reports three cycles after the
read, one bit per column for corrected and uncorrectable. ``smp_l1`` turns
them into the saturating counts, the sticky flags, ``L1_ECC_ADDR`` and two
header flags per derandomizer slot. A slot's flags are cleared when an event
is accepted into it and set by the reports of its copy. The last report of a
copy arrives in the cycle after the event is copied, and the header lands in
the output queue one cycle after that at the earliest, so the flags are
complete in time without a wait.

An ``L1_CMD`` write arms a pending flag at the end of its first access cycle.
A second flag, set for the completing cycle only, keeps a read or write in
that cycle from taking the flip, as the specification requires. The pending
flag clears when the flip is taken unless a new command arrives in the same
cycle. The flip uses ``L1_INJ`` as held when it is applied, which is the
value of the command because ``L1_INJ`` cannot be written while a flip is
pending. The flip mask is decoded from ``L1_INJ`` in the landing cycle, so
the macro output sees one XOR before the stage register.

The error counters and ``L1_OVF`` clear the same way. A write clears at the
end of its first access cycle, and the reports of the first access and the
completing cycle are counted after the clear, so no report after the setup
cycle is lost. The sticky flags, ``OVERFLOW`` included, are set-wins in both
cycles.

The checker ``smp_l1_chk`` holds the stream, FIFO, copy-schedule, rate and
busy assertions, and the readout properties below as concurrent assertions
with full 24-bit event numbers, run by ``make test-l1`` and every top-level
test. For the error protection it checks that every derandomizer write comes
two cycles after a pipeline read and inside the copy cycles of the event,
that a header is offered no earlier than two cycles after its event is
copied, that the header flags equal those collected from the reports of the
writes to that event's slot, that the counters only rise and saturate, and
that a pending flip is taken only by a copy read or write outside the
completing cycle of its command and is cleared when taken. Its ``a_progress`` checks the progress bound of the specification for
every event whose L1A came with ``ro_tready`` high from then on.

Readout proof
~~~~~~~~~~~~~

``make formal-l1`` proves the readout control of ``smp_l1`` in both builds
with a pipeline of 8 crossings (``XING_AW`` = 3). The harness
``formal/l1/smp_l1_fv.sv`` keeps its own count of stored events and the low
four bits of the event number of every accepted event, both from the port
rules alone. In every cycle after reset it checks that:

- a refused L1A finds ``busy`` high in the cycle before (``a_busy_before_full``),
- a header leaves only while an accepted event still waits for its header
  (``a_no_spurious``), and it carries the event number of the oldest such
  event (``a_order``) and a window of 1 to 3 (``a_window``),
- ``ro_tlast`` is set on exactly the last beat of the header and ``W``
  records of ``RB`` beats, and never on a header (``a_last_beat``,
  ``a_header_not_last``),
- the stored count of the unit equals the reference and stays at or below 8,
  and the events still waiting for their header never outnumber it
  (``a_stored_match``, ``a_stored_bound``, ``a_shadow_bound``),
- ``ro_tvalid`` is high two cycles after a cycle in which a copied beat was
  left to issue and the copy did not write the data memory (``a_rate``),
- an event whose L1A came with ``ro_tready`` high in every cycle since is
  still outstanding at most 568 cycles (small build) or 621 cycles (large
  build) after its L1A, the bound of the specification (``a_progress``).
  The bound is ``2W + 16`` cycles for the copy and the output stage plus
  ``88 * (1 + W * RB) / (11 - 2W)`` cycles, rounded up, at ``W`` = 3
  (``dv/checkers/smp_l1_bound.svh``).

At most 8 events wait, so four bits of event number tell them apart. An event
that was skipped or sent twice would give a header with the wrong number, so
together these say that accepted events leave in L1A order, none lost or
duplicated, that every one of them leaves within the bound once the stream
is not held back, and that busy is asserted before the derandomizer fills.

The proof is by k-induction, so it holds for every reachable state and not
only for a bounded run. It has three stages, and each stage takes what the
stages before it proved as assumptions:

- Order (``smtbmc`` with yices, depth 4) proves the first ten properties with
  28 invariants, each one boolean expression over registered state, that tie
  the reference to the descriptor FIFO pointers, the copy state and its two
  stage valid bits, the issue counters and the four places a beat can wait
  (in flight and the three queue entries). Two of them are written once per
  held beat.
- Tracking (bitwuzla, depth 4) adds a count of beats sent and, per slot, the
  count at which its event ends. Five invariants, four of them once per slot,
  show that each outstanding event ends its window's length after the one
  before it, that issued events lie inside the output queue and that the
  head event has exactly its unissued beats left.
- Progress (bitwuzla, depth 2) watches the event in one slot, chosen freely
  and held for the whole trace, so the proof covers every slot. The
  invariant ``i_rank`` bounds five times its age plus the cycles it may
  still need: the wait for its copy, then 11 cycles per 5 beats left to
  issue (only copy write cycles and a full queue stop an issue), and the two
  cycles from issue to transfer. A weight per phase spreads the six copy
  write cycles of a crossing over its five free cycles, so the rank never
  rises from one cycle to the next.

Tracking and progress use bitwuzla, with which each finishes in one to three
and a half minutes (``make formal-l1``). yices did not finish either of them
within five minutes.

Two cover tasks show that the cases the properties speak of are reached.

.. list-table::
   :header-rows: 1

   * - Task
     - Mode
     - Depth
     - Content
     - Result (``make formal-l1``)
   * - ``prove``
     - k-induction
     - 4
     - order, the ten properties and 28 invariants, small build
     - proven
   * - ``large``
     - k-induction
     - 4
     - the same, large build
     - proven
   * - ``track``
     - k-induction
     - 4
     - tracking, five invariants, 33 with the copies per slot, small build
     - proven
   * - ``track_large``
     - k-induction
     - 4
     - the same, large build
     - proven
   * - ``progress``
     - k-induction
     - 2
     - ``a_progress`` and ``i_rank``, small build
     - proven
   * - ``progress_large``
     - k-induction
     - 2
     - the same, large build
     - proven
   * - ``stream``
     - cover
     - 60
     - a two-record header leaves, the last beat of the second event leaves
       (small build)
     - reached
   * - ``full``
     - cover
     - 100
     - a refused L1A, with ``ro_tready`` and register writes held low
       (small build)
     - reached

The harness leaves out:

- record content. ``smp_l1_rec`` is replaced by a stub whose pipeline read
  data is free, and the data memory read data is free too, so no record beat,
  bunch counter, ``LOST`` or ``UNWRITTEN`` bit is checked. ``test-l1``
  checks them against its model.
- the decoder. ``smp_secded_dec`` is replaced by a stub with free data and
  flags (``formal/l1/smp_secded_dec_fv.v``), so header bits 50 and 51 and
  the error reports are not checked by this proof.
- the full pipeline depth of 128 crossings.
- the upper 20 bits of the event number and their wrap.
- resets after the first one, and a timing unit that stops. The first strobe
  comes at a free phase and the timing unit then runs.
- register accesses other than ``L1_CFG`` writes, which take free data and
  strobes. ``L1_OVF``, ``L1_STICKY``, the error registers, ``L1_INJ``,
  ``L1_CMD`` and every read are not driven, because none of them reaches the
  readout control.
- the bound for events that met ``ro_tready`` low after their L1A, which
  the specification does not give.

L1A and ECR are free in every cycle, more often than the TTC allows.

Rate counters
-------------

``smp_rate`` keeps the ``2 * NL + 51`` counters of the specification (259 in
the large build, 99 in the small one) in register-file macros, and counts
into them through small accumulators in flops. ``smp_rate_acc`` forms the
increments of each crossing and holds the accumulators. The sizes and the
counter index are localparams in ``rtl/include/smp_rate.vh``.

Counter banks
~~~~~~~~~~~~~

A bank holds one value of every counter, two counters to a 64-bit word.
Counter ``i`` below 256 sits in word ``i / 2``, the even one in the low half.
In the large build the three counters from 256 up (``NOT_ISO``, ``XL_USED``
and ``XU_USED``) sit one to a word in words 0 to 2 of a flop array of three
words, which the flush reads and writes together with the main word of the
same address.
A flush pass is therefore 128 words long in the large build and 50 in the
small one, where the upper half of word 49 is unused.

.. list-table::
   :header-rows: 1

   * - Build
     - Counters
     - Pass
     - Macros of one bank
     - Area of one bank
   * - large
     - 259 (8,288 bits)
     - 128 words
     - ``fakeregfile_128x64`` (counters 0 to 255) and three 32-bit words
       in flops with a 32-bit read register (counters 256 to 258)
     - 318.0 um2
   * - small
     - 99 (3,168 bits)
     - 50 words
     - ``fakeregfile_64x64``
     - 234.1 um2

In the large build 8,288 bits do not fit one ``fakeregfile_128x64`` (8,192
bits), which takes 256 counters. The smallest macro for the other three
words is the ``fakeregfile_32x46`` at 102.1 um2, against 234.1 um2 for a
``fakeregfile_64x64`` and 280.9 um2 for a second ``fakeregfile_128x64``.
The 128 flops of three words and their read register take about 37 um2,
so these words are held in flops (see the area estimate below). In
the small build 50 words of 64 bits fit one ``fakeregfile_64x64``, while one
counter to a word would need 99 words, a ``fakeregfile_128x64`` or four
``fakeregfile_32x46``. Two counters to a word also halve the pass, and with
it the time an accumulator must hold its counts.

There are two banks. The running bank takes the flushes of the running
interval, and the snapshot bank holds the last published snapshot. They swap
roles at each publish. Accumulator set ``s`` always flushes into bank ``s``.

``smp_ram_2p`` builds a flop array for up to four words and otherwise
picks the smallest of the three ``fakeregfile`` shapes that holds its depth
and width, with both macro clocks tied to ``clk_sys``. Unused bits of the
macro word are never written or read. The read is registered in the macro
and in the flop array alike, so data comes one cycle after the read enable,
and a read of the flop array outside its depth returns zero. Every write is a whole word. The models in
``dv/models`` return unknown data after a cycle without a read and for a read
of the address written at the same edge, because neither the LEF nor
the Liberty file says what the macro returns then.

Sources
~~~~~~~

Every increment is taken from a register that already holds its final value
(a slice record of the decoder, the multiplicities, the exchange-used bits),
so counting adds no stage to the trigger path and moves none of its
timing. Slice ``k`` of the decoder
holds its records in cycle ``SLICE_START + 1 + k``, which is 2 to 5 in the
large build and 3 to 6 in the small one.

.. list-table::
   :header-rows: 1

   * - Counters
     - Source
     - Cycle, large
     - Cycle, small
   * - ``USED[l]``, ``REMOVED[l]``
     - records of link ``l`` with a non-zero ``pt`` (``dec_slice_rec_q``)
       and the removed bits beside them (``dec_slice_rem_q``), in the slice
       that holds the link
     - 2 to 5
     - 3 to 6
   * - ``PT[p]``
     - ``pt`` of the slots of the link chosen by ``LINK``, gathered in its
       slice and registered
     - 3 to 6
     - 4 to 7
   * - ``NOT_ISO``
     - ``NOT_ISO`` bits of the records of each slice, summed by an adder
       tree and registered
     - 3 to 6
     - 4 to 7
   * - ``MULT1[k]``, ``MULT2[k]``
     - ``mlt_count_q``
     - 6
     - 7
   * - ``XINGS``, ``REMOVED_ONE``, ``REMOVED_MANY``
     - one per crossing, and the removed bits of the four slices collected
       as "any" and "two or more"
     - 6
     - 7
   * - ``XL_USED``, ``XU_USED``
     - ``xch_used``
     - 6
     - 7

The decoder registers one removed bit per key position, set for a valid
candidate that a local or cross-chip veto removes, so a veto that matches an
empty slot by its RoI never reaches a counter. No increment falls in cycle 0
or 1. The clear at the start of an interval, made in cycle 0, relies on it.

Accumulators and flush
~~~~~~~~~~~~~~~~~~~~~~

Every counter has two accumulators, one per set, each only as wide as its
own worst case (see the widths below). Only the set of the running interval
takes increments. The accumulator that the flush takes in a cycle restarts
from the increment of that cycle, so a flush loses nothing. Starting an
interval after ``EN`` clears both sets in cycle 0. No other clear is needed,
because a drained accumulator is left at zero and its set takes no increment
until a boundary hands it the next interval.

The flush sequencer takes one word per cycle, round robin, so in a running
interval each accumulator is flushed once a pass (every 128 or 50 cycles).
The read-modify-write has three stages:

- the first issues the bank read and registers the accumulators of the word,
- the second adds the macro output, saturating at ``CNT_W``,
- the third writes the sum.

The read of word ``p + 2`` and the write of word ``p`` fall in one cycle, so
a bank never reads the address it writes. After a bank becomes the running
bank, its first 128 or 50 flushes write the accumulator without reading the
bank, so no bank is ever cleared. The count of these flushes restarts at the
start of an interval and at each publish and runs on through a drain. An
interval that ends before the first pass into its bank is over therefore
still writes every word once before it adds.

Intervals and boundaries
~~~~~~~~~~~~~~~~~~~~~~~~

Every decision is taken in cycle 0, where a crossing is a boundary when
``tim_bc`` equals ``BC_LOAD``. With ``EN`` set, a boundary is taken when no
drain runs, and otherwise it is skipped and sets ``SKIPPED``. A taken
boundary starts an interval when none runs. It ends the running one when a
``SNAP`` is pending or the count of taken boundaries reaches ``ORBITS``,
unless ``HOLD`` is set. A held boundary still counts as an orbit, and the
count saturates at 65,535, so a held interval ends at the first taken
boundary that sees ``HOLD`` clear. At the end the running set changes, so
the boundary crossing is counted in the new interval, and ``ORBITS`` and
``LINK`` are latched for it.

The drain is the flush of cycle 0 of the ending boundary and of the next
``WORDS - 1`` cycles, all on the old set into the old running bank. The new
set is not flushed meanwhile, because its bank is still the snapshot bank.
The last write is made in the second cycle after the last read, and the
snapshot is published at the edge that ends that cycle.

.. list-table::
   :header-rows: 1

   * - Drain
     - Large
     - Small
   * - Cycles from the start of cycle 0 of the ending boundary to the
       publish edge (``WORDS + 2``)
     - 130
     - 52
   * - Cycle that the publish edge ends
     - cycle 8 of the 11th crossing after the boundary
     - cycle 7 of the 4th
   * - Crossings after the ending boundary whose boundary is skipped
     - 1 to 11
     - 1 to 4

At the publish edge ``SEQ`` increments, ``READY`` is set and the banks swap
roles. ``RATE_XINGS`` takes the sum of ``XINGS``, which a hold register
copies from the add stage as that word passes in the drain. The drained
bank becomes the snapshot bank, and the new set starts its first pass into
its own bank in the next cycle.

A cycle 0 with ``EN`` clear drops the running interval. Its accumulators
keep their contents until the next start clears them, and a drain in
progress still completes and publishes.

Accumulator widths
~~~~~~~~~~~~~~~~~~

An accumulator holds the most when its set starts an interval at an ending
boundary. It is not flushed during the drain of the other set (``WORDS``
cycles from cycle 0) or the two cycles after it, and the first pass into its
bank then takes another ``WORDS`` cycles. The word taken last in that pass is
taken in cycle ``2 * WORDS + 1`` after cycle 0, and holds the increments of
cycles 1 to ``2 * WORDS``. At any other time a word is taken at most
``WORDS`` cycles after the last time, because the pointer only stops in the
two cycles after a drain.

A crossing adds to a counter in cycle ``SLICE_START + 1`` or later, once per
crossing (``NOT_ISO`` once per slice). At most
``(2 * WORDS - SLICE_START - 1) / 11 + 1`` crossings, rounded down, reach one
accumulator between two flushes:

- large build: ``(256 - 2) / 11 + 1 = 24`` crossings,
- small build: ``(100 - 3) / 11 + 1 = 9`` crossings.

``SMP_RATE_HOLD_XINGS`` is ``(2 * WORDS + 10) / 11 + 1``, 25 in the large
build and 11 in the small one. That is one crossing of margin in the large
build and two in the small one, and neither margin widens an accumulator.
The width of each counter is the number of bits that holds its largest
increment per crossing times ``SMP_RATE_HOLD_XINGS`` (``acc_width`` in
``smp_rate_acc``). The worst per-link case is four candidates of an endcap
link in every crossing. ``NOT_ISO`` can add every candidate of the build and
sets the width of the flush lanes (``SMP_RATE_ACC_MAX_W``).

.. list-table::
   :header-rows: 1

   * - Counters
     - Largest increment
     - Large, 25 crossings
     - Small, 11 crossings
   * - ``USED`` and ``REMOVED`` of a barrel link
     - 2
     - 50, 6 bits (64 counters)
     - 22, 5 bits (16 counters)
   * - ``USED`` and ``REMOVED`` of an endcap link, ``PT[p]``
     - 4
     - 100, 7 bits (159 counters)
     - 44, 6 bits (47 counters)
   * - ``MULT1``, ``MULT2``, ``XINGS``, ``REMOVED_ONE``, ``REMOVED_MANY``,
       ``XL_USED``, ``XU_USED``
     - 1
     - 25, 5 bits (35 counters)
     - 11, 4 bits (35 counters)
   * - ``NOT_ISO``
     - 352 (large), 80 (small)
     - 8,800, 14 bits
     - 880, 10 bits
   * - Flops of one set
     -
     - 1,686
     - 512
   * - Flops of both sets
     -
     - 3,372
     - 1,024

Register bus
~~~~~~~~~~~~

The register file keeps ``rbus_rate_req`` high in the access cycles of a
transfer to region ``0x6000`` until ``rate_ack``, and the transfer acts in the
cycle that acknowledges it. Register accesses and every write are
acknowledged in the first access cycle, so they have the one wait state of
every other register. A counter read issues its read on the snapshot bank of
its first access cycle and is acknowledged in the second, when the macro
output is there, which gives it two wait states. Software reads use the read
port of the snapshot bank and the flush that of the other bank, so the two
never compete for a port. A counter index at or above ``NCNT``, or any counter
before the first publish, reads zero. A ``RATE_CFG`` write is refused
(``rbus_rate_refuse``) when its ``LINK`` field, after the byte strobes, is
``NL`` or above.

Reset
~~~~~

``rst_sys_n`` clears the configuration to its reset value (``ORBITS`` 1,
``EN`` clear), the interval and drain state, ``SEQ``, ``RATE_XINGS``, the
flags, the valid bits of the flush pipeline and the bit that marks a
published snapshot. The accumulators, the data registers of the flush and the
macros are not reset. Nothing depends on their contents after power-up:

- the accumulators are cleared when the first interval starts, before any
  of them is flushed,
- a bank is written by its first pass before a flush reads it,
- counter reads return zero until the first publish.

Area estimate
~~~~~~~~~~~~~

The figures below are estimates of the storage alone, computed from the
``SIZE`` lines of the platform LEF files and 0.29 um2 per DFFHQNx1. They
leave out the adders, the multiplexers, the flush control and the placement
halo around each macro, and no make target measured them. The synthesized
area of the unit comes from ``make synth`` and ``make synth-small``.

.. list-table::
   :header-rows: 1

   * - Structure
     - Large (um2)
     - Small (um2)
   * - Two banks as built, a ``fakeregfile_128x64`` and 128 flops each in
       the large build and a ``fakeregfile_64x64`` each in the small one,
       and two accumulator sets (3,372 and 1,024 flops)
     - 1,614
     - 765
   * - Counters 256 to 258 in a ``fakeregfile_32x46`` per bank instead of
       flops, and the same accumulators
     - 1,744
     - same as above
   * - Every counter in flops, a running and a snapshot copy of 32 bits
       (16,576 and 6,336 flops), without accumulators
     - 4,807
     - 1,837

With every counter in flops the storage is 2.8 times that of the macros and
accumulators in the large build and 2.4 times in the small one, before the
32-bit incrementer of each running counter. The three counters past 256 of
both banks come out about 130 um2 smaller in flops than in two
``fakeregfile_32x46``, before the read multiplexer of their three words and
without the halo of the macro, so they are built in flops. Synthesis of the
unit measures the structure that is built, not the alternatives.

Snapshot and playback memory
----------------------------

``smp_spy`` records or plays the candidate words of one group of eight
links. It holds two macros through ``smp_ram_sp``, which maps the shapes
256x64 and 64x28 onto ``fakeram_256x64`` and ``fakeram7_64x28`` and leaves
every other shape as before:

- ``fakeram_256x64`` holds the candidate words, link ``i`` of entry ``e`` at
  address ``{e, i}``.
- ``fakeram7_64x28`` holds the flags word of entry ``e`` at address ``e``.
  Addresses 32 to 63 are never used.

Beside the macros the unit has two 512-bit registers, the 64-bit staging
register of the window, the configuration and status registers and a small
amount of control. Snapshot and playback share the first 512-bit register,
because the modes never run together.

- In snapshot it is the capture register. It loads the group's eight words
  from the slot reads at the end of cycle 0, and in each of cycles 1 to 8 it
  shifts down by one word while word 0 is written to the memory.
- In playback it is the read-ahead register. The next entry's words are read
  in cycles 1 to 8 and shift in at word 7 in cycles 2 to 9, so after the
  eighth shift word 0 sits at the bottom.

The shift keeps the memory port on word 0 and the read data on word 7, so
neither direction needs an 8-way multiplexer of 64 bits. The second 512-bit
register is the pattern register that ``smp_top`` substitutes for the slot
reads of the group. It takes the read-ahead register at the end of cycle 10.
We need it because the pattern must hold from cycle 0 until the last slice is
formed (cycle 5 in the small build), and the contract holds it through cycle
10, while the next entry is already being read into the read-ahead register.

Schedule
~~~~~~~~

Cycles are those of the crossing, counted from the strobe.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Snapshot
     - Playback
   * - 0
     - slot words of the group into the capture register, if recording
     - start test (``bc`` against ``BC_LOAD`` or ``SPY_BCID``), read-ahead on
   * - 1
     - word 0 and the flags word written, triggers evaluated
     - word 0 and the flags word read
   * - 2 to 8
     - words 1 to 7 written
     - words 1 to 7 read, the previous word and (cycle 2) the valid bits
       registered
   * - 8
     - entry advanced, recording ends here after its last crossing
     -
   * - 9
     -
     - last word registered, ``spy_next_q`` set for the next crossing
   * - 10
     - admission of the crossing kept for the next error test
     - pattern, valid bits and ``spy_play_q`` moved, playback ends here

Window accesses use the memories only while no mode runs, and the unit uses
them only while a mode runs, so the two never meet. A window read issues the
macro read in its first access cycle and is acked in the second with the
macro output (two wait states). A window write is acked in its first access
cycle and commits in that cycle (one wait state).

Capture of the slot reads
~~~~~~~~~~~~~~~~~~~~~~~~~

The capture register takes an AND-OR of the cycle-0 slot reads by the
registered one-hot group select. Registers of cycle 1 would need every link's
words (1,280 flops in the small build, 5,632 in the large one) before the
same multiplexer, against the 512 of the capture register, so we take the
multiplexer. The path starts at ``lnk_rd_cand_b`` and ``lnk_rd_cand_e`` (60%
of the period) and passes a 13-way AND-OR (3-way in the small build) into the
capture register.

Flops and area
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Area (um2)
     - Flops with reset
     - Data flops
   * - small
     - 5,842
     - 1,662
     - 169
     - 1,024
   * - large
     - 8,813
     - 2,047
     - 199
     - 1,024

The figures are from ``make synth-unit-small-spy`` and
``make synth-unit-large-spy``, and the areas include the macros. The data
flops are the two 512-bit registers. The flops with reset hold the
configuration, the status, the staging register, the valid bits and the
control.

The layout of the small build (``make pnr-spy``) is routed with no DRC
violation and no negative slack at either corner.

.. list-table::
   :header-rows: 1

   * - Cells
     - Area (um2)
     - Utilization
     - WC setup
     - WC hold
     - BC setup
     - BC hold
   * - 7,740
     - 1,859
     - 39%
     - +205 ps
     - +41 ps
     - +317 ps
     - +7 ps

The two macros take 763 um2 (688 and 75). One ``fakeram_256x128`` for 32
crossings of 512 bits and flags would take 1,376 um2.

We looked for a smaller register structure. The last word could go from the
macro straight into the pattern register at the end of cycle 10, which would
save 64 flops of read-ahead, but the snapshot still captures all eight words
in cycle 0, and the shared register must hold them. We found no correct
structure below 1,024 data flops.

Decisions inside the crossing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The interface fixes which crossings take part. Inside a crossing we chose as
follows, and the unit testbench checks each rule.

- A decision made in cycle 0 sees the state before the edge that ends cycle
  0. A ``STOP`` applied at that edge comes after the cycle 0 of the crossing,
  so in snapshot that crossing is still written whole.
- A recording ends with the write of its last crossing, at the end of cycle
  8. ``DONE`` is set at that edge and ``STATE`` reads 0 from cycle 9.
- ``STOP`` during a recording lets the crossing being written (cycles 1 to 8)
  finish, then the mode ends. Outside those cycles the mode ends at once.
- ``STOP`` while playback waits for its start ends the mode at once.
- ``spy_next_q`` and ``spy_next_valid_q`` are set at the end of cycle 9. A
  ``STOP`` applied at that edge or earlier keeps the next crossing from
  playing. A ``STOP`` applied at the edge that ends cycle 10 cannot, because
  the decoder samples ``spy_next_q`` and ``spy_next_valid_q`` at that edge
  for the admission of the next crossing. That crossing is then played whole
  and the mode ends after it.
- ``STATE`` stays 3 until the end of the last played crossing.
- ``DONE`` of a single pass is set at the end of cycle 10 of the crossing
  that plays entry ``LEN`` - 1, also when a ``STOP`` came during it.
- When several triggers meet in one crossing, ``TRIG_SRC`` takes the
  command first, then the BCID, then the error. ``TRIG`` in the same write as
  ``ARM`` is ignored, since the snapshot is not armed before that write.
- A refused window read also takes two wait states.
- A ``SPY_STICKY`` write that clears ``DONE`` at the edge where it is set
  leaves it set.

Port budgets
~~~~~~~~~~~~

The request comes from the register file at 65% of the period, as the other
register requests do. The window select is a register of the register file,
taken with the address, so it arrives at 25%. The ack and the refusal take
80% like those of the other units. The register refusal decodes the address
without the window select, which only chooses between the register and the
window refusal. The read data (70%) is chosen by the registered second cycle
of a window read. Every other output is a register (25%).

Synthesis and layout
--------------------

``make synth-flops`` counts 80,000 flip-flops in the receivers, buffers and
monitors of the large build (7,800 in ``smp_link_rx``, 69,912 in
``smp_sync_buf`` and 2,288 in ``smp_frame_mon``), which is exactly the limit
of the requirements, with the PRBS checker in.

The small build synthesizes to about 190,000 ASAP7 cells
(``make synth-small``), far past the 40,000 cells up to
which a block is laid out whole, so ``make pnr`` lays it out unit by unit.
Every module that ``smp_top`` instantiates is one ORFS run from
``syn/unit/config.mk``, which picks the module and its small-build parameters
by the make variable ``SMP_UNIT``, and every run reads the one constraint file
``syn/unit/unit.sdc``. Links of one type are the same netlist, so one barrel
and one endcap link stand for the 24 links. No unit passes 40,000 cells, so
none is split further.

Clocks are those of the block (``clk_sys`` at 440 MHz, ``lnk_clk`` at
320 MHz), with the same uncertainty and the same crossing exceptions. A port
that is also a port of ``smp_top`` keeps its board budget of 30% of the
period, with a minimum delay of 5%.

Unit port budgets
~~~~~~~~~~~~~~~~~

Every signal between two units is given one time on its net in ``smp_top``,
as a share of the system period after the launching edge. The driving unit
must bring the signal to its output port 5% of the period earlier, which pays
for the gates of ``smp_top`` between units and for the wire. The receiving
unit takes the signal at that time. Because a net has one time, units that
meet their ports keep every joined path inside one period, through any number
of units, as long as every unit sees the clock edge at the same time (see
below). The times follow the logic the block has on each path.

.. list-table::
   :header-rows: 1

   * - Time
     - Signals
     - Reason
   * - 25%
     - every signal not listed below
     - launched by a register of the driving unit
   * - 45%
     - ``lnk_up``, ``lnk_status``, ``lnk_align_req``, ``lnk_ok``,
       ``cal_active``, ``cal_align_req``, ``cal_cfg_*``, ``ovl_veto``,
       ``ovl_not_iso``
     - decoded in the same cycle from state or from another unit
   * - 60%
     - ``lnk_rd_cand``, ``rbus_ovl_rdata``, ``rbus_iso_rdata``,
       ``rbus_xch_rdata``
     - the receiver only selects or compares them
   * - 65%
     - ``reg_align_req``, ``reg_snap_req``, ``reg_cnt_clr``,
       ``reg_sticky_clr``, ``rbus_*_wr``, ``rbus_rate_req``
     - decoded from the APB access phase, whose inputs arrive at 30%
   * - 70%
     - ``rbus_cal_rdata``, ``rbus_l1_rdata``, ``rbus_rate_rdata``,
       ``tim_align_req``
     - read-back and the alignment request that collects the register
       requests
   * - 80%
     - ``lnk_err_evt``, ``rbus_cal_refuse``, ``rbus_l1_refuse``,
       ``rbus_rate_refuse``, ``rate_ack``
     - the receiver only selects and registers them
   * - 85%
     - ``lnk_frame_pass``
     - the exchange unit only gates it into a register. It ends the slot
       path, and the link needs the rest of the 1,772 ps slot limit for the
       frame check itself (the link layout at 80% missed it by 69 ps)

The playback substitution puts one AND-OR gate in ``smp_top`` on the slot
candidates, ``lnk_frame_good``, ``lnk_frame_pass`` and the admission
``lnk_ok`` of every link, between the link (and the monitor's tap inside it)
and the trigger-path readers. Its selects are registers of ``smp_spy`` that
hold for the crossing. This gate is what the 5% between units pays for, so
none of these budgets moves. Before playback these nets had no gate in
``smp_top``. The timing of the joined path is checked by ``make synth``
before placement.

The exchange ports leave and enter the block. Their budget is the
specification's split of the two-period board budget: 1.5 periods of output
and input delay, with a multicycle of two for setup and one for hold on the
paths to and from them, because each group is held for a crossing and taken
two edges after its launch.

These times are counted from the clock edge as it reaches a register of the
unit itself (``-reference_pin``), not from its clock port. The clock tree of
``smp_top`` balances the insertion delay of every unit, so a neighbouring
unit sees the edge at that time too. Timed from the clock port, every input of
the sorter (about 200 ps of insertion delay at the fast corner) needed a chain
of hold buffers.

For hold, a driver keeps every unit output for at least 20 ps after the edge,
less than the clock-to-output time of a register at the fast corner, and a
receiver counts on exactly that. The system reset of a unit comes from
the reset synchronizer of ``smp_top`` and is timed as a 25% signal, with
recovery and removal checked on the routed design.

Four crossing limits of the block are split between units:

- The alignment pulse keeps its 300 ps from the pulse register in
  ``smp_timing`` to the first synchronizer register of each link. The timing
  unit gets 175 ps to its port, 50 ps are left for the wire, and the link gets
  75 ps from its port.
- The slot path keeps its limit of 1,772 ps from the slot registers. Inside
  ``smp_link`` the limit applies up to the output ports, less the output
  delay of ``lnk_rd_cand`` and of ``lnk_frame_pass``. The exchange unit
  registers the frame check at the end of cycle 0, so that path ends inside
  the limit too. The frame error events (``lnk_err_evt``) leave
  from the held check results in cycle 1, so the calibration engine is not
  at the end of the slot path.
- ``WR_DELAY``, ``LOCK_LOSS`` and ``PRBS15`` keep one word period
  (3,125 ps) from their registers in ``smp_regs`` to the link registers.
  Their link ports keep the 25% input delay of a registered output, and the
  link counts the rest of the word period from there.
- The ``LNK_COUNT`` hold register keeps one system period to the read data
  register of ``smp_regs``. Its link port keeps the output delay of a
  registered output, so the link has 20% of the period and ``smp_regs``
  the 75% of any 25% input.
- No limited crossing has a hold check, because each joins unrelated
  clocks. The pointer distance, the synchronizers and the snapshot
  handshake cover them.
- ``syn/sta.tcl`` writes the worst path of each limited crossing at both
  corners, and ``scripts/sta.sh`` fails a crossing with no timed path, a
  path without its max delay, or negative slack, for the whole builds and
  both link units.

Floorplan
~~~~~~~~~

``syn/unit/config.mk`` sets the core utilization and placement density per
unit. Most units are registers with short paths and are placed at 50% and a
density of 0.60. The calibration engine, the overlap removal and the sorter
are wide multiplexers and compare trees whose routing is the limit, so they
start at 40% and 0.55, and the exchange unit at 30% and 0.55. The register
file (2,316 ports at the small build's parameters) and the candidate decoder
(2,071 ports) are bound by their pins,
not their cells. Their cores are sized at 25% and 10% so that the die edge
holds every pin two tracks apart. The level-1 unit and the rate unit start at
35% to leave room for their macros and halos.

Because the units are laid out alone, these utilizations say nothing about
the area of the block. The area that counts is the cell area of synthesis,
which ``make synth`` and ``make synth-small`` report per unit.

What the unit runs leave out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- Paths between units are timed only in ``make synth``, on the synthesized
  large build before placement. The budgets above are what keeps them inside
  one period after layout.
- The clock tree of ``smp_top`` is not built. The budgets assume that it
  brings the edge to the registers of every unit at the same time, and any
  skew between units comes off the 5% left for the wire.
- The reset synchronizer of ``smp_top`` (``u_sys_rst_sync``, two registers)
  and the gates between units (the OR of the alignment requests and the
  admission AND) belong to no unit and are not laid out.
