# Sailor-MTP

Sailor-MTP is a muon trigger interface processor for an off-detector trigger
ASIC. It receives up to 104 sector links (32 barrel links with two candidates
each and 72 endcap links with four), each on its own recovered 320 MHz clock,
and presents the frames of one 25 ns bunch crossing together in one cycle of a
440 MHz system clock. From those frames it drops bad frames, removes
overlapping candidates, selects the 16 highest of 352 candidates and counts
multiplicities at 15 thresholds, then sends two output frames per crossing.
It calibrates the timing of its links itself and keeps a 128-crossing level-1
pipeline that is read out over AXI4-Stream.

```
 lnk_clk[l] domain (one per link)            | clk_sys domain (440 MHz, 11 cycles per crossing)
                                              |
 PHY words --> link_rx --> sync_buf (write) ==|==> sync_buf (read) --> frame_mon --+
              (frame,      8 slots, flops     |    rd_ptr, offset      CRC, BCID  |
               counters)   wr_ptr, delay  <---|--- align pulse <-- timing <-- TTC (BCR, ECR, L1A)
                                              |          ^                         v
                                              |   calib (one engine, all links)   cand_dec --> overlap --> sort --> out_fmt --> TX0, TX1
                                              |                                                  |          |         ^
                                              |                                                  +--> mult -+---------+
                                              |                                                             v
                                              |                         l1 (pipeline SRAM, derandomizer) --> AXI4-Stream, busy
                                              |   regs (APB4) --> irq
                                              |   cand_dec, mult, xchg --> rate (accumulators, two counter banks) <--> regs
                                              |   slot reads of one group <--> spy (snapshot and playback memory) <--> regs
                                              |   xchg <--> xl_*, xu_* (neighbour chips), edge vetoes and marks --> cand_dec
```

## Features

- Two builds from one RTL: large (32 barrel and 72 endcap links, 352
  candidates) and small (8 and 16 links, 80 candidates).
- Per-link receiver with frame lock, field-by-field writes into an 8-slot
  synchronization buffer, error bit per frame and snapshot event counters.
- Alignment pulse with a 0 to 7 word delay and an 8-word arm window on the
  write side, read pointer with offset on the system side, a link held out of
  the trigger until its read pointer reaches a slot written since the pulse,
  auto-realign after a link reset, and a clock watchdog on the write pointer
  that drops a link within four crossings of its last pointer toggle.
- Frame monitor with CRC and BCID checks, BCID latch at BCR and sticky flags.
- Admission of a link, sampled once per crossing, only when its frame age
  equals the trigger age, so one selection never mixes two crossings.
- Calibration engine shared by all links: write-side delay sweep for the
  frame border, read-side offset scan for the error-free window, minimum
  latency or a common target age, retries and timeouts on every step, and a
  result code per link. Every result stays writable by software.
- Overlap removal over a constant boundary list with a writable region-pair
  table.
- Isolation flags from a second lookup: a writable isolation table with two
  region pairs on every boundary of the list and a same-link table of two
  pairs per link type. A valid candidate paired with another valid one of
  `pt` at least `ISO_PT_MIN` carries `NOT_ISO` in bit 25 of its TX0 field and
  in its level-1 record, beside the selection and the multiplicities, which
  do not change (registers `ISO_PT_MIN` and the tables at `0x5000` and
  `0x5800`).
- Candidate exchange with the neighbouring chips in phi at both ends of the
  sector rings, for overlaps and isolation across the chip boundary. Each
  end (sector 0 and sector `H-1` of the barrel and endcap rings of both
  sides, eight edge links and 24 edge candidates) sends and receives one
  63-bit word per crossing with the highest `pt` per cross-chip overlap
  entry, one isolation bit per entry, the frame BCID, a marker, the sending
  end, a played bit and a CRC-8. A word is used only when all of its checks pass, and each
  end reports its use in TX1 word 0 and in the level-1 record, with a sticky
  flag, an `irq` bit and a count of bad crossings (registers `XCH_CFG`,
  `XCH_CNT`, `STICKY` bits 2 and 3, the tables at `0x5C00` and `0x5C80`).
  The small build's trigger path grows by one cycle to 18 for this; the
  large build keeps 22.
- Selection of the 16 highest keys with one time-shared network (Baddar
  22-key S-networks and pruned 16+16 merges), stable on candidate index.
- Multiplicities at 15 thresholds and two CRC-protected output frames per
  crossing at a fixed cycle after the strobe, driven straight from flops.
- Level-1 pipeline of 128 crossings in one single-port SRAM macro (two side
  by side in the large build), windows of 1 to 3 records per L1A at a latency
  up to 127 crossings, an 8-event derandomizer in a second macro, busy with a
  programmable threshold, overflow counting and a 64-bit AXI4-Stream readout
  that sends a beat in every cycle except where a window copy holds the
  derandomizer memory.
- SEC-DED protection of the pipeline memory (an extended Hamming code over
  247 data bits in every 256-bit macro column, check bits in the spare bits
  of the column, so no macro grows) and one parity bit per column of the
  derandomizer memory. Corrected and uncorrectable errors are flagged in the
  event header and counted with the address of the last error, parity errors
  are counted, and software can arm a single, double or parity flip of the
  next word a copy reads or writes (registers `L1_ECC_CNT`, `L1_PAR_CNT`,
  `L1_ECC_ADDR`, `L1_INJ` and `L1_CMD`, three more `L1_STICKY` flags and
  `IRQ_STATUS` bits 8 to 10).
- Per-link PRBS-7 and PRBS-15 checker on the decoded words with a 16-bit
  errored-word count per link, a lock status, a flag for words checked out
  of lock and one 48-bit time base, cleared and taken as a snapshot together
  for every link in PRBS mode. A link in PRBS mode leaves the trigger
  without `LINK_DOWN` and rejoins by auto-realign or an alignment request.
  The checker reuses registers that PRBS mode leaves idle and adds no
  flip-flop to a link (`LNK_CFG.PRBS` and `PRBS15`, `LNK_STATUS.PRBS_LOCK`
  and `PRBS_UNLOCKED`, `LNK_COUNT` in PRBS mode, `CMD.PRBS_CLEAR` and
  `PRBS_SNAP`, `PRBS_TIME_LO` and `PRBS_TIME_HI`).
- Recalibration of one link while the trigger runs, in target mode at the
  running trigger age. A link that was up and admitted when the engine took
  it up gets its previous settings back, with one more pulse, when its
  recalibration fails, and `CAL_LAST.RESTORED` shows it.
- Rate counters for online monitoring, 32 bits each and saturating, over
  intervals of whole orbits: per link the used and the removed candidates,
  per threshold the crossings with a multiplicity of at least one and of at
  least two, the pT codes of one chosen link, and the crossings, removals,
  candidates not isolated and exchange words used of the whole block (259
  counters in the large build, 99 in the small). Software reads the
  snapshot of the last interval, published whole, while the next one is
  counted. The counts are collected in small accumulators in flops and added
  into two banks of register-file macros, and every input is a register of
  the trigger path, which does not change (registers `RATE_CFG`, `RATE_CMD`,
  `RATE_STATUS`, `RATE_XINGS`, `RATE_STICKY`, the counters from `0x6400`,
  `IRQ_STATUS` bits 13 and 14).
- Snapshot and playback memory for one group of eight links chosen by
  register (13 groups in the large build, 3 in the small one), 32 crossings
  deep in one `fakeram_256x64` and one `fakeram7_64x28`. A snapshot records
  every crossing after `ARM` in a circle, with each link's frame check and
  admission and the bunch counter, and stops a programmed number of
  crossings after a trigger by command, by BCID or by an error on a link of
  the group. Playback presents 1 to 32 crossings of written candidate words
  in place of the group's slot reads, from an orbit boundary or a BCID, once
  or in a loop, through the whole trigger path, while the group's monitors,
  counters, PRBS checker and calibration keep watching the real links. A
  playback bit in TX1 word 0 and in the event header marks every crossing
  that carried played data, and a played bit in the exchange word carries
  it to the neighbour chip (registers `SPY_CFG`, `SPY_BCID`, `SPY_LEN`,
  `SPY_CMD`, `SPY_STATUS`, `SPY_STICKY`, the window at `0x8000`,
  `IRQ_STATUS` bit 15). With both modes off every TX frame, exchange word
  and level-1 record is that of release 1.2.
- APB4 register file with one wait state per transfer (two for a read of a
  rate counter or of the snapshot window), an `ID` register with the release number (release 1.2
  reads `0x534D0102`), and a C header (`sw/smp_regs.h`). Trigger age, orbit length and link offsets can be
  written in traffic without a crossing being labelled with another
  crossing's BCID. A counter cleared by a write keeps every event from the
  write's first access cycle on. Every output of the block leaves from a
  register.

The specification is `doc/interface.rst`. Design notes are in
`doc/design.rst`, the review findings in `doc/design_review.rst` and the test
plan in `doc/verification.rst`.

The exchange ports are the block's only chip-to-chip interface:

| Port | Dir | Width | Timing |
|---|---|---|---|
| `xl_tx_data`, `xu_tx_data` | out | 63 | `clk_sys`, group A (bits 54:0) from the end of cycle 0 and group B (bits 62:55) from the end of cycle 1, each held for a crossing |
| `xl_rx_data`, `xu_rx_data` | in | 63 | `clk_sys`, group A taken at the ends of cycles 2 and 3, group B at the end of cycle 3 |

The board connects `xu_tx_data` of each chip to `xl_rx_data` of the next in
phi and back. Its budget from the launch edge in one chip to the capture edge
in the other is two `clk_sys` periods including the clock skew between the
chips. The SDC gives half a period to each chip (1.5 periods of output and of
input delay) and a multicycle of two on these ports. Both chips must see the
BCR in the same cycle and have the same `PHASE_ADJ`, `TRIG_AGE`, `ORBIT_LEN`,
`BC_LOAD` and `ISO_PT_MIN`.

## Running

| Command | What it runs |
|---|---|
| `make ci` | the test command of CI: lint, test (built and run with coverage, each test run starting as soon as its own testbench is built) and elab side by side, then the coverage report, formal and mutants side by side |
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | unit and top-level tests |
| `make elab` | Yosys elaboration of both builds with latch, loop and driver checks |
| `make coverage` | line and branch coverage of `rtl/` over every test, and the test plan's cover points (`make coverage-report` reports on an earlier `make test COVER=1`) |
| `make formal` | SymbiYosys proofs and the eqy equivalence proofs of surviving mutants |
| `make mutants` | the mutant table against its tests |
| `make formal-calib-eqv` | the eqy proof that mutant M038 is equivalent to the design (not in CI, see known issues; `make formal` proves it by k-induction) |
| `make synth` | flip-flop count, synthesis and timing of the synthesized large build, and cells and area of every unit at the large build's parameters (not in CI) |
| `make synth-small` | synthesis of the small build for its cell count, and cells and area of every unit at the small build's parameters (not in CI) |
| `make gls` | gate-level checks of the synthesized small build: every control output known after reset from unknown state, with the exchange ports looped from the upper to the lower end, in Icarus on the RTL (`gls-x-rtl`) and on the netlist (`gls-x-netlist`), and `test-top-l1` on the netlist in Verilator (`gls-top`) (not in CI) |
| `make pnr` | layout of the small build unit by unit, each unit routed and timed at both corners, and a table of the results (not in CI) |
| `make pnr-<unit>` | layout of one unit of the small build (`sort`, `overlap`, `link_endcap`, `link_barrel`, `regs`, `calib`, `xchg`, `l1`, `rate`, `spy`, `mult`, `cand_dec`, `out_fmt`, `timing`) |
| `make sweep` | the full phase sweep with the software alignment procedure (not in CI) |
| `make sweep-cal` | the full phase sweep with the calibration engine (not in CI) |
| `make sweep-cal-large` | one batch of the phase sweep with the calibration engine on all 104 links of the large build, 20 PHY resets per link after engine calibration in both modes, and the recalibration of each of the 104 links in turn in operation (`sweep-recal-large`) (not in CI) |
| `make l1-ecc-sat-both` | saturation of both pipeline error counters at the top level (not in CI, about twice the crossings of `test-top-l1-ecc-sat`) |

`BUILD=<folder>` puts every output under another folder than `build`.

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
eqy, Icarus Verilog, Verible and Python 3 with NumPy. The layout flow is the
stock OpenROAD-flow-scripts flow on ASAP7. `.ci/run` installs the system
packages a new machine may lack and fails if an EDA tool is missing.

## Measured results

Each figure names the target of the requirements and the make target that
measured it. Release 1.2 (`ID` reads `0x534D0102`) adds the isolation flags
and the candidate exchange to release 1.1, and counts an event that meets
the clear of its counter after the clear.

The release runs ran on commit 505092f, the commit that sets the release
number: `make synth`, `make synth-small`, the layout of eleven units, `make
gls` and the sweeps (`make sweep`, `make sweep-cal`, `make sweep-cal-large`).
The layout of `l1` on that commit missed WC setup by 13.2 ps on its
refusal output, so commit 970cd2f decodes that output without the bus write
strobe (see Layout and area per unit), and the `l1` row is the layout of
the released `rtl/smp_l1.v`. The refusal is used by the register file only
together with its own write strobe, so the ports of the block do not see
the change. Apart from it, the commits after 505092f change tests, models,
documents, one comment of `rtl/smp_l1.v` and the minor release number in
`sw/smp_regs.h`, and nothing else under `rtl/` or `syn/`. `gls-x-rtl` ran
again on 970cd2f, with the same figures. `bash .ci/run` ran on 6755492,
which after 970cd2f changes only documents and the unit test of `l1`, whose
check of the refusal now judges write cycles only. The commit of the tag
changes this page only. The synthesis, `gls-x-netlist`, `gls-top` and the
sweeps were not repeated on the new refusal output. The layouts ran as `make
pnr-<unit>` in up to three queues instead of one `make pnr`, because the
sorter and overlap layouts cannot run side by side in the memory of this
machine (see the known issues), and the table below was written by
`scripts/pnr_table.py` as `make pnr` writes it. `make l1-ecc-sat-both` and
`make formal-calib-eqv`, which are outside CI and outside the release runs,
were not run for this release.

| Figure | Measured | Target | Make target |
|---|---|---|---|
| Flip-flops of receivers, buffers and monitors, large build | 80,000 (592 per barrel link, 848 per endcap link), also with the exchange, whose frame check output adds no flop to a link | at most 80,000 | `make synth` (flop count step) |
| Synchronization latency, minimum-latency setting, calibration phase over the whole crossing, running phase within one word | 2.273 to 33.366 ns (software procedure and engine, also on the synchronizer resolution model) | at most 35 ns | `make sweep`, `make sweep-cal` |
| Same, reduced sweeps | at most 33.21 ns (software procedure), 32.74 ns (engine) | at most 35 ns | `make test` (`test-top-sweep`, `test-top-cal-sweep`) |
| BCID and CRC errors after engine calibration, calibration phase over the whole crossing, running phase within one word, both modes | 0 at 480 calibration points per mode and 5 running offsets each (9,600 points), also on the synchronizer resolution model (`sweep-cal-meta`); 1,598 crossings and 275,507 TX frames against the model in each | 0 | `make sweep-cal` |
| Running offsets free of errors at every calibration phase (software procedure, minimum latency) | -60 to +32 UI (one word is 20 UI) over 480 calibration phases, 2,558 crossings and 91,281 TX frames against the model | one word either way | `make sweep` |
| Trigger-path latency, strobe to first TX0 word, every crossing | 22 cycles (50.0 ns) large, 18 cycles (40.9 ns) small, one more than before the exchange | at most 22 cycles, a new set every crossing | `make test` (`test-top-e2e-large`, `test-top-e2e`) |
| Output BCID and frame age over 20 PHY resets per link, small build | unchanged (software alignment in target mode, engine in both modes, engine on the synchronizer resolution model) | identical | `make test` (`test-top-phyreset`, `test-top-cal-phyreset`, `test-top-meta-phyreset`) |
| Output BCID and frame age over 20 PHY resets per link, large build, all 104 links after engine calibration, both modes | unchanged over 4,160 PHY resets (latency moved one word both ways on every link), every link in the used-link map after every round, no CRC or BCID flag, 0 model mismatches over 1,333 checked crossings, trigger-path latency 22 cycles on all 54,946 TX frames | identical | `make sweep-cal-large` (`sweep-cal-large-phyreset`) |
| BCID and CRC errors after engine calibration, large build, all 104 links, running phase within one word, both modes | 0 at 104 calibration points per mode and 5 running offsets each (1,040 points), latency 2.273 to 33.210 ns, 57,260 TX frames against the model | 0, at most 35 ns | `make sweep-cal-large` |
| Calibration run time against the bound of the specification | 6,143 to 6,154 crossings in 80 runs of 24 links at `ORBIT_LEN` 16 (bound 62,426); 26,623 to 26,632 crossings in 4 runs of 104 links (bound 270,506) | within the bound | `make sweep-cal`, `make sweep-cal-large` |
| Configuration writes in traffic: every TX frame against the frames the links sent, with `TRIG_AGE`, `BCID_OFS` and `ORBIT_LEN` writes completing in each of the 11 cycles | 0 errors over 2,175 TX frames of the small build and 4,479 of the large; the admission and labelling of the previous register file fail the small-build test on a copy with 1,409 errors | every frame BCID equal to the BCID of every frame used | `make test` (`test-top-cfg-meet`, `test-top-cfg-meet-large`) |
| Isolation flags, every TX0 frame against the model with boundary and same-link entries of both link types, partners below `ISO_PT_MIN`, vetoed partners, partners on unused links, and table and `ISO_PT_MIN` writes completing in each of the 11 cycles | 0 errors over 228 checked crossings of the small build and 94 of the large, every isolation cover point hit; 17 and 22 cycles from strobe to TX0 (before the exchange moved the small build to 18) | `NOT_ISO` as specified, trigger path unchanged | `make test` (`test-top-iso`, `test-top-iso-large`) |
| Candidate exchange, both chips of a two-chip ring of small builds and the large build against a neighbour model, every TX frame, level-1 record and exchange word against the model | 0 errors over 600 checked crossings per chip (`test-top-xchg-ring`), 643 and 425 (`test-top-xchg-cases`) and 200 on the large build (`test-top-xchg-large`) | ties lost by the upper end, cross-chip vetoes and marks as specified, a bad word never used | `make test` (`test-top-xchg-ring`, `test-top-xchg-cases`, `test-top-xchg-large`) |
| `irq` pin against the exchange flags, `XCH_CNT` clears meeting a bad crossing, and the exchange ports around a reset of one chip | `irq` equal to the model in every one of 15,794 cycles per chip of the ring (473 and 426 checked crossings) and 19,900 cycles of the large build (107 crossings), with each end's mask bit set in turn and clear; `XCH_CNT` reads 1, 1 and 0 for a bad crossing counted in the completing, first access and setup cycle of its clear; six accesses in the first cycle after a reset of one chip served with one wait state | as specified | `make test` (`test-top-xchg-flags`, `test-top-xchg-flags-large`) |
| Counter clears and W1C writes meeting an event, level-1 counters and flags | every refusal, corrected, uncorrectable and parity error placed in the setup, first access and completing cycle of a clear and of a W1C (24 cases and 4 with events in both cycles) gives the count, flag and `irq` of the model, `irq` checked in 4,593 cycles (small) and 4,602 (large) | an event after the setup cycle is never lost | `make test` (`test-top-l1-meet`, `test-top-l1-meet-large`, `test-l1`, `test-regs`) |
| Link reset in the link cycles after `LNK_CFG.PRBS` is cleared, against resets outside that window | at every offset from 0 to 8 link cycles on a barrel and an endcap link of both builds: `LINK_DOWN` and `irq` set, `START_MISSED` 0, rejoin after 9 to 11 crossings (9 to 10 for a reset with PRBS never set); every other link used in every crossing | as specified | `make test` (`test-top-prbs-reset`, `test-top-prbs-reset-large`) |
| Cross-chip rules with both words good: every enabled pair of valid candidates has a member vetoed, each chip's veto and mark equal the pairwise rules | proved by k-induction at depth 6 on two exchange units of the small build as a ring | DR-22 | `make formal` (`formal-xchg`) |
| Readout with `ro_tready` held high | a beat in every cycle in which one was due, record beats held only in copy cycles; 0.875, 0.857 and 0.851 beats per cycle for windows 1, 2 and 3, lowest event 0.463 at window 3 with an L1A in every crossing | one beat per cycle except in copy cycles | `make test` (`test-top-l1-rate`) |
| Synchronization latency with the pulse taken one edge late (model window 0.30 ns), end-of-frame word written inside the pulse budget after the strobe edge | 2.116 ns, captured at the end of cycle 0, no BCID or CRC error | at most 35 ns, no error | `make test` (`test-top-meta-pulse-path`) |
| `L1_OVF` over more than 65,600 refused L1As | holds at 65,535, cleared by a write with a byte strobe set | saturates at 65,535 | `make test` (`test-top-l1-ovf`) |
| Pipeline memory errors injected at the unit | every column bit of every codeword as a single flip (512 small, 768 large) corrected, with data equal to the clean record, and 200 and 300 double flips flagged with the data as read; parity flips counted once, also while `ro_tready` held the beat; counters saturated at 65,535 | single errors corrected, double errors detected | `make test` (`test-l1`) |
| Pipeline memory errors injected at the top level, every beat, header flag, counter, last-error address and `irq` against the model | small build 538 corrected and 20 uncorrectable codeword reads, 7 parity errors; large build 794 and 30, 10 parity errors; every column bit of every codeword flipped once on both builds | as specified | `make test` (`test-top-l1-ecc-inj`, `test-top-l1-ecc-inj-large`) |
| Upsets of the pipeline macro model | 219 upsets, 91 read by a later L1A (85 corrected, 6 uncorrectable, each counted once per copy read), the rest never read and never counted; `L1_ECC_CNT` held at 65,535 after 66,587 corrected reads and cleared by a write | as specified | `make test` (`test-top-l1-ecc-upset`, `test-top-l1-ecc-sat`) |
| PRBS errored-word counts against the words the sender made | equal on every link in PRBS mode while locked (24 of 24 on each small-build link, 12 of 12 large), every unlocked word counted on a lock loss, time base equal to eight words per crossing run, other links used in every crossing with their counts kept | every single line error counted once | `make test` (`test-top-prbs`, `test-top-prbs-large`) |
| Recalibration of one link in operation | `DONE` at the running `TRIG_AGE` on both builds, and after a one-word PHY move each way `TARGET_OUTSIDE` with the previous `LNK_CFG` restored and the link back in the trigger; no other link missing from the used-link map in any poll, every TX frame and level-1 record against the model | other links undisturbed | `make test` (`test-top-recal`, `test-top-recal-large`, `test-top-recal-down`) |
| Recalibration of each of the 104 links in turn in operation, large build | all 104 `DONE`, longest run 279 crossings (bound 2,603), no other link missing from the used-link map in any poll, 32,778 crossings and 35,993 TX frames checked, 10,658 events stored (786 L1As refused while the derandomizer was full) | within the bound, other links undisturbed | `make sweep-cal-large` (`sweep-recal-large`) |
| Line and branch coverage of `rtl/` | 100% of lines (401 of 401) and 99.9% of branches (725 of 726) on 8637897, 13 exclusions with reasons in `dv/coverage/exclusions.txt`, each naming the functions or the text of the lines that it leaves out, every required cover point of the test plan hit | at least 90% | `make coverage` |
| Large build, ASAP7 synthesis | 858,818 cells, 126,206 um2 (two fakeram7_256x256 and two fakeram7_64x256; release 1.1 752,125 cells, 111,458 um2). The isolation flags and the exchange add 14,748 um2 (13.2%), most of it in `smp_overlap` | least area | `make synth` |
| Large build, worst setup slack before placement, slow corner (fast corner) | +154 ps (+236 ps), the worst of every group, on the pulse path of the crossing limits (0.30 ns max delay) as in release 1.1; at the slow corner +482 ps in `clk_sys` (on the exchange input `xl_rx_data` into the cross-chip isolation mark, release 1.1 +717 ps) and +1,360 ps in the link domains; no unconstrained endpoint | no negative slack at 440 and 320 MHz | `make synth` |
| Small build, ASAP7 synthesis | 216,608 cells, 34,220 um2 (one fakeram7_256x256 and one fakeram7_64x256; release 1.1 188,356 cells, 30,270 um2) | least area | `make synth-small` |
| Layout of the small build, every unit routed with no DRC violation and no negative slack at WC and BC | 12 of 12 units, worst WC setup +9 ps (`overlap`), worst hold +5 ps (`xchg`, BC) | every unit | `make pnr-<unit>` (the units of `make pnr`) |
| Control outputs after both resets from an unknown state, small build, Icarus | no unknown sample on the RTL and on the synthesized netlist (216,608 cells) over 5,117 cycles after the release of `rst_sys_n` (346 crossings after the first BCR, 698 register reads, 345 TX frames, 11 readout events, all 24 links locked, the exchange ports looped from the upper to the lower end with both words used in 174 TX frames) | every control output known from the first cycle after `rst_sys_n` | `make gls` (`gls-x-rtl`, `gls-x-netlist`) |
| Top-level test on the synthesized small build (Verilator) | `test-top-l1` passes on the netlist with the same figures as on the RTL: 1,189 crossings and 1,785 TX frames, 237 readout events checked by the model | one top-level test passes | `make gls` (`gls-top`) |
| CI run (`bash .ci/run`) | passed on a clean clone of 6755492 with an empty HOME and an empty compiler cache, beside the end of the release runs, in 1,533 s: lint, test and elab 637 s (83 tests), coverage 100% of lines (331) and branches (532) with every required cover point hit, formal 14 of 14, mutants 63 killed, 7 proved, 2 waived (72 rows). An earlier run on 03f3f5a passed in 1,697 s | ten minutes for lint, test and elab, half an hour in all | `make ci` |

### After release 1.2

The rate counters and the snapshot and playback memory came after release
1.2 and are not part of a release yet, nor are the settle flag of the link
status after a system reset, the `LNK_COUNT` hold register that only
`rst_sys_n` clears, and the max delays of the quasi-static crossings. Their
figures were measured on the commits that each row names. The RTL of
`smp_rate` and `smp_spy` changed after those commits only in the names of
localparams and include files. The layouts of `link_endcap`, `link_barrel`
and `timing` and the whole-build synthesis ran on 0b14d5d, whose RTL is
that of this page and whose constraints differ only in how the whole-build
SDC finds the configuration and hold registers (42e72d1, which the
synthesis used).

| Figure | Measured | Target | Make target |
|---|---|---|---|
| Flip-flops of receivers, buffers and monitors, large build, with both units | 80,000, no flop added to a link (011eadc) | at most 80,000 | `make synth` (flop count step, `synth-flops`) |
| Trigger-path latency with both units, both functions off and while a group is played | 22 cycles large, 18 small, strobe to first TX0 word, on every TX frame of every top-level test | at most 22 cycles | `make test` (`test-top-e2e-large`, `test-top-e2e`, `test-top-spy-play-large`, `test-top-spy-play`) |
| TX frames, exchange words and level-1 records with both functions off | equal to the model, with the playback and played bits clear, on both builds and on the two-chip ring | unchanged from release 1.2 | `make test` (`test-top-e2e`, `test-top-e2e-large`, `test-top-xchg-ring`) |
| Rate counters against the model, intervals of one and two orbits, `ORBITS`, `LINK`, `HOLD`, `EN` and `SNAP` completing in each of the 11 cycles, BCRs out of phase, late and missing, idle admitted links beside enabled entries, system reset in an interval, every link full in every crossing | every counter of every snapshot read equal to the model, status bits and flags at the edges of the specification, no count lost in the worst case | exact | `make test` (`test-top-rate`, `-large`, `-ring`, `-meet`, `-meet-large`, `-snap`, `-bcr`, `-idle`, `-reset`, `-full`, `-full-large`) |
| Rate counters at a counter width of 10 bits | every counter saturates and holds across boundaries and bank swaps, against the unit testbench's model | saturating, never wrapping | `make test` (`test-rate`, `test-rate-large`) |
| Snapshot and playback against the model | recorded words equal to the frames the link models sent for every group of both builds and every trigger source; played crossings through overlap removal, isolation, the exchange, the sorter, both TX frames and the readout equal to the model, also on the two-chip ring | exact | `make test` (`test-top-spy-snap`, `-large`, `test-top-spy-play`, `-large`, `test-top-spy-play-links`, `-large`, `test-top-spy-reset`, `-large`, `test-top-spy-ring`) |
| `smp_rate`, unit synthesis | large 27,796 cells, 4,456 um2 with two `fakeregfile_128x64` (550 um2); small 9,433 cells, 1,769 um2 with two `fakeregfile_64x64` (459 um2) (a3bac9f). Estimates of other structures are in `doc/design.rst` | least area | `make synth` and `make synth-small` (`synth-unit-large-rate`, `synth-unit-small-rate`) |
| `smp_spy`, unit synthesis | large 8,813 cells, 2,047 um2; small 5,842 cells, 1,662 um2; both with one `fakeram_256x64` and one `fakeram7_64x28` (763 um2, against 1,376 um2 for one `fakeram_256x128`) (dc9587d) | least area | `make synth` and `make synth-small` (`synth-unit-large-spy`, `synth-unit-small-spy`) |
| Small build, ASAP7 synthesis with the rate counters, before the snapshot memory | 227,934 cells, 36,201 um2 (70dcdd5; release 1.2 216,608 cells, 34,220 um2) | least area | `make synth-small` |
| Layout of `smp_rate`, small build | 10,025 cells, 1,853 um2, 37%, WC setup +58 ps, WC hold +48 ps, BC setup +121 ps, BC hold +19 ps, no DRC violation (a3bac9f) | no negative slack, no DRC violation | `make pnr-rate` |
| Layout of `smp_spy`, small build | 7,740 cells, 1,859 um2, 39%, WC setup +205 ps, WC hold +41 ps, BC setup +317 ps, BC hold +7 ps, no DRC violation (39b15a6) | no negative slack, no DRC violation | `make pnr-spy` |
| Layout of `smp_xchg` with the played bit, small build | 7,396 cells, 958 um2, 32%, WC setup +34 ps, WC hold +35 ps, BC setup +175 ps, BC hold +6 ps, no DRC violation (b7a2c6e) | no negative slack, no DRC violation | `make pnr-xchg` |
| Layout of `smp_cand_dec` with the removed bits, small build | 4,491 cells, 548 um2, 15%, WC setup +180 ps, WC hold +37 ps, BC setup +302 ps, BC hold +21 ps, no DRC violation (b7a2c6e) | no negative slack, no DRC violation | `make pnr-cand_dec` |
| Layout of `smp_regs` with the rate and spy regions, small build | 12,831 cells, 1,368 um2, 30%, WC setup +42 ps, WC hold +26 ps, BC setup +235 ps, BC hold +8 ps, no DRC violation (3b2e342). The first layout, on b7a2c6e, missed WC setup by 993 ps, because the ack of a unit holding a transfer reached the write strobes of every other unit, and 3b2e342 strobes them from the first access cycle alone | no negative slack, no DRC violation | `make pnr-regs` |
| Layout of `smp_l1` with the playback bit, small build | 12,772 cells, 6,106 um2 with its two macros, 36%, WC setup +74 ps, WC hold +27 ps, BC setup +281 ps, BC hold +10 ps, no DRC violation (3b2e342) | no negative slack, no DRC violation | `make pnr-l1` |
| Layout of `smp_out_fmt` with the playback bit, small build | 2,506 cells, 292 um2, 65%, WC setup +693 ps, WC hold +27 ps, BC setup +1,217 ps, BC hold +10 ps, no DRC violation (b7a2c6e) | no negative slack, no DRC violation | `make pnr-out_fmt` |
| Flags after a system reset alone, both builds, every link up and used before it | `IRQ_STATUS`, `LINK_FLAGGED` and every `LNK_STICKY` read 0 from the first cycle after the release, `irq` low in every cycle until the links are back and 32 crossings are checked against the model; with a barrel and an endcap link held in `lnk_rst_n` across the release, `LINK_DOWN`, their `LINK_FLAGGED` bits, `IRQ_STATUS` bit 5 and `irq` set for those links only | a system reset alone sets no flag | `make test` (`test-top-sysreset-flags`, `test-top-sysreset-flags-large`) |
| `LNK_COUNT` across a link reset, both builds | 20 link resets on a barrel and an endcap link, one read sampled at each edge from 4 before to 5 after the first `clk_sys` edge after the reset, a read after the release and one after new errors: every read returns the snapshot before the reset, and the next snapshot equals the errors the link model injected after the reset; every `LNK_COUNT` read of every top-level test is checked against the model's hold register | the count before the reset, never a mix | `make test` (`test-top-count-hold`, `test-top-count-hold-large`) |
| Flip-flops of receivers, buffers and monitors, large build, with the settle flag and the hold register on `rst_sys_n` | 80,000 (0b14d5d) | at most 80,000 | `make synth` (flop count step, `synth-flops`) |
| Large build, ASAP7 synthesis with the rate counters, the snapshot memory and these changes | 910,793 cells, 134,299 um2 (0b14d5d with the SDC of 42e72d1; release 1.2 858,818 cells, 126,206 um2) | least area | `make synth` (`synth-timing`) |
| Large build, worst setup slack before placement, slow corner (fast corner) | +154 ps (+236 ps) on the pulse path, as in release 1.2; `clk_sys` +425 ps (+781 ps) on the exchange input into the cross-chip isolation mark of `smp_xchg`; link domains at least +1,388 ps (+1,791 ps); limited crossings at the slow corner: slots +297 ps (7,199 paths), pulse +154 ps (104), configuration buses +2,160 ps (4,160), hold bus +1,510 ps (1,058); no unconstrained endpoint (0b14d5d with the SDC of 42e72d1) | no negative slack at 440 and 320 MHz, every limited crossing timed | `make synth` (`synth-timing`) |
| Layout of `smp_link` as an endcap link with the settle flag, the hold register on `rst_sys_n` and the crossing limits, small build | 5,412 cells, 752 um2, 52%, WC setup +28 ps, WC hold +31 ps, BC setup +53 ps, BC hold +20 ps, no DRC violation; limited crossings at WC slot +28 ps (82 paths), pulse +29 ps, configuration +1,618 ps (40 paths), hold bus +316 ps (16 paths) (0b14d5d) | no negative slack, no DRC violation, every limited crossing timed | `make pnr-link_endcap` |
| Layout of `smp_link` as a barrel link, same changes | 4,004 cells, 550 um2, 52%, WC setup +29 ps, WC hold +30 ps, BC setup +53 ps, BC hold +17 ps, no DRC violation; limited crossings at WC slot +243 ps (50 paths), pulse +29 ps, configuration +1,560 ps (40 paths), hold bus +314 ps (16 paths) (0b14d5d) | no negative slack, no DRC violation, every limited crossing timed | `make pnr-link_barrel` |
| Layout of `smp_timing` with the settle flag | 766 cells, 87 um2, 61%, WC setup +22 ps, WC hold +30 ps, BC setup +108 ps, BC hold +19 ps, no DRC violation (0b14d5d) | no negative slack, no DRC violation | `make pnr-timing` |
| Limited crossings of the link unit with the constraints of release 1.2, synthesized | the configuration and hold crossings fail at both corners with no timed path, the slot and pulse crossings pass | a false path over a bounded bus fails the check | `scripts/sta.sh` on `synth-unit-small-link_barrel` |
| CI run (`bash .ci/run`) on a clean clone of fed0a07 with an empty HOME, beside the whole-build synthesis | 1,897 s in all: lint, test and elab 799 s (112 test targets, all passed; slowest `test-top-rate-meet-large` 145 s), coverage 100% of lines (401 of 401) and 99.9% of branches (725 of 726) with every required cover point hit, formal 15 of 15 (`formal-rate` 687 s), mutants 68 killed, 7 proved, 2 waived and M082 and M083 listed as known survivors. The commits after fed0a07 change README.md and doc/verification.rst only | ten minutes for lint, test and elab, half an hour in all | `make ci` |
| CI run (`bash .ci/run`) on a clean clone of 9818a8c with an empty HOME, beside layouts on the same machine | lint, test and elab 1,277 s (108 test targets, all passed; slowest `test-top-rate-meet-large` 281 s), formal 15 of 15 (`formal-rate` 969 s). The coverage report failed on two rows of the test plan's cover table that gave cover points by a suffix alone, and after those rows were written in full (9013577) it passed on the same coverage data with 94.0% of lines and 97.1% of branches and every required cover point hit. The mutant step had not ended when this page was written. Each of the 29 rows moved with the third round was run, in that step or alone with `scripts/mutants.py run`: all killed, except M005, which is waived as before, and M066, which its proof accepts | ten minutes for lint, test and elab, half an hour in all | `make ci` |
| Rate counter proof | no increment lost or counted twice for any one counter across a held boundary, a skipped boundary in the next crossing and the first bank swap, bounded at 62 cycles from reset (4 barrel and 4 endcap links, 4-bit counters) | proved | `make formal` (`formal-rate`) |

## Layout and area per unit

The small build is laid out unit by unit (`make pnr`), because its 216,600
cells are far past the 40,000 cells up to which a block is laid out whole.
Every module that `smp_top` instantiates is laid out alone from
`syn/unit/config.mk` and `syn/unit/unit.sdc` at the small build's
parameters: `smp_timing`, `smp_regs`, `smp_link` once as a barrel and once as
an endcap link (every link of a type is the same netlist), `smp_calib`,
`smp_xchg`, `smp_cand_dec`, `smp_overlap`, `smp_sort`, `smp_mult`,
`smp_out_fmt` and `smp_l1` with its two macros. With the isolation tables
`smp_overlap` is just past 40,000 cells (41,495 in `synth-units-small`,
42,702 after layout). It is still laid out whole, because its layout routes
and meets timing (see the known issues), and no other unit is split
further. The reset synchronizer of `smp_top` (two registers) and the gates
between units are not laid out. Paths between units are timed by `make
synth` before placement only, and after layout by the port budgets in
`doc/design.rst`.

Layout of each unit of release 1.2 (`make pnr-<unit>`, slack in ps as worst
and total negative, after detailed routing with parasitics extracted by
OpenRCX, table by `scripts/pnr_table.py` as `make pnr` writes it). Every
unit is routed with no DRC violation and no negative slack at either corner.

The first layout of `l1` (11,534 cells) missed WC setup by 13.2 ps on the
path from the input `rbus_l1_wr` to the output `rbus_l1_refuse`, for which
the unit budgets leave 10% of the period (input at 65%, output at 75%). The
layout of the isolation tree had met it by 48 ps on the same logic. The
refusal is now decoded from the address and the data alone, because the
register file takes it only together with its own write strobe, and the
second layout meets by 104 ps.

| Unit | Cells | Area (um2) | Utilization | WC setup | WC hold | BC setup | BC hold | DRC | Unrouted |
|---|---|---|---|---|---|---|---|---|---|
| sort | 36,974 | 5,316 | 41% | +264 / 0 | +43 / 0 | +339 / 0 | +18 / 0 | 0 | 0 |
| overlap | 42,702 | 5,656 | 41% | +9 / 0 | +48 / 0 | +152 / 0 | +33 / 0 | 0 | 0 |
| link_endcap | 5,525 | 761 | 52% | +29 / 0 | +33 / 0 | +53 / 0 | +17 / 0 | 0 | 0 |
| link_barrel | 4,067 | 557 | 52% | +29 / 0 | +33 / 0 | +53 / 0 | +19 / 0 | 0 | 0 |
| regs | 12,765 | 1,362 | 30% | +94 / 0 | +32 / 0 | +262 / 0 | +8 / 0 | 0 | 0 |
| calib | 5,618 | 583 | 47% | +49 / 0 | +37 / 0 | +132 / 0 | +21 / 0 | 0 | 0 |
| l1 | 11,522 | 6,012 | 36% | +104 / 0 | +6 / 0 | +272 / 0 | +10 / 0 | 0 | 0 |
| mult | 3,343 | 395 | 50% | +263 / 0 | +36 / 0 | +339 / 0 | +20 / 0 | 0 | 0 |
| cand_dec | 4,166 | 513 | 15% | +186 / 0 | +36 / 0 | +310 / 0 | +20 / 0 | 0 | 0 |
| xchg | 7,299 | 954 | 33% | +39 / 0 | +33 / 0 | +178 / 0 | +5 / 0 | 0 | 0 |
| out_fmt | 2,507 | 288 | 66% | +761 / 0 | +30 / 0 | +1,249 / 0 | +10 / 0 | 0 | 0 |
| timing | 736 | 85 | 62% | +21 / 0 | +33 / 0 | +108 / 0 | +21 / 0 | 0 | 0 |

Every unit above had no unconstrained endpoint. Utilization is of the unit's
own core and says nothing about the block's area (the cores of `regs` and
`cand_dec` are sized for their pins).

Each unit of `smp_top` is synthesized alone at the parameters of a build
(`syn/unit/config.mk`), and the links are multiplied by their count. The sums
are larger than the whole-build synthesis (910,793 cells large, 216,608
small in release 1.2) because a unit synthesized alone keeps logic that the whole build removes
across unit boundaries (constant and unused ports). Areas include the macros
of `l1`. The large table was measured by the unit step of `make synth`
(`synth-units-large`) and the small one, of release 1.2, by that of `make
synth-small` (`synth-units-small`).

Against release 1.1 the large table of release 1.2 grew by 14,641 um2
(12.3%). Of this, 12,961 um2 are `smp_overlap` (11,288 to 24,249 um2), which holds the
boundary and same-link isolation tables, their matching and the registered
marks, 880 um2 the new exchange unit `smp_xchg`, and 488 um2 `smp_sort`,
whose records carry one more bit. The links grow by 266 um2 in all with the
frame check port that the exchange takes (12 um2 more per barrel link, 2 um2
less per endcap link in this mapping). Every other unit changes by less than
60 um2.

Large build (`make synth`, on 0b14d5d, with the rate counters, the
snapshot memory, the settle flag and the hold register on `rst_sys_n`; the
units of release 1.2 came to 922,381 cells and 133,257 um2):

| Unit | Instances | Cells each | Area each (um2) | Cells | Area (um2) | Share of area |
|---|---|---|---|---|---|---|
| link_endcap | 72 | 5,269 | 732 | 379,368 | 52,703 | 37.8% |
| overlap | 1 | 182,190 | 24,249 | 182,190 | 24,249 | 17.4% |
| sort | 1 | 136,874 | 18,479 | 136,874 | 18,479 | 13.3% |
| link_barrel | 32 | 3,840 | 532 | 122,880 | 17,023 | 12.2% |
| l1 | 1 | 13,795 | 10,521 | 13,795 | 10,521 | 7.6% |
| rate | 1 | 27,796 | 4,456 | 27,796 | 4,456 | 3.2% |
| regs | 1 | 34,431 | 3,904 | 34,431 | 3,904 | 2.8% |
| spy | 1 | 8,813 | 2,047 | 8,813 | 2,047 | 1.5% |
| cand_dec | 1 | 9,475 | 1,609 | 9,475 | 1,609 | 1.2% |
| mult | 1 | 12,763 | 1,464 | 12,763 | 1,464 | 1.1% |
| calib | 1 | 14,447 | 1,462 | 14,447 | 1,462 | 1.0% |
| xchg | 1 | 6,470 | 887 | 6,470 | 887 | 0.6% |
| out_fmt | 1 | 2,066 | 309 | 2,066 | 309 | 0.2% |
| timing | 1 | 1,181 | 172 | 1,181 | 172 | 0.1% |
| all units | | | | 952,549 | 139,283 | 100% |

Small build (`make synth-small`):

| Unit | Instances | Cells each | Area each (um2) | Cells | Area (um2) | Share of area |
|---|---|---|---|---|---|---|
| link_endcap | 16 | 5,338 | 736 | 85,408 | 11,783 | 32.5% |
| l1 | 1 | 10,972 | 5,847 | 10,972 | 5,847 | 16.1% |
| overlap | 1 | 41,495 | 5,533 | 41,495 | 5,533 | 15.3% |
| sort | 1 | 37,563 | 5,196 | 37,563 | 5,196 | 14.3% |
| link_barrel | 8 | 3,902 | 540 | 31,216 | 4,318 | 11.9% |
| regs | 1 | 9,936 | 1,153 | 9,936 | 1,153 | 3.2% |
| xchg | 1 | 6,346 | 880 | 6,346 | 880 | 2.4% |
| calib | 1 | 4,415 | 497 | 4,415 | 497 | 1.4% |
| mult | 1 | 3,387 | 398 | 3,387 | 398 | 1.1% |
| cand_dec | 1 | 2,055 | 348 | 2,055 | 348 | 1.0% |
| out_fmt | 1 | 1,536 | 219 | 1,536 | 219 | 0.6% |
| timing | 1 | 510 | 70 | 510 | 70 | 0.2% |
| all units | | | | 234,839 | 36,243 | 100% |

Proofs (`make formal`):

| Proof | Result |
|---|---|
| Sorter, 24 candidates to 4: sorted, drawn from the inputs of its crossing, no duplicates, no rejected candidate above an output | unbounded (k-induction, depth 14), a new candidate set in every crossing |
| Synchronization buffer: a read never meets the frame being written, any offset in the usable window, read lasting to the end of cycle 4, any link phase, metastable first pulse sample | unbounded (k-induction, depth 1), both link types |
| Output timing depends only on the strobe count | unbounded (abc pdr), both builds |
| Readout: accepted events leave in L1A order, none lost or duplicated, busy before any refusal, a beat offered two cycles after every cycle with a copied beat left to issue and no copy write, and with `ro_tready` high from the cycle after its L1A an event's last beat leaves within 568 cycles (small build) or 621 cycles (large build) of its L1A | unbounded (k-induction in three stages, each assuming the ones before: order at depth 4, tracking invariants at depth 4, progress at depth 2), small and large build, pipeline of 8 crossings |
| Calibration ends within the bound of the specification | unbounded (k-induction, depth 2), 2 links, `ORBIT_LEN` 16, three settings of retries and observation window |
| Surviving mutant M023 is equivalent to the design (`formal-link-rx-eqv`) | unbounded eqy proof from reset |
| Surviving mutant M038 is equivalent to the design (`formal-calib-m038`) | unbounded, k-induction on a miter of both copies with an invariant relating their registers (the eqy proof `make formal-calib-eqv` runs outside CI) |
| Surviving mutants M056, M057 and M066 are equivalent to the design (`formal-calib-m056`, `formal-calib-m057`, `formal-regs-m066`) | unbounded, k-induction on a miter of both copies with an invariant relating their registers |
| Surviving mutant M051 is equivalent to the design (`formal-link-rx-m051`) | unbounded eqy proof from reset, both receiver types |
| Surviving mutant M030 is equivalent to the design (`formal-frame-mon-m030`) | unbounded eqy proof from reset, both monitor types |
| Rate counters: a counter read returns the saturated count of its interval, with a held boundary, a skipped boundary in the next crossing and the first bank swap on the way, and intervals start, end, skip and publish as specified (`formal-rate`) | bounded at 62 cycles from reset, 4 barrel and 4 endcap links, 4-bit counters, any one counter chosen in the first cycle |
| SEC-DED codec: any single flip of a codeword corrected and flagged, any two flagged uncorrectable with the data as read, the encoder equal to the code of the specification (`formal-secded`) | combinational, every data word and flip position: at 247 data bits (every coded column of both builds) by BDDs in `yosys-abc`, at 11 and 8 data bits by BDDs and by SymbiYosys |

## Known issues

`dv/known_issues.txt` lists no test on this tree. It lists mutants M082
and M083 of the snapshot and playback unit, which survive `test-spy` and
have no equivalence proof yet (see doc/verification.rst). A test or mutant
listed there runs in every CI run and is reported without failing it. None of the lines below is data corruption or a hang.

- CI misses its ten-minute aim for lint, test and elab. On clean clones
  with an empty HOME and an empty compiler cache, beside the last layouts
  and the gate-level runs of this release, the step took 709 s on 03f3f5a
  and 637 s on 6755492 (83 tests). Lint and elab end after 55 to 95 s
  beside the test step. The testbenches of the large build, the small build,
  the small build with the synchronizer model and the ring of two small
  builds are built side by side with the unit testbenches, and the longest
  runs start only after them: `test-top-meta-sweep` 161 s,
  `test-top-l1-ecc-inj-large` 128 s, `test-top-recal-large` 121 s and
  `test-top-cfg-meet-large` 114 s in the run on 03f3f5a. The whole run
  stays inside the half hour (1,697 s on 03f3f5a, 1,533 s on 6755492). CI was
  not timed on an idle machine for this release. With the rate counters and
  the snapshot memory the step took 1,277 s on 9818a8c (108 tests) beside
  two layouts, and `formal-rate` alone took 969 s of the formal step, so the
  half hour is not kept either. On fed0a07 (112 tests) the step took 799 s
  and the whole run 1,897 s, beside the whole-build synthesis.
- The worst setup slack of `clk_sys` in the large build before placement
  fell from +717 ps (release 1.1) to +482 ps (release 1.2) and +425 ps with
  the third round at the slow corner (`make synth`). The worst path starts at the exchange input `xl_rx_data`, whose
  input delay takes 1.5 periods of the two-period board budget under the
  multicycle of two, and ends at the cross-chip isolation mark of
  `smp_xchg`. The worst register-to-register path of `clk_sys` and the
  per-group figures at the fast corner were not read on this release.
- The eqy proof of mutant M038 (`make formal-calib-eqv`) is not in CI. Its
  `abc pdr` run ended in 224 to 627 s in eight runs on the same miter and was
  stopped unfinished after 942 s and 1,715 s in two others. CI proves the same
  equivalence with SymbiYosys by k-induction on a miter of both copies
  (`formal-calib-m038`), not with eqy or mcy as the requirements name. The
  same holds for M056, M057 and M066.
- The flip-flop count of receivers, buffers and monitors is 80,000, exactly at
  the limit, so any further per-link flop must be paid for inside the link
  path.
- `make pnr`: the sorter and overlap layouts each need about half the
  memory of a machine of this kind (12.1 GB and about 14 GB peak in
  detailed routing) and cannot run side by side with the rest of a release
  run. In the run of this release the first sorter layout and the first
  overlap layout were each killed for memory in detailed routing beside the
  other layouts and the syntheses, and were run again with `make
  pnr-<unit>`, which resumes the flow from its last finished step. `l1` and
  `regs` finished their detailed routing after their queue had been stopped,
  and `make pnr-l1` and `make pnr-regs` then ran their remaining steps. The
  layouts ran in up to three queues of `make pnr-<unit>` rather than one
  `make pnr`, and `scripts/pnr_table.py` wrote the table from their results.
- The isolation tables grew `smp_overlap` in the large build's unit
  synthesis from 11,288 to 24,249 um2 (`synth-units-large`), 12,961 um2
  more, about 6,000 table flops and the matching of every boundary and
  link. Storing the tables in a macro, or matching them over several
  cycles, was not tried.
- The exchange is tested with both chips of the ring on one clock grid, so
  the skew between two chips' clocks is only stood for by the board delay,
  which takes the whole two-period budget. No tool checks the board budget
  itself. The large build exchanges only with a testbench neighbour model,
  not with a second large chip.
- `test-top-xchg-cases` leaves a few crossings of each chip unchecked
  around its own `LNK_CFG` and `TRIG_AGE` writes and while a reset chip
  aligns again, and does not compare frame ages, because a moved strobe
  moves the crossing that the model counts ages from. The `irq` pin is
  checked in every cycle in `test-top-xchg-flags` and
  `test-top-xchg-flags-large` only, and no directed case puts a bad
  crossing in the completing cycle of a W1C of `XL_ERR` or `XU_ERR` (the
  level-1 flags have that case in `test-top-l1-meet`).
- An access in the first cycle after a release of `rst_sys_n` is tested at
  the top level on one register of each region of the map (global, per-link,
  calibration, level-1, overlap, isolation and cross-chip tables, rate and
  spy registers, and the spy memory window, in
  `test-top-first-access` and `test-top-first-access-large`), not on every
  register. `test-regs` covers the register file alone in that cycle.
- Mutant rows over the lines changed for the counter clears were drawn one
  per file (`M074` in `smp_regs`, `M075` in `smp_l1`), because the script
  takes half of each draw from datapath lines and the changed lines are all
  control. The `L1_OVF` clear and the `OVERFLOW` set lines of `smp_l1` have
  no row. Both are checked by `a_ovf_clear` and `a_ovf_sticky_set` of
  `smp_l1_chk`, `test-l1` and `test-top-l1-meet`.
- `smp_xchg` has no unit testbench. It is checked by `formal-xchg` and by
  the top-level exchange tests, and its mutant rows are run against the
  proof.
- In the small build the slot is now read until the end of cycle 5, so a
  hand-written `RD_OFFSET` 7 is no longer usable with `WR_DELAY` 2 on a
  barrel link or `WR_DELAY` 4 on an endcap link (see Minimum-latency offsets
  in the specification). Calibration never chooses these settings.
- The exchange outputs `xl_tx_data` and `xu_tx_data` meet BC hold in the
  unit layout by 5 ps (2 ps in a first layout), against the 5% minimum
  output delay that every block port has (`make pnr-xchg`).
- `smp_overlap` is past the 40,000 cells up to which a unit is laid out
  whole (41,495 cells in `synth-units-small`). It is laid out whole rather
  than split, because that layout routes with no DRC violation and meets
  timing at both corners. A split into overlap and isolation halves was not
  tried.
- The specification asks software to leave the overlap pairs out of the
  isolation tables, and the block does not check it. The top-level tests
  break that note on purpose and check the rule as written.
- Isolation table writes during a system reset, and an isolation write in
  the same cycle as an overlap table write, are not tested at the top
  level. The write-timing cover points of `test-top-iso` (a write seen
  first in the crossing of its completing cycle, and not before) are hit a
  few times each on their seed, not many.
- `smp_cand_dec` has no mutant row for the isolation flag: the script found
  no line of it, among those that the flag changed, on which one of its
  mutation kinds applies. Its record bit is checked by `test-cand-dec` and
  by the top-level tests.
- `formal-rate` is bounded at 62 cycles from reset, which reaches the first
  publish and no further. The first pass of the second interval into the
  other bank is checked only when that bank is published, beyond the bound,
  so it is left to the same properties in `smp_rate_chk`, which run in
  `test-rate`, `test-rate-large` and the top-level tests. A system reset
  during an interval is not in the proof either.
- `formal-rate` took 545 s alone (`make formal-rate`, on a shared machine)
  and 969 s in the CI run of 9818a8c, nearly all of it in the bounded prove
  task, longer than any other formal target.
- The rate proof takes its increments from a second copy of `smp_rate_acc`
  and the `RATE_CFG` fields from the unit's registers, so it checks neither
  the increment logic nor the register decode. `test-rate` checks both
  against its own model.
- Release 1.3 is not made. The rate counters and the snapshot memory are on
  this tree without the release runs: the whole large build was not timed
  with them (`make synth`), `make pnr` did not run over every unit, and
  `make gls` and the sweeps did not run. The `ID` register still reads
  release 1.2. Of the units whose ports changed, `smp_rate`, `smp_spy`,
  `smp_regs`, `smp_xchg`, `smp_cand_dec`, `smp_out_fmt` and `smp_l1` were
  laid out again (see Measured results). The unit
  synthesis tables above are those of release 1.2 and do not hold the
  changed units.
- The playback substitution adds one AND-OR gate per bit on the slot read
  between the links and `smp_overlap`, whose layout met WC setup by 9 ps in
  release 1.2. The gate is paid for by the 5% allowance between units of
  `syn/unit/unit.sdc` and was not timed after layout with the units around
  it, since `make pnr` times each unit alone.
- The snapshot tests read `SPY_STATUS.TRIGGERED`, `WRAPPED`, `TRIG_ENTRY`,
  `LAST_ENTRY` and `TRIG_SRC` within two crossings of their change, because
  the specification gives no edge for them. `STATE` reads 2 in cycle 0 of
  the crossing that starts a playback and 3 from cycle 1, where the
  specification says 3 "from the start crossing on", and the check accepts
  either value in that cycle. A `STOP` while recording is accepted at any
  edge up to the end of the crossing being written.
- At the top level `STOP` while recording and while waiting for the start is
  written only in cycle 4 of a crossing. `test-spy` writes `TRIG` and `STOP`
  in each of the 11 cycles at the unit.
- A link reset that triggers a snapshot is checked through the trigger entry
  that `SPY_STATUS` names, because the model cannot tell from the logs in
  which crossing the link left the trigger. A group link held in reset while
  its group is played is checked against the model and the spy checker but
  not against a run without playback, as the links under calibration and in
  PRBS mode are.
- The playback tests do not read the rate counters. Played crossings are
  counted like live ones by design, and the rate tests check the counters on
  live traffic only.
- `RATE_STICKY.SKIPPED` is checked by the model at the edge that ends the
  skipped boundary's cycle 0, but no test reads it in that cycle, only later.
  The `irq` pin is checked to within one cycle of the flags.
- The one branch that coverage misses (`make coverage`) is the saturation
  arm of the orbit count in `smp_rate`, because no test runs an interval
  past 65,535 orbit boundaries.
- `scripts/coverage.py` finds the functions and lines that an exclusion
  names, but cannot tell whether a named function is really used only
  during elaboration. That is checked by reading the call sites. The
  `smp_rate` unit testbench includes `rtl/include/smp_slice_map.vh` and
  places its stimulus with `slice_link`, so its slice order is not
  independent of the design (the top-level rate tests check against the
  model).
- `scripts/coverage.py` takes every cover point with a non-empty third
  column of a cover table as required, so the points that the tables mark
  as reported only are required too.
- `make pnr` times each unit alone. Paths between units are checked only by
  the port budgets of `doc/design.rst` after layout and by `make synth`
  before placement.
- Timing of the whole build is checked before placement only (`make synth`),
  without wire delay, with reset recovery left out because resets are not
  buffered before placement, and with hold only reported. OpenSTA warns
  (STA-1010) that `clk_sys` and the link clocks have no common period. This
  concerns the hold checks of the limited crossings, which the whole build
  reports only and the link units leave out as meaningless between
  unrelated clocks.
- The layout of `smp_regs`, which drives the configuration buses and reads
  the hold bus, were not repeated. Its side of both crossings is an
  ordinary `clk_sys` port budget that did not change.
- The buffer proof covers one pulse after a reset of both domains, a link
  that stays locked and a link clock of exactly eight words per crossing.
  Realignment, lock loss, link resets in traffic and stopped clocks are left
  to simulation, where `smp_sync_buf_chk` runs the same pointer invariants.
- The buffer proof (`formal-sync-buf`) assumes the arming word at window
  positions 2 to 4 of the first link edge after the strobe edge. A link that
  calibrated on the late edge and then runs with its PHY one word late sits at
  position 5 of that edge, and its end-of-frame write lands inside the 0.30 ns
  pulse budget in cycle 0. Only simulation covers that case
  (`test-top-meta-pulse-path` and `a_read_meets_write` of `smp_sync_buf_chk`).
- The sorter proof runs at 24 candidates to 4, where the networks are built
  by formula. The network tables of the full sizes are checked by
  `test-sort-tables` and by simulation only.
- The calibration bound is proved at two links and `ORBIT_LEN` 16. That the
  whole-run bound holds at other sizes is argued by hand in
  `doc/design.rst`.
- The readout proof covers control only, with a pipeline of 8 crossings and
  one reset. It takes the decoder's outputs as free inputs, so header bits
  50 and 51 and the error reports are checked by simulation only
  (`smp_l1_chk`, `test-l1` and the `test-top-l1-ecc-*` targets). An event that meets `ro_tready` low after its L1A has no bound.
  Record content, the `LOST` and `UNWRITTEN` flags, the bunch counter, the
  upper event-number bits and later resets are left to simulation.
- The readout bound is stated and proved at window 3 for every setting.
  Windows 1 and 2 have smaller bounds by the same formula, which are neither
  stated nor proved. The progress stage of `formal-l1` holds only together
  with its order and tracking stages, so the target fails unless all three
  pass.
- In the large build the calibration engine runs at the top level on selected
  links of all four `CAL_SEL` words: five links in `test-top-cal-large`, its
  error, reset and software cases in `test-top-cal-errors-large` and its corner
  cases in `test-top-cal-corner-large`. All 104 links are calibrated by the
  engine only in `make sweep-cal-large`, which also runs the 20 PHY resets
  per link on them.
- The readout pauses one cycle for each cycle in which a window copy writes
  the derandomizer data memory, at most `2W` per copy, because every record
  beat reads that memory again. No beat is dropped. With an L1A in every
  crossing at window 3 an event can fall to 0.46 beats per cycle
  (`test-top-l1-rate`).
- The top-level model knows when the engine takes up or leaves a link only
  from the status reads of the test, so it accepts a selected link used or
  not from one crossing before the last read that shows it waiting (or still
  under calibration) to one crossing after the first read that shows the
  change. Only `test-top-cal-wait` and `test-top-cal-wait-large` read
  `LNK_STATUS` of the link in every poll. In the other engine tests only a
  rising `STEP` shows a link still under calibration, so its last scan step
  and final pulse stay open, as does a first selected link that
  `CAL_STATUS` already named before `START`, up to the first read of a later
  link.
- The specification bounds neither the delay from the engine taking up or
  leaving a link to its admission sample and to `CAL_STATUS`, nor how long
  `LINK` keeps naming a link the engine has left, nor what `STEP` reads
  between two links. On the large build `CAL_STATUS` still named a link,
  with `BUSY` set, up to 24 cycles after the link was back in the trigger
  (`test-top-cal-wait-large`). The model allows one crossing either way
  around every read and takes a rise of `STEP` between two reads of the same
  link as the engine still working on it.
- In minimum-latency mode a link whose edge lies on the strobe edge or within
  the pulse path budget after it can come out one crossing older or younger
  depending on how the border step resolved, so its age may change from one
  calibration to the next. Such a link is not admitted until `BCID_OFS` and
  `TRIG_AGE` agree again, so minimum-latency mode does not keep a link's data
  timing across recalibrations. Target mode is not affected.
- The copy registers every word read from the pipeline memory before the
  decoder (256 flops in the small build, 512 in the large), which moves the
  copy schedule, the header and the readout bound by one cycle (568 and 621
  cycles against 567 and 620 before). Unit synthesis of `smp_l1` at the
  large build's parameters gave +1.2 ns of setup slack from that register to
  the derandomizer macro and +1.9 ns from the pipeline macro to it before
  placement, so the register may not be needed. A copy without it was not
  built or laid out.
- The 247-bit codec proof (`formal-secded`) is a BDD check in `yosys-abc`,
  not SymbiYosys, which did not finish at that width with any engine.
  SymbiYosys proves the codec at 11 and 8 data bits. At 247 bits the
  corrected data of a column with three or more flips is not proved (the
  flags are), and the code does not promise it.
- Derandomizer parity is checked once per record word and event, at the
  first beat of the word. The later beats of the word are read from the same
  memory word unchecked. The top-level tests judge a parity count over the
  cycles from the derandomizer write to the transfer of the beat, because the
  memory read is not seen at the ports, and they run macro upsets and
  three-flip reads on the small build only.
- `LNK_CFG.PRBS15` reaches the link domain without a synchronizer, as a
  quasi-static value. The word checked in the cycle of a change can see a mix
  of both patterns and is counted as errored or not. `PRBS_LOCK` crosses on
  the synchronizer bit of `RUN`, so the two can show each other's old value
  for a few cycles after a mode change.
- A link reset of a locked PRBS checker clears the receiver's lock flag
  and its mode register at once, so the gate that forms `LOCK` for the
  status synchronizer can pulse where the two reset arrivals differ. This
  was found by reasoning. Simulation has no such skew, and
  `test-top-prbs-reset` and `test-top-prbs-reset-large` show a reset at
  every link cycle from 0 to 8 after `LNK_CFG.PRBS` is cleared acting as a
  reset in frame mode (`LINK_DOWN` and `irq` set, `START_MISSED` 0, rejoin
  after 9 to 11 crossings against 9 to 10 outside the window). The
  specification states the outcome of a captured pulse (one alignment
  pulse that misses, `START_MISSED` until the next pulse). A register
  behind the gate would cost 104 flip-flops over the limit.
- A pulse request still pending when PRBS mode ends misses its start and the
  link gets `LINK_DOWN`. A link whose clock stops in PRBS mode adds nothing to
  its count, which only `SNAP_PEND` shows. `LINK_CFG.LOCK_LOSS` is shared by
  frame lock and the PRBS checker. A link in PRBS mode that is calibrated
  ends with `LINK_ERRORS`, or `TIMEOUT` without BCRs.
- The PRBS clear and snapshot reach a link two to four link cycles after the
  time base acts, so an interval covers the words of the time base to within
  four words. Count saturation at 65,535, time-base saturation,
  `PRBS_CLEAR` and `PRBS_SNAP` in one write, PRBS mode set on a link under
  calibration and a command in the link cycle of a link reset are specified
  but not tested at the top level. `PRBS_LOCK` and `PRBS_UNLOCKED` are
  checked by the testbench where the test fixes them, not against the model.
- The restore of a recalibrated link reads its four `LNK_CFG` fields through
  one multiplexer of 20 bits over the links, 104 ways in the large build.
  With the restore states it grew `calib` from 1,074 to 1,462 um2 in the
  unit synthesis of the large build (`synth-units-large`) and from 446 to
  583 um2 in the small build's layout (`make pnr-calib`). A copy taken over
  several cycles, or read through the register file's own per-link
  multiplexer, was not tried.
- The PRBS checker adds no flip-flop to a link but adds logic: 19 um2 per
  endcap link and 16 um2 per barrel link in the unit synthesis of the large
  build, 1,919 um2 over the 104 links.
- The top-level model takes the restore copy of a recalibrated link at
  `START`, not at take-up, and leaves its outcome open where a write of the
  link's `LNK_CFG` or of `TRIG_AGE` falls inside the run. The DR-14 cases run
  at one link phase per case and build.
- `make gls` is not in CI (the netlist check alone took 42 minutes in
  Icarus beside the layouts of this release, and a changed RTL file first
  reruns the synthesis of the small build).
- In the reset check of `make gls` 8 of the 24 links are up and admitted at
  the end, against all 24 in release 1.1. The testbench takes `TRIG_AGE`
  from the latched BCID of link 0 and every `BCID_OFS` from the link's own
  latch, so a link whose frame age differs from that of link 0 is correctly
  left out, and the check requires only one admitted link. Which change
  since release 1.1 moved the ages of those links (the small build's slot
  read to cycle 5 is the likely one) was not traced.
- The gate-level runs use the synthesis netlist with zero delay, before
  placement, clock tree, reset buffering and hold repair, and without SDF.
  The layout netlist of `make pnr` is not simulated. `gls-top` starts from
  random values, not from X, because Verilator has no X, so the X check is
  Icarus's alone.
- Line coverage from Verilator counts statement blocks, and toggle,
  expression and FSM coverage are not collected.
- The synchronizer resolution model takes a sample at random only within
  20 ps of the capturing edge in `test-top-meta-sweep`, `-phyreset` and
  `-corner`. On the UI phase grid of the tests that is the coincident case,
  so there the pulse synchronizer resolves at random only on links whose
  phase is a multiple of 20 UI. `test-top-meta-pulse-path` widens the window
  to the 0.30 ns pulse path budget on one seed. Resolution time and a late
  second register are not modelled.
- On the synchronizer resolution model (`sweep-cal-meta-sweep`, run by
  `make sweep-cal`, and `test-top-meta-sweep`) the testbench's own summary
  line gives a worst synchronization latency of 33.523 ns, one UI above the
  33.366 ns that the model computes from the logged frames and checks
  against the 35 ns limit. The one UI between the two figures was not traced.
- `test-top-cfg-meet` places `ORBIT_LEN` writes only in the crossing that
  starts an orbit under both lengths, because anywhere else the frames in
  flight carry BCIDs of the old length and fail the new check. It cannot
  sample `ADMITTED` in the cycle right after a write's completing cycle and
  checks that cycle through the used-link map of the next crossing. Its
  candidate-word function is a copy of the link model's.
- `test-top-cal-wrap` runs on the small build only. On the large build the
  wrap is covered by `test-top-cal-corner-large` at the write-side border,
  not in the scan.
- The top-level model accepts any of four cycles for the sample of a
  changing status register and does not compare `L1_STATUS.BUSY` with a new
  `BUSY_THR` to the cycle (`test-l1` does, at the unit).
- The specification bounds a `LOCK_LOSS` write to one word period from the
  edge that ends its completing cycle to every link, but not the link cycle
  that judges a frame period. `test-top-meet-lockloss` allows up to three
  word periods for the first, more than the bound, and two word periods
  after the end-of-frame position is sampled for the second, and accepts the
  early loss wherever the two overlap. The bound itself is checked by the
  timing runs (`make synth`, `make pnr-link_*`), not by simulation, which
  has no wire delay.
- `test-top-meet-bcload` and `test-top-meet-bcload-mid` move the bunch count
  forward only, by 1 to `ORBIT_LEN - 9`. A move back by up to eight
  crossings makes the link model repeat a BCID inside the eight crossings in
  which the top-level model looks a frame up by its BCID, so that case is not
  run at the top level.
- The meeting of an engine write of `LNK_CFG` with an APB write (the
  completing cycle, and one cycle either side) is tested at the unit only
  (`test-regs`), because the cycle of an engine write cannot be placed at
  the top level.
- `test-top-meet-link-cal` checks that a `DONE` link keeps what software
  wrote after the engine's last write for `AUTO`, which the engine never
  writes, and for a `BCID_OFS` written after the final settings. The
  engine's last `WR_DELAY` write of a run is not stated, so a `WR_DELAY`
  write after it is not placed.
- The links that take software pulses under calibration in
  `test-top-meet-link-cal` ended `DONE` with their undisturbed values on its
  seed, so the test shows no hang, the run bound and a clean recalibration,
  but not a changed result code.
- The pulse that uses the new `WR_DELAY` of a write meeting its request is
  placed with auto-realign requests only (one endcap link per build). An
  engine request in that position is not placed, and the software request
  case changes `RD_OFFSET` only, because a pending software request refuses
  a `WR_DELAY` change.
- `test-top-sysreset-flags` and `test-top-sysreset-flags-large` draw the
  link phases from the one word period per link type whose calibrated
  `WR_DELAY` is the reset value 4. Auto-realign requests its pulses as soon
  as the links are locked after the release, before a `WR_DELAY` write is
  accepted, so only such links come back without a flag. Flags and `irq`
  after a system reset alone are therefore checked at these phases only.
  `test-top-resets` runs the system reset at random phases but clears the
  flags after it unread.
- The specification does not state the cycle after the release of
  `rst_sys_n` from which `LINK_DOWN` of a link still in its own reset reads
  1. `test-top-sysreset-flags` accepts 0 or 1 in a read sampled before the
  fifth edge after the release (two cycles in which `RESET` crosses again,
  one that sees the reset, one for the flag register and one of margin) and
  requires 1 from then on. The design showed 0 in the read sampled at the
  second edge and 1 at the eighth.
- No test checks the cycle in which `LINK_DOWN` is set when a running link
  loses lock. The link unit test (`test-link`) requires it set by the
  strobe two crossings after the last errored frame period. Whether that
  check fails when the flag waits for the watchdog tick of the stopped write
  side instead (up to two crossings later) was not tried.
