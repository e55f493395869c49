# Sailor-MTP

Sailor-MTP is a muon trigger interface processor for an off-detector trigger
ASIC. It receives up to 104 sector links (32 barrel links with two candidates
each and 72 endcap links with four), each on its own recovered 320 MHz clock,
and presents the frames of one 25 ns bunch crossing together in one cycle of a
440 MHz system clock. From those frames it drops bad frames, removes
overlapping candidates, selects the 16 highest of 352 candidates and counts
multiplicities at 15 thresholds, then sends two output frames per crossing.

```
 lnk_clk[l] domain (one per link)            | clk_sys domain (440 MHz, 11 cycles per crossing)
                                              |
 PHY words --> link_rx --> sync_buf (write) ==|==> sync_buf (read) --> frame_mon --+
              (frame,      8 slots, flops     |    rd_ptr, offset      CRC, BCID  |
               counters)   wr_ptr, delay  <---|--- align pulse <-- timing <-- TTC (BCR)
                                              |                                    v
                                              |   cand_dec (mask) --> overlap --> sort --> out_fmt --> TX0, TX1
                                              |                          |                   ^
                                              |                          +--> mult ----------+
                                              |   regs (APB4) --> irq
```

## Features

- Two builds from one RTL: large (32 barrel and 72 endcap links, 352
  candidates) and small (8 and 16 links, 80 candidates).
- Per-link receiver with frame lock, field-by-field writes into an 8-slot
  synchronization buffer, error bit per frame and snapshot event counters.
- Alignment pulse with a 0 to 7 word delay and an 8-word arm window on the
  write side, read pointer with offset on the system side, auto-realign after
  a link reset, and a clock watchdog that drops a link whose clock stopped.
- Frame monitor with CRC and BCID checks, BCID latch at BCR and sticky flags.
- Admission of a link only when its frame age equals the trigger age, so one
  selection never mixes two crossings.
- Overlap removal over a constant boundary list with a writable region-pair
  table.
- Selection of the 16 highest keys with one time-shared network (Baddar
  22-key S-networks and pruned 16+16 merges), stable on candidate index.
- Multiplicities at 15 thresholds and two CRC-protected output frames per
  crossing at a fixed cycle after the strobe.
- APB4 register file and a C header (`sw/smp_regs.h`).

The specification is `doc/interface.rst`. Design notes are in
`doc/design.rst`, the review findings in `doc/design_review.rst` and the test
plan in `doc/verification.rst`.

## Not yet built

- Calibration engine. Links are aligned by software through the registers,
  with the procedure of the specification.
- Level-1 pipeline, derandomizer and AXI4-Stream readout. `ro_tvalid`,
  `ro_tlast`, `ro_tdata` and `busy` are held at zero.

## Running

| Command | What it runs |
|---|---|
| `make ci` | the test command of CI: lint, test, elab, formal and mutants |
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | unit and top-level tests |
| `make elab` | Yosys elaboration of both builds with latch, loop and driver checks |
| `make formal` | SymbiYosys proofs |
| `make mutants` | the mutant table against its tests |
| `make synth` | flip-flop count and timing of the large build (not in CI) |
| `make pnr` | layout of the small build (not in CI) |
| `make sweep` | the full phase sweep (not in CI) |

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
Icarus Verilog, Verible and Python 3 with NumPy. `.ci/run` installs the
system packages a new machine may lack and fails if an EDA tool is missing.

## Measured results

Figures measured on the design as committed, each with the target of the
requirements and the make target that measured it.

| Figure | Measured | Target | Make target |
|---|---|---|---|
| Flip-flops of receivers, buffers and monitors, large build | 79,064 (583 per barrel link, 839 per endcap link) | at most 80,000 | `make synth` (flop count step) |
| Synchronization latency, minimum-latency setting, running phase within one word | 2.27 to 33.37 ns | at most 35 ns | `make sweep` |
| Same, reduced sweep | at most 33.21 ns | at most 35 ns | `make test` (`test-top-sweep`) |
| BCID and CRC errors, calibration phase over the whole crossing, running phase within one word | 0 at 480 calibration points (error-free from -60 to +32 UI) | 0 | `make sweep` |
| Trigger-path latency, strobe to first TX0 word, every crossing | 21 cycles (47.7 ns) large, 16 cycles small | at most 22 cycles, a new set every crossing | `make test` (`test-top-e2e-large`, `test-top-e2e`) |
| Output BCID and frame age over 20 PHY resets per link | unchanged over 635 crossings | identical | `make test` (`test-top-phyreset`, see known issues) |

Proofs (`make formal`):

| Proof | Result |
|---|---|
| Sorter, 24 candidates to 4: sorted, drawn from the inputs, no duplicates, no rejected candidate above an output | bounded, depth 36 (reset and three crossings) |
| Synchronization buffer: a read never meets the frame being written, any offset in the usable window, read lasting to the end of cycle 4 | bounded, 1,100 steps of 1/88 crossing (10 crossings after the pulse), both link types |
| Output timing depends only on the strobe count | unbounded (abc pdr), both builds |

The timing step of `make synth` (ORFS synthesis and static timing of the large
build) and `make pnr` (layout of the small build) have not been run on this
design, so no clock or area figure is claimed.

## Known issues

Tests listed in `dv/known_issues.txt` run in every CI run and are reported
without failing it.

- `test-top-phyreset` fails. `ALIGN_BUSY` lasts four crossings after a pulse,
  but with an older `RD_OFFSET` (target mode) the read pointer first reaches a
  slot written since the pulse later than that. The link is then up while it
  reads frames of the old pointer sequence, and `BCID_ERR` and `CRC_ERR` are
  set after each realignment. The frames are rejected, so the TX output is
  correct, but the requirement of zero BCID and CRC errors after calibration is
  not met in target mode.
- `test-top-stopclk` fails. With a link clock stopped and `ORBIT_LEN` 16, old
  frames pass the BCID check again after 16 crossings, before the 16-crossing
  clock watchdog drops the link, so they are used. Auto-realign then pulses the
  link, the pulse sets `ALIVE`, and the link rejoins without a clock. At the
  LHC orbit of 3564 a replay needs 7,128 crossings and the watchdog acts first,
  but the auto-realign loop remains.
- A link whose `UP` changes in the middle of a crossing (an alignment request
  or a reset seen after cycle 0) can appear in the TX1 used-link map of that
  crossing while the later slices have already dropped its candidates. The
  reference model accepts either outcome for such a crossing. Sampling `UP`
  once per crossing was tried and delayed the return of a link by one
  crossing against the specification, so it was not kept.
- Calibration engine, level-1 pipeline and readout are not built (see above).
- `make synth` timing and `make pnr` have not been run, and the slot-to-system
  and pulse-path constraints of `syn/smp.sdc` have therefore not been checked
  by static timing.
- Coverage collection (`make coverage`) is not set up and fails.
- Mutant M023 (the reset value of the misplaced-K29.7 flag of the receiver)
  survives `test-link`. The flag is cleared at every end-of-frame position and
  read only after four frames of lock, so we believe it is equivalent, but it
  has not been proved with eqy and the two waivers are taken (M005, M012). It
  is listed in `dv/known_issues.txt` and `make mutants` reports it without
  failing.
- Mutants M027, M028 and M030 survive. They change reset values (the issued
  and `ALIVE` flags of the buffer, the BCID latch of the monitor) that no test
  reads right after a reset. Reset-value tests of `LNK_STATUS` and `LNK_BCID`
  are missing. They are listed in `dv/known_issues.txt` the same way.
- The sorter and buffer proofs are bounded, not unbounded (`abc pdr` did not
  converge). The buffer proof argues that later crossings repeat the checked
  pointer distance, which the tool does not check.
- Metastability of the pulse synchronizer is modelled in the buffer proof
  only. Simulation resolves a sample on the edge one fixed way.
- `make test` has not been timed on an idle machine. Under load it took far
  longer than the ten-minute aim, mostly in Verilator compiles.
