# Jarosite-VENC

Jarosite-VENC is an HEVC Main and Main 10 all-intra encoder IP in SystemVerilog. It reads 4:2:0 frames (NV12 or P010) of up to 3840x2160 from memory and writes a conforming Annex B byte stream into a ring in memory, with the reconstruction written back beside it. It is built for ASAP7 at 400 MHz with one clock for the core, AXI4 and APB4, aiming at 30 frames per second at 3840x2160.

```
              APB4                                              AXI4 master (128 bit)
               |                                                 reads ^       ^ writes
            jr_regs  job queue, shadow set, interrupts, unit clocks      |       |
               |                                                         |       |
jr_fetch ------+--- source store, 4 CTU slots ---------------------------+       |
   |                 |                 |                 |                       |
stage 1           stage 2            stage 3             |                       |
jr_rmd  -------> jr_rdo  ----------> jr_lf (deblocking, SAO) --> recon writes ---+
jr_rc            jr_pred             |  SAO parameters                           |
(CTU n+1)        jr_xfm              v                                           |
                 jr_recon   coefficient ring --> jr_cabac --> jr_nal --> stream -+
                 (CTU n)           (CTU n-1)
```

## Features

- 64x64 CTUs, CUs from 64x64 to 8x8 with the 4x4 NxN partition, TBs from 32x32 to 4x4.
- Rough mode decision on source samples in a nine-lane engine.
- A fine decision in stage 2 on same-depth reconstructed references, from the rough candidates of every PU from 4x4 to 32x32 and its first most probable mode where the rough list lacks it, with the four levels issued side by side in dependency order and the 64x64 CU costed from the quadrants' 32x32 evaluations.
- A work limit planned per CTU from its rough lists before stage 2 starts it (`JOB_WORK_BUDGET`).
- CABAC coding of every CTU syntax element at one step a cycle with a fixed cycle cost per element, deblocking, and SAO with its own decision (band offset, four edge classes, merge left and up). Stage 3 holds one CTU, and the coder starts it as soon as its SAO parameters are decided.
- Slices by CTU count, starting anywhere in a row, and dependent slice segments under a byte limit, which the coder ends from the exact segment size and each CTU's bound from stage 2.
- Rate control: QG QPs from the rough SATD and the coded sizes, with cu_qp_delta, and small frames coded in two passes. Fixed-QP operation is kept.
- A rough-only mode that skips the fine decision.
- APB4 registers with a four-deep job queue, a result FIFO, level interrupts and abort. Every unit's clock is gated within 16 cycles of running out of work.
- Build parameters BIT_DEPTH (8, 10), MAX_PIC_WIDTH (1920, 4096) and RDO_CAND (2 to 4). The default build is 10, 4096 and 3.

What is built, what is measured and what is still missing is listed in [doc/known_issues.rst](doc/known_issues.rst). The documents start at [doc/index.rst](doc/index.rst): the design, the ports and registers, the exact encoding algorithm, the review table and the test plan.

## Layout

| Folder | Contents |
|---|---|
| rtl/ | RTL, with `rtl/jr_venc.f` listing the whole design and `rtl/pkg/` the shared packages |
| dv/ | Unit testbenches (`dv/unit/`), the top-level testbench (`dv/tb/`), the reference model (`dv/model/`), test inputs (`dv/tests/`), the planted-fault table (`dv/mutants/`) |
| formal/ | Formal proofs |
| doc/ | Specification in reStructuredText |
| sw/include/ | Register header `jr_venc_regs.h` |
| syn/ | Constraints and layout settings |
| scripts/ | Generators of the constant tables |
| tools/ | Everything specific to the synthesis, layout and simulation tools, with their versions |

## Running the checks

The test command, which CI runs through `.ci/run`, is:

```
make ci
```

It runs the checks of `make lint` (Verilator and slang on every shipped build), `make elab` (synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets), `make formal` (the proofs), `make mutants` (the planted faults, each against its unit test) and `make test` (every unit and top-level test) as one list of jobs on `JOBS` cores (every core by default), and then `make coverage` (line, branch and cover-point coverage of what the tests ran, against 90%). The jobs that head the longest chains of waiting jobs start first, and each unit testbench is built once for its test runs and its planted faults. The run ends with the time of each stage, the slowest jobs, the CPU total and a `N passed, M failed, K known failures` line, which `make test` also prints. The verification document describes the order and how a test is added. `make synth`, `make pnr`, `make clock-enable` and `make power` run outside CI. A job named in `dv/known_failures.txt` fails the run unless its failing checks are exactly the ones its line names, and each stands in the known issues. ffmpeg comes from Debian's package and `.ci/run` installs it. The tools and their versions are listed in [tools/README.rst](tools/README.rst).

## Synthesis and layout

`make synth` synthesizes the whole default build and times it at the slow corner. `make pnr`, run after it, lays the block out unit by unit, because the design is far over the 40,000 cells at which the requirements allow that. Each of the twelve units that `jr_venc` instantiates is synthesized flat with its own parameters of the default build and placed and routed in the stock OpenROAD flow for ASAP7, every one from the settings in `syn/layout/config.mk` and the constraints in `syn/jr_venc.sdc`. So the ports of a unit carry the block's own input and output delays. `make pnr` passes only when every unit routes with no DRC violation and no negative setup or hold slack at the WC and BC corners, every routed netlist is proved equal to its RTL, and the netlist of `make synth` passes the gate-level test and leaves reset with every control output known. The 94 cells of the top level outside the units are not laid out, and the paths between units are timed only by `make synth`. The method, the settings and the figures are in the implementation document (Layout).

## Measured results

Each figure was measured by the make target named beside it. The targets are the requirements' figures.

| Figure | Measured | Target | Make target |
|---|---|---|---|
| Streams that ffmpeg decodes to the RTL's written-back reconstruction, bit for bit | every stream of the top-level tests | every stream | `make test` (test-top-*) |
| Streams, reconstructions, per-CTU records and SAO parameters equal to the reference model | every frame of the top-level tests | every frame | `make test` (test-top-*) |
| Rough decision per CTU | 4,096 cycles initiation interval | 4,096 | `make test-unit-rmd` |
| Prefetch per CTU at 100-cycle read latency | at most 1,334 (NV12) and 1,394 (P010) cycles | 1,600 | `make test-unit-fetch` |
| Stage 2 per CTU, rough-only decision | up to 6,435 cycles in a 416x240 picture, 7,904 on a CTU of 10,359 bins, because the allowance bound is walked after the CTU | 6,400 (missed) | `make test-top-frame-416x240`, `make test-top-frame-basic` |
| Stage 2 per CTU, full decision | 12,485 cycles on the 64x64 test, 10,789 to 13,327 on full CTUs of the directed tests and up to 34,106 on a CTU of 83,730 bins. A busy CTU closes when the allowance bound's walk has charged its last word. The walk charges at about the coder's pace, but only words already reconstructed, so a CTU takes up to its coder cycles after its last reconstruction. Where its bins are spread evenly that is its coder cycles plus 3,900 to 4,300 (the busy CTUs of the 83,730-bin test), and where they lie in its last quadrant its coder cycles plus 11,198 to 11,573 (the late-bins test, 4,290 to 4,317 cycles after its last reconstruction). A CTU whose 64x64 CU wins after its quadrants were coded rolls back once the walk has charged the quadrants' words, and the walk then charges the 64x64 CU's words, so it takes its coder cycles plus the cycles to its roll-back. In the noise pictures of the frame-size test and of the 416x240 noise test that is its coder cycles plus 11,468 to 14,016, up to 27,826 cycles on a CTU of 13,828 coder cycles | 6,400 (missed) | `make test-top-decision-64`, the directed decision tests, `make test-top-rc-coder-qp0`, `make test-top-lanes-late-bins`, `make test-top-frame-sizes-noise-nv12`, `make test-top-noise-416x240-b8w4096c3` |
| Coder per CTU | 7,624 cycles for 10,359 bins, 25,089 on noise at QP 0 | 6,400 (missed) | `make test-top-cycle-targets-rough`, `make test-top-frame-qp0` |
| Stage 3 per CTU, loop filter start to the coder's last bin | 7,627 cycles for 10,359 bins, up to 7,361 in a 416x240 picture with SAO | 6,400 (missed) | `make test-top-frame-basic`, `make test-top-sao-frame-416x240` |
| Loop filter per CTU, SAO included | 1,600 to 2,600 cycles, write-back stalls included | 3,500 | `make test` (test-top-* report files) |
| SAO decision after the loop filter takes a CTU | at most 1,157 cycles | 1,200 | `make test-top-sao-merge` |
| Transform path latency, 4x4 / 8x8 / 16x16 / 32x32 | 12 / 31 / 83 / 275 cycles | 16 / 28 / 70 / 230 with prediction and reconstruction (missed from 8x8) | `make test-unit-xfm` |
| BD-rate against the exhaustive 35-mode RDO, on the reference model without the work limit | 4.55% (YUV 6:1:1) | 3.0% (missed) | `make model-bdrate` |
| Frame size against target, two passes | 26 of 56 frames within 5%, 18 exempt (coder floor), 12 missed, none over the cap. Nine of the misses are frames of two to eight CTUs whose room runs out under a cap 1/8 above target, so their last CTUs are coded minimally | within 5%, never over the cap (missed) | `make test-top-frame-sizes` |
| Clock enables asserted, share of register-cycles | 33.2% | at most 40% | `make clock-enable` |
| Synthesis of the default build at 400 MHz, slow corner | 2,157,726 cells, 433,455 um2, worst slack -149 ps (inside jr_recon's direct 4x4 inverse path; -55 ps in the run before the last reset change, so the figure moves by about 100 ps from run to run) | no negative slack (missed) | `make synth` |
| Layout of the twelve units at WC and BC, from the synthesized netlist to the router's DRC | every unit routed, no DRC violation, no negative setup or hold slack (worst setup 2.1 ps in jr_rmd and 2.9 ps in jr_recon at WC, worst hold 6.4 ps in jr_lf at BC) | every unit | `make pnr` (`pnr-jr_<unit>`) |
| Routed netlists proved equal to their RTL | 9 of 12 units. jr_xfm and jr_rmd ended with no answer, and jr_recon's reference keeps RAM macros that synthesis removed, so `make pnr` fails (missed) | every unit | `make pnr` (`pnr-eq-jr_<unit>`) |
| Netlist of `make synth` in one top-level job, and out of reset from unknown state | both pass: the full decision on a 64x64 picture (19 checks) and a rough-only frame, every control output known from the cycle after reset over 24,286 and 21,153 cycles | pass | `make gate-test`, `make gate-reset` |
| Power at the slow corner, from the unit timings scaled by the clock-enable shares | 879 mW (674 mW of it macros, an upper bound), on the design before the gates inside the rough decision and the fetch | none stated | `make power` |
| Run time of `.ci/run` on 8 cores | 20.3 minutes, 126.7 CPU minutes, with one equivalence proof running beside it | 30 minutes | `make ci` |
| Formal proofs (scoreboard, slot FIFO order, coder range) | 3 of 3 proved, unbounded | all | `make formal` |
| Planted faults caught | 27 of 30 killed, 2 proved equivalent, 1 waived (fault 27, with its reason in `dv/mutants/survivors.txt`) | 30, at most two waived, each with a reason | `make mutants-report` after `make mutant-<id>` for every row |
| Line and branch coverage of the RTL in the unit tests, and the test plan's cover points in the top-level tests | lines 98.7%, branches 97.2%, 26 of 27 cover points hit (a transform-skip TU waits for the trial) | 90% and every cover point (missed) | `make coverage` after `make test` |

Not measured yet: line and branch coverage of the top-level tests. The power figure has no clock tree, and the macro libraries charge every clock edge whether or not a macro is selected. The misses and their reasons are in [doc/known_issues.rst](doc/known_issues.rst).
