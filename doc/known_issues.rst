Known issues
============

Each line is a feature not built yet, a target not met, or a test that fails, with its reason. Tests listed in ``dv/known_failures.txt`` run in CI but do not fail it, and the test summary counts them as known failures.

.. list-table::
   :header-rows: 1

   * - Item
     - Kind
     - Reason
   * - The checks of the hard bit allowance and the coder allowance
     - partly built
     - Stage 2 can refuse a TU's residual (cbf 0, reconstruction equal to the prediction, QpY and cu_qp_delta following), code a CTU minimally, count each CTU's coder cycles exactly from the coder's cost table, and now writes each CTU's final bound into the REC_CTU ``bound`` field (jr_rdo_allow, unit-tested against a C count of its own in ``make test-unit-rdo``). jr_rc works out the coder budget from ``JOB_CODER_BUDGET``, but jr_rdo has no input for it yet. Nothing decides a drop: the per-TU checks against the per-CTU limit, the frame room and the coder budget, the start and quadrant charges, and the frame room in jr_rc are not built, and jr_rc never marks a CTU minimal. The frame room also needs the coder's count of the frame's bits and the parameter sets' size, which the coder does not report yet.
   * - A per-TU drop before reconstruction
     - design gap
     - jr_recon takes a TU's keep verdict with its first CG, but the TU's bound needs all of its levels, last CG first. jr_recon must hold a reconstruction-pass TU until the verdict comes, which lengthens that pass's TU latency. The final bound is worked out by a walk over the CTU's ring words after they are written, which gives no verdict before reconstruction, so the per-TU charge has to be counted as the levels come out of the quantizer.
   * - Stage-2 cycles of the bound's walk
     - target missed
     - A CTU closes only when jr_rdo_allow's walk has caught up with its last ring word, at about one regular bin a cycle, so a busy CTU now spends about its coder cycles in stage 2 even with the rough-only decision. ``make test-top-frame-basic`` takes 8,209 stage-2 cycles on its CTU of 10,359 bins (1,213 before the walk), and ``make test-top-frame-416x240`` up to 6,619 against 6,400. The coder allowance would bound the walk with the coder, and a bound counted per TU as the levels leave the quantizer would take the walk out of the CTU's close. jr_rdo_allow holds a 512-word copy of the ring words, 27,288 cells and 9,121 um2 when synthesized alone.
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
     - The four levels issue interleaved in dependency order, each level with one cursor per quadrant, and a full decided CTU takes 10,561 to 13,064 stage-2 cycles against 6,400 (12,147 in ``make test-top-decision-64``, and the directed decision tests). In the decision-pass unit testbench, decided CTUs take 8,547 to 13,055 cycles at RDO_CAND 3 (``make test-unit-rdo`` with ``+verbose``, which prints the idle cycles by cause). The largest idle cause is now the window of three PUs in flight, which jr_recon_sd's three capture contexts set: about 4,600 cycles a CTU with the window full, 3,208 of them holding back a ready PU. A copy of the picker with a window of 4 brought the unit testbench's mean from 11,228 to 10,160 cycles, and one of 6 to 9,684. The datapath also returns TU results in issue order, which ties every short link to the long TUs ahead of it. The schedule model of one lane (``scripts/stage2_schedule.py --lanes 1 --in-flight 3 --links measured --recon-link 23``) gives 11,704 cycles at RDO_CAND 3, 9,592 if results could return in any order, and still 7,755 with the TU latency targets as well, so no change to the issue side alone reaches 6,400. In all-4x4 CTUs the reconstruction of a quadrant takes 1,400 to 2,500 cycles and quadrant 3 leaves a tail of about 940 cycles after it is decided.
   * - ``test-top-decision-all4x4``, ``-all4x4-c4``, ``-all8x8``, ``-all8x8-c4``, ``-all4x4-ts``, ``-all4x4-ts-c4``, ``-cutoff``, ``-seeds``, ``test-top-decision-budget`` and ``test-top-cycle-targets-decision``
     - failing tests, listed in ``dv/known_failures.txt``
     - They hold every CTU to 6,400 stage-2 cycles and fail on the miss above. Their comparisons with the model and the decoder pass. ``test-top-decision-budget`` runs at the default work budget, where no full CTU's plan fits, so it fails on the check that at least one CTU's stage-2 cycles were held to its plan.
   * - ``test-top-lanes-order-bits`` and ``-order-coder``
     - failing tests, listed in ``dv/known_failures.txt``
     - Stage 2 decides no drop yet (see the allowance items above), so every run codes the ``interleave`` picture as the model does without the allowance (10,696 bits against the cap of 9,000 in ``-order-bits``), and all four CTU records differ from the model's. In the first CTU under a coder budget of 1,000 cycles, the model keeps the 16x16 CU at (0, 0) and drops the luma residual of the 8x8 CU after it at (16, 0), which the block codes with 17 levels. The three memory settings give equal records, and the model's drops and the mixed CTUs are there, so the tests will check the order of the drops once stage 2 makes them.
   * - ``test-top-lanes-quads32``, ``-quads32-c4`` and ``-win64-c4``
     - failing tests, listed in ``dv/known_failures.txt``
     - They hold every CTU to 6,400 stage-2 cycles and fail on the miss of the stage-2 item above. The two CTUs of four 32x32 CUs take 11,523 and 11,395 cycles (12,471 and 12,279 in RDO_CAND 4). In ``-win64-c4`` the CTU where the 64x64 CU wins over quadrants of 64 NxN CUs takes 13,301 cycles, the most of the picture's twelve CTUs (11,524 to 12,620 for the others). The comparisons with the model and the decoder pass.
   * - The work limit does not bound stage 2
     - target missed
     - jr_rdo_plan plans every CTU from data alone and the decision pass applies the plan, equal to the model's on every CTU. The chain constant of the plan is 6,392 cycles (algorithm document, Decision schedule), so a full CTU plans 8,440 cycles even with one candidate per PU, above the default budget of 6,336. At the register's default, every full CTU therefore keeps one candidate per PU, which costs picture quality (9.89% BD-rate in the model at the earlier constant of 4,111, ``make model-bdrate`` with ``--work-limit 1``; not measured at 6,392). The testbench writes the largest budget, so that the default tests run every candidate. The schedule model now gives up to 7,671 stall and tail cycles at one candidate per PU, so the constant no longer covers the worst case. It was left as it is, because changing it changes the plan of every CTU at the picture edge in the RTL and the model together.
   * - Worst case of the two-lane stage-2 schedule
     - target missed in the plan
     - The schedule model of the two lanes at the link targets (``make stage2-schedule``) gives a worst case of 5,946 cycles at RDO_CAND 2, 6,623 at RDO_CAND 3 and 7,257 at RDO_CAND 4 (6,658 and 7,335 with transform skip), against 6,400. The worst CTU has 32x32 CUs in quadrants 0 to 2, whose chroma decision and reconstruction load the large lane during the decision, and a winning 64x64 CU, whose tail is 1,646 cycles. With every quadrant of NxN CUs the figures are 5,846 and 6,620 cycles at RDO_CAND 3 and 4. The winning tail rests on a 32x32 reconstruction link of 226 cycles, which no target sets yet. With the model's stall and tail constants, ``W`` of a full CTU of the default build is 6,862 cycles, above the default budget of 6,336 (algorithm document, Decision schedule).
   * - Early termination and the transform-skip trial
     - not built
     - Their rules are fixed in the algorithm document and the model implements them as options. The exact stop saves rate and comparison work in jr_rate, not issue cycles.
   * - BD-rate at most 3.0% against the exhaustive 35-mode full RDO
     - target missed
     - No set that fits the cycle budget reaches 3.0% (algorithm document, Measured choices). The adopted set, same-depth references, measures 4.89% with SAO (``make model-bdrate``, without the work limit). The model splits that into the loss of the rough lists (2.21%) and of the same-depth references (2.49%), and about 0.2% for the rest of the block's decision. The only set measured below 3.0% (2.63%) reads the decided CUs at every level and adds three MPMs, and the schedule model gives it 15,815 stage-2 cycles.
   * - Noise of the BD-rate figure
     - weakness
     - The mean over the four pictures of ``make model-bdrate`` moves by 0.2% to 0.4% (standard error of a change) between options that change little, and single pictures by up to 1.2%, so changes below about 0.5% are not results. ``make model-bdrate-wide`` runs eight pictures for such comparisons, and its figure is not the target's.
   * - TU latency of the transform path
     - target missed
     - ``make test-unit-xfm`` measures 11, 34, 82 and 274 cycles for 4x4 to 32x32 against whole-TU budgets of 16, 28, 70 and 230 with prediction and reconstruction. Exact sign hiding holds a TU until its last group is quantized, and the inverse transform needs every group before its first block. The 4x4 link of the reconstruction pass (one TU's command to the command of the TU that reads it) is 16 cycles, down from 23: jr_pred skips a stage for a 4x4 TU after an idle cycle, the direct forward path lost two registers, and jr_recon reports a direct-path 4x4 block done with its levels, four cycles before its write, while its edge store forwards the late write. The links of 8x8 to 32x32 TUs are 43, 91 and 283 cycles.
   * - Early block report of jr_recon
     - weakness
     - The early report is safe only while the next TU's reference read comes at least three cycles after the block done. Today jr_rdo's two registers and jr_pred's first stage give that, but no assertion checks it across the units. jr_pred's short 4x4 path applies only after a cycle without a command, so a Cr TB right behind its Cb TB takes 9 cycles.
   * - Coder and stage-3 cycles per CTU
     - target missed
     - The coder now hands the arithmetic coder a step in every counted cycle but the three of the CTU start, so only the coder allowance can bound a busy CTU. ``test-top-frame-basic`` takes 7,932 coder and 7,933 stage-3 cycles (10,359 bins), noise at QP 0 27,377 coder cycles, noise at QP 22 17,615, and ``test-top-sao-frame-416x240`` up to 7,553 stage-3 cycles.
   * - ``test-top-cycle-targets-rough``, ``test-top-stage3-qp0`` and ``test-top-stage3-decision-64``
     - failing tests, listed in ``dv/known_failures.txt``
     - They hold every CTU to 6,400 coder or stage-3 cycles and fail on the miss above.
   * - Bypass strings not measured at the top level
     - not measured
     - The bypass bins of consecutive elements now share steps, four bins a step (implementation document, Coder bypass strings). Before that change noise at QP 0 took 70,896 bins in 27,374 steps, 2.59 bins a step (``test-top-frame-qp0``), and noise at QP 22 17,615 coder cycles (``test-top-frame-qp22``). The top-level tests have not been run on the new coder, so its figures on noise and the cycle-target tests above are not known yet. Its new paths have not been through synthesis either.
   * - SAO decision point
     - weakness
     - The loop filter hands the SAO parameters to the coder at most 1,180 cycles after it accepts a CTU, within the specified D_max of 1,200 but above the aim of about 1,000.
   * - Segment fill under a byte limit
     - weakness
     - The coder ends a segment before a CTU from the segment's exact size and the CTU's REC_CTU bound, which stage 2 now writes, and the five segment tests (``make test-top-seg-mid-row``, ``-small``, ``-merge``, ``-noise`` and ``-slices``) equal the model and hold every coded CTU within its bound. The bound is the final bound of the hard bit allowance with the 3/2 factor, so segments end well short of the limit: mandelbrot at 416x240, QP 32 and a 1,400-byte limit splits into segments of 548 to 993 bytes in the model. The segment check costs 7 cycles per CTU under a byte limit, and the coder counts its drain wait in the stage-3 figure.
   * - ``test-top-work-qp0-c4``, ``-qp22-c4``, ``-seeds-qp0-c4`` and ``-seeds-qp22-c4``
     - failing tests, listed in ``dv/known_failures.txt``
     - They hold every CTU whose plan fits the default budget to 6,400 stage-2 cycles, and the stage does not finish within its plan (see the stage-2 item).
   * - Register counts of the clock-enable figure
     - weakness
     - ``make clock-enable`` (33.2%) counts the register groups behind the gates inside the rough decision and the fetch at their declared widths, and synthesis keeps about 1,950 fewer registers in them, so the figure reads about half a point low. The gates' enables are new timing paths that only the whole-design synthesis times, and the design check now names them among its warnings of gated blocks that read registers of the same clock edge, the class that the unit gates already raise.
   * - Synthesis timing at 400 MHz
     - target missed
     - ``make synth`` on the design with the rate-control, NAL and coder-count changes but before the issue-side split and the edge-copier idle fix gives 1,995,305 cells, 375,520 um2 and a worst slack of -210 ps (per-unit table in the implementation document). The worst path is in jr_rdo_count, from ``c2_walk_r`` to ``body_sum_r``, where sixteen Rice-chain steps and their sum share a cycle. It needs the chain built as a prefix over small functions of the Rice parameter. A second run put -95 ps in jr_rdo_score's stage A (the queue-head multiplexer, the bin-cost look-ups and up to ten chroma cbf costs in one cycle), which needs the scorer's timing changed with the decision schedule and the model. Between units, jr_rdo's ``o_cand_release`` misses by 41 ps, the neighbour data into jr_pred by 29 ps, the transpose store of jr_xfm by 27 ps and jr_nal's idle into the frame-idle term by 17 ps. jr_rc and jr_nal now meet timing.
   * - Power figure
     - not current
     - ``make power`` (879 mW) was run on the design before the gates inside the rough decision and the fetch and before the allowance bound, with that design's clock enables. It scales each unit by its own gate only, so the gates inside the units would not show in it even on a new run.
   * - Layout and timing sign-off
     - not run
     - The router has not been run, and no equivalence check or gate-level test has been made.
   * - The macro configuration of the RAM wrappers
     - not tested
     - The wrappers map arrays onto the PDK's macros only for synthesis. Simulation and the CI checks use their behavioural arrays.
   * - Writes by an index wider than its array
     - weakness
     - ``make elab`` reports no read that can pass the end of an array in any of the four builds. Its list of where simulators and synthesis may differ still names writes whose index has more bits than the array needs: the context sets of jr_ctx_init, jr_rdo_allow and jr_cabac_bac, the first three band windows of jr_lf_sao_dec, and the candidate lists of jr_rdo_plan in the 1920 builds. Each of these writes stands under a bound check or is only made by indexes that fit, but the check cannot see it. A behavioural RAM read past the last word now gives zero and fails an assertion, where the macros would give another word.
   * - Flop array over 4,096 bits in the SAO walk
     - rule broken
     - The SAO statistics walk keeps its three rotating block rows in 8,160 bits of flops (``row_buf_r`` in jr_lf_sao_walk), because each group reads up to four blocks of each of the three rows in one cycle. The synthesis script keeps its flop-memory limit raised to 8,192 bits for it, and a synthesis run with the default limit stops on it. A RAM version would bank each row by block column (four banks of five 160-bit words, read beside two writes a cycle), which the smallest one-read one-write macro (32 words) fits poorly.
   * - Top-level tests after the left-column RAM of the loop filter
     - not run
     - The loop filter's left-column store and the bounded reads were checked by ``make test-unit-lf`` (45 passed; longest CTU 2,138 cycles against 3,500, SAO decision at most 1,180 cycles after the CTU against 1,200, and every case's cycles, longest CTU, SAO decision point and changed samples the same as before the change), ``make test-unit-rmd``, ``-cabac``, ``-rdo``, ``-rdo_plan``, ``make formal``, ``make lint`` and ``make elab``. The top-level builds of the simulator were stopped twice by the machine running out of memory, so ``test-top-frame-basic``, ``-sao-frame-basic``, ``-sao-merge``, ``-sao-frame-416x240``, ``-decision-64`` and ``-sao-b8w1920c2`` have not run on this change, and the loop filter's cycles per CTU and SAO decision point have not been measured at the top level since.
   * - Area of jr_recon
     - weakness
     - jr_recon takes 115,929 um2 and 381 macros when synthesized alone (implementation document, Area of jr_recon). The recon CTU buffer and the block queue sit on 160 small fakeregfile_32x46 macros where 30 fakeregfile_128x64 would do, because the RAM wrappers pick the shape that wastes the fewest bits rather than the smallest area. The four same-depth level stores take 128 macros where one store addressed by level would take 64, and the edge capture of jr_recon_sd is 7,680 bits of flops that two small RAMs could hold. Together these would save about 13,200 um2 and 188 macros. They wait for the two-lane split of the jr_recon datapath.
   * - Line and branch coverage
     - target missed
     - ``make coverage`` counts lines and branches in the unit tests only, because counting them in the top-level build takes that build about four times as long. It measures 98.6% of lines and 97.1% of branches there, but two of the 27 cover points are never hit: a CTU coded minimally (nothing marks one yet) and a transform-skip TU (the trial is not built). The 16-beat read burst of the earlier plan is now the fetch's longest burst of 8 beats, which the tests reach. ``coverage`` stands in ``dv/known_failures.txt``.
   * - Unit testbench of jr_rdo with its own C reference
     - rule broken
     - The unit testbench of jr_rdo still takes its expected values from a C reimplementation of its own, and so does its check of the new REC_CTU bound. jr_pred, jr_recon, jr_xfm, jr_rc, jr_rdo_plan, jr_rmd, jr_lf and jr_cabac use the model.
   * - Planted faults that survive their unit tests
     - test weakness
     - Fault 3 is now killed by a check in the jr_rdo unit testbench that no decision-pass chroma TU goes out twice in a CTU (the fault issues an extra chroma decision on edge CTUs, which costs about 130 stage-2 cycles but changes no record). Faults 26 and 29 are proved equivalent with Yosys's equivalence passes, five cycles deep, rather than with eqy, whose partitioned runs on faults 27 and 29 did not finish; both are also listed as survivors in case a proof runs out of its 30 minutes. The proof of 29 now also reads the clock-gate wrapper, because jr_rmd_decide holds clock gates of its own. Fault 27 is undecided: the equivalence passes proved about 3,200 of 17,587 points in 30 minutes. The list with reasons is ``dv/mutants/survivors.txt``.
   * - Chroma TUs issued again after a roll-back
     - weakness
     - After a roll-back the decision pass issues the chroma TUs of the top two 32x32 CUs again (16 repeated TUs in CTU 5 of the jr_rdo unit testbench's 256x128 frame), which costs stage-2 cycles. The new check of repeated chroma TUs lets repeats after a roll-back pass, so it does not catch this.
   * - Rough-decision cycles of a CTU that finds the stage idle
     - target missed
     - Back to back, each CTU's rough figure is 4,096 cycles after the previous CTU's output. A CTU that finds the rough decision idle (the first CTU of a frame, or one handed over more than 32 cycles after the stage's previous output) takes 4,135 cycles from its handover to its output, and the stage's cycles for such a CTU are that latency. ``make test-top-rough-416x240`` finds 4 of 28 CTUs at 4,135 (CTUs 0, 2, 3 and 20) against 4,096 with the testbench's allowance of 32 cycles. ``make test-unit-rmd`` holds the interval alone.
   * - ``test-top-rough-416x240``
     - failing test, listed in ``dv/known_failures.txt``
     - It holds every CTU to the rough decision's 4,096 cycles and fails on the miss above.
   * - Unit idle check of jr_recon and the idle test
     - test weakness
     - jr_recon's idle check holds only between frames in fine-decision frames, because decision-pass blocks never complete a block count. ``test-top-unit-idle`` runs one rough-only CTU.
   * - Code size of stage-2 units, and the scorer's forwarding
     - weakness
     - jr_rdo_issue is 613 lines and jr_rdo_allow 656 with comments (558 without), past the 600-line guideline, and the scorer's forwarding of left and above neighbours can no longer be reached now that a PU issues only after its neighbours are decided. The edge capture of jr_recon_sd holds three PUs in flight, and its area has not been measured.
   * - Top-level tests in the other shipped builds
     - partly tested
     - Each build other than the default runs testsrc2, mandelbrot and noise pictures from 64x64 to 416x240 in its own format with the full decision and SAO, the job-queue, abort, interrupt, RING_THRESH, unit-enable and reset tests, and a limits test of a MAX_PIC_WIDTH by 16 picture, which the default build also runs on its widest picture (4096 by 16, P010).
   * - Write-bounds check of the testbench
     - test weakness
     - Every strobed byte of a top-level AXI write must land in the stream ring or in the picture rows of the running frame's planes. The planes are read from the block's own frame configuration, so a wrong copy there would be caught only by the guard-byte and reconstruction checks.
   * - Flop arrays over 4,096 bits in the loop filter
     - rule not met
     - The loop filter keeps its left CTU's columns in a 4,560-bit flop array (``left_r`` in jr_lf_out) and the SAO walk keeps an 8,160-bit row buffer in flops (``row_buf_r`` in jr_lf_sao_walk), and synthesis raises its flop-memory limit to 8,192 bits for them. Both belong behind the RAM wrappers, banked by the rows that are read together.
   * - Out-of-range array reads named by the design check
     - weakness
     - ``make elab`` names 35 to 40 reads per build whose index is wider than its array (the RAM wrappers and the FIFO at depths that are not a power of two, the rough decision's lanes and decide, jr_ctx_init, jr_rdo, jr_rdo_count, jr_rdo_allow, jr_regs, the coder and the loop filter's SAO and output modules). Most indexes cannot reach past the end, but none is yet bounded at its cause or checked by an assertion.
   * - Area of jr_recon
     - weakness
     - jr_recon is 116,193 um2 and 381 macros in the last ``make synth``, about 30% of the design. Its inverse-transform matrix stages are the largest part. The recon CTU buffer and the block queue are tiled from many small macros where a few of the larger register-file shape would fit, the four same-depth level stores could share one store addressed by level, and the edge capture of the candidates is held in flops. The RAM wrappers pick the smallest macro shape today, not the one of least area per bit.
   * - Run time of ``make ci``
     - target missed
     - ``make ci`` on a clean clone took 60.3 minutes on 8 cores and 300 CPU minutes, against the aim of half an hour (``.ci/run``, with the machine otherwise lightly loaded for its first half). The four testbench builds took 12.6 minutes side by side (about 8.5 CPU minutes each, where the old build's single test function alone ran over 24 CPU minutes without finishing), the 145 top-level tests 48 CPU minutes, the 17 unit tests 102 and the 30 planted faults 112, because every unit test and every planted fault compiles its own testbench with coverage. ``test-unit-recon`` alone took 36 minutes. That run was in list order, and ``dv/job_times.txt`` now holds its times, so the next run starts the slowest jobs first. On 2 cores the same work would take about two and a half hours, past CI's limit, so the unit-test builds must be shared between a unit's test and its planted faults, and the slowest unit tests made cheaper, before the project can run on such a machine.
   * - APB read phase check
     - test weakness
     - The check that read data belongs to the access phase compares IRQ_STATUS with ``o_irq``, so it sees the phase only on a read during which an interrupt rises. ``make test-top-apb-phase`` makes such reads on purpose, and found one in the 96 reads around the four idle aborts and one more in the 10,328 reads through the frame. Other tests meet them only by chance. No planted fault in the register block has shown that the check fails, because the test is written without the RTL.
   * - Unit clocks in an abort pulse
     - test weakness
     - The checker requires every unit clock enable in each abort pulse only with ``+clock_force_checks`` (``test-top-abort-clocks``, ``-abort-slow``, ``-abort-push``), so that the other tests keep their results. Software enables that change between jobs cannot be seen at the ports, because a job that turns any unit off is refused, so ``test-top-unit-en`` checks only that staged changes leave the running and queued jobs as they were.
   * - New control tests in the other builds
     - not run
     - ``test-top-job-mix``, ``-apb-phase``, ``-abort-slow``, ``-abort-push``, ``-abort-clocks``, ``-reset-traffic`` and ``-rough-416x240`` run in the default build only.
