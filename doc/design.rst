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

The coder is the only source of real bit counts and adapted context states, and it runs up to three CTUs behind stage 2. To keep the RTL and the reference model in lockstep, all feedback has a fixed lag of three CTUs. Stage 2 and rate control for CTU k use the states and bit counts after CTU k-3 of the same slice, and wait if those have not arrived. The first three CTUs of a slice use the states initialised for the slice QP. Nothing the block decides may depend on how far the coder has got.

Stage 1
-------

jr_fetch reads NV12 or P010 with one INCR burst per CTU row segment, splitting a segment where it would cross 4 KB, with up to eight bursts in flight. It writes the source store as 8x4 tiles, so stage 2 gets 32 samples per cycle, and replicates the last column and row where the CTU extends beyond the picture.

jr_rmd is the nine-lane rough-decision engine of "Parallel Pipeline Hardware Design of Intra Rate-Distortion Optimization Prediction Mode in HEVC" (sections 2.1 to 2.4). It predicts from source samples, walks the 256 4x4 blocks of the CTU in z-order for each PU size from 4x4 to 32x32, and runs the 35 modes as four batches of nine lanes. Each size takes 1,024 cycles and the CTU 4,096. Costs are SATD plus sqrt(lambda) times the MPM-based mode bits. The 64x64 cost of a mode is the sum of the four 32x32 SATDs of that mode, which is exact because a 64x64 intra CU is predicted as four 32x32 TUs. The best RDO_CAND modes of each of the 341 PUs go into a two-slot RAM, and the SATD sums go to jr_rc.

jr_rc gives every quantization group a QP and every CTU a bit allowance before the CTU enters stage 2. The QP that the decoder derives for a CU is computed in stage 2.

Stage 2
-------

Stage 2 has one datapath of one 4x4 block (16 samples) per cycle. jr_pred predicts, jr_xfm forms the residual, transforms and quantizes, jr_recon dequantizes, inverse transforms, reconstructs and sums the SSE, and jr_rdo estimates rates, compares costs and schedules all of it. A TU of size N passes as (N/4)^2 blocks, and TUs follow each other with no bubble.

The stage makes two passes over a CTU that share the datapath.

- The decision pass goes quadrant by quadrant and, inside a quadrant, bottom-up. Every PU tries its rough candidates, and each CU level is compared with the sum of its children. The 32x32 evaluation of a quadrant also runs the 64x64 candidates, and the 64x64 cost is summed from those results. Luma predictions read same-depth references inside the CTU and final reconstructed samples outside it. jr_recon keeps the bottom row and right column of every candidate of the PU in flight, and when jr_rdo names the PU's best candidate it copies that candidate's edge blocks into the edge store of the PU's level (4x4, 8x8, 16x16 or 32x32), where later PUs of the same level find them. A PU's first candidate therefore waits until the PU before it is decided and its edges are copied. The chroma decision still reads source samples inside the CTU.
- The reconstruction pass codes the decided CUs in z-order from reconstructed samples only. A TU may start only when the neighbour-availability scoreboard shows every sample it reads is reconstructed. The pass derives each CU's QpY as the decoder will, writes the recon buffer and its QpY and TU-edge maps for jr_lf, and writes the CTU's syntax into the coefficient ring. The reconstruction of quadrant q runs under the decision of quadrant q+1, assuming the 64x64 CU loses. When it wins, the speculative work is rolled back.

The top line is written only from a committed CTU, and the above-left corner samples are held in registers, because the next CTU still reads them.

Stage 3
-------

jr_lf deblocks the CTU on the 8x8 grid. Edges whose far side is not reconstructed yet are deferred: the right four columns until the next CTU, the bottom four luma lines until the CTU below. The four-line buffer holds the bottom lines of the CTU row above. jr_lf decides SAO, passes the parameters to the coder at once, applies SAO and writes the final samples back in the source's format.

jr_cabac reads CTU records from the coefficient ring and SAO parameters from jr_lf, binarizes every syntax element and codes one regular bin and up to four bypass bins per cycle. After each CTU it publishes its context states and bit count. jr_nal writes the parameter sets and slice headers, applies emulation prevention and writes the byte stream into a ring in memory.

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
   * - Same-depth luma edge stores, 4 levels, and the edges of one PU's candidates
     - jr_recon
     - 112,640 bits in 128 small arrays, plus 2,560 bits
   * - Deblocking four-line buffer and SAO line
     - jr_lf
     - 327,680 bits
   * - Coefficient ring, 1,024 words of 296 bits
     - jr_cabac
     - 303,104 bits

Every array above 4,096 bits goes through the RAM wrappers (``jr_ram_sp``, ``jr_ram_1r1w``) onto the PDK's SRAM macros, and smaller arrays are flops.

Power
-----

Each unit runs on its own gated clock. The gate's enable is the unit's job enable ANDed with its activity, and reset, abort and frame start force every gate open. Inside the units, pipeline registers load only when valid data enters, multiplier operands are held when their results are unused, and RAMs are selected only on access.
