Design
======

Jarosite-VENC turns 4:2:0 frames in memory into an HEVC Main or Main 10 all-intra byte stream. Work moves through the block one 64x64 CTU at a time, in raster order, through three pipeline stages. A 3840x2160 frame has 2,040 CTUs, so 30 frames per second at 400 MHz leave 6,536 cycles per CTU. Every stage is built to finish a CTU in under 6,400 cycles.

.. code-block:: text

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
                    (CTU n)           (CTU n-1)        |
     ^                 ^                               |
     +-----------------+------ bits and context states, three CTUs later ---------+

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - CTU
     - Units
     - Work
     - Budget in cycles
   * - prefetch
     - n+2
     - jr_fetch
     - source rows into a free slot
     - 1,600 at 100-cycle memory latency
   * - 1
     - n+1
     - jr_rmd, jr_rc
     - rough decision over all PU sizes, candidate lists, SATD, QPs
     - exactly 4,096
   * - 2
     - n
     - jr_rdo, jr_pred, jr_xfm, jr_recon
     - fine decision, reconstruction, syntax records
     - 6,400
   * - 3
     - n-1
     - jr_lf
     - deblocking, SAO, reconstruction write-back
     - 3,500
   * - 3
     - n-1 or n-2
     - jr_cabac, jr_nal
     - binarization, arithmetic coding, NAL packing, stream writes
     - one regular and four bypass bins per cycle

A CTU passes from stage to stage as a descriptor (``jr_ctu_desc_t``) on a valid/ready handshake. Between stages sit rings of slots whose ownership passes in CTU order: four source slots, two candidate slots, two recon slots and the coefficient ring. A stage starts a CTU when its input slot is full and its output slot is free, so the pipeline runs at the pace of its slowest stage.

Frames never overlap. The head job of the queue becomes the shadow set at frame start and stays stable until the frame ends, which is when every unit is idle and every write response has arrived.

Feedback
--------

The coder is the only source of real bit counts and adapted context states, and it runs up to three CTUs behind stage 2. To keep the RTL and the reference model in lockstep, all feedback has a fixed lag of three CTUs. Stage 2 for CTU k uses the states after CTU k-3 of the same slice, and waits if they have not arrived. The first three CTUs of a slice use the states initialised for the slice QP. Rate control for CTU k uses the bit counts of CTUs 0 to k-3 of the frame, across slice starts, and waits for them in the same way. Nothing the block decides may depend on how far the coder has got.

Stage 1
-------

jr_fetch reads NV12 or P010 with one INCR burst per CTU row segment, splitting a segment where it would cross 4 KB, with up to eight bursts in flight. It writes the source store as 8x4 tiles, so stage 2 gets 32 samples per cycle, and replicates the last column and row where the CTU extends beyond the picture.

jr_rmd is the nine-lane rough-decision engine of "Parallel Pipeline Hardware Design of Intra Rate-Distortion Optimization Prediction Mode in HEVC" (sections 2.1 to 2.4). It predicts from source samples, walks the 256 4x4 blocks of the CTU in z-order for each PU size from 4x4 to 32x32, and runs the 35 modes as four batches of nine lanes. Each size takes 1,024 cycles and the CTU 4,096. Costs are SATD plus sqrt(lambda) times the MPM-based mode bits. The 64x64 cost of a mode is the sum of the four 32x32 SATDs of that mode, which is exact because a 64x64 intra CU is predicted as four 32x32 TUs. The best RDO_CAND modes of each of the 341 PUs go into a two-slot RAM, and the SATD sums go to jr_rc.

While the stage is busy, a CTU's setup (its copy of the row above from the line buffer and of the left CTU's last column) runs in the last slots of the CTU before it, so CTUs leave exactly 4,096 cycles apart. A CTU that finds the stage idle starts its first slot three cycles after its handover, while the row above is still being copied one word a cycle. Word w of the copy is in place w + 3 cycles after the handover, and no PU on the CTU's top row that reads word w starts before slot w, so the copy stays ahead of every gather (the assertion ``a_above_copied`` checks it). Such a CTU leaves 4,119 cycles after its handover: 3 cycles to the first slot, the 4,096 slots, and 20 cycles in which the last 32x32 PU and then the 64x64 PU pass the SATD stages, the decision and the output queue.

jr_rc gives every quantization group a QP before the CTU enters stage 2, together with the CTU's bit allowance and, when the frame is nearly out of room, a mark that it must be coded minimally. Without a cap the allowance is H.265's per-CTU limit. Under a cap jr_rc also forms the CTU's room in the frame (algorithm document, Frame room). The room needs the parameter sets' size, which the NAL packer gives once it has written them, and stage 2's final bound of the CTU before, so a CTU leaves jr_rc a few cycles after stage 2 commits the CTU ahead of it. It also works out the coder budget from ``JOB_CODER_BUDGET`` (or its default), but stage 2 does not take it yet. With rate control off and no cap every QG takes the job QP at once. Otherwise a small sequencer handles the CTU, and with rate control on it sets each CTU's QPs from the coded sizes of the CTUs up to three places back in the same pass, from the rough SATD, and from a floor that keeps busy CTUs within the coder's cycle budget. Every ratio is a difference of log2 values read from a 128-entry table, so there is no divider, and the two multiplies (the QP slope and the virtual bits of a single pass) each get a sequencer step of their own. The sequencer takes about 140 cycles per CTU. A small frame (up to ``TWO_PASS`` CTUs) runs through the pipeline twice: the first run measures every CTU's size with the stream and recon writes off, and the second corrects the QPs from it. The QP that the decoder derives for a CU is computed in stage 2. jr_rc also works out the coder budget from ``JOB_CODER_BUDGET`` (or its default), but stage 2 does not take it yet.

Stage 2
-------

Stage 2 has one datapath of one 4x4 block (16 samples) per cycle. jr_pred predicts, jr_xfm forms the residual, transforms and quantizes, jr_recon dequantizes, inverse transforms, reconstructs and sums the SSE, and jr_rdo estimates rates, compares costs and schedules all of it. A TU of size N passes as (N/4)^2 blocks, and TUs follow each other with no bubble. The transform and the inverse transform already run as two lanes, one for 4x4 and 8x8 TBs and one for 16x16 and 32x32 TBs, and a merge behind each puts their results back into issue order (implementation document, Stage-2 lanes).

The stage makes two passes over a CTU that share the datapath.

- The decision pass runs the four levels side by side. Each level issues its PUs in its own dependency order and keeps a scoreboard of its decided PUs, and a PU goes once the PUs of its level that it reads and its four children are decided (the algorithm document's Decision schedule section gives the rules). Every PU tries the rough candidates that the work plan keeps, and each CU level is compared with the sum of its children. The 32x32 evaluation of a quadrant also runs the 64x64 candidates, and the 64x64 cost is summed from those results. Luma predictions read same-depth references inside the CTU and final reconstructed samples outside it. jr_recon keeps the bottom row and right column of every candidate of up to three PUs in flight, in two RAMs with room for eight, and when jr_rdo names a PU's best candidate it copies that candidate's edge blocks into the edge store of the PU's level (4x4, 8x8, 16x16 or 32x32), where later PUs of the same level find them. The 4x4 and 8x8 levels share one store and the 16x16 and 32x32 levels another, with the level in the word address. The copy reads each block's edges a cycle ahead, so it still writes one block a cycle from the cycle after the best leaves its queue. The chroma decision still reads source samples inside the CTU.
- The reconstruction pass codes the decided CUs in z-order from reconstructed samples only. A TU may start only when the neighbour-availability scoreboard shows every sample it reads is reconstructed. The pass derives each CU's QpY as the decoder will, writes the recon buffer and its QpY and TU-edge maps for jr_lf, and writes the CTU's syntax into the coefficient ring. The reconstruction of quadrant q runs under the decision of quadrant q+1, assuming the 64x64 CU loses. When it wins, the speculative work is rolled back.

The top line is written only from a committed CTU, and the above-left corner samples are held in registers, because the next CTU still reads them.

Every TU of the reconstruction pass gets a residual verdict from the walker when it is issued. jr_recon and the record writer both take it with the TU's first CG. A refused TU is reconstructed as its prediction and written with cbf 0, so the CU's QpY and cu_qp_delta follow the drop. The record writer counts the refused TUs that had levels, per CTU. A CTU whose rate-control result is marked minimal skips the decision. The walker then takes the partition that the picture edge forces, with the rough best modes, every verdict refuses, and jr_lf replaces the CTU's SAO decision with all-off parameters before the coder or the write-back see it. No verdict refuses a single TU yet, because the allowances' checks against the CTU limit, the frame room and the coder budget are not built.

Stage 2 also works out the CTU's final bound of the hard bit allowance (algorithm document, Hard bit allowance) and writes it, with the 3/2 emulation-prevention factor, into the ``bound`` field of the REC_CTU word, where the coder reads it for its segment decision. jr_rdo_allow keeps a copy of the CTU's ring words as the record writer writes them (512 words, indexed by the low ring address bits, which holds the largest CTU of 449 words) and walks it in coding order with its own set of context states. Each coded TB goes through an instance of the coder's residual binarizer (jr_cabac_resid), and each CU word is turned into its split flags, part_mode, mode flags, chroma mode, cbf flags and cu_qp_delta bins. Every regular bin adds the worst-case cost of its state from a table in 1/256 bit (``jr_rdo_cost_pkg``, written by ``scripts/gen_bin_cost.py``) and adapts the state as the coder does, every bypass bin adds 256, and each CU and TB is rounded up to whole bits on its own. The states take the slice QP's initial states at the first CTU of a slice and run on from CTU to CTU. They are saved when a CTU opens and restored, with the bound, when the 64x64 CU wins. A CU word is written only after the CU's TBs, so the walk skips the word that the record writer reserves for it and comes back once it is written, and the TBs are charged while the CU is still being reconstructed. A minimal CTU charges its reserve instead and leaves the states alone. The CTU closes only when the walk has caught up with the last word. The walk charges one regular bin a cycle, so a CTU with many bins now takes longer in stage 2. In the unit testbench a rough-only 64x64 CTU at QP 32 went from 1,266 to 3,515 cycles.

The record writer also counts the coder cycles of the CTU, from the coder's cost per syntax element and bin group. jr_rdo_count follows the CG words as they are written and walks each CG's levels in reverse scan order over two pipeline stages (significance, greater-1 and greater-2 flags, signs and the Rice chain of the remaining levels). The TB's last position, transform skip flag and CU syntax are added at the TB and CU ends, and jr_rdo adds the CTU-level syntax (the CTU start, split flags, terminating bin and any slice start or end). The count goes into the ``cycles`` field of the REC_CTU word. It leaves out the SAO syntax and any dependent segment break, which only stage 3 knows. For example, a CTU coded as one 64x64 CU without residual, in the middle of a slice with its mode coded as ``mpm_idx`` 0, counts 1 (CTU start) + 1 (split flag) + 1 (``prev_intra_luma_pred_flag``, with ``mpm_idx`` riding on it) + 1 (chroma mode) + 2 (chroma cbf, 0, so the second depth codes none) + 4 (``cbf_luma``) + 1 (terminating bin) = 11 cycles. Its cu_qp_delta is not coded.

Work limit
~~~~~~~~~~

jr_rdo_plan plans the work limit of a CTU when jr_rdo accepts it, while the stage waits for the CTU's context snapshot. It reads the rough lists of the four 32x32 PUs and the 64x64 PU (PUs 336 to 340) through the candidate RAM's read port, five reads on consecutive cycles, and then charges ``W`` as the Work limit section of the algorithm document gives it, once at every candidate's full count and once after each drop step. The first that fits ``JOB_WORK_BUDGET`` (0 selects 6,336) becomes the plan (``work_plan_t``), which holds whether the added MPMs run, how many rough candidates each PU keeps and whether the 64x64 candidates that a quadrant does not share are dropped. The decision pass starts only once the plan is ready, so the read port is never shared with the issue side or the walker. A rough-only CTU skips the reads and gets the full plan at once.

jr_rdo_issue works out the first MPM of a PU in the cycle it picks the PU, from the decided modes of the left and above PUs of the same level (the scorer's mode maps), the left CTU's final modes and DC above the CTU. The picker has already waited for those neighbours, and their modes reach the maps before their edges reach the edge store, so the maps are up to date at the pick. The MPM is issued after the kept rough candidates unless one of them has its mode, and at 32x32 a 64x64 candidate with the same mode shares its trial. With the MPM a PU has up to RDO_CAND + 1 candidates of its own, so the command tag carries a 3-bit slot and jr_recon_sd holds five candidates per capture context.

The plan takes 12 cycles from acceptance: five reads, one to capture the last list, five pipeline stages (the 64x64 candidates shared per quadrant and the areas of each level, the unshared counts and the fixed part, ``W`` per step, the comparisons with the budget, the choice), and one to raise ``o_ready``. No stage has more than a 16-bit three-input add or a compare, and the products are of 4-bit terms or by constants.

The chain constant ``C`` is the parameter ``CHAIN_CYCLES`` of jr_rdo_plan. It must equal ``WORK_CHAIN_CYCLES`` of the reference model, and both change together when the schedule's worst-case chain changes. For example, with ``CHAIN_CYCLES`` at 6,392 (the decision schedule's worst case on today's datapath) a full 64x64 CTU in the default build at RDO_CAND 3, with no transform skip and every 64x64 candidate shared, plans ``W = 6,392 + 16 x 64 + 3 x 1,024 = 10,488`` cycles. Against the default budget the first step gives 9,464, the second leaves it there, and the third gives 8,440, which still passes the budget, so the CTU keeps one candidate per PU and its cycles are not bounded by the plan.

The planned cycles, the steps and the cycles they removed are copied at the CTU's commit into ``o_last_cycles``, ``o_last_steps`` and ``o_last_removed``, which the testbench reads while the CTU is handed to the loop filter.

Transform path
~~~~~~~~~~~~~~

Each lane of jr_xfm (``jr_xfm_lane``) and of the inverse transform in jr_recon (``jr_itx``) runs a row pass and a column pass of the separable transform, both built from ``jr_xfm_pass`` for the lane's TB sizes. A row pass starts when a strip of N/4 blocks is in, and a column pass when the first block of the TU's last strip is in. Both then emit one block per cycle in raster order. A TU that follows a larger one in its lane waits in the pass's ring, so each lane keeps its TU order.

A column pass reads a whole block column per step, up to eight blocks in the large lane and two in the small one. The large lane's ring of 128 blocks is kept in eight one-read one-write RAM banks (``jr_xfm_tstore``), one block and its command per word, and the small lane's ring of 16 blocks in two. With B banks, entry i is placed in bank (i + i/B) mod B at address i/B, so the blocks of one column never share a bank, whatever the TU size and wherever the TU starts. For example, a 32x32 TU that starts at entry 13 reads entries 13, 21, ..., 69 for its first column, which are in banks 6, 7, 0, ..., 5. A block that is read in the cycle it is written is taken from the write port.

Sign data hiding decides each group's change on the way into its ring, once for a search over the whole group and once for a search that stops at the group's last significant coefficient. Which one applies is known only when every group of the TU is quantized, because only then is the group with the TU's last significant coefficient known. The first group of a TU therefore leaves jr_xfm only after its last group is quantized, and it does so in the same cycle, since the earlier groups are already in the ring.

For a TU of G = (N/4)^2 blocks, the waits alone add up to 4G - 4 cycles from the first block into jr_xfm to the last residual block out of jr_itx (12 for 8x8, 252 for 32x32). The forward column pass cannot finish before the whole TU is in, and it then takes G cycles. Sign hiding holds the TU until its last group, jr_itx needs every group before its first residual block, and jr_itx then emits G blocks. The pipeline adds 23 cycles in the large lane and 19 in the small lane, whose passes add their dot products of at most eight taps straight into the final sum, without a partial-sum register. One cycle of each is the register stage at jr_xfm's inputs. A 4x4 TU that finds both passes of a direction empty takes a direct two-stage path instead. ``make test-unit-xfm`` measures the latency of TUs sent to an empty path:

.. list-table::
   :header-rows: 1

   * - TU
     - Latency (cycles)
     - Budget with prediction and reconstruction (cycles)
   * - 4x4
     - 12
     - 16
   * - 8x8
     - 31
     - 28
   * - 16x16
     - 83
     - 70
   * - 32x32
     - 275
     - 230

Reconstruction link
~~~~~~~~~~~~~~~~~~~

In the reconstruction pass most TUs read the TU just before them, and the pass then moves at the pace of the link, which is the time from one TU's command to the command of the TU that reads it. When a 4x4 TU waits only for the TU before it, the link takes 16 cycles:

.. list-table::
   :header-rows: 1

   * - Step
     - Unit
     - Cycles
   * - Stage 1 (availability, reference read request) to the block's output register, with stage 5 skipped
     - jr_pred
     - 8
   * - Direct 4x4 transform (two stages), quantization (two stages), sign hiding cost and change
     - jr_xfm
     - 6
   * - Scoreboard update and the walker's command register
     - jr_rdo
     - 2

jr_recon reports a block of the direct 4x4 path of jr_itx done as soon as its levels arrive, four cycles before the block is written. jr_itx (three cycles) and the add and clip (one cycle) then run under the next TU's first prediction stages. The next TU's reference read then comes at the earliest one cycle before the write. The recon edge store therefore forwards a write made in the cycle of a read or in the cycle after it into the read's result. Blocks that take the separable passes of jr_itx are reported as their residual leaves jr_itx. The TU's SSE and ``o_tu_done_valid`` keep their timing, and the commit and the rollback wait for the last of them, so neither can overtake a write.

A 4x4 TU's references are never filtered, so jr_pred lets a 4x4 TU skip stage 5 and load its TU context from stage 4. It does so only when no command came in the cycle before, because the block ahead could otherwise meet it in the block engine or still read the context it replaces. A 4x4 TU issued right behind another command takes the full nine cycles. In jr_xfm the direct path takes the residual without a register of its own, and a lone 4x4 TU that sign hiding takes from the ring's write port skips the read stage when that stage is empty, so its search and its change share a cycle.

A larger TU's link is its prediction latency (nine cycles), its transform latency from the table above and the two cycles of jr_rdo, since its last block is reported done as its residual leaves jr_itx.

Stage 3
-------

jr_lf deblocks the CTU on the 8x8 grid. Edges whose far side is not reconstructed yet are deferred: the right four columns until the next CTU, the bottom four luma lines until the CTU below. The four-line buffer holds the bottom lines of the CTU row above. jr_lf decides SAO, passes the parameters to the coder at once, applies SAO and writes the final samples back in the source's format.

When the job sets an SAO flag, the pass continues with a statistics walk before the write-back. The walk reads the deblocked window one block row at a time, two blocks a cycle, into three rotating row buffers, and classifies the block row above the one being read, one 4x8 group a cycle, against its source tile. A component's last block row has no row below it to read, so its groups go out one a cycle while the next component's first rows are read. The statistics hold a count and an error sum for each of the 32 bands and for each category of the four edge classes, per component. The decision streams these 48 entries of the three components side by side through one offset and distortion pipeline each, keeps the best band position in a sliding window and costs the candidates in the order the SAO section of the algorithm specification gives. The left CTU's parameters are kept in registers and those of the CTU row above in the SAO parameter line. With both flags clear the walk is skipped and every CTU gets all-off parameters at once.

Edge offset needs final neighbours on every side, so with SAO on the written window moves one more sample up and to the left (x0-5 to x0+58 in luma, x0-5 to x0+26 in chroma). Each written 4x4 block then straddles four window blocks. We assemble it from the block just read, the previous block and the last two rows of the block row above, and filter it on its way into the staging rows. At the CTU's top those two rows come from the SAO line. At its left edge the left CTU's last two columns come from a small single-port RAM that was written during that CTU's write-back. It holds one word per block row and component, the two columns of the block row's four rows, and the word is read as the walk starts the block row, so it arrives with the row's first block. The two rows above a block row were already overwritten by the current CTU one block row earlier, so they are kept in flops from that earlier read.

The SAO decision is reached at a fixed point of the pass, which the algorithm specification bounds by D_max (1,200 cycles). The latest points below are those of ``make test-unit-lf``:

.. list-table::
   :header-rows: 1

   * - Step of the pass
     - Cycles
   * - Load of the recon words and the line buffer blocks
     - 419
   * - Deblocking, four passes over the edge segments
     - 400
   * - Statistics walk (luma, then Cb and Cr) and decision
     - 337
   * - SAO parameters valid, after the descriptor handshake
     - 1,157 (757 with deblocking disabled)

jr_cabac reads CTU records from the coefficient ring and SAO parameters from jr_lf, binarizes every syntax element and codes one regular bin and up to four bypass bins per cycle. After each CTU it publishes its context states and bit count. jr_nal writes the parameter sets and slice headers, applies emulation prevention and writes the byte stream into a ring in memory.

Stage 3 holds one CTU at a time. jr_lf takes the next CTU only once the coder has coded the previous one, so the coder is idle when the SAO parameters of a CTU arrive and starts on it at once. A CTU's stage-3 time is then the SAO decision point plus the coder's cycles for it, and the loop filter's write-back runs under the coding.

The coder hands the arithmetic coder one step every cycle from the CTU start to its last bin. The record walker (with jr_cabac_walk_cu, which lists the syntax of the current CU), the SAO binarizer and the residual binarizer each pick their next coded element while the current step goes out, skipping elements that are not coded, and a residual TB starts in the cycle of the step before it. Bypass bins of consecutive elements go out as one string, four bins a step. The signs and escape codes of a CG come from jr_cabac_cg_bypass, which binarizes one escape code a cycle from the cycle the CG is taken, ahead of the CG's flags, and the SAO binarizer lays out the strings behind its two type bins when it takes the parameters. The walker reads the next ring word as soon as the residual binarizer has taken its last CG word, and the residual binarizer codes the first significance bin of CG 0 straight from the ring output. The walker also reads the next CTU's record word once stage 2 has committed it and takes it with the CTU's closing step, so the only cycle between two CTUs is the one that takes the SAO parameters. A CTU therefore costs exactly what the cost table of the algorithm specification gives, and jr_cabac asserts it. The context set is computed once per frame at frame start, because every slice of the frame has the job QP, and the segment start of a slice loads it in the same step. The coder keeps its clock running for the computation (34 cycles), so the set is ready long before the first CTU's records arrive.

Under a byte limit the coder also decides where dependent slice segments start. After the last bin of each CTU that does not end its slice, the walker reads the next CTU's record word for its bound, and jr_cabac_seg compares the open segment's size plus that bound with the limit. The size comes from the coder's own counts (header length, bits put out, emulation prevention bytes among the settled bytes), so the answer never depends on how far the stream writes have run. The check waits until stage 2 has committed the next CTU and the coder has drained its settled bytes. On a break the CTU ends with ``end_of_slice_segment_flag`` 1, and the next CTU starts a dependent segment with a fresh arithmetic coder and the same context states. The walker raises the two waits of the check on its own outputs, so jr_cabac leaves them out of the CTU's count as it does the SAO wait, and the cycle assertion adds the check's fixed 7 cycles. jr_nal measures every written segment and sets the frame's OVERSIZE_SEG flag when one passes the limit.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Store
     - Owner
     - Size at the default build
   * - Source store, 4 slots of 192 tiles
     - jr_fetch
     - 245,760 bits
   * - Rough-decision source line and left column
     - jr_rmd
     - 40,960 bits, plus 65 samples in flops
   * - Rough candidate lists, 2 slots
     - jr_rmd
     - 12,276 bits
   * - Recon CTU buffer, 2 slots, with QpY and TU-edge maps
     - jr_recon
     - 122,880 bits
   * - Top-line recon, luma and interleaved chroma
     - jr_recon
     - 81,920 bits
   * - Same-depth luma edge stores, 4 levels in 2 stores, and the candidates' edges of eight PUs
     - jr_recon
     - 81,920 bits in 64 small arrays, plus 20,480 bits in 2 arrays
   * - Deblocking four-line buffer
     - jr_lf
     - 327,680 bits
   * - SAO line, two rows of each component
     - jr_lf
     - 163,840 bits
   * - SAO parameter line, one entry per CTU column
     - jr_lf
     - 6,208 bits
   * - Left CTU's last two columns for SAO, 38 words of 80 bits
     - jr_lf
     - 3,040 bits
   * - SAO walk row buffers, 3 rows of 4 banks of 5 words of 160 bits
     - jr_lf
     - 9,600 bits (8,160 used)
   * - Coefficient ring, 1,024 words of 296 bits
     - jr_cabac
     - 303,104 bits
   * - Forward column-pass ring, 8 banks of 16 words of 325 bits
     - jr_xfm
     - 41,600 bits
   * - Sign-hiding ring, 128 words of 320 bits
     - jr_xfm
     - 40,960 bits
   * - Inverse column-pass ring, 8 banks of 16 words of 293 bits
     - jr_recon
     - 37,504 bits

Every array above 4,096 bits goes through the RAM wrappers (``jr_ram_sp``, ``jr_ram_1r1w``) onto the PDK's SRAM macros, and smaller arrays are flops.

The SAO walk's row buffers are an example of banking for a wide read. A group of pair t (window columns 8t+3 to 8t+12) touches window blocks 2t to 2t+3 in each of the three rows, above, centre and below. Each row is therefore split by block column into four one-read one-write RAMs, block b going to bank b mod 4 at word b / 4, so the four blocks of a group always come from four different banks, and the two blocks written each cycle from two. The banks are read one cycle before the group goes out. The block of the row below that arrives from the work buffer in that same cycle is not in the RAM's read data yet, so that cycle's writes are kept in a register and replace the stale word.

Power
-----

Each unit runs on its own gated clock. The gate's enable is the unit's job enable ANDed with its activity, and reset, abort and frame start force every gate open. Inside the units, pipeline registers load only when valid data enters, multiplier operands are held when their results are unused, and RAMs are selected only on access.
