Reference model
===============

The reference model is a transaction-level C model of the whole encoder. It takes one source picture and one job, and it produces the byte stream, the reconstruction that the block writes back, and per-CTU records of the coded syntax. It is written from H.265 and from the encoding algorithm document, and it makes every decision the way the block does: the rough decision on source samples, the fine decision with the lag-3 context snapshot, the reconstruction pass with the QpY derivation of H.265 clause 8.6.1, CABAC, deblocking, the SAO decision and its application, and NAL packing. Where the RTL and the model disagree, the algorithm document decides which one is fixed.

The model works on one picture at a time and keeps no state between pictures, so a testbench can run several encodes in one process. It is plain C11 and builds with ``make model`` into ``build/model/``.

Structure
---------

The model follows the block's stages, one CTU at a time in raster order.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``rough.c``
     - Rough decision over the 341 PUs, SATD, MPM bits, candidate lists, the 64x64 sums, and the rough-only partition
   * - ``rough_ctu.c``
     - The rough decision of one CTU from its own samples and neighbours, for the unit testbench of jr_rmd
   * - ``decide.c``
     - Decision pass (source or same-depth references inside the CTU), split and NxN decisions, the 64x64 union, chroma decision, the work counts
   * - ``encode.c``
     - Picture loop, reconstruction pass and QpY, parameter sets, slice headers, records, the library entry
   * - ``ratectl.c``
     - Rate control: frame offset, SATD offsets, coder floor, QG QPs, and the flat entry for the unit testbench of jr_rc
   * - ``allowance.c``
     - Hard bit allowance and coder allowance: charges, frame room, reserves, minimal CTUs, the residual drops and the exact coder cycles
   * - ``predict.c``
     - Availability (H.265 clause 6.4.1), reference substitution and filtering, intra prediction
   * - ``transform.c``
     - Forward and inverse transforms and transform skip, quantization with the rounding offset, sign data hiding, dequantization
   * - ``syntax.c``
     - Binarization and context selection of the CTU syntax, shared by the coder and the rate estimator
   * - ``cabac.c``
     - Arithmetic coder, context initialization, bit writers
   * - ``deblock.c``
     - Deblocking pass of one CTU with the edge sets of the algorithm document
   * - ``sao.c``
     - SAO statistics, offsets, decision and syntax, the parameter records, the test pattern, and SAO applied to the whole picture
   * - ``tables.c``
     - Tables of H.265 and the lambda and bit-cost tables of the algorithm document
   * - ``unit_coder.c``
     - Coding of given CTU syntax and SAO parameters for the unit testbenches of jr_cabac: tokens, per-CTU feedback, cycles by the cost table, and segment breaks from a given bound
   * - ``unit_filter.c``
     - Loop filter of a given reconstruction, QpY map and TU map for the unit testbench of jr_lf
   * - ``unit_pred.c``
     - Intra prediction of given source and reconstruction planes for the unit testbench of jr_pred, in either pass, with counts of strong filtering and substitution
   * - ``unit_recon.c``
     - Scaling, inverse transform and reconstruction of a given TU for the unit testbench of jr_recon
   * - ``unit_rdo.c``
     - Decision pass, reconstruction pass and allowance of given levels and SSE for the unit testbench of jr_rdo, with the REC_CTU bound and coder cycles and the residual rate of a given TB

The unit testbenches of jr_cabac, jr_lf, jr_pred, jr_recon and jr_rdo bring their own random stimulus and take every expected value from ``unit_coder.c``, ``unit_filter.c``, ``unit_pred.c``, ``unit_recon.c`` and ``unit_rdo.c``, which run the same code as the picture loop. The coder's entry takes the CTU syntax as the ring records carry it and the SAO parameters as jr_lf hands them over. It decides segment breaks with the bound that the testbench writes into the REC_CTU word, where the picture loop uses its stand-in bound. The filter's entry deblocks CTU by CTU, takes the SAO statistics and decision after each CTU's pass, and applies SAO to the whole picture, as the picture loop does. The prediction entry predicts a decision-pass TU as the block does, with source references inside the CTU for chroma and the CTU's reconstruction standing in for the luma level being decided. The jr_rdo entry runs ``fine_decide``, the reconstruction pass and the allowance on the CTU's rough candidates, QG QPs and context snapshot as the testbench hands them over. Its testbench has no samples, so the encoder's ``stimulus`` hook gives the levels and SSE of every block in place of prediction, transform and quantization. The picture loop leaves the hook empty, so every block there goes through ``code_block``. A CTU that rate control marks minimal skips the decision and is coded as the allowance codes a refused CTU.

The rate estimator and the coder call the same binarization code through a bin sink. A sink either codes a bin with the arithmetic coder and adapts its context, or adds the bin's fractional cost from a frozen set of context states. Context selection and Rice parameter updates are therefore the same in both by construction.

Each CTU is coded right after its reconstruction, and the context states after it are kept. The decision for CTU k reads the states kept after CTU k-3 when that CTU is in the same slice, and the initial states at the slice QP otherwise. The loop filter also runs CTU by CTU, right after the reconstruction, on a copy of the reconstruction, because intra prediction of later CTUs reads unfiltered samples. The deblocking pass of CTU k filters exactly the edges that the algorithm document assigns to that pass, and the SAO statistics of CTU k are taken right after it, so samples near the CTB's right and bottom boundary are counted in the state that jr_lf sees. The SAO parameters of CTU k are therefore known before CTU k is coded, as in the block. SAO is applied once the last CTU has passed, to the completely deblocked picture, with H.265 clause 8.7.3.

Command line
------------

``build/model/jr_model -i source.yuv -o stream.hevc [options]`` encodes every whole frame of the source file. Each frame becomes one IDR picture with its own parameter sets, and the streams, reconstructions and records of the frames are concatenated. The source holds the luma plane followed by the interleaved chroma plane, without padding, in NV12 (8 bits) or P010 (10 bits in bits 15:6, little-endian). The reconstruction is written in the same layout.

.. list-table::
   :header-rows: 1

   * - Option
     - Job field
     - Default
   * - ``--width``, ``--height``
     - picture size, even values from 8 to 4096
     - 416, 240
   * - ``--format nv12|p010``
     - source format and bit depth
     - nv12
   * - ``--qp``
     - frame QP, 0 to 51
     - 32
   * - ``--qg-depth``
     - quantization group depth, 0 to 2
     - 0
   * - ``--slice-ctus``
     - CTUs per slice, 0 for one slice
     - 0
   * - ``--slice-bytes``
     - byte limit of a slice segment (``JOB_SLICE.BYTES``), 0 for none
     - 0
   * - ``--deblock-disable``, ``--beta-offset-div2``, ``--tc-offset-div2``
     - deblocking control
     - 0, 0, 0
   * - ``--sao-luma``, ``--sao-chroma``
     - slice SAO flags
     - 1, 1
   * - ``--sign-hiding``, ``--transform-skip``
     - PPS flags
     - 0, 0
   * - ``--cb-qp-offset``, ``--cr-qp-offset``
     - PPS chroma QP offsets, -12 to 12
     - 0, 0
   * - ``--quant-offset``
     - rounding offset in units of 1/512
     - 171
   * - ``--rough-only``
     - rough decision only
     - 0
   * - ``--rdo-candidates``
     - RDO_CAND of the build, 1 to 4
     - 3
   * - ``--qp-spread``
     - test hook in place of rate control: QG QPs spread by up to this many steps around the frame QP, in a fixed pattern per CTU and QG
     - 0
   * - ``--rc-enable``, ``--two-pass``
     - ``JOB_QP`` RC_ENABLE and TWO_PASS
     - 0, 0
   * - ``--target-bits``, ``--cap-bits``
     - ``JOB_TARGET_BITS`` and ``JOB_CAP_BITS``
     - 0, 0
   * - ``--exhaustive``
     - model only: 1 for the exhaustive decision described below, 2 for the same search over the rough candidates only
     - 0
   * - ``--search-same-depth``, ``--search-snapshot``
     - model only: the exhaustive search on same-depth references, and with the rates of the lag-3 snapshot
     - 0, 0
   * - ``--sao-pattern``
     - model only: SAO parameters from a fixed table of cases in place of the decision, starting at case N (see SAO records)
     - 0
   * - ``--same-depth``
     - decision pass on same-depth reconstruction inside the CTU (0 for the first build's source references)
     - 1
   * - ``--split-chroma``
     - chroma cost in the split decisions: 1 for DM on each level's best luma candidate, 2 for the best of the five chroma modes, which the CU then keeps, 3 for DM with the chroma decision on source samples, as without the option, and 4 for the chroma syntax rate alone (the DM bin and the likelier value of cbf_cb and cbf_cr, once per CU)
     - 0
   * - ``--mpm-candidates``
     - 0 to 3: the first N most probable modes that a candidate list lacks are added to it (the block adds the first)
     - 1
   * - ``--drop64``
     - 64x64 candidates dropped between quadrants
     - 0
   * - ``--exact64``
     - model only: the 64x64 CU evaluated as it is coded, each of its four TUs predicted from the ones before it
     - 0
   * - ``--decided-refs``, ``--decided-top``
     - model only: 3, 4 or 5 to predict luma from the decided CUs outside the PU's own 8x8, 16x16 or 32x32 node instead of the level's plane (see below), and the largest log2 size of the PUs and comparisons that take part (0 for all)
     - 0, 0
   * - ``--mpm-skip64``, ``--source-below-left``
     - no MPMs added to the 64x64 list (as in the block), and, model only, the decision pass's luma references below-left of a PU read source samples inside the CTU, so that a PU need not wait for its below-left neighbours
     - 1, 0
   * - ``--rough-weight``
     - model only: weight of the mode bits in the rough cost in quarters, 0 for the algorithm's weight of 4
     - 0
   * - ``--work-limit``, ``--work-budget``
     - the work limit's per-CTU plan, and its budget (``JOB_WORK_BUDGET``, 0 for the default)
     - 0, 0
   * - ``--ts-trial``
     - transform-skip trial of 4x4 PUs when transform skip is enabled: 1 with the rough rank-1 candidate, 2 with every candidate
     - 0
   * - ``--bit-allowance``, ``--coder-allowance``
     - the hard bit allowance and the coder allowance act (drops and minimal CTUs)
     - 0, 0
   * - ``--coder-budget``
     - ``JOB_CODER_BUDGET``, 0 for the default
     - 0
   * - ``--early-stop``
     - early termination applied in the decision, so that a stopped candidate keeps its partial cost. The stop is exact, so the output is the same as without it.
     - 0
   * - ``--rough-bits``
     - model only: the rough cost's mode bits of MPM 0, MPM 1 and 2 and the other modes as three digits, 0 for the algorithm's 236
     - 0
   * - ``--rough-hadamard``
     - model only: PUs up to this log2 size are scored with 4x4 Hadamards instead of 8x8 ones (0 for none)
     - 0
   * - ``--rough-unfiltered``
     - model only: the rough decision predicts from unfiltered references
     - 0
   * - ``--rough-planar``, ``--rough-spread``
     - model only: planar takes the last place of a rough list that lacks it, and an angular mode next to a mode already in the list is passed over for the next one in rank
     - 0, 0
   * - ``--split-bias``, ``--nxn-bias``
     - model only: the split side of the 16x16 to 64x64 split decisions, and the NxN side of the 8x8 decision, weighed by 1 + N/256 in the comparison (negative N favours the split)
     - 0, 0
   * - ``--decision-lambda``
     - model only: lambda of the luma decisions in sixteenths of the table value, 0 for 16 (the chroma decision keeps the table value)
     - 0
   * - ``--ts-choice``
     - model only: the mode of the rank-1 transform-skip trial (``--ts-trial 1``) in place of the rank-1 candidate, 1 for the lowest rough SAD cost of the 35 modes, 2 for the first MPM of the decision's list, 3 for the lowest rough SAD cost of the PU's candidates
     - 0
   * - ``--mpm-fill``
     - model only: a PU whose rough list already holds its first MPM evaluates another mode instead, so it still runs RDO_CAND + 1 candidates: 1 for the next rough mode in rank, 2 for the next MPM that the list lacks
     - 0
   * - ``--recon``, ``--records``, ``--candidates``, ``--sao``, ``--work``, ``--segments``
     - output files
     - none

For every frame the command line prints ``frame N: B bytes, QP sum S`` on its standard output, where ``B`` is the frame's size in the stream and ``S`` is what ``RESULT_QP_SUM`` must read.

Library
-------

``dv/model/jr_model.h`` declares the library that ``make model`` builds as ``build/model/libjr_model.a``. A testbench fills a ``jr_model_job`` (``jr_model_defaults`` gives the values above), points a ``jr_model_source`` at the two planes with their strides in bytes, and calls ``jr_model_encode``. The result holds the stream, the reconstruction and the four text files of one picture (records, candidates, SAO records and the work report), allocated by the model and freed by ``jr_model_release``. ``jr_model_check`` returns nonzero for a job the model refuses. For DPI-C there is also ``jr_model_encode_flat``, which takes the job as an array of ints in the field order of ``jr_model_job``, the source as one packed frame, and caller buffers with their capacities, so the testbench can import it with fixed-size arrays and no handles:

.. code-block:: systemverilog

   import "DPI-C" function int jr_model_encode_flat(
     input int job_fields[19], input int field_count,
     input byte unsigned source[SOURCE_BYTES],
     output byte unsigned stream[STREAM_BYTES], input int stream_capacity, output int stream_size,
     output byte unsigned recon[SOURCE_BYTES], input int recon_capacity, output int recon_size,
     output byte records[RECORD_BYTES], input int records_capacity, output int records_size);

Arrays of fixed size reach C as plain pointers. Open arrays (``[]``) would arrive as handles and need the simulator's accessor functions.

It returns 0 on success, a negative value from -1 to -9 for a refused job, and -10 when an output does not fit its buffer. The flat entry returns neither the segment list nor the oversize flag.

Records
-------

The records file has one line per CTU, in coding order. The command line puts a line ``frame N`` in front of each frame. A CTU line is

.. code-block:: text

   ctu ADDR x CX y CY qp QP cus N | CU | CU ...

where ``ADDR`` is the CTU address in raster order, ``CX`` and ``CY`` the CTU column and row, ``QP`` the CTU QP of rate control, and ``N`` the number of CUs. Each ``CU`` field is

.. code-block:: text

   cu X Y SIZE PART luma MODES chroma INDEX/MODE cbf Y,CB,CR qpy QPY dqp DELTA TB...

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``X Y``
     - CU position in luma samples inside the CTU
   * - ``SIZE``
     - CU size, 8 to 64
   * - ``PART``
     - ``2nx2n`` or ``nxn``
   * - ``MODES``
     - luma mode, or four modes separated by commas for NxN
   * - ``INDEX/MODE``
     - ``intra_chroma_pred_mode`` (4 is DM) and the derived chroma mode
   * - ``Y,CB,CR``
     - cbf flags of the luma, Cb and Cr TBs in coding order, one digit per TB (four luma digits for NxN and 64x64, four chroma digits for 64x64)
   * - ``QPY``
     - the CU's QpY as the decoder derives it
   * - ``DELTA``
     - ``-`` when the CU codes no ``cu_qp_delta``, else the value and the luma TB index of the TU that carries it (``0@2``)
   * - ``TB``
     - one field per coded TB (cbf 1) in coding order, written ``NAMEk=HASH/COUNT``, with ``/ts`` appended when the TB uses transform skip

A TB field names the component and the TB index in the CU (``y0`` to ``y3``, ``cb0`` to ``cb3``, ``cr0`` to ``cr3``). Coding order is luma, Cb, Cr per TU, except that the chroma TBs of an NxN CU follow its fourth luma TB, which is also the order of the coefficient ring. ``COUNT`` is the number of nonzero levels after sign hiding. ``HASH`` is the 32-bit FNV-1a hash, printed as eight hexadecimal digits, of the TB's levels in raster order (row by row, each row left to right), each level taken as a 16-bit two's complement value and fed low byte first. The hash starts from 2166136261 and each byte is XORed in and multiplied by 16777619. For example, a 4x4 TB whose only nonzero level is 1 at the top-left hashes the bytes ``01 00`` followed by 30 zero bytes. The testbench rebuilds the raster order of a TB from its coefficient ring words, which hold one CG each in raster CG order.

SAO records
-----------

The SAO file has one line per CTU in coding order, with only the values that the CTU's syntax carries. The command line again puts ``frame N`` in front of each frame.

.. code-block:: text

   sao 0 y band 0 -1,0,3,0 cb edge 1 3,1,-2,-4 cr edge 1 2,1,-2,-4
   sao 1 merge left
   sao 2 y off cb off cr off
   sao 3 none

A CTU that merges shows only ``merge left`` or ``merge up``. Otherwise each component whose slice flag is set follows as ``off``, ``band P`` with the band position, or ``edge C`` with the edge class, and the four offsets ``SaoOffsetVal[1]`` to ``SaoOffsetVal[4]`` (signed, so edge categories 3 and 4 show negative values). ``none`` stands for a picture with both slice flags clear. The testbench prints the parameters at the ``sao`` observation point in the same form, so a field that the syntax does not carry can never cause a mismatch.

``--sao-pattern N`` replaces the decision by a table of ten cases, CTU k taking case ``(k + N) mod 10``: band positions 0, 15, 28 to 31 (positions above 28 wrap around to band 0), every edge class in luma and chroma, offsets at ``+omax`` and ``-omax``, luma or chroma alone, merge-left and merge-up. Where a merge is not allowed the CTU takes random parameters of its own. The pattern checks the model's SAO syntax and application against the decoder on parameters that the decision seldom picks.

Work report
-----------

The work file has one line per CTU:

.. code-block:: text

   ctu ADDR candidates N blocks B reuse64 R stopped S dropped64 D changed64 C truncated64 T plan P steps K removed M bits A bound U room V allowance A2 minimal I cycles Y tree G dropped L,F,Z exempt64 E unexempt64 X spec64 W

All counts are in 4x4 luma blocks of the decision pass and count what the model evaluates, whatever the decision options.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``N``
     - luma candidate trials, 64x64 candidates evaluated on their own included
   * - ``B``
     - blocks of those trials
   * - ``R``
     - blocks of 64x64 quadrant costs taken from a 32x32 candidate's trial (the 64x64 reuse)
   * - ``S``
     - reconstructed blocks after the point where a candidate stops early (the exact stop of the algorithm document), whose rate and comparison are saved
   * - ``D``
     - blocks of 64x64 candidates that the between-quadrant drop would skip
   * - ``C``
     - 1 when that drop would change the 64x64 decision
   * - ``T``
     - 1 when the 64x64 decision would change if each 64x64 quadrant cost were cut off where the stop would cut the quadrant's own candidates
   * - ``P``
     - the work limit's planned cycles after its last step
   * - ``K``
     - the number of plan steps taken (0 to 4), always 0 when the work limit is off
   * - ``M``
     - the planned cycles that those steps removed
   * - ``A``
     - the CTU's coded size ``b(j)`` as rate control counts it
   * - ``U``
     - the CTU's final bound of the hard bit allowance, ``Bd(j)``, which is its reserve when the CTU is minimal
   * - ``V``
     - the frame room ``V(k)``, or ``none`` without a cap (then without the allowance field)
   * - ``A2``
     - the allowance ``A(k)`` that jr_rc hands on with the CTU
   * - ``I``
     - 1 when the CTU is coded minimally
   * - ``Y``
     - the CTU's exact coder cycles by the coder's cost table, the CTU start and SAO included, which the coder's own count must equal
   * - ``G``
     - the count that stage 2 reports with the CTU, ``Y`` less the SAO syntax (the coder allowance holds it less the cycle of the CTU start against its budget)
   * - ``L,F,Z``
     - TBs whose residual was dropped by the per-CTU limit, the frame room and the coder budget
   * - ``E``
     - blocks after the point where a 32x32 candidate that also gives a 64x64 quadrant cost would have stopped, had it not been exempt (candidates of rank 2 and above, stopped against the best cost of the candidates before them)
   * - ``X``
     - 1 when the 64x64 decision would change if those candidates had stopped there and their 64x64 quadrant costs had been cut off at that point
   * - ``W``
     - ``-`` unless the 64x64 CU wins. Then ``C,N,S,L``: the CUs of the four quadrants' own partition that the 64x64 CU replaces, how many of them are NxN, and the TBs of quadrant 2 in that partition that would go to the small lane (4x4 and 8x8, luma and chroma) and to the large lane

The allowance fields are computed for every job, and the drops and the minimal CTUs of step 5 happen only with ``--bit-allowance 1`` or ``--coder-allowance 1``, so the stream of a job without them is the one the RTL codes today. A CTU whose room is below its reserve is coded minimally in every job with a cap, because jr_rc marks it whatever the options. ``A`` never passes ``U`` in any job, which ``make test-model`` checks.

The testbench prints the block's own plan of each CTU under the same names, as ``rtl work ctu ADDR plan P steps K removed M``, and compares it with these fields.

The stop count belongs to the model's issue order. An RTL that issues in another order stops at the same points but may learn the best cost of a PU at another time, so its own count can differ, and it is not compared. Rough-only and exhaustive jobs write zeros.

Slice segments
--------------

With ``--slice-bytes`` set, the PPS enables dependent slice segments and the model ends segments by the rule of the algorithm document (Slices, Segment byte limit). Before coding a CTU that does not start a slice, it compares the segment's size so far and the CTU's bound with the limit, and on a break it codes ``end_of_slice_segment_flag`` 1 on the previous CTU, flushes, and starts a dependent segment at this CTU. A CTU's ``end_of_slice_segment_flag`` is therefore coded only once the next CTU has been reconstructed, and its size report to rate control follows it. The first pass of a two-pass frame decides its breaks the same way.

The arithmetic coder of the model writes whole bytes and resolves carries late, so it cannot say on its own which bits are settled. With a byte limit the coder also keeps every bit it puts out in its carry form, one per renormalization shift and one per bypass bin, and counts the held bits as the rule describes.

The CTU's bound in that comparison is the final bound ``Bd`` of the hard bit allowance with the 3/2 factor, ``ceil(3 * Bd / 2)``, which is what stage 2 writes into the ``REC_CTU`` word. The model keeps that bound on every CTU whether or not the allowances act, so a byte limit alone is enough. Under a byte limit the bound and the reserve include the 96 bits of a dependent segment header.

A segment always holds at least one CTU, so only a segment of a single CTU can end over the limit, and it sets the result's oversize flag (``RESULT_FLAGS.OVERSIZE_SEG``). The segments file has one line per segment, with its address, CTU count and size as the stream has it (the NAL unit without its start code):

.. code-block:: text

   segment 0 address 0 ctus 1 bytes 4487 independent oversize
   segment 1 address 1 ctus 3 bytes 734 dependent

For example, 8-bit noise 200x120 at QP 22 codes its full CTUs in 3,800 to 4,500 bytes, so with a limit of 1,400 bytes every CTU makes its own segment, and all but the two 8-sample-wide CTUs at the right edge are oversize. Mandelbrot 416x240 at QP 32 with the same limit splits into six segments of 548 to 993 bytes, five of them starting in mid-row. Segments end short of the limit because the bound charges every regular bin the most it can cost at any range and the SAO syntax at its worst.

Rough candidates
----------------

The candidates file has, per CTU, a line ``ctu ADDR satd SATD qg S0 ... S15`` with the SATD sums for rate control (``satd_ctu`` and ``satd_qg`` in z-order of the 16x16 blocks), followed by 341 lines ``pu INDEX MODE:COST ...``, one per PU in the order of the algorithm document (4x4 PUs 0 to 255, then 8x8, 16x16, 32x32 and the 64x64 PU 340). Each line lists the PU's RDO_CAND candidates in cost order.

Exhaustive decision
-------------------

For rate comparisons the model has a decision of its own that the block does not make, in the way of a software encoder (``--exhaustive 1``). It walks the coding tree depth first in coding order, with every prediction made from reconstructed samples. Each PU tries all 35 luma modes with the full residual path (a 4x4 PU each mode with and without transform skip when the job enables it), and each CU then tries the five chroma modes. A node compares its four children, already reconstructed, against the unsplit CU, and an 8x8 CU compares 2Nx2N with NxN. Costs are ``J`` of the algorithm document, with luma and chroma both counted in the split and NxN decisions, and with the rate estimated from the coder's context states at the start of the CTU rather than the lag-3 snapshot. The region of the losing variant is restored before the search goes on. The reconstruction pass and the coder then run on the result as usual, so the decode check covers this mode too. With ``--exhaustive 2`` the same search tries only each PU's rough candidates, which separates the loss of the rough preselection from that of the decision pass, and ``--mpm-candidates N`` then adds the first N most probable modes that a rough list lacks, as in the decision pass.

Two more options move the search towards the decision pass one step at a time. With ``--search-same-depth 1`` every level of the search (the 64x64 CU included) keeps a luma and a chroma plane of the CTU, as the decision pass does. A PU predicts from its own level's plane inside the CTU, and the reconstruction of its best mode (and of its CU's best chroma mode) is written there whether or not its level wins. The MPM lists and split flag contexts still come from the partition decided so far, and the reconstruction pass codes the result. With ``--search-snapshot 1`` the search estimates its rates from the lag-3 snapshot, as the block does.

The decision pass has one option of this kind. With ``--decided-refs N`` every node of size 1 << N and larger copies, once its comparison is made, the luma of the CUs it decided from their levels' planes into a plane of decided CUs. A PU then reads its luma references inside the CTU from that plane wherever they lie outside its own node of that size, and from its level's plane inside it. The model's bottom-up z-order always decides such a node before a PU outside it reads it. ``--decided-refs 3`` comes close to the references of the exhaustive search, and 5 takes the decided CUs of the earlier quadrants only. With ``--decided-top 3`` only the 4x4 and 8x8 PUs read the decided CUs, and only the NxN comparisons write them, so the 16x16 and 32x32 levels keep their own planes.

``make model-bdrate`` encodes four test pictures at QP 22, 27, 32 and 37 with the block's decision and with the exhaustive one, and prints the Bjontegaard rate difference per picture (cubic fit of log rate over PSNR, for luma PSNR and for the 6:1:1 weighted YUV PSNR) and the mean. It passes when the mean YUV value is at most 3.0%. ``dv/model/bdrate.py --options`` passes extra job options to both encodes, and ``--test-options`` to the tested one only. The make variable ``MODEL_OPTIONS`` passes job options to the tested encodes (``make model-bdrate MODEL_OPTIONS="--same-depth 1"``) and ``BDRATE_OPTIONS`` to both, and each set of options has its own work folder under ``build/model/``, so two runs can go at once. ``JOBS`` encodes run at once within a run.

The exhaustive encodes depend only on the model binary and ``BDRATE_OPTIONS``, so we keep their figures in ``build/model/bdrate_anchor/``, in a folder named by a hash of both, and a later run with other ``MODEL_OPTIONS`` encodes only the tested side. Any change to the model's sources gives a new binary and so a new folder, and the first run after it encodes the exhaustive side again. Every run writes its figures per picture to ``results.json`` in its work folder. ``BDRATE_BASELINE`` names such a file from an earlier run, and the target then also prints the mean change per picture against it with its standard error, for example ``make model-bdrate-wide MODEL_OPTIONS="--split-bias 16" BDRATE_BASELINE=build/model/bdrate_wide/results.json``. At ``JOBS=2``, on a machine shared with other builds, ``make model-bdrate-wide`` took about two minutes when it filled the cache and about a minute after that.

The figures of the decision options are in the algorithm document. The last run of ``make model-bdrate`` without options (RDO_CAND 3, the other job fields at their defaults) gave these values, so the block's decision misses the 3.0% target by a wide margin. On testsrc2 (P010) and mandelbrot (NV12) at 200x120, ``--options "--rdo-candidates N"`` gave a mean YUV BD-rate of 10.0% for one candidate, 8.3% for two and 8.3% for four. On the same two pictures ``--test-options "--exhaustive 2"`` gave 2.5% (YUV), which is the cost of keeping three rough candidates, and the block's decision measured against that limited search gave about 5.6%, which is the cost of the decision pass itself (source references inside the CTU and luma-only split decisions). Running the decision pass with the coder's current context states instead of the lag-3 snapshot, in a modified build, changed the mean by less than 0.1%.

.. list-table::
   :header-rows: 1

   * - Picture
     - BD-rate, luma
     - BD-rate, YUV 6:1:1
   * - testsrc2 416x240 NV12
     - 13.80%
     - 13.20%
   * - mandelbrot 416x240 NV12
     - 9.98%
     - 8.79%
   * - testsrc2 200x120 P010
     - 8.67%
     - 8.32%
   * - noise 200x120 P010
     - 0.82%
     - 0.56%
   * - mean
     - 8.32%
     - 7.72%


Rate control
------------

Rate control follows the algorithm document's section of that name, and ``ratectl.c`` keeps the state of one frame across its passes. A two-pass frame is encoded twice from a clean encoder. The first pass runs every stage, hands each CTU's coded size to rate control and drops its stream, reconstruction and records. The second pass then codes the frame with the first pass's sizes. The records hold only the second pass, as the block publishes no records in a first pass.

A CTU's coded size ``b(j)`` is the number of renormalization shifts of the arithmetic coder from the CTU's first bin to its ``end_of_slice_segment_flag``, and 3 more for the flush after the last CTU of a segment. The coder leaves one byte in its output or its carry buffer for every eight shifts, so the model reads the count from the output size, the carry count and the free bits of the low register and leaves the coder unchanged.

The model codes one CTU at a time, so every earlier report is in when a CTU asks for its QPs, and it uses only those of CTUs 0 to k - 3, as the block must. The ``qp`` field of a record and the QP sum use the CTU QP, which is the QP of QG 0.

The unit testbench of jr_rc gets its expected QPs from the same code through a flat entry with a single global state, so one testbench drives one frame at a time.

.. list-table::
   :header-rows: 1

   * - Function
     - Use
   * - ``jr_model_rc_frame(rc_enable, qp, qg_depth, p010, ctu_count, two_pass_ctus, target_bits, cap_bits)``
     - At frame start, from the job. Returns the pass count, 1 or 2.
   * - ``jr_model_rc_ctu(pass1, address, slice_start, satd_ctu, satd_qg[16], qg_qp[16])``
     - For each CTU of each pass, in order. Fills the QP of each 16x16 block in z-order and returns the CTU QP, or -2 while a report the CTU needs has not been given.
   * - ``jr_model_rc_feedback(pass1, address, bits)``
     - For each coder report, in any order.
   * - ``jr_model_rc_allowance(p010)``
     - H.265's per-CTU limit, the allowance that jr_rc passes on without a cap.
   * - ``jr_model_rc_room_frame(width, height, sao_luma, sao_chroma, byte_limit, slice_ctus, cap_bits, parameter_bits)``
     - At the start of each pass, after ``jr_model_rc_frame``: the picture and the counts of the frame room.
   * - ``jr_model_rc_bound(address, bound)``
     - For each CTU's final bound from stage 2, before the 3/2 factor.
   * - ``jr_model_rc_room(pass1, address, allowance, minimal)``
     - The allowance and minimal mark of a CTU, or -2 while a report or bound it needs has not been given.

.. code-block:: systemverilog

   import "DPI-C" function int jr_model_rc_ctu(
     input int pass1, input int address, input int slice_start, input int unsigned satd_ctu,
     input int unsigned satd_qg[16], output int qg_qp[16]);

The unit testbench of jr_rmd runs the rough decision of ``rough.c`` one CTU at a time through ``jr_model_rough``. It passes the CTU's 64x64 luma samples (replicated past the picture edge as the fetch replicates them), the 129 source samples of the row above from x0 - 1 to x0 + 127, the 64 of the column to the left, and the rough best modes of the CTU to the left. The model reads only the neighbours that availability allows. It returns the candidate list and the best mode of each of the 341 PUs, ``satd_ctu`` and ``satd_qg``. CTUs must come in raster order, because the left CTU's best modes enter the MPM lists.

.. code-block:: c

   jr_model_rough_ctu ctu = {.width = 200, .height = 120, .bit_depth = 8, .qp = 22,
                             .candidates = 3, .ctu_x = 1, .ctu_y = 0, .samples = samples,
                             .above = above, .left = left, .left_best = previous.best};
   jr_model_rough_out out;
   int status = jr_model_rough(&ctu, &out);   /* 0, or -1 for parameters out of range */

Model choices
-------------

The algorithm document leaves some details to the implementation. The model settles them as follows, and the RTL must do the same.

* The rough decision scores all 341 PUs of every CTU, including PUs outside the picture, on the source with its edge samples replicated. Their costs enter the 64x64 sums but neither ``satd_ctu`` nor ``satd_qg`` (algorithm document, Rough decision), and never a coded CU.
* A candidate's rate covers its residual syntax, its cbf_luma and its mode syntax. The part_mode and split_cu_flag rates are added once, in the comparisons of the decision order, and each rate term is turned into cost separately as ``(lambda_q8 * R) >> 19``. A node's cost is the cost of the side it chose, so a parent adds its children's split and part_mode rates with them.
* A 32x32 candidate uses the cbf_luma context of a CU at transform depth 0, and a 64x64 candidate in a quadrant that of transform depth 1, without a mode rate. When a mode is in both lists it is evaluated once and costed twice.
* Ties in the 64x64 decision go to the unsplit CU, as in the 16x16 and 32x32 decisions.
* In the decision pass, availability follows H.265 clause 6.4.1 with slices, like the reconstruction pass. The split_cu_flag and MPM contexts of the rate estimate use the same availability.
* The quantizer's ``qp`` is the component's QP with QpBdOffset added (``Qp'Y`` or ``Qp'C``), as in the scaling of H.265 clause 8.6.3.
* The chroma deblocking index ``qPi`` is limited to 0 to 57 before the mapping of H.265 table 8-10, as for the residual's chroma QP. H.265 clause 8.7.2.5.5 states no limit, but common decoders apply it, and the two differ at QP 51 with a chroma QP offset above 6.
* The SAO cost adds ``dD << 8`` and ``lambda * R`` in 64-bit arithmetic. The algorithm document bounds the sum to 40 bits, so the two agree.
* The allowances act only with their options set (``--bit-allowance 1``, ``--coder-allowance 1``). The model takes the minimal check of a CTU before its reconstruction pass, from its decided partition, which gives what the RTL gets after its roll-back. With a byte limit, a CTU that does not end its slice is closed only when the next CTU decides the break, so its allowance figures take its terminating bin as 0.

Tests
-----

``make sources`` writes the test pictures into ``build/cases/`` with ffmpeg's lavfi sources (testsrc2, mandelbrot and a 10-bit noise picture, in NV12 and P010). The sizes are 64x64, 72x40, 100x58, 200x120, 64x200 (one CTU wide), 416x56 (one CTU high), 416x240 (two frames of testsrc2) and 4096x128, and mandelbrot also at 76x52 (two partial CTUs side by side). ``dv/tests/cases/make_cases.py`` adds directed pictures of its own, in both formats. Among them are an almost flat picture (64x64 CUs, CUs without residual at QG starts), diagonal stripes that change direction every CTU (modes 11 to 25 at CTU starts), a 4x4 checkerboard, full-swing samples alternating every pixel (NxN CUs, the largest levels at QP 0, long escape codes), three SAO pictures, and the pictures of the stage-2 and two-lane tests, which the verification document lists with their tests. ``saosteps`` (200x120) has flat CTUs near black and near white with 32x32 tiles 100 steps (10-bit) away, which the quantizer leaves as large flat errors, so at QP 32 the decision takes band positions at both ends and offsets at ``+omax`` and ``-omax``. ``saoedges`` (256x128) has square-wave stripes of one orientation per CTU column, which give every luma edge class at QP 27. ``saorepeat`` (320x192) repeats every CTU row in the row below and holds the same texture in its last two CTU columns. In slices of seven CTUs with the full decision at QP 32, merge-up then occurs in the left CTU column and below a slice start in mid-row, and merge-left in the first CTU row of a slice. The stage-2 pictures hold at QP 32 in NV12, with and without same-depth references and at RDO_CAND 3 and 4: ``pixels`` (128x64, the second CTU all NxN), ``ramps`` (128x64, every CU 8x8 2Nx2N) and ``cutoff`` (64x128, the second CTU splits into four 32x32 CUs, and a cut-off 64x64 sum would win, which the work report shows as ``truncated64 1``). Nothing generated is committed.

``make test-model`` encodes every picture under thirty jobs: full and rough-only decision, QP 0, 17, 22, 27, 32, 37 and 51, sign hiding, transform skip, one to three CTUs per slice, deblocking on and off with offsets, SAO flags on and off, chroma QP offsets, QG depths 0 to 2 with spread QG QPs (so ``cu_qp_delta`` takes nonzero values and the 64x64 candidates run at QG 0's QP), rounding offset 85, RDO_CAND 2 to 4, rate control in one and two passes, and the decision options (same-depth references with one added MPM and spread QG QPs, all four options with transform-skip trials on every candidate at RDO_CAND 4, the work limit with the rank-1 transform-skip trial and spread QG QPs, and the exact 64x64 CU with five chroma modes or DM in the split decisions, references from the decided CUs, below-left references from source samples and a doubled rough mode weight). Three jobs run the experiments on the rough lists, both ways of filling a candidate list, the comparison biases, the decision lambda, the chroma syntax rate in the split decisions and the three modes of the transform-skip trial, one of them under the work limit. Two jobs set a segment byte limit (900 bytes with slices of five CTUs, and 400 bytes under two-pass rate control), and there the test also fails when a segment of more than one CTU passes the limit or an oversize segment is not marked. Three more jobs take their SAO parameters from ``--sao-pattern`` (both components in slices of four CTUs, luma alone, chroma alone). SAO flags are on by default, so most jobs also run the SAO decision. The 4096x128 pictures run five of the jobs. Each stream is decoded with ``ffmpeg -i stream.hevc -f rawvideo -pix_fmt nv12`` (or ``p010le``), and the test fails when the decoder prints anything or its picture differs from the model's reconstruction in any byte. The small pictures also run the exhaustive decision, over all modes, over the rough candidates, and over the rough candidates and MPMs on same-depth references with the lag-3 rates. It also runs ``build/model/test_library``, which encodes four pictures in sequence and again in four concurrent threads and requires identical outputs, compares the flat entry with the structured one, checks rate control against the worked example of the algorithm document, and checks that a short buffer and a job with QP 52 are refused. One of the four threaded encodes runs rate control in two passes. The last line is ``N passed, M failed``.

The decode check covers the stream syntax and every sample the model writes. It cannot show that a decision follows the algorithm document; that is shown only by the RTL matching the records.
