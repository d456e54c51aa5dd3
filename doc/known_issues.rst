Known issues
============

Each line is a feature not built yet, a target not met, or a test that fails, with its reason. Tests listed in ``dv/known_failures.txt`` run in CI but do not fail it, and the test summary counts them as known failures.

.. list-table::
   :header-rows: 1

   * - Item
     - Kind
     - Reason
   * - The checks of the hard bit allowance and the coder allowance
     - not built
     - Stage 2 can refuse a TU's residual (cbf 0, reconstruction equal to the prediction, QpY and cu_qp_delta following), code a CTU minimally, and count each CTU's coder cycles exactly from the coder's cost table. Nothing decides a drop yet: the bit bound with adapted states, the start and quadrant charges, the frame room in jr_rc and the coder budget register (``JOB_CODER_BUDGET``) are not built, jr_rc never marks a CTU minimal, and the REC_CTU ``bound`` field is written as 0. The algorithm document fixes the rules and the reference model implements them as options.
   * - A per-TU drop before reconstruction
     - design gap
     - jr_recon takes a TU's keep verdict with its first CG, but the TU's bound needs all of its levels, last CG first. jr_recon must hold a reconstruction-pass TU until the verdict comes, which lengthens that pass's TU latency.
   * - ``test-top-rc-tight-416x240``, ``-200x120``, ``-nxn``, ``test-top-rc-noise-qp22``, ``test-top-rc-coder-qp0``, ``-coder-qp22``, ``test-top-rc-qg1-allow`` and ``-qg2-allow``
     - failing tests, listed in ``dv/known_failures.txt``
     - They run the model with its allowances on, and the RTL drops nothing. The tight-cap frames end 10% to 17% over their caps, and the coder-allowance tests take up to 33,041 coder cycles per CTU where the model keeps 5,191.
   * - Frame sizes within 5% of target
     - target missed
     - ``make test-top-frame-sizes`` (two passes, allowances off) puts 26 of 48 frames within 5% and none over its cap. Noise frames end 34% to 63% under target, because the coder floor holds them at the job QP plus 12, and six of the 16 one- and two-CTU frames end 10% to 19% under. With both allowances on, the model keeps every frame within its cap but only 8 of 48 within 5%, because the 3/2 emulation factor on the CTU's whole bound and the all-NxN charge of undecided quadrants leave too little room under a cap one eighth above target.
   * - The cap with very tight caps
     - specification limit
     - The cap is only guaranteed when it covers the frame's minimal coding with the 3/2 factor (7,126 bits for 416x240 in one slice). ``test-top-rc-tight-nxn`` sets 1,490 bits, and the model's frame fits only because its real minimal frame is 952 bits.
   * - Rate-control ratios
     - differs from the architecture
     - The architecture names a reciprocal table for the ratios. jr_rc takes every ratio as a difference of log2 values from a table instead, which also needs no divider (algorithm document, Rate control).
   * - Stage-2 cycles with the full decision
     - target missed
     - The four levels issue interleaved in dependency order, and a full decided CTU takes 11,820 to 13,882 stage-2 cycles against 6,400 (``make test-top-decision-64`` and the directed tests). In the decision-pass unit testbench, whose datapath stand-in has TU latencies of 14, 26, 66 and 226 cycles, decided CTUs take 9,813 to 14,188 cycles, and about 8,000 of them are idle: in about 5,900 no PU is ready although fewer than three are in flight, in about 1,650 the three PUs in flight fill the window, and in about 480 the window holds back a ready PU (``stage2 use`` lines, ``make test-unit-rdo`` with ``+verbose``). PUs retire in issue order, so a 4x4 PU issued behind a 32x32 PU and its 64x64 union is marked decided only when that PU retires. The reconstruction pass of a quadrant already starts as soon as the quadrant is decided and takes the datapath at every TU boundary, but in an all-4x4 CTU 224 of the 255 z-order links read the TU before them, so at 23 cycles a link quadrant 3 leaves a tail of about 1,318 cycles, where 700 to 1,100 needs a link of 13 to 16 cycles.
   * - ``test-top-decision-all4x4``, ``-all4x4-c4``, ``-all8x8``, ``-all8x8-c4``, ``-all4x4-ts``, ``-all4x4-ts-c4``, ``-cutoff``, ``-seeds``, ``test-top-decision-budget`` and ``test-top-cycle-targets-decision``
     - failing tests, listed in ``dv/known_failures.txt``
     - They hold every CTU to 6,400 stage-2 cycles and fail on the miss above. Their comparisons with the model and the decoder pass. ``test-top-decision-budget`` runs at the default work budget, where no full CTU's plan fits, so it fails on the check that at least one CTU's stage-2 cycles were held to its plan.
   * - The work limit does not bound stage 2
     - target missed
     - jr_rdo_plan plans every CTU from data alone and the decision pass applies the plan, equal to the model's on every CTU. The chain constant of today's schedule is 6,392 cycles (algorithm document, Decision schedule), so a full CTU plans 8,440 cycles even with one candidate per PU, above the default budget of 6,336. At the register's default, every full CTU therefore keeps one candidate per PU, which costs picture quality (9.89% BD-rate in the model at the earlier constant of 4,111, ``make model-bdrate`` with ``--work-limit 1``; not measured at 6,392). The testbench writes the largest budget, so that the default tests run every candidate.
   * - Early termination and the transform-skip trial
     - not built
     - Their rules are fixed in the algorithm document and the model implements them as options. The exact stop saves rate and comparison work in jr_rate, not issue cycles.
   * - BD-rate at most 3.0% against the exhaustive 35-mode full RDO
     - target missed
     - No measured set reaches 3.0% (algorithm document, Measured choices). The adopted set, same-depth references, measures 4.89% with SAO (``make model-bdrate``, without the work limit). The best set, with the missing most probable modes added, measured 4.12%.
   * - TU latency of the transform path
     - target missed
     - ``make test-unit-xfm`` measures 13, 34, 82 and 274 cycles for 4x4 to 32x32 against whole-TU budgets of 16, 28, 70 and 230 with prediction and reconstruction. Exact sign hiding holds a TU until its last group is quantized, and the inverse transform needs every group before its first block.
   * - Coder and stage-3 cycles per CTU
     - target missed
     - The coder now hands the arithmetic coder a step in every counted cycle but the three of the CTU start, so only the coder allowance can bound a busy CTU. ``test-top-frame-basic`` takes 7,932 coder and 7,936 stage-3 cycles (10,359 bins), noise at QP 0 27,377 coder cycles, noise at QP 22 17,615, and ``test-top-sao-frame-416x240`` up to 7,554 stage-3 cycles.
   * - ``test-top-cycle-targets-rough``, ``test-top-stage3-qp0`` and ``test-top-stage3-decision-64``
     - failing tests, listed in ``dv/known_failures.txt``
     - They hold every CTU to 6,400 coder or stage-3 cycles and fail on the miss above.
   * - Escape codes below the rated bypass rate
     - weakness
     - Each coeff_abs_level_remaining and each SAO offset starts a step of its own, so escape-heavy data runs below four bypass bins a cycle (noise at QP 0: 70,896 bins in 27,374 steps).
   * - Stage-3 figure of the testbench
     - test weakness
     - The testbench's stage-3 figure runs to the coder's feedback for the CTU, which comes with or after its last bin, so it can only read high.
   * - SAO decision point
     - weakness
     - The loop filter hands the SAO parameters to the coder at most 1,180 cycles after it accepts a CTU, within the specified D_max of 1,200 but above the aim of about 1,000.
   * - Byte-limited dependent slice segments
     - partly built
     - The coder ends a segment before a CTU from the segment's exact size and the CTU's REC_CTU bound, and jr_nal flags an over-limit segment. Stage 2 does not compute the bound yet and writes it as 0, so multi-CTU segments pass the limit and OVERSIZE_SEG fires on ordinary frames. The model now decides breaks with the specified bound (the final bound of the hard bit allowance with the 3/2 factor), and the segment and allowance tests check every coded CTU against its REC_CTU bound. With that bound, mandelbrot at 416x240, QP 32 and a 1,400-byte limit splits into segments of 548 to 993 bytes, so segments end well short of the limit.
   * - ``test-top-seg-mid-row``, ``-small``, ``-merge``, ``-noise`` and ``-slices``
     - failing tests, listed in ``dv/known_failures.txt``
     - The segment lists of the RTL and the model differ while the RTL's bound is 0, and every CTU fails the check against its bound.
   * - ``test-top-work-qp0-c4``, ``-qp22-c4``, ``-seeds-qp0-c4`` and ``-seeds-qp22-c4``
     - failing tests, listed in ``dv/known_failures.txt``
     - They hold every CTU whose plan fits the default budget to 6,400 stage-2 cycles, and the stage does not finish within its plan (see the stage-2 item).
   * - Clock enables in at most 40% of register-cycles
     - target missed
     - ``make clock-enable`` measured 42.4% on the design before the last merges and was not rerun. The rough-only 416x240 frame alone measures 48.7%, because the rough decision is busy in 97% of its cycles, so more idle time cannot reach the target. It needs clock gating inside the units that synthesis builds and the simulation counts. The coder keeps its clock while it waits for the SAO parameters, which is worth at most about one point.
   * - Synthesis timing at 400 MHz
     - target missed
     - ``make synth`` on the design with the rate-control, NAL and coder-count changes but before the issue-side split and the edge-copier idle fix gives 1,995,305 cells, 375,520 um2 and a worst slack of -210 ps (per-unit table in the implementation document). The worst path is in jr_rdo_count, from ``c2_walk_r`` to ``body_sum_r``, where sixteen Rice-chain steps and their sum share a cycle. It needs the chain built as a prefix over small functions of the Rice parameter. A second run put -95 ps in jr_rdo_score's stage A (the queue-head multiplexer, the bin-cost look-ups and up to ten chroma cbf costs in one cycle), which needs the scorer's timing changed with the decision schedule and the model. Between units, jr_rdo's ``o_cand_release`` misses by 41 ps, the neighbour data into jr_pred by 29 ps, the transpose store of jr_xfm by 27 ps and jr_nal's idle into the frame-idle term by 17 ps. jr_rc and jr_nal now meet timing.
   * - Power figure
     - stale
     - ``make power`` (1,204 mW) was last run with the clock enables of the earlier design, before units idled inside a frame.
   * - Layout and timing sign-off
     - not run
     - The router has not been run, and no equivalence check or gate-level test has been made.
   * - The macro configuration of the RAM wrappers
     - not tested
     - The wrappers map arrays onto the PDK's macros only for synthesis. Simulation and the CI checks use their behavioural arrays.
   * - Out-of-range array reads that the design check reports
     - weakness
     - ``make elab`` still warns of reads that can pass the end of an array in jr_ram_sp, jr_ram_1r1w, jr_fifo, jr_rmd_lane_dir, jr_rmd_lane_ang, jr_rmd_decide, jr_ctx_init, jr_rdo (the depth line), jr_rdo_count, and the loop filter's jr_lf_sao_dec, jr_lf_sao_stat, jr_lf_sao_walk, jr_lf_out and jr_lf_wb.
   * - Line and branch coverage
     - target missed
     - ``make coverage`` counts lines and branches in the unit tests only, because counting them in the top-level build takes that build about four times as long. It measures 98.6% of lines and 97.6% of branches there, but three of the 27 cover points are never hit: a CTU coded minimally (nothing marks one yet), a 16-beat read burst, and a transform-skip TU. ``coverage`` stands in ``dv/known_failures.txt``.
   * - Unit testbenches with their own C references
     - rule broken
     - The unit testbenches of jr_pred, jr_recon and jr_rdo still take their expected values from C reimplementations of their own. jr_xfm, jr_rc, jr_rdo_plan, jr_rmd, jr_lf and jr_cabac use the model.
   * - SAO parameters of a two-pass frame in the testbench
     - test weakness
     - The SAO monitor skips first-pass descriptors but not their SAO sets, so it would pair them wrongly on a two-pass frame with SAO on.
   * - Planted faults that survive their unit tests
     - test weakness
     - Faults 6 and 11 are now killed by a check of each rough-decision lane's own ports, and fault 17 by a bound on the chroma beats the fetch tile writer holds back. Faults 26 and 29 are proved equivalent with Yosys's equivalence passes, five cycles deep, rather than with eqy, whose partitioned runs on faults 27 and 29 did not finish; the proof of 29 takes about 17 of its 30 minutes, so both are also listed as survivors in case a proof runs out of time. Fault 3 is reachable: at 416x56 the chroma walk of every CTU ends on a skipped 8x8 CU outside the picture, and ``test-top-decision-edge`` codes that case, but with the fault applied in a copy it still passes its 38 checks, so the fault survives it too and whether it can change an output is not known. Fault 27 is undecided: the equivalence passes proved about 3,200 of 17,587 points in 30 minutes. The list with reasons is ``dv/mutants/survivors.txt``.
   * - Rough-decision interval at the top level
     - not held
     - The rough decision's 4,096-cycle interval is reported per CTU, but stage 2 and the coder are slower, so no CTU runs back to back and the interval is held only in ``make test-unit-rmd``.
   * - Unit idle check of jr_recon and the idle test
     - test weakness
     - jr_recon's idle check holds only between frames in fine-decision frames, because decision-pass blocks never complete a block count. ``test-top-unit-idle`` runs one rough-only CTU.
   * - The segment break at the top level
     - not tested
     - The coder unit test now codes dependent-segment breaks in mid-row, merges across segment edges and an over-limit segment against the model, but no passing top-level test codes a break, because the top-level segment tests fail on the RTL's bound of 0. The segment check costs 7 cycles per CTU under a byte limit, and the coder counts its drain wait in the stage-3 figure.
   * - Code and size of the decision issue side and the coder walker
     - weakness
     - jr_rdo_issue and jr_cabac_walk are about 800 lines each, past the 600-line guideline, and the scorer's forwarding of left and above neighbours can no longer be reached now that a PU issues only after its neighbours are decided. The edge capture of jr_recon_sd holds three PUs in flight, and its area has not been measured.
   * - Top-level tests in the other shipped builds
     - partly tested
     - Each build other than the default now runs testsrc2, mandelbrot and noise pictures from 64x64 to 416x240 in its own format with the full decision and SAO, the job-queue and abort tests, and a limits test, and every picture, job and abort test passes. The interrupt, unit-enable and reset tests still run only in the default build.
   * - ``test-top-limits-b8w1920c2``, ``-b10w1920c4`` and ``-b8w4096c3``
     - failing tests, listed in ``dv/known_failures.txt``
     - A frame of MAX_PIC_WIDTH by 16 samples (the stripes picture, full decision, SAO on) decodes to the block's reconstruction and equals the model, but the block writes reconstruction bytes outside the picture: the guard bytes right of the rows or below the last row are changed, in luma or chroma, in every build. Jobs wider than the build's limit and P010 in an 8-bit build are refused as specified. Which writes land outside has not been traced.
   * - Rough MPM lists of PUs outside the picture
     - weakness
     - The model treats the left and above PUs of the same CTU as available for a PU that starts outside the picture, and the RTL does not. Those candidates are never used, so the rough-decision unit test compares candidates only for PUs that start inside the picture.
   * - Valid chain of the rough-decision lanes
     - weakness
     - Each lane's SATD valid chain drives nothing, so a stray valid after reset or abort never reaches an output. The unit test watches the lanes' own ports to catch it. An assertion tying each lane's prediction valid to its token, or the removal of the chain, is not done.
   * - Run time of ``make ci``
     - target missed
     - A clean clone's ``make test`` took 49 minutes on the eight-core machine, most of it in the four top-level testbench builds, and ``make mutants`` 10 minutes, so the whole check takes over an hour against the half-hour aim.
   * - RING_SPACE after a write to RING_THRESH alone
     - specification gap
     - The register document does not say whether a write to RING_THRESH alone can raise RING_SPACE, so no test covers it.
