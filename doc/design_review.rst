Design review
=============

The architecture was reviewed before design work by reviewers who had only the requirements and the plan. They worked concrete cases through it and reported the faults they could show. A second round of cases, also found by reading, followed. The last rows come from a check of the change to two datapath lanes in stage 2. The plan was changed for every fix listed here. The last column names the test that covers each case, or says plainly that none does yet.

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - A flat CU at the start of a QG codes no cu_qp_delta, so the decoder gives it qPY_PRED while a map filled per QG holds the rate-control QP. Deblocking then uses the wrong beta and tc. A 64x64 CU reconstructed with a different QP per quadrant also mismatches, because it has one QpY.
     - serious
     - Stage 2 derives each CU's QpY as H.265 clause 8.6.1 does, after cbf and residual drops are known, and stores it. A CU covering several QGs uses its first QG's QP. The 64x64 reuse holds only where the quadrant QPs equal QG 0's, and elsewhere the 64x64 candidates are evaluated at QG 0's QP.
     - ``test-top-decision-qg2`` and ``test-top-decision-flat`` (QG depth 2, flat CUs, decoder and model), and ``test-top-rc-qg1`` and ``test-top-rc-qg2`` (differing QG QPs from rate control at QG depth 1 and 2, with 64x64 CUs and flat CUs at QG starts, decoder and model). ``test-top-rc-qg1-allow`` and ``test-top-rc-qg2-allow`` repeat the case under a cap at which the allowances drop residuals and code CTUs minimally, so cu_qp_delta moves to later TUs. They fail until stage 2 has the allowances.
   * - Neighbour data is overwritten before its last reader. The next CTU still reads the above-left corner after the current CTU's bottom row is stored, a speculative quadrant reconstruction writes the top line before the 64x64 CU wins, and the loop filter needs side data of slots that were reused.
     - serious
     - The top line is written only from a committed CTU and the corner samples are kept in registers. Speculative work is rolled back. The loop filter keeps its own QpY line, SAO parameter line and left-column side data.
     - ``test-top-decision-stripes`` (modes 11 to 25 at CTU starts) and ``test-top-decision-64`` (a 64x64 CU winning after speculative quadrant reconstruction), both against the decoder and the model. SAO merge-up across CTU rows in ``test-top-sao-merge``.
   * - The hard frame cap is not a bound when SAO, headers, flush and emulation prevention are left out, and the fallback of one 64x64 CU cannot be coded at the picture edge.
     - serious
     - Bounds include worst-case SAO and a 3/2 factor for emulation prevention. The reserve uses the CTU's implicit partition with SAO off. Header bytes are subtracted at frame start and sizes are counted after emulation prevention.
     - ``test-top-rc-tight-416x240``, ``test-top-rc-tight-200x120`` and ``test-top-rc-tight-nxn`` (SAO on, caps below the size at the highest QP that rate control may pick, the last one with a last CTU of NxN CUs), against the model with its allowances on, which keeps each frame within its cap. They cannot pass until stage 2 has the hard bit allowance. ``make test-model`` checks every CTU's bits against its bound on every job, and every frame against its cap in the jobs with the allowance.
   * - H.265's per-CTU limit (5 x RawCtuBits / 3) is never enforced, and QP 0 on 10-bit noise passes it.
     - serious
     - The allowance is capped at that limit, and rate control raises the QP where the SATD predicts an overrun.
     - Every top-level test checks each CTU's size against the limit. ``test-top-rc-noise-qp0`` codes 10-bit noise at job QP 0 with rate control on, and ``test-top-rc-coder-qp0`` at fixed QP 0 with both allowances. In the model no test picture comes near the 10-bit limit (the largest CTU is 73.4 kbit), so no top-level test drops a residual at the limit.
   * - A noise CTU at QP 22 needs about 20,000 coder cycles at one regular and four bypass bins per cycle, against the 6,400-cycle target.
     - serious
     - This conflicts with the rated coder throughput and no schedule fixes it. The coder is built to its rating, the pipeline stalls behind such CTUs, and every stage's cycles are measured per CTU. CTUs over 6,400 are reported with their bin counts.
     - Every top-level test writes per-CTU stage cycles and bin counts to its report file, and ``test-top-cycle-targets-rough`` fails on the misses (a known issue).
   * - A frame is declared done at the stream's last write response while the loop filter still writes the last CTUs with the next job's addresses.
     - serious
     - A frame ends only when every unit is idle and every write response is in. Units keep the per-frame fields stable for the whole frame.
     - ``test-top-b2b``.
   * - Abort moves the stream write pointer behind the host's read pointer, so stale bytes look new, while publishing only whole NAL units deadlocks on a NAL larger than the ring.
     - serious
     - The write pointer never moves backward. The result entry carries the aborted flag and an offset, and the next job writes after the last written byte.
     - ``test-top-abort`` (4 KB ring, slow host, abort in the third of four slices).
   * - Software clock enables freeze a unit with a valid output or an unfinished write burst.
     - serious
     - Enables are job fields applied at frame start, a gate closes only when its unit is idle, reset and abort force every clock on, and a job needing a disabled unit is refused.
     - Not yet: enable changes under traffic, abort with units gated, a refused job.
   * - Small frames cannot meet 5% of their target with three CTUs of feedback lag and a 12% QP step.
     - serious
     - Frames of up to a register-set number of CTUs are coded twice, the first pass measuring with writes suppressed.
     - ``test-top-frame-sizes`` (every test size of testsrc2, mandelbrot and noise, NV12 and P010, at two targets each, against the 5% figure and the cap).
   * - The 6-bit-per-bin bound fills byte-limited slices to about a fifth.
     - serious
     - The byte limit uses dependent slice segments decided by the coder from exact sizes plus the next CTU's bound.
     - ``test-top-seg-mid-row``, ``-small``, ``-merge``, ``-noise`` and ``-slices`` check every segment against the limit and the model and report each segment's fill. The model decides with the allowance's bound, and the RTL's bound is still 0.
   * - Stage-2 budget: the TU latency floors and the drain after the last 32x32 candidate were missing, and an all-4x4 CTU passes 6,400 cycles at a 4x4 latency of 22.
     - minor
     - Latency targets restated, the budget table completed, and a work limit keeps every build under 6,400 cycles.
     - Per-CTU stage-2 cycles in every top-level report. ``test-top-decision-all4x4`` and ``test-top-decision-all8x8``, each also in RDO_CAND 4 (``-c4``), check every CTU against 6,400 stage-2 cycles, and so do ``test-top-work-qp0-c4`` and ``-qp22-c4`` on noise where the work limit acts.
   * - The rough decision's references outside the CTU are in no store, and its candidate lists exceed the flop limit.
     - minor
     - The rough decision keeps its own source line buffer and left column, and its candidate lists are in a RAM.
     - ``test-unit-rmd``.
   * - SAO merge is decided per component, but the merge flags cover all three and Cb and Cr share type and class.
     - minor
     - The decision follows the syntax, with a joint merge and a joint chroma type and class.
     - ``test-top-sao-merge`` (merge-up in the left CTU column, merge-left under a slice edge, merge-up into a slice start in mid-row), ``test-top-seg-merge`` (merge-left and merge-up across dependent segment edges), and the parameters of every CTU against the model in every ``test-top-sao-*`` run.
   * - A 64-byte row segment with a 416-byte stride crosses 4 KB, so one burst per segment and no 4 KB crossing cannot both hold.
     - minor
     - Segments are split at 4 KB, and bases and strides must be multiples of 16 bytes.
     - ``test-unit-fetch``.
   * - The allowance charges 6 bits per regular bin, so an 8-bit noise CTU at QP 22 loses residuals at half its real size, and small frames miss their target by far at every QP.
     - serious
     - The reconstruction pass adapts contexts in coding order and charges each regular bin the largest fractional cost its adapted state allows, keeping the emulation-prevention margin (:doc:`algorithm`, Hard bit allowance).
     - ``test-top-rc-noise-qp22``: 8-bit noise that rate control holds at QP 22, with a target of its own size and a cap 1/8 above, where the model's bit allowance must drop nothing. The charge bounds an 8-bit QP 22 noise CTU at about 1.15 times its real size.
   * - An allowance between the reserve and the CTU's non-residual syntax overshoots the frame cap, because dropping residuals leaves 256 non-MPM modes, split and cbf flags and SAO.
     - serious
     - The worst-case non-residual syntax and SAO are charged before any residual, and a CTU whose allowance is below that is coded minimally with SAO off.
     - ``test-top-rc-tight-nxn``, where rate control marks every CTU of the frame minimal, as the model does, and the frame stays within its cap.
   * - Early termination stops a 64x64 candidate's quadrant evaluation early, so the summed 64x64 cost is too low and the 64x64 CU wins wrongly. Discarding stopped candidates loses good ones instead.
     - serious
     - 64x64 candidates, and 32x32 candidates whose trial serves one, are exempt from the stop. The between-quadrant drop was measured and is not exact, so it is not built, and only the work limit removes 64x64 candidates, for the whole CTU (:doc:`algorithm`, Early termination).
     - ``test-top-decision-cutoff``: a CTU that must split into four 32x32 CUs, where a 64x64 sum cut off at the stop would win.
   * - After an abort during the third of four slices, software drops only the unfinished NAL unit and keeps an IDR picture with half its CTUs.
     - serious
     - RESULT_OFFSET gives the ring offset of the aborted frame's first byte, and software drops everything from there to RING_WPTR (:doc:`interface`, Abort).
     - ``test-top-abort`` checks RESULT_OFFSET after an abort in the third of four slices.
   * - A reset of the block alone with reads and a write burst outstanding lets stale read data reach the next job and leaves the interconnect waiting for write beats.
     - serious
     - The block is reset together with its AXI interconnect and slaves. A reset of the block alone is supported only after ABORT_DONE (:doc:`interface`, Reset).
     - ``test-top-reset`` (reset after ABORT_DONE under traffic, and reset in mid-frame from a random initial state).
   * - A work limit that charges the blocks actually issued depends on issue order. A 4x4 PU and a 16x16 rank-3 candidate ready together near the budget give different skip sets depending on which goes first, which depends on latencies and on stalls behind the coder, so results change with the memory seed.
     - serious
     - The work limit is planned per CTU before stage 2 starts it, from data alone. The same-depth decision does not depend on issue order, and the early-termination stop only stops candidates that would lose (:doc:`algorithm`, Same-depth references and Early termination).
     - ``test-top-decision-seeds``: the same picture under three memory latencies and ready rates gives the same records, each equal to the model's. ``test-top-work-seeds-qp0-c4`` and ``-qp22-c4`` do the same on noise in RDO_CAND 4 where the model's plan drops candidates, and also require equal streams.
   * - A transform-skip trial issued after the comparison adds a second TU latency to every link of the 4x4 chain, about 3,400 cycles over 90 links against the 2,250 the chain allows.
     - serious
     - Transform skip issues with the PU's candidates and never after their comparison.
     - ``test-top-decision-all4x4-ts`` and ``test-top-decision-all4x4-ts-c4``: the all-4x4 CTU with transform skip enabled, within 6,400 stage-2 cycles.
   * - With the coder lagging the loop filter by a CTU and counted from the SAO point, a noise CTU that fills a 6,400-cycle coder allowance leaves stage 3 about 6,800 cycles after entering it, while every reported count passes.
     - serious
     - Stage 3 works on one CTU and is counted from the loop filter's start to the coder's last bin. The specification states D_max (1,200 cycles), and the coder budget is 6,400 less D_max, the fixed cost and the worst-case SAO syntax.
     - ``test-top-stage3-qp0`` and ``-decision-64`` hold every CTU to 6,400 stage-3 cycles, counted from the loop filter's start to the coder's feedback, and every report lists the figure. The SAO decision point is checked against D_max in every SAO test.
   * - The coder allowance reserves nothing for syntax still to come. 10-bit noise at QP 0, all 4x4, fills the budget after about 12 CUs, and the other 52 CUs' modes, part modes and cbf flags add about 1,000 cycles.
     - serious
     - Worst-case non-residual coder cycles are charged before any residual, with the decided partition where known and all-4x4 CUs with five-bin modes for quadrants not yet decided, released as quadrants are decided and rolled back when the 64x64 CU wins.
     - ``test-top-rc-coder-qp0`` (10-bit noise at QP 0, all its full CTUs NxN) and ``test-top-rc-coder-qp22`` (8-bit noise at QP 22), both with the allowances, against the decoder and the model, every CTU's coder and loop-filter cycles within 6,400. They fail until stage 2 has the coder allowance, and the stage-3 count that replaces the two figures is not built.
   * - The coder count leaves out segment breaks that only the coder decides. With a 1,400-byte limit and noise at QP 22 a break falls before every CTU, and each CTU takes 6,400 cycles plus the break. Slice starts and ends are also uncharged.
     - serious
     - With a byte limit set, every CTU is charged one dependent-segment break, and CTUs that start or end a slice are charged the flush and context initialisation.
     - ``test-top-seg-noise`` codes 8-bit noise at QP 22 under a 1,400-byte limit and reports each CTU's stage-3 cycles. The coder allowance is not built.
   * - The lanes retire TUs out of coding order, but the allowances are cumulative and adapt the contexts in coding order. A 16x16 CU in the large lane is followed in coding order by an 8x8 CU in the small lane, whose count is ready first. With 300 bits left, a bound of 250 for the 16x16 CU and of 100 for the 8x8 CU, counts kept per lane keep the 8x8 CU and drop the 16x16 CU, where the model keeps the 16x16 CU and drops the 8x8 CU.
     - serious
     - One count unit takes the TUs of both lanes in coding order. A TU that finishes ahead of an earlier one holds its reconstruction until its own verdict, and the schedule model includes that wait.
     - ``test-top-lanes-order-bits`` and ``-order-coder``: the ``interleave`` picture, whose CTUs run 16x16 CUs and 8x8 CUs in turn, once under a frame cap at which the model's bit allowance drops TBs and once under a coder budget of 1,000 cycles, each under three memory latencies and ready rates, against the model. They fail until stage 2 decides its drops.
   * - The 64x64 CU wins while the small lane still holds quadrant 2's last 4x4 TUs. They retire after the restore, write ring words into the 64x64 CU's record, charge the counters and set scoreboard bits, so a 64x64 TU predicts from speculative samples. The restore also left out the context states and the QP predictor.
     - serious
     - Every reconstruction-pass TU carries a speculation epoch. Both lanes drain or squash the old epoch before the restore, its writes are dropped, and the context states and the QP predictor are restored with the counters.
     - ``test-top-lanes-spec64``: the ``quadswide`` picture, in whose third CTU the 64x64 CU wins over a quadrant partition that gives quadrant 2 37 small-lane and 2 large-lane TBs, against the model and the decoder under three memory latencies. The testbench cannot make both lanes hold speculative TUs at the comparison from outside, so the picture only makes it likely.
   * - The two-lane change dropped the early-termination exemption of the evaluations that feed a 64x64 sum. With a quadrant list {26, 10, 18} and a 64x64 list {10, 1, 0}, mode 10 stops after 40 of 64 blocks when the cost of mode 26 is back in time, so the 64x64 decision depends on timing.
     - serious
     - Evaluations that feed a 64x64 quadrant sum never stop, and a tie goes to the earlier candidate.
     - ``test-top-decision-cutoff``, and ``test-top-lanes-stop64``: the ``stop64`` picture under three memory latencies with the model's early termination on. In its third CTU the 64x64 CU would win if the candidates that the quadrants share with the 64x64 list stopped early, and the stream must equal the model's both with and without early termination.
   * - The worst case counted only the 64x64 CU losing. When it wins, the 64x64 chroma decision (640 large-lane blocks) and four chained 32x32 TUs follow the comparison, about 300 to 500 cycles more, which brings RDO_CAND 4 near 6,400.
     - serious
     - The schedule model adds the winning case, and the work limit's constant takes the larger tail.
     - ``test-top-lanes-win64-c4``: the ``checknoise`` picture at QP 30 in RDO_CAND 4, with a CTU whose quadrants decide NxN in all 64 8x8 CUs and where the 64x64 CU still wins, every CTU within 6,400 stage-2 cycles.
   * - The first wording exempted from the 5% figure every target above 4,085 bits per CTU, the 4K30 share of 250 Mbit/s. A 416x240 frame at 4 Mbit/s gets 4,762 bits per CTU and would have been held to its cap alone, though the coder may not bind at all.
     - serious
     - A frame leaves the 5% figure only when its own per-CTU reports show that the coder allowance dropped residual or that the coder floor set its QPs. It is then held to its cap and listed with its reason, and every picture also runs targets at which the coder does not bind.
     - ``test-top-frame-sizes`` reads jr_rc's per-CTU report of the coder floor and the count of residuals that the coder allowance dropped, exempts a frame outside 5% only on those and lists it with its size and reason, and runs noise also at its own size at QP 51, where the floor does not hold it off.
   * - The lane table gave one CTU's split, not each lane's worst case. A CTU of 32x32 CUs puts 640 chroma-decision and 384 reconstruction blocks in the large lane, 3,328 in all. The edge-store writer was named per level, though chroma TBs change lane with their size.
     - minor
     - Each lane's worst case is given, and each lane writes the edge stores of the TBs it reconstructs.
     - ``test-top-lanes-quads32`` and ``-quads32-c4``: the ``quads`` picture, whose lower two CTUs are four 32x32 CUs each, with every CTU within 6,400 stage-2 cycles in the default build and in RDO_CAND 4.
