Known issues
============

Each line is a feature not built yet, a target not met, or a test that fails, with its reason. A test listed in ``dv/known_failures.txt`` still runs in CI, and the runner counts it as a known failure only when its failing checks are exactly the ones its line names (verification document, Known failures). Any other failing check fails CI as in every other test.

.. list-table::
   :header-rows: 1

   * - Item
     - Kind
     - Reason
   * - The checks of the hard bit allowance and the coder allowance
     - partly built
     - Stage 2 can refuse a TU's residual (cbf 0, reconstruction equal to the prediction, QpY and cu_qp_delta following), code a CTU minimally, count each CTU's coder cycles exactly from the coder's cost table, and now writes each CTU's final bound into the REC_CTU ``bound`` field (jr_rdo_allow, unit-tested against a C count of its own in ``make test-unit-rdo``). jr_rc works out the coder budget from ``JOB_CODER_BUDGET``, but jr_rdo has no input for it yet. jr_rc forms each CTU's frame room and hands stage 2 the allowance and the minimal mark (algorithm document, Frame room), equal to the model's in ``make test-unit-rc``. Nothing in stage 2 decides a drop against that allowance yet: the per-TU checks against the per-CTU limit, the frame room and the coder budget, and the start and quadrant charges, are not built.
   * - A per-TU drop before reconstruction
     - design gap
     - jr_recon takes a TU's keep verdict with its first CG, but the TU's bound needs all of its levels, last CG first. jr_recon must hold a reconstruction-pass TU until the verdict comes, which lengthens that pass's TU latency. The final bound is worked out by a walk over the CTU's ring words after they are written, which gives no verdict before reconstruction, so the per-TU charge has to be counted as the levels come out of the quantizer.
   * - Stage-2 cycles of the bound's walk
     - target missed
     - A CTU closes only when jr_rdo_allow's walk has caught up with its last ring word, at about one regular bin a cycle, so a busy CTU now spends about its coder cycles in stage 2 even with the rough-only decision. ``make test-top-frame-basic`` takes 8,209 stage-2 cycles on its CTU of 10,359 bins (1,213 before the walk), and ``make test-top-frame-416x240`` up to 6,619 against 6,400. The coder allowance would bound the walk with the coder, and a bound counted per TU as the levels leave the quantizer would take the walk out of the CTU's close. jr_rdo_allow holds a 512-word copy of the ring words, 27,288 cells and 9,121 um2 when synthesized alone.
   * - ``test-top-rc-tight-416x240``, ``-200x120``, ``test-top-rc-noise-qp22``, ``test-top-rc-coder-qp0``, ``-coder-qp22``, ``test-top-rc-qg1-allow`` and ``-qg2-allow``
     - failing tests, listed in ``dv/known_failures.txt``
     - They run the model with its allowances on, and stage 2 drops nothing, so the comparisons with the model fail and are listed: the stream, the reconstruction, the CTU records, the SAO parameters (``stream``, ``recon``, ``records``, ``sao``) and, in most of them, the reuse figures (``reuse``). Rate control's minimal mark follows the model's: in ``-tight-200x120`` the first six CTUs are minimal in both, and the records differ from CTU 6, the first where the model drops residual. Once the records differ, the room takes stage 2's bounds, so the allowances that rate control hands on differ from the model's too (``allowance``, 27 of 28 in ``-tight-416x240`` and the QG tests, 1 of 8 in ``-tight-200x120``). In ``-tight-416x240``, ``-qg1-allow`` and ``-qg2-allow`` the QPs then follow (``qp-sum``, 1,147 against the model's 1,059 in ``-tight-416x240``), and in the QG tests the work plans as well (``work-plan``). The coder-allowance tests and ``-noise-qp22`` take more than 6,400 coder cycles in some CTUs (``coder-cycles``, 6 of the CTUs in ``-coder-qp0`` and all 28 in ``-coder-qp22``). ``-noise-qp22`` also misses its cap (``frame-cap``): its frame takes 309,736 bits against a cap of 293,157, where the model drops 6,943 residuals. The tight-cap frames of ``-tight-200x120`` and ``-tight-416x240`` end within their caps. The decode, the guard bytes and the result flags pass in every one of them.
   * - Frame sizes within 5% of target
     - target missed
     - ``make test-top-frame-sizes`` (two passes, stage 2 dropping nothing, rate control's minimal mark on) puts 26 of 56 frames within 5% and none over its cap. 18 are exempt because the coder floor set their QPs: the 16 noise frames at the QP 26 and 36 targets, 34% to 63% under, and the two 64x64 testsrc2 frames at QP 26, 12% to 13% under. 12 miss. Nine of them are 100x58 and 200x120 frames whose room runs out before their last CTUs, which rate control then marks minimal (mandelbrot 13% to 35% under, testsrc2 at 200x120, P010, QP 26 9% under). The room charges the two CTUs in flight their final bounds with the 3/2 emulation factor, and in a frame of two to eight CTUs those two take more than the eighth of headroom that the cap leaves above the target. The other three (mandelbrot 64x64 at QP 36, 10% and 11% under, and testsrc2 100x58, P010, QP 26, 6% under) have one or two QGs, and the second pass moves them by ``SLOPE`` from a single measurement with nothing left to correct it. Before rate control marked CTUs minimal, the same target (48 frames, without the noise targets at QP 51) put 26 within 5%. Stage 2's drops, once built, act on the same room and will take more frames out. ``test-top-frame-sizes`` is listed in ``dv/known_failures.txt`` for the frames outside 5% (``frame-target``). CI runs its six parts, each a test of its own, and not the summary.
   * - Emulation prevention in the frame room
     - weakness
     - The frame room charges coded CTUs their reported shifts, not their bytes after emulation prevention, because the coder has no count of those bytes that is independent of how far the stream has run. An emulation prevention byte that the packer inserts into slice data already coded is therefore not charged, and a frame that fills its cap to the last bits can pass it by those bytes.
   * - The cap with very tight caps
     - specification limit
     - The cap is only guaranteed when it covers the frame's minimal coding with the 3/2 factor (7,126 bits for 416x240 in one slice). ``test-top-rc-tight-nxn`` sets 1,526 bits, and the model's frame fits only because its real minimal frame is 952 bits.
   * - Rate-control ratios
     - differs from the architecture
     - The architecture names a reciprocal table for the ratios. jr_rc takes every ratio as a difference of log2 values from a table instead, which also needs no divider (algorithm document, Rate control).
   * - Stage-2 cycles with the full decision
     - target missed
     - The four levels issue interleaved in dependency order, each level with one cursor per quadrant, and a full decided CTU takes 10,789 to 13,327 stage-2 cycles against 6,400 in the directed decision tests (12,485 in ``make test-top-decision-64`` with the transform lanes and the first MPM candidate, 12,147 before both). A busy CTU takes longer, because it closes only when the allowance bound's walk (see the item on the walk) has caught up, and the walk starts with the CTU's first reconstruction, about 3,100 cycles in, and runs at about the coder's pace over the words already reconstructed, waiting where it has caught up with them. A roll-back to a 64x64 CU waits for the walk to finish the quadrants' words, and the walk then runs again from the CTU's first word over the 64x64 CU's words. ``make test-top-rc-coder-qp0`` (noise at QP 0, 200x120) measures up to 34,106 stage-2 cycles on a CTU of 83,730 bins (12,310 regular) whose coder took 29,839 cycles, and each of its six busy CTUs took its coder cycles plus 3,900 to 4,300. In ``make test-top-lanes-late-bins``, whose bins lie in each CTU's last quadrant, every CTU closes 4,290 to 4,317 cycles after its last reconstruction and takes its coder cycles plus 11,198 to 11,573. In ``make test-top-frame-sizes-noise-nv12`` every CTU whose 64x64 CU won after its quadrants were coded took its coder cycles plus 11,468 to 12,018, up to 21,764 stage-2 cycles on a CTU of 10,023 coder cycles. In the decision-pass unit testbench, decided CTUs take 8,547 to 13,055 cycles at RDO_CAND 3 (``make test-unit-rdo`` with ``+verbose``, which prints the idle cycles by cause). The largest idle cause is now the window of three PUs in flight, which jr_recon_sd's three capture contexts set: about 4,600 cycles a CTU with the window full, 3,208 of them holding back a ready PU. A copy of the picker with a window of 4 brought the unit testbench's mean from 11,228 to 10,160 cycles, and one of 6 to 9,684. The datapath also returns TU results in issue order, which ties every short link to the long TUs ahead of it. The schedule model of one lane (``scripts/stage2_schedule.py --lanes 1 --in-flight 3 --links measured --recon-link 23``) gives 11,704 cycles at RDO_CAND 3, 9,592 if results could return in any order, and still 7,755 with the TU latency targets as well, so no change to the issue side alone reaches 6,400. In all-4x4 CTUs the reconstruction of a quadrant takes 1,400 to 2,500 cycles and quadrant 3 leaves a tail of about 940 cycles after it is decided.
   * - The two stage-2 lanes
     - partly built
     - jr_xfm and the inverse path of jr_recon run as a small lane (4x4 and 8x8 TBs) and a large lane (16x16 and 32x32 TBs), each built from one lane module (implementation document, Stage-2 lanes). jr_pred, the neighbour buffers' second read port, the per-lane edge capture of eight PUs, jr_rdo's per-lane issue and rate estimators and the lanes' independent retirement are not built. Until they are, a merge puts each lane's results back into issue order, so a 4x4 PU still waits for a 32x32 TB issued before it and stage-2 cycles do not come down. ``make test-top-decision-64`` takes 11,894 stage-2 cycles on its CTU behind the merge with the small lane's shorter passes, against 12,070 before them and 12,147 with one lane. The merge holds up to 256 small-lane and 128 large-lane blocks in jr_xfm and again in jr_recon, RAM that goes when the consumers take each lane's results in its own order. The small lane's direct 4x4 path in jr_recon is taken only while no large-lane TB is in flight, as before the split.
   * - ``test-top-decision-all4x4``, ``-all4x4-c4``, ``-all8x8``, ``-all8x8-c4``, ``-all4x4-ts``, ``-all4x4-ts-c4``, ``-cutoff``, ``-seeds``, ``test-top-decision-budget`` and ``test-top-cycle-targets-decision``
     - failing tests, listed in ``dv/known_failures.txt``
     - They hold every CTU to 6,400 stage-2 cycles and are listed for that check alone (``stage2-cycles``, ``cycle-targets`` in ``test-top-cycle-targets-decision``), so their comparisons with the model and the decoder can still fail CI. ``test-top-decision-budget`` runs at the default work budget, where no full CTU's plan fits, and is listed only for the check that at least one CTU's stage-2 cycles were held to its plan (``work-plan-held``).
   * - ``test-top-lanes-order-bits`` and ``-order-coder``
     - failing tests, listed in ``dv/known_failures.txt``
     - Stage 2 decides no drop yet (see the allowance items above), so every run codes the ``interleave`` picture as the model does without the allowance (10,696 bits against the cap of 9,000 in ``-order-bits``), and all four CTU records differ from the model's, so both are listed for ``stream``, ``recon`` and ``records``, and ``-order-bits`` also for ``reuse``. In the first CTU under a coder budget of 1,000 cycles, the model keeps the 16x16 CU at (0, 0) and drops the luma residual of the 8x8 CU after it at (16, 0), which the block codes with 17 levels. The three memory settings give equal records, and the model's drops and the mixed CTUs are there, so the tests will check the order of the drops once stage 2 makes them.
   * - ``test-top-lanes-quads32``, ``-quads32-c4`` and ``-win64-c4``
     - failing tests, listed in ``dv/known_failures.txt``
     - They hold every CTU to 6,400 stage-2 cycles and are listed for that check (``stage2-cycles``). The two CTUs of four 32x32 CUs take 11,523 and 11,395 cycles (12,471 and 12,279 in RDO_CAND 4). ``-win64-c4`` no longer reaches its case, and is listed for that too (``case-reached``): neither the model's work report nor the RTL's records show a CTU where the 64x64 CU wins over quadrants of 64 NxN CUs, and its twelve CTUs take 11,997 to 12,824 stage-2 cycles. The test needs a picture that reaches the case again. The comparisons with the model and the decoder pass.
   * - The work limit does not bound stage 2
     - target missed
     - jr_rdo_plan plans every CTU from data alone and the decision pass applies the plan, equal to the model's on every CTU. The chain constant of the plan is 6,392 cycles (algorithm document, Decision schedule), so a full CTU plans 8,440 cycles even with one candidate per PU, above the default budget of 6,336. At the register's default, every full CTU therefore keeps one candidate per PU, which costs picture quality (9.89% BD-rate in the model at the earlier constant of 4,111, ``make model-bdrate`` with ``--work-limit 1``; not measured at 6,392). The testbench writes the largest budget, so that the default tests run every candidate. The schedule model now gives up to 7,671 stall and tail cycles at one candidate per PU, so the constant no longer covers the worst case. It was left as it is, because changing it changes the plan of every CTU at the picture edge in the RTL and the model together.
   * - Worst case of the two-lane stage-2 schedule
     - target missed in the plan
     - The schedule model of the two lanes at the link targets (``make stage2-schedule``) gives a worst case of 5,946 cycles at RDO_CAND 2, 6,623 at RDO_CAND 3 and 7,257 at RDO_CAND 4 (6,658 and 7,335 with transform skip), against 6,400. The worst CTU has 32x32 CUs in quadrants 0 to 2, whose chroma decision and reconstruction load the large lane during the decision, and a winning 64x64 CU, whose tail is 1,646 cycles. With every quadrant of NxN CUs the figures are 5,846 and 6,620 cycles at RDO_CAND 3 and 4. The winning tail rests on a 32x32 reconstruction link of 226 cycles, which no target sets yet. With the model's stall and tail constants, ``W`` of a full CTU of the default build is 6,862 cycles, above the default budget of 6,336 (algorithm document, Decision schedule).
   * - Early termination and the transform-skip trial
     - not built
     - Their rules are fixed in the algorithm document and the model implements them as options. The exact stop saves rate and comparison work in jr_rate, not issue cycles. For the rank-1 transform-skip trial the model also measures the mode of lowest rough SAD cost (``--ts-choice 1``), which gains 0.89% over the rank-1 mode on the eight pictures of ``make model-bdrate-wide`` with transform skip enabled. It is proposed for the trial, not adopted, because neither the trial nor the SAD sum in jr_rmd is built.
   * - BD-rate at most 3.0% against the exhaustive 35-mode full RDO
     - target missed
     - No set that fits the cycle budget reaches 3.0% (algorithm document, Measured choices). The built set, same-depth references with the first MPM added where the rough list lacks it and none in the 64x64 list, measures 4.55% with SAO (luma 4.93%, ``make model-bdrate``, without the work limit), against 4.89% without the MPM, and 4.01% on the eight pictures of ``make model-bdrate-wide``. The model splits the loss without the MPM into the rough lists (2.21%, of which the first MPM recovers 0.77% in the search over the rough candidates), the same-depth references (2.49%) and about 0.2% for the rest of the block's decision. The only set measured below 3.0% (2.63%) reads the decided CUs at every level and adds three MPMs, and the schedule model gives it 15,815 stage-2 cycles. Of the changes that leave stage 2's work as it is (the rough cost's weights and mode bits, the Hadamard size, unfiltered rough references, other list rules, biases and lambda in the comparisons, and the chroma syntax rate in the split decisions), none gains beyond the noise on the eight pictures, so the default is unchanged (algorithm document, Changes without stage-2 cycles).
   * - The work limit's count of added MPMs
     - weakness
     - The plan counts an added MPM in every PU of 4x4 to 32x32, because the MPM is known only once the PU's neighbours are decided. A PU whose rough list already holds its first MPM runs one candidate fewer than planned, so the plan overstates the work of such CTUs and can drop candidates that would have fitted.
   * - Top-level tests of the first MPM
     - partly run
     - On the default build (``b10w4096c3``) the first MPM passed ``make test-top-decision-64`` (20 passed), ``-decision-nxn`` (42), ``-decision-qg2`` (41), ``-decision-edge`` (38), ``-frame-basic`` (20), ``-frame-416x240`` (101) and ``-sao-decision-64`` (24), each with every stream decoded to the reconstruction and the records and plans equal to the model's. It also passed ``make test-unit-rdo`` (34,656 passed), ``make test-unit-rdo_plan`` (36,010), ``make test-model`` (1,994) and ``make lint`` in the three shipped RDO_CAND builds. In the RDO_CAND 4 and 2 builds ``make test-top-b10w1920c4`` and ``test-top-b8w1920c2`` passed (20 passed each). No other top-level test has run on the change. With the MPM the CTU of ``test-top-decision-64`` takes 12,684 stage-2 cycles against 12,070 before the change (``MISS stage2`` in its report both times).
   * - Edge capture and MPM timing in synthesis
     - partly measured
     - The same-depth edge capture holds five candidates per context in every build (15 in all, 9,600 bits of flops), although RDO_CAND 2 and 3 need only three and four. In the whole-design run jr_recon has 62,782 registers, 5,223 more than before the capture and the lanes, but the run keeps no module below a unit, so the capture's own area is not known. The issue side's first MPM reads the level's mode map (up to 256 entries) in the cycle of the pick, and none of the 13 paths that the estimate lists for jr_rdo is in the issue side. Apart from its output ports, the worst of them has 52.3 ps.
   * - Noise of the BD-rate figure
     - weakness
     - The mean over the four pictures of ``make model-bdrate`` moves by 0.2% to 0.4% (standard error of a change) between options that change little, and single pictures by up to 1.2%, so changes below about 0.5% are not results. ``make model-bdrate-wide`` runs eight pictures for such comparisons, and its figure is not the target's.
   * - TU latency of the transform path
     - target missed
     - ``make test-unit-xfm`` measures 12, 31, 83 and 275 cycles for 4x4 to 32x32 against whole-TU budgets of 16, 28, 70 and 230 with prediction and reconstruction. The small lane's passes dropped their partial-sum register, which took the 8x8 TU from 34 cycles. The large lane's figures are set by its waits, 252 of the 32x32 TU's 274 cycles before jr_xfm registered its inputs. Exact sign hiding holds a TU until its last group is quantized, and the inverse transform needs every group before its first block. The 4x4 link of the reconstruction pass (one TU's command to the command of the TU that reads it) is 16 cycles, down from 23: jr_pred skips a stage for a 4x4 TU after an idle cycle, the direct forward path lost two registers, and jr_recon reports a direct-path 4x4 block done in the cycle after its levels, four cycles before its write, while its edge store forwards the late write. The links of 8x8 to 32x32 TUs were 43, 91 and 283 cycles before the small lane's passes lost their partial-sum register, and the 8x8 link has not been measured since.
   * - Early block report of jr_recon
     - weakness
     - The early report is safe only while the next TU's reference read comes at least three cycles after the block done. Today jr_rdo's two registers and jr_pred's first stage give that, but no assertion checks it across the units. jr_pred's short 4x4 path applies only after a cycle without a command, so a Cr TB right behind its Cb TB takes 9 cycles.
   * - Coder and stage-3 cycles per CTU
     - target missed
     - The coder hands the arithmetic coder a step in every counted cycle but the one of the CTU start, so only the coder allowance can bound a busy CTU. Stage 3 of a CTU is the loop filter's SAO decision (about 1,180 cycles) followed by the coder's cycles, so a CTU meets 6,400 only with at most about 5,200 coder cycles. ``test-top-frame-basic`` takes 7,624 coder and 7,627 stage-3 cycles (10,359 bins), ``test-top-frame-qp0`` 25,089 coder cycles, ``test-top-frame-qp22`` 16,117, and ``test-top-sao-frame-416x240`` up to 7,361 stage-3 cycles. Before the bypass strings they took 7,932, 27,377, 17,615 and 7,553, and with the strings but a CTU start of three cycles 7,627, 25,092, 16,120 and 7,361.
   * - ``test-top-cycle-targets-rough``, ``test-top-stage3-qp0`` and ``test-top-stage3-decision-64``
     - failing tests, listed in ``dv/known_failures.txt``
     - They hold every CTU to 6,400 coder or stage-3 cycles and are listed for that check alone (``cycle-targets`` and ``stage3-cycles``). The two stage-3 tests took 26,281 and 7,251 stage-3 cycles, before and after the CTU-start change.
   * - Coder rate on bypass strings
     - weakness
     - The bypass bins of consecutive elements share steps, four bins a step, but a string rides only behind the regular bin before it. In ``test-top-frame-qp0`` 14,934 of the CTU's 25,088 steps carry bypass bins alone (70,896 bins, 2.82 bins a step, against 27,374 steps and 2.59 bins a step before the strings), where one regular bin and four bypass bins a step would take about 14,200 steps. Steps that code bypass bins ahead of their regular bin would close most of that gap (implementation document, Coder cycles per CTU). On pictures with less residual the regular bins fill over 90% of the steps, and only a shorter SAO decision or an overlap of the loop filter with the coder would shorten stage 3 there.
   * - SAO decision point
     - weakness
     - The loop filter hands the SAO parameters to the coder at most 1,157 cycles after it accepts a CTU (``make test-unit-lf`` and ``make test-top-sao-merge``), within the specified D_max of 1,200 but above the aim of about 1,000. The statistics walk now classifies a component's last block row while the next component is read, which took 23 cycles off. It cannot get much shorter in its own order, because it reads each window block once over the work buffer's two read ports (243 cycles for the three components). The rest of the time is the load of the recon words (419 cycles) and the four deblocking passes (400), which hold the same ports. Starting the luma walk under the chroma passes would need the passes reordered (both luma passes first) and a third read port on the work buffer, or an arbiter that slows both.
   * - Segment fill under a byte limit
     - weakness
     - The coder ends a segment before a CTU from the segment's exact size and the CTU's REC_CTU bound, which stage 2 now writes, and the five segment tests (``make test-top-seg-mid-row``, ``-small``, ``-merge``, ``-noise`` and ``-slices``) equal the model and hold every coded CTU within its bound. The bound is the final bound of the hard bit allowance with the 3/2 factor, so segments end well short of the limit: mandelbrot at 416x240, QP 32 and a 1,400-byte limit splits into segments of 548 to 993 bytes in the model. The segment check costs 7 cycles per CTU under a byte limit, and the coder counts its drain wait in the stage-3 figure.
   * - ``test-top-work-qp0-c4``, ``-qp22-c4``, ``-seeds-qp0-c4`` and ``-seeds-qp22-c4``
     - failing tests, listed in ``dv/known_failures.txt``
     - They hold every CTU to 6,400 stage-2 cycles, and the stage does not finish within its plan (see the stage-2 item), so they are listed for ``stage2-cycles``. No CTU of their noise pictures plans within the default budget of 6,336 cycles (see the work-limit item), so the check that some CTU's stage-2 cycles were held to its plan fails as well (``work-plan-held``). Their comparisons with the model, memory seeds included, pass.
   * - Register counts of the clock-enable figure
     - weakness
     - ``make clock-enable`` (33.2%) counts the register groups behind the gates inside the rough decision and the fetch at their declared widths, and synthesis keeps about 1,950 fewer registers in them, so the figure reads about half a point low. The gates' enables are new timing paths that only the whole-design synthesis times, and the design check now names them among its warnings of gated blocks that read registers of the same clock edge, the class that the unit gates already raise.
   * - Synthesis timing at 400 MHz
     - target missed
     - ``make synth`` misses the 2,500 ps clock by 149 ps in the whole-design timing (implementation document, Results). The latest path lies inside jr_recon, in the small lane's direct 4x4 path of the inverse transform (``fast_scaled_r`` to ``mid_r``). The run before the last change, which touched only the reset of jr_xfm and jr_recon, gave -55 ps with that path not among jr_recon's worst, so the figure moves by about a hundred picoseconds from run to run. The other paths that miss are jr_rdo's internal rate path (-55.0 ps in the earlier run), jr_rdo's ``o_cand_release`` (-48.8 ps, one register shared with ``o_commit`` and ``o_ring_commit``), jr_recon's ``o_nb_rd_top`` into jr_pred (-28.5 ps), the top level's ``o_rready`` behind the fetch's unregistered ready (-7.5 ps) and jr_lf's ``o_w`` and ``o_b_ready`` through the write arbiter to the AXI ports (-5.1 ps). Every unit meets its clock when laid out alone (implementation document, Layout), so the misses of the whole design are paths between units and the estimate of a hierarchical run.
   * - Power figure
     - not current
     - ``make power`` (879 mW) was run on the design before the gates inside the rough decision and the fetch, the allowance bound and the transform lanes, with that design's clock enables. Its last full run took about 96 minutes. A run on the current netlist was stopped after 41 minutes, before the timer had finished jr_recon and jr_rmd, so there is no figure for the current design. ``make clock-enable`` was run on the current design (32.1%, implementation document, Clock enables). The power script scales each unit by its own gate only, so the gates inside the units would not show in it even on a new run.
   * - Equivalence proofs of the largest routed units
     - not proved
     - Every unit's layout passes and the gate-level checks pass (implementation document, Layout), but ``make pnr`` also needs every routed netlist proved equal to its RTL, so it fails. Nine units are proved. The proofs of jr_xfm and jr_rmd ended with no answer (exit 2): jr_xfm reached its 12 GB memory budget after 56 minutes and jr_rmd gave up after 26 minutes, both finding no relation between the registers, and the checker proposes to name the reset (``i_rst_n`` low) in the job. A trial of jr_rmd's proof with the reset named (held low for one cycle) and a 25-minute budget ended the same way, so naming the reset alone does not close it. The proof of jr_recon stops at once because the boxes do not pair: synthesis removed the macros of jr_recon_sd's capture RAMs from ``u_sd.u_bottom.g_row[8]`` on, which no address reaches, while the reference keeps them. The capture RAMs are sized for eight contexts and the unit uses three, so sizing them for the contexts in use would remove those macros from the RTL as well.
   * - Layout figures of four units
     - not run again
     - jr_rmd, jr_rdo, jr_lf and jr_pred were laid out before the last changes to the RTL, which touched other units and one constant of the prediction package that jr_pred does not read. Their layouts were not run again after those changes. ``make pnr`` has not been run as one call, and its parts were run through their own targets.
   * - The macro configuration of the RAM wrappers
     - partly tested
     - The wrappers map arrays onto the PDK's macros only for synthesis, and simulation and the CI checks use their behavioural arrays. The macro configuration runs only in the gate-level checks, on the netlist of ``make synth`` with our own models of the macros (``dv/gate/jr_gate_macros.sv``), in one full-decision job and one rough-only job (verification document, Gate-level checks). Both pass. The models are written from the macros' pins and our reading of their behaviour, since the PDK has no simulation model of them.
   * - Writes by an index wider than its array
     - weakness
     - ``make elab`` reports no read that can pass the end of an array in any of the four builds. Its list of where simulators and synthesis may differ still names writes whose index has more bits than the array needs: the context sets of jr_ctx_init, jr_rdo_allow and jr_cabac_bac, the first three band windows of jr_lf_sao_dec, and the candidate lists of jr_rdo_plan in the 1920 builds. Each of these writes stands under a bound check or is only made by indexes that fit, but the check cannot see it. A behavioural RAM read past the last word now gives zero and fails an assertion, where the macros would give another word.
   * - Macros of the SAO walk's row buffers
     - weakness
     - The SAO walk's three row buffers are now twelve one-read one-write RAMs of five 160-bit words (four banks per row, by block column), and synthesis no longer needs its flop-memory limit raised. Each bank sits on four fakeregfile_32x46 macros, of which it uses 5 of 32 words, so the buffers take 48 macros. Reading one two-block word per row a cycle into a sliding window of registers would need fewer and deeper banks, at the cost of a second set of flops for the window.
   * - Top-level tests of the loop filter's RAMs in the other builds
     - not run
     - The left-column RAM and the SAO walk's row-buffer RAMs pass ``make test-unit-lf`` (45 passed, with every case's changed samples the same as before and cycles the same or fewer) and, on the default build, ``test-top-frame-basic``, ``-decision-64``, ``-rc-sao-two-pass`` and every ``test-top-sao-*`` test of that build. ``test-top-sao-b8w1920c2``, ``-sao-b10w1920c4``, ``-sao-b8w4096c3`` and ``-sao-offsets8-b8w1920c2`` run in the other builds and have not run on these changes.
   * - Area of jr_recon
     - weakness
     - jr_recon takes 100,983 um2 and 191 macros when synthesized alone, down from 115,929 um2 and 381 macros (``make synth SYNTH_TOP=jr_recon SYNTH_PARAMS="BIT_DEPTH=10 MAX_PIC_WIDTH=4096"``, implementation document, Area of jr_recon). The inverse-transform matrix stages are the largest part at 47,921 um2. The top line still sits on five fakeram7_64x256, the single-port shape of most area per bit, because the least-area tiling takes 61 small macros. In the whole design jr_recon takes 127,696 um2 and 277 macros (``make synth``), more macros than before because the RAM wrapper no longer uses the 128x64 register file.
   * - Line and branch coverage
     - target missed
     - ``make coverage`` counts lines and branches in the unit tests only, because counting them in the top-level build takes that build about four times as long. It measures 98.7% of lines and 97.2% of branches there, and 26 of the 27 cover points are hit. The transform-skip TU is never hit, because the trial is not built. The 16-beat read burst of the earlier plan is now the fetch's longest burst of 8 beats, which the tests reach. ``ci-coverage`` stands in ``dv/known_failures.txt`` for ``cover-points`` alone, so the 90% line and branch thresholds and the stale-waiver check still fail CI.
   * - Planted faults that survive their unit tests
     - test weakness
     - Fault 3 is now killed by a check in the jr_rdo unit testbench that no decision-pass chroma TU goes out twice in a CTU (the fault issues an extra chroma decision on edge CTUs, which costs about 130 stage-2 cycles but changes no record). Faults 26 and 29 are proved equivalent with Yosys's equivalence passes, five cycles deep, rather than with eqy, whose partitioned runs on faults 27 and 29 did not finish. Each proof has 10 CPU minutes, and one that fails or does not finish fails ``make mutants-report``. The proof of 29 reads the clock-gate wrapper, because jr_rmd_decide holds clock gates of its own. Fault 27 is the one waived survivor: the equivalence passes proved about 3,200 of 17,587 points in 30 minutes. Its reason is in ``dv/mutants/survivors.txt``.
   * - Chroma TUs issued again after a roll-back
     - weakness
     - After a roll-back the decision pass issues the chroma TUs of the top two 32x32 CUs again (16 repeated TUs in CTU 5 of the jr_rdo unit testbench's 256x128 frame), which costs stage-2 cycles. The new check of repeated chroma TUs lets repeats after a roll-back pass, so it does not catch this.
   * - Rough-decision cycles of a CTU that finds the stage idle
     - target missed
     - Back to back, each CTU's rough figure is 4,096 cycles after the previous CTU's output. A CTU that finds the rough decision idle (the first CTU of a frame, or one handed over more than 32 cycles after the stage's previous output) now starts its slots while the row above is still being copied, and takes 4,119 cycles from its handover to its output instead of 4,135 (design document, Stage 1). ``make test-top-rough-416x240`` finds CTUs 0, 2, 3 and 20 at 4,119, 23 cycles over 4,096, and fails. The 20 cycles behind the last slot are the SATD stages, the decision and the output queue of the last 32x32 PU and the 64x64 PU. Removing them would mean handing the CTU to jr_rc once its SATD sums are complete and holding stage 2's candidate reads until the 64x64 list is written. ``make test-unit-rmd`` holds the interval, and holds the latency of every CTU that finds the stage idle to 4,096 cycles plus an allowance of 32 (11 such CTUs, 4,119 cycles at most), so that it keeps passing while the top-level test shows the miss.
   * - ``test-top-rough-416x240``
     - failing test, listed in ``dv/known_failures.txt``
     - It holds every CTU to the rough decision's 4,096 cycles and is listed for that check alone (``rough-cycles``).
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
   * - Out-of-range array reads named by the design check
     - weakness
     - ``make elab`` names 35 to 40 reads per build whose index is wider than its array (the RAM wrappers and the FIFO at depths that are not a power of two, the rough decision's lanes and decide, jr_ctx_init, jr_rdo, jr_rdo_count, jr_rdo_allow, jr_regs, the coder and the loop filter's SAO and output modules). Most indexes cannot reach past the end, but none is yet bounded at its cause or checked by an assertion.
   * - Run time of ``make ci`` on two cores
     - not measured
     - ``.ci/run`` on a clean clone took 20.3 minutes on 8 cores and 126.7 CPU minutes (``make ci``), with one equivalence proof of a routed unit running beside it. The run before took 24.1 minutes and 182 CPU minutes. Three earlier runs of nearly the same jobs took 181, 197 and 211 CPU minutes, so the figure varies by about 15% from run to run. A run with the 36 top-level tests of the write slaves, the stream ring, RING_SPACE, chroma deblocking and the aborts took 24.5 minutes and 186 CPU minutes, against 25.1 minutes and 188 CPU minutes before them, 21.5 minutes and 163 CPU minutes before the rate-control and model tests of this version, and 60.3 minutes and 300 CPU minutes before each unit testbench was built once. Each unit testbench is now built once, at -O1 with its start-up code at -O0 and through ccache, its benches run as separate jobs on that build, and the planted faults take their objects from the same cache and stop at the first mismatch. On a 2-core machine the same work would take about 90 to 105 minutes if the jobs packed well, close to the 120-minute limit of a CI run, which has not been measured. The top-level tests (66 CPU minutes), the unit tests with ``test-model`` (49) and the testbench builds (32) are now most of the run.
   * - APB read phase check
     - test weakness
     - The check that read data belongs to the access phase compares IRQ_STATUS with ``o_irq``, so it sees the phase only on a read during which an interrupt rises. ``make test-top-apb-phase`` makes such reads on purpose, and found one in the 96 reads around the four idle aborts and one more in the 10,328 reads through the frame. Other tests meet them only by chance. No planted fault in the register block has shown that the check fails, because the test is written without the RTL.
   * - Unit clocks in an abort pulse
     - test weakness
     - The checker requires every unit clock enable in each abort pulse only with ``+clock_force_checks`` (``test-top-abort-clocks``, ``-abort-slow``, ``-abort-push``), so that the other tests keep their results. Software enables that change between jobs cannot be seen at the ports, because a job that turns any unit off is refused, so ``test-top-unit-en`` checks only that staged changes leave the running and queued jobs as they were.
   * - New control tests in the other builds
     - not run
     - ``test-top-job-mix``, ``-apb-phase``, ``-abort-slow``, ``-abort-push``, ``-abort-clocks``, ``-reset-traffic`` and ``-rough-416x240`` run in the default build only.
   * - Stream-ring, RING_SPACE and abort tests in the other builds
     - not run
     - ``test-top-ring-32`` to ``-1311``, ``-ring-frames-*``, ``-ring-resize``, ``-ring-refuse``, ``-ring-space-*``, ``-abort-sweep`` and ``-abort-lf-*`` run in the default build only, and ``test-top-ring-240-b8w1920c2``, ``-axi-*-b8w1920c2``, ``-abort-run-end-b8w1920c2`` and ``-deblock-chroma-*-b8w1920c2`` in the BIT_DEPTH 8, 1920, RDO_CAND 2 build. Every case runs with seed 1 only. The NAL packer's unit test aborts only on its 256-byte ring, not on short or odd-sized rings.
   * - The first reset cycle
     - weakness
     - The block registers ``i_rst_n`` once, so in the first cycle with ``i_rst_n`` low the units still run while the AXI valids and readies are held low. A handshake that a unit counts in that cycle never took place on the bus. The reset that follows clears it, and a reset of the block alone with transactions outstanding is not supported (interface document, Reset).
   * - Abort timing in the loop-filter abort tests
     - test weakness
     - ``make test-top-abort-lf-wait`` and ``-abort-lf-write`` place their aborts in windows found in a clean run of the same job. The job's timing can move by some cycles between runs (13 cycles were seen before a write-back), so ``-write`` counts a case as landed when its own last reconstruction beat is less than 256 cycles before the pulse with beats still due, and does not check that it cut a burst at a given beat.
