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
- Selection of the 16 highest keys with one time-shared network (Baddar
  22-key S-networks and pruned 16+16 merges), stable on candidate index.
- Multiplicities at 15 thresholds and two CRC-protected output frames per
  crossing at a fixed cycle after the strobe, driven straight from flops.
- Level-1 pipeline of 128 crossings in one single-port SRAM macro (two side
  by side in the large build), windows of 1 to 3 records per L1A at a latency
  up to 127 crossings, an 8-event derandomizer in a second macro, busy with a
  programmable threshold, overflow counting and a 64-bit AXI4-Stream readout.
- APB4 register file and a C header (`sw/smp_regs.h`).

The specification is `doc/interface.rst`. Design notes are in
`doc/design.rst`, the review findings in `doc/design_review.rst` and the test
plan in `doc/verification.rst`.

## Running

| Command | What it runs |
|---|---|
| `make ci` | the test command of CI: lint, test, elab, coverage, formal and mutants |
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | unit and top-level tests |
| `make elab` | Yosys elaboration of both builds with latch, loop and driver checks |
| `make coverage` | line and branch coverage of `rtl/` over every test, and the test plan's cover points |
| `make formal` | SymbiYosys proofs and the eqy equivalence proofs of surviving mutants |
| `make mutants` | the mutant table against its tests |
| `make formal-calib-eqv` | the eqy proof that mutant M038 is equivalent to the design (not in CI, see known issues; `make formal` proves it by k-induction) |
| `make synth` | flip-flop count, synthesis and timing of the synthesized large build (not in CI) |
| `make synth-small` | synthesis of the small build for its cell count (not in CI) |
| `make pnr` | layout of the small build (not in CI, see known issues) |
| `make sweep` | the full phase sweep with the software alignment procedure (not in CI) |
| `make sweep-cal` | the full phase sweep with the calibration engine (not in CI) |
| `make sweep-cal-large` | one batch of the phase sweep with the calibration engine on all 104 links of the large build (not in CI) |

`BUILD=<folder>` puts every output under another folder than `build`.

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
eqy, Icarus Verilog, Verible and Python 3 with NumPy. The layout flow is the
stock OpenROAD-flow-scripts flow on ASAP7. `.ci/run` installs the system
packages a new machine may lack and fails if an EDA tool is missing.

## Measured results

Figures measured on the design as committed, each with the target of the
requirements and the make target that measured it.

| Figure | Measured | Target | Make target |
|---|---|---|---|
| Flip-flops of receivers, buffers and monitors, large build | 80,000 (592 per barrel link, 848 per endcap link) | at most 80,000 | `make synth` (flop count step) |
| Synchronization latency, minimum-latency setting, running phase within one word | 2.273 to 33.366 ns | at most 35 ns | `make sweep`, `make sweep-cal` |
| Same, reduced sweeps | at most 33.21 ns (software procedure), 32.74 ns (engine) | at most 35 ns | `make test` (`test-top-sweep`, `test-top-cal-sweep`) |
| BCID and CRC errors after engine calibration, calibration phase over the whole crossing, running phase within one word, both modes | 0 at 480 calibration points per mode | 0 | `make sweep-cal` |
| Running offsets free of errors at every calibration phase (software procedure) | -60 to +32 UI (one word is 20 UI) | one word either way | `make sweep` |
| Trigger-path latency, strobe to first TX0 word, every crossing | 22 cycles (50.0 ns) large, 17 cycles small | at most 22 cycles, a new set every crossing | `make test` (`test-top-e2e-large`, `test-top-e2e`) |
| Output BCID and frame age over 20 PHY resets per link | unchanged over 652 crossings (software alignment, target mode) and 1,251 crossings (engine, both modes) | identical | `make test` (`test-top-phyreset`, `test-top-cal-phyreset`) |
| BCID and CRC errors after engine calibration, large build, all 104 links, running phase within one word, both modes | 0 at 104 calibration points per mode, latency at most 33.21 ns | 0, at most 35 ns | `make sweep-cal-large` |
| Calibration run time against the bound of the specification | 6,148 to 6,153 crossings for 24 links at `ORBIT_LEN` 16 (bound 62,018); 1,295 and 1,323 crossings for 5 links of the large build (bound 12,922); 26,628 to 26,635 crossings for 104 links (bound 268,738) | within the bound | `make test` (`test-top-cal-sweep`, `test-top-cal-large`), `make sweep-cal-large` |
| `L1_OVF` over more than 65,600 refused L1As | holds at 65,535, cleared by a write with a byte strobe set | saturates at 65,535 | `make test` (`test-top-l1-ovf`) |
| Line and branch coverage of `rtl/` | 100% of lines (245 of 245), 100% of branches (396 of 396), five exclusions with reasons in `dv/coverage/exclusions.txt`, every cover point of the test plan hit | at least 90% | `make coverage` |
| Large build, ASAP7 synthesis | 726,142 cells, 108,525 um2 (two fakeram7_256x256 and two fakeram7_64x256) | least area | `make synth` |
| Large build, worst setup slack before placement, slow corner (fast corner) | +154 ps (+236 ps) on the pulse path (0.30 ns max delay), +210 ps in `clk_sys` (`apb_pslverr` port), +356 ps slot to system (1.77 ns max delay), +772 ps in the sorter, +2,070 ps in the link domain | no negative slack at 440 and 320 MHz | `make synth` |
| Small build, ASAP7 synthesis | 179,202 cells, 29,057 um2 (one fakeram7_256x256 and one fakeram7_64x256) | least area | `make synth-small` |
| CI run (`bash .ci/run`) | 13 min 4 s in all, of which lint, test and elab 3 min 52 s (clean clone, 8 cores); build output at most about 1.8 GB during the run and 644 MB at its end | ten minutes for lint, test and elab, half an hour in all | `make ci` |

Proofs (`make formal`):

| Proof | Result |
|---|---|
| Sorter, 24 candidates to 4: sorted, drawn from the inputs, no duplicates, no rejected candidate above an output | bounded, depth 36 (reset and three crossings) |
| Synchronization buffer: a read never meets the frame being written, any offset in the usable window, read lasting to the end of cycle 4 | bounded, 1,100 steps of 1/88 crossing (10 crossings after the pulse), both link types |
| Output timing depends only on the strobe count | unbounded (abc pdr), both builds |
| Readout: accepted events leave in L1A order, none lost or duplicated, busy before any refusal | unbounded (k-induction, depth 4), small and large build, pipeline of 8 crossings |
| Calibration ends within the bound of the specification | unbounded (k-induction, depth 2), 2 links, `ORBIT_LEN` 16, three settings of retries and observation window |
| Surviving mutant M023 is equivalent to the design (`formal-link-rx-eqv`) | unbounded eqy proof from reset |
| Surviving mutant M038 is equivalent to the design (`formal-calib-m038`) | unbounded, k-induction on a miter of both copies with an invariant relating their registers (the eqy proof `make formal-calib-eqv` runs outside CI) |

## Known issues

No test or mutant is listed in `dv/known_issues.txt` on this tree. A test
or mutant listed there runs in every CI run and is reported without failing
it.

- The eqy proof of mutant M038 (`make formal-calib-eqv`) is not in CI. Its
  `abc pdr` run ended in 224 to 627 s in eight runs on the same miter and was
  stopped unfinished after 942 s and 1,715 s in two others. CI proves the same
  equivalence by k-induction in `formal-calib-m038`.

- The flip-flop count of receivers, buffers and monitors is 80,000, exactly at
  the limit, so any further per-link flop must be paid for inside the link
  path.
- `make pnr` has not been run. The small build synthesizes to about 179,000
  cells (`make synth-small`), far more than routes in about an hour, so the
  layout must move to reduced sizes or to unit-by-unit runs from the one
  config and SDC. That flow is not written yet. A reduced size of the whole
  block is not available as it stands: the overlap boundary table exists for
  the two builds only, so other link counts do not elaborate.
- Timing is checked before placement only (`make synth`), without wire delay,
  with reset recovery left out because resets are not buffered before
  placement, and with hold only reported. The slot-to-system and pulse-path
  constraints meet there with the slack given above.
- The sorter and buffer proofs are bounded, not unbounded (`abc pdr` did not
  converge). The buffer proof argues that later crossings repeat the checked
  pointer distance, which the tool does not check.
- The calibration bound is proved at two links and `ORBIT_LEN` 16. That the
  whole-run bound holds at other sizes is argued by hand in
  `doc/design.rst`.
- The readout proof covers control only: record content, the `LOST` and
  `UNWRITTEN` flags, the bunch counter and the upper event-number bits are
  left to simulation, and the pipeline is 8 crossings deep in the proof.
- In the large build the calibration engine runs at the top level on five
  selected links per run in `make test` (`test-top-cal-large`) and on all 104
  links in one batch of `make sweep-cal-large`. Its error, reset and
  corner-case tests run on the small build only.
- Line coverage from Verilator counts statement blocks, and toggle,
  expression and FSM coverage are not collected.
- Metastability of the pulse synchronizer is modelled in the buffer proof
  only. Simulation resolves a sample on the edge one fixed way.
