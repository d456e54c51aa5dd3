Encoding algorithm
==================

This document fixes every choice that the RTL and the reference model must make the same way. Where H.265 defines a process it is cited by clause and not repeated. Where the block makes a choice of its own, the rule is given here once, with its fixed-point format. Both the RTL and the model follow this text. When the two disagree, this text decides which one is fixed, and a gap found here is closed here first.

Notation: ``BD`` is the coding bit depth of the job (8 for NV12, 10 for P010), ``W`` and ``H`` the picture size from the job, ``W8`` and ``H8`` the size rounded up to a multiple of 8. ``>>`` is an arithmetic shift, ``Clip3`` as in H.265.

Stream structure
----------------

Every frame is one IDR picture (``nal_unit_type`` 20, IDR_N_LP) preceded by a VPS, an SPS and a PPS. Every NAL unit starts with the four-byte start code ``00 00 00 01``. The NAL header has ``nuh_layer_id`` 0 and ``nuh_temporal_id_plus1`` 1. Emulation prevention follows H.265 clause 7.4.2. No SEI, AUD or end-of-sequence NAL units are written.

Parameter sets
~~~~~~~~~~~~~~

Fields not listed are zero or absent.

.. list-table::
   :header-rows: 1

   * - Set
     - Field
     - Value
   * - VPS
     - vps_base_layer_internal_flag, vps_base_layer_available_flag, vps_temporal_id_nesting_flag
     - 1
   * - VPS
     - vps_reserved_0xffff_16bits
     - 0xFFFF
   * - VPS
     - vps_sub_layer_ordering_info_present_flag
     - 1, with max_dec_pic_buffering_minus1, max_num_reorder_pics and max_latency_increase_plus1 all 0
   * - VPS, SPS
     - profile_tier_level
     - general_profile_idc 1 (Main, NV12 jobs) or 2 (Main 10, P010 jobs). Compatibility flags 1 and 2 set for Main, flag 2 for Main 10. progressive_source_flag 1, frame_only_constraint_flag 1, the 43 reserved bits and general_inbld_flag 0. general_level_idc 153 (level 5.1) for every picture size. general_tier_flag 0.
   * - SPS
     - sps_temporal_id_nesting_flag
     - 1
   * - SPS
     - chroma_format_idc
     - 1
   * - SPS
     - pic_width_in_luma_samples, pic_height_in_luma_samples
     - W8, H8
   * - SPS
     - conformance_window_flag
     - 1 when W8 differs from W or H8 from H, with conf_win_right_offset (W8 - W) / 2 and conf_win_bottom_offset (H8 - H) / 2
   * - SPS
     - bit_depth_luma_minus8, bit_depth_chroma_minus8
     - BD - 8
   * - SPS
     - log2_max_pic_order_cnt_lsb_minus4
     - 0
   * - SPS
     - sps_sub_layer_ordering_info_present_flag
     - 1, with the three values 0
   * - SPS
     - log2_min_luma_coding_block_size_minus3, log2_diff_max_min_luma_coding_block_size
     - 0, 3
   * - SPS
     - log2_min_luma_transform_block_size_minus2, log2_diff_max_min_luma_transform_block_size
     - 0, 3
   * - SPS
     - max_transform_hierarchy_depth_inter, max_transform_hierarchy_depth_intra
     - 0, 0
   * - SPS
     - sample_adaptive_offset_enabled_flag
     - 1
   * - SPS
     - strong_intra_smoothing_enabled_flag
     - 1
   * - PPS
     - dependent_slice_segments_enabled_flag
     - 1 when the job sets a slice byte limit
   * - PPS
     - sign_data_hiding_enabled_flag, transform_skip_enabled_flag
     - from the job
   * - PPS
     - init_qp_minus26
     - job QP - 26
   * - PPS
     - cu_qp_delta_enabled_flag, diff_cu_qp_delta_depth
     - 1, job QG depth
   * - PPS
     - pps_cb_qp_offset, pps_cr_qp_offset
     - from the job
   * - PPS
     - pps_loop_filter_across_slices_enabled_flag
     - 1
   * - PPS
     - deblocking_filter_control_present_flag
     - 1, with deblocking_filter_override_enabled_flag 0
   * - PPS
     - pps_deblocking_filter_disabled_flag, pps_beta_offset_div2, pps_tc_offset_div2
     - from the job (the offsets are written only when deblocking is enabled)

Slice segment header
~~~~~~~~~~~~~~~~~~~~

``first_slice_segment_in_pic_flag`` is 1 for the segment at CTU 0, ``no_output_of_prior_pics_flag`` 0, ``slice_pic_parameter_set_id`` 0. Other segments carry ``dependent_slice_segment_flag`` (when enabled in the PPS) and ``slice_segment_address`` in Ceil(Log2(PicSizeInCtbsY)) bits. An independent segment then has ``slice_type`` 2, ``slice_sao_luma_flag`` and ``slice_sao_chroma_flag`` from the job, ``slice_qp_delta`` 0 and, when either SAO flag is set or deblocking is enabled, ``slice_loop_filter_across_slices_enabled_flag`` 1. The header ends with ``byte_alignment()``. Slice data ends with ``end_of_slice_segment_flag`` 1 and ``rbsp_slice_segment_trailing_bits()`` without cabac_zero_words.

A new independent slice starts every ``slice_ctus`` CTUs of the job (0 means one slice per picture). Dependent segments under a byte limit are decided by the coder (see Slices).

Coding tree
~~~~~~~~~~~

The CTB is 64x64, the minimum CB 8x8, TBs 4x4 to 32x32. A quadtree node that does not lie wholly inside the W8 x H8 picture is split without a flag (H.265 clause 7.3.8.4). A 64x64 CU has one prediction mode and four 32x32 TUs (split inferred because the TB limit is 32). A 2Nx2N CU of 8 to 32 has one TU of its own size. An 8x8 NxN CU has four 4x4 luma TUs, each with its own mode, and one 4x4 chroma TU per component, coded after the fourth luma TU. Chroma TBs are half the luma size, except the NxN case, and the 64x64 CU's chroma is four 16x16 TUs. There is no PCM, no transquant bypass, and transform skip applies only to 4x4 TBs.

Quantization parameters
-----------------------

The slice QP is the job QP. Rate control gives each quantization group (QG, of size 64 >> QG depth, at least 16x16) an intended QP. The QP of a CU that covers several QGs is the intended QP of its first QG. The CU QpY that is stored for deblocking and used for the residual is derived exactly as H.265 clause 8.6.1 derives it. ``cu_qp_delta`` is coded in the first TU of the QG that has a nonzero cbf (luma or chroma), with the value that makes QpY equal to the intended QP. A CU without any cbf before that point takes ``qPY_PRED`` as its QpY. Chroma QPs follow H.265 clause 8.6.1 with the 4:2:0 table.

Transform and quantization
--------------------------

Forward transform
~~~~~~~~~~~~~~~~~

The residual is source minus prediction. The forward transform uses the integer matrices of H.265 clause 8.6.4.2 (DCT for every TB except 4x4 luma, which uses the DST), transposed. Rows are transformed first, then columns. The first stage output is ``(x + (1 << (s1 - 1))) >> s1`` with ``s1 = log2(N) - 1 + BD - 8``, and the second stage ``(x + (1 << (s2 - 1))) >> s2`` with ``s2 = log2(N) + 6``. Intermediate values are kept at full width and not clipped.

Transform skip (4x4 only, when the job enables it) replaces the transform by ``r << (13 - BD)`` for every residual sample ``r``.

Quantization
~~~~~~~~~~~~

For coefficient ``c`` at QP ``qp``, which is the component's Qp′ as H.265 uses it for scaling (QpY + QpBdOffsetY for luma, Qp′Cb or Qp′Cr for chroma), with ``tshift = 15 - BD - log2(N)``, ``qbits = 14 + qp / 6 + tshift``, ``Q[] = {26214, 23302, 20560, 18396, 16384, 14564}``:

- ``t = |c| * Q[qp % 6]``
- ``level = (t + (quant_offset << (qbits - 9))) >> qbits``, where ``quant_offset`` is the job's rounding offset in units of 1/512 (reset value 171)
- ``delta = (t - (level << qbits)) >> (qbits - 8)``, kept for sign hiding
- the signed level takes the sign of ``c`` and is clipped to -32768..32767.

Sign data hiding
~~~~~~~~~~~~~~~~

When the job enables it, every 4x4 coefficient group (CG) of a TB is examined after quantization, in scan order within the CG (positions 0 to 15 of the TB's scan, H.265 clause 6.5.3 to 6.5.5). Let ``first`` and ``last`` be the lowest and highest scan positions in the CG with a nonzero level. If ``last - first >= 4`` and the parity of the sum of absolute levels in the CG differs from the sign bit of the level at ``first`` (0 positive, 1 negative), one level is changed by one:

1. For each scan position ``n`` of the CG from 15 down to 0 (in the CG that holds the TB's last significant coefficient, from that coefficient's position down to 0), a cost and a change are found:

   - a nonzero level with ``delta > 0``: cost ``-delta``, change +1;
   - a nonzero level with ``delta <= 0``: change -1 and cost ``delta``, except that the level at ``first`` with magnitude 1 gets cost infinity;
   - a zero level at ``n < first``: cost infinity if the sign of the unquantized coefficient differs from the sign bit at ``first`` (a zero coefficient counts as positive), otherwise cost ``-delta`` and change +1;
   - a zero level at ``n > first``: cost ``-delta``, change +1.

2. The position with the lowest cost wins, the first one found on a tie.
3. If the winner's level is 32767 or -32768, the change becomes -1.
4. The change is applied to the magnitude, in the direction of the unquantized coefficient's sign (a zero coefficient counts as positive).

This is the rule with which the level at QP 0 and QP 51 must be able to flip.

Inverse path
~~~~~~~~~~~~

Scaling, the inverse transform, transform skip and reconstruction follow H.265 clauses 8.6.2 to 8.6.4 (flat scaling, m = 16), with the clipping that clause 8.6.4.2 specifies. Reconstruction clips to 0..(1 << BD) - 1.

Intra prediction
----------------

Prediction follows H.265 clause 8.4.4.2, including reference substitution, the [1 2 1] and strong filters (strong intra smoothing enabled, luma only, 32x32), and the DC, horizontal and vertical edge filters (luma, TBs below 32x32). Chroma references are never filtered.

Availability uses the z-scan rule of H.265 clause 6.4.1 (positions, picture edges and slices). The two passes of stage 2 differ only in the sample values:

- In the reconstruction pass every reference sample is a reconstructed sample.
- In the decision pass, a reference sample outside the current CTU is the final reconstructed sample (left CTU column, top line). Inside the CTU it is the same-depth reconstruction of the fine decision (see Same-depth references). The first build read the source sample there instead, which the model still offers as ``same_depth`` 0 for measurements.

Chroma prediction modes are DM (``intra_chroma_pred_mode`` 4) and planar, vertical, horizontal and DC (0 to 3), each replaced by mode 34 when it equals the luma mode (H.265 table 8-2). For an NxN CU the chroma DM is the mode of the first 4x4 luma PU.

Rough decision
--------------

The rough decision runs on source samples of luma only, at the slice QP. Its availability is the z-scan rule with the picture edges, and no slice boundary makes a neighbour unavailable. Outside the CTU, references come from the source row above the CTU (the bottom row of the CTU row above, for x from x0 - 1 to x0 + 127) and the source column left of it. Samples that H.265 would substitute are substituted, and the reference filters and edge filters apply exactly as in Intra prediction.

For every PU of every size from 4x4 to 32x32 (PU index 0 to 255 for the 4x4 PUs in z-order, 256 to 319 for 8x8, 320 to 335 for 16x16, 336 to 339 for 32x32, 340 for the 64x64 PU), all 35 modes are predicted and scored:

- ``SATD``: for a 4x4 PU, the sum of absolute values of the unnormalized 4x4 Hadamard transform of the residual, then ``(sum + 1) >> 1``. For larger PUs, the sum over the PU's 8x8 blocks of ``(sum8 + 2) >> 2``, where ``sum8`` is that block's unnormalized 8x8 Hadamard sum.
- ``bits``: 2 when the mode is the first MPM, 3 when it is the second or third, 6 otherwise. The MPM list is H.265 clause 8.4.2 built from the rough best modes of the left and above PUs of the same size. A neighbour above the CTU counts as DC (as in clause 8.4.2). A neighbour in the left CTU uses that CTU's rough best mode at the same PU size. A neighbour whose position lies outside the picture is unavailable, even when it is a PU of the same CTU, and an unavailable neighbour counts as DC. This only changes the lists of PUs that start outside the picture.
- ``cost = SATD + ((sqrt_lambda * bits + 128) >> 8)`` with ``sqrt_lambda`` from the table below (Q8).

Every one of the 341 PUs is scored on the edge-replicated source, also where it lies outside the picture, but the candidates of such a PU are never used. The 64x64 PU's SATD for mode m is the sum of the four 32x32 PUs' SATDs for mode m. Its MPM list uses the left CTU's 64x64 rough best mode and DC above.

Each PU keeps its RDO_CAND lowest-cost modes in increasing cost order, ties going to the lower mode number. The rough best mode is the first one.

For rate control the rough decision reports ``satd_ctu``, the sum over the 8x8 PUs inside the W8 x H8 picture of the SATD of each PU's best mode, and ``satd_qg[i]``, the same sum over those 8x8 PUs inside 16x16 block i (z-order). PUs outside the picture add nothing.

Lambda tables
~~~~~~~~~~~~~

``lambda(qp) = 0.57 * 2^((qp - 12) / 3) * 4^(BD - 8)`` for the SSE cost of stage 2, and ``sqrt_lambda(qp) = sqrt(0.57 * 2^((qp - 12) / 3)) * 2^(BD - 8)`` for the rough cost. Both are stored in Q8, rounded to nearest, for qp from -12 to 51, in a generated constant table. The BD scaling is applied as a left shift after the table look-up, so the table holds the BD 8 values.

Rate control
------------

With ``JOB_QP.RC_ENABLE`` clear, every QG of the frame gets the job QP. With it set, jr_rc picks each QG's QP from three parts: a frame offset that steers the frame towards its bit target, a local offset from the rough SATD, and a floor that keeps the coder within its cycle budget. The slice QP stays the job QP in both cases, so software should set the job QP near the QP it expects the frame to need (for example the previous frame's average, ``RESULT_QP_SUM`` over the CTU count). Rate control can move a QG at most 13 below and 12 above it.

All the ratios are taken in the log domain, as differences of ``LG`` values, so the block needs no divider. The only multiplies are the slope and the virtual-bit scaling below.

Fixed-point helpers
~~~~~~~~~~~~~~~~~~~

``LG(x)`` is log2 of an unsigned integer in Q7. ``LG(0) = LG(1) = 0``. For ``x >= 2`` let ``e`` be the position of the leading one and ``m`` the seven bits below it (``(x >> (e - 7)) & 127`` for ``e >= 7``, ``(x << (7 - e)) & 127`` otherwise). Then ``LG(x) = 128 * e + LOG_TAB[m]``. A 32-bit input gives at most 4,095. ``EXP_TAB`` goes the other way. ``>>>`` below is an arithmetic shift of a signed value, which rounds towards minus infinity.

.. list-table::
   :header-rows: 1

   * - Table
     - Entries
     - Value
   * - ``LOG_TAB[m]``
     - m = 0 to 127
     - ``round(128 * log2(1 + m / 128))``, 0 to 127
   * - ``EXP_TAB[f]``
     - f = 0 to 127
     - ``round(256 * 2^(f / 128))``, 256 to 509
   * - ``DITHER[i]``
     - i = 0 to 15
     - 15, 7, 11, 3, 13, 5, 9, 1, 14, 6, 10, 2, 12, 4, 8, 0
   * - ``SLOPE(qp)``
     - job QP
     - 288 below 12, 256 for 12 to 21, 208 for 22 to 31, 176 for 32 to 36, 144 for 37 to 41, 96 from 42

``SLOPE`` is the QP change, in 1/16 QP, that halves the frame size. We measured it with the model on noise, testsrc2 and mandelbrot pictures, where the size halves every 20 QP or so at low QPs and every 6 near 51.

Coded bits and feedback
~~~~~~~~~~~~~~~~~~~~~~~

``b(j)`` is the coded size of CTU ``j`` that the coder reports with its lag-3 snapshot: the number of renormalization shifts of the arithmetic coder over the CTU's bins, its ``end_of_slice_segment_flag`` included (7 for a terminating bin of 1, one per bypass bin). The last CTU of a slice segment also counts the 3 bits that the flush writes after that bin, so it reports 10 bits for the terminating bin. Rate control saturates it to 20 bits, ``b'(j) = min(b(j), 2^20 - 1)``, before any use.

CTUs are counted from 0 in raster order within each pass. For CTU ``k`` rate control uses the reports of CTUs 0 to ``n - 1`` of the same pass, where ``n = max(0, k - 2)``, and waits for them. This lag runs over the whole frame and ignores slice starts. Reports of later CTUs may already have arrived, and they are not used for CTU ``k``. In the second pass of a two-pass frame, CTU 0 also waits for every report of the first pass.

Frame quantities
~~~~~~~~~~~~~~~~

``N`` is the CTU count of the picture. ``T`` is ``JOB_TARGET_BITS`` and ``C`` is ``JOB_CAP_BITS``, where a cap of 0 means no cap. ``S`` is the number of slices, counted as the CTUs with a slice start: in the second pass of a two-pass frame over the whole first pass, otherwise over CTUs 0 to ``k``. Dependent segments are not counted. The headers are charged as ``HDR = 560 + 72 * S`` bits. All sums are unsigned and saturate at 2^32 - 1.

- ``TC = T`` when ``C`` is 0, otherwise ``min(T, C - (C >> 4))``, so the target stays 1/16 below the cap.
- ``TE = TC - HDR`` when ``TC > HDR``, otherwise 1.
- ``F(k)`` is the sum of ``b'(j)`` over CTUs 0 to ``n - 1`` of the pass, and ``R(k) = TE - F(k)`` when ``TE > F(k)``, otherwise 1.

A frame is coded in two passes when ``RC_ENABLE`` is set, ``JOB_QP.TWO_PASS`` is not 0 and ``N <= TWO_PASS``. Otherwise the frame has a single pass. The first pass runs the whole pipeline with the recon and stream writes suppressed, and the second codes the frame. The coder decides dependent segment breaks in the first pass exactly as in the second (see Slices).

Frame offset
~~~~~~~~~~~~

The frame offset of CTU ``k`` is ``D(k)``, a log2 rate ratio in Q7, clipped to -512 to 511:

- In the first pass of a two-pass frame, and for CTUs with ``n = 0`` in a single pass, ``D(k) = 0``.
- In the second pass, ``D(k) = LG(P(k)) - LG(R(k))``, where ``P(k) = B1 - (sum of b1'(j) for j < n)``, ``b1'(j)`` is the first pass's ``b'(j)`` and ``B1`` the sum of all of them. ``P(k)`` is what the first pass spent on the CTUs that the second has not seen reported yet.
- In a single pass with ``n >= 1``, ``D(k) = LG(V(k)) + LG(N - n) - LG(n) - LG(R(k))``. ``V(k)`` is the sum over CTUs 0 to ``n - 1`` of the virtual bits ``v(j)``, the bits CTU ``j`` would have spent at offset 0. With ``t = b'(j) * EXP_TAB[D(j) & 127]`` and ``I = D(j) >>> 7`` (-4 to 3), ``v(j) = (t << I) >> 8`` when ``I >= 0`` and ``v(j) = t >> (8 - I)`` otherwise.

The offset in QP is ``DQ(k) = (D(k) * SLOPE(job QP)) >>> 7``, in 1/16 QP.

For example, take a 416x240 frame (28 CTUs, one slice) with ``T`` = 70,000, no cap and job QP 32, whose first pass reports ``B1`` = 100,000. At CTU 0 of the second pass ``TE`` = 69,368, ``D = LG(100000) - LG(69368) = 2126 - 2058 = 68`` and ``DQ = (68 * 176) >>> 7 = 93``, which is 5 13/16 QP above the first pass.

Local offsets from the SATD
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``satd_ctu(k)`` and ``satd_qg[i]`` are the rough decision's sums for CTU ``k`` (see Rough decision). The CTU offset compares the CTU with the running average of the pass, where ``A(k)`` is the sum of ``satd_ctu(j)`` for ``j`` from 0 to ``k``:

``AC(k) = Clip3(-64, 64, (LG(satd_ctu(k)) - LG(A(k)) + LG(k + 1)) >>> 2)``, and ``AC(k) = 0`` while ``A(k)`` is 0 (flat CTUs at the start of a pass)

A QG covers ``G = 4^QG_DEPTH`` QGs per CTU, numbered ``g`` in z-order. Its SATD ``sqg(g)`` is ``satd_qg[g]`` at depth 2, the sum of ``satd_qg[4g]`` to ``satd_qg[4g + 3]`` at depth 1, and it is not used at depth 0. The QG offset is 0 at depth 0 or when ``satd_ctu(k)`` is 0, and otherwise

``AG(g) = Clip3(-48, 48, (LG(sqg(g)) + 256 * QG_DEPTH - LG(satd_ctu(k))) >>> 2)``

Both offsets are in 1/16 QP, so a CTU or QG with twice the average SATD gets 2 QP more.

Coder floor
~~~~~~~~~~~

A CTU with a large SATD would give the coder more bins than its cycle budget allows, so its QGs get a floor. With ``s = satd_ctu(k) >> (BD - 8)``, the floor is ``QF(k) = 0`` when ``LG(s) <= 1724`` and otherwise ``min(51, (10 * (LG(s) - 1724) + 127) >> 7)``. We fitted it to the model's CTUs for a budget of about 4,800 cycles, where it puts noise at QP 51 and leaves most testsrc2 and mandelbrot CTUs alone. Detailed content at low QPs can still pass the budget, because its SATD understates its bins, so the floor only lowers the number of CTUs that the coder allowance of jr_rdo has to cut. The window of step 4 below wins over the floor, because it keeps the stream legal. The floor also keeps every CTU well under H.265's per-CTU limit, whose nearest approach in the model's test pictures is 74 kbit (8-bit noise at QP 0).

QG QPs
~~~~~~

For QG ``g`` of CTU ``k``:

1. ``x = 16 * QP + AC(k) + AG(g) + DQ(k)``, where ``QP`` is the job QP.
2. ``q = (x + DITHER[(k * G + g) & 15] - E) >>> 4``. The dither spreads the fractional part over consecutive QGs, so 16 QGs in a row average it exactly. ``E`` centres the dither in frames of few QGs, where only the first entries of the table are used. With ``M = N * G`` QGs in the frame, ``E`` is 7 for ``M = 1``, 3 for ``M`` of 2 or 3, 1 for 4 to 7 and 0 from 8 on.
3. ``q = max(q, QF(k))``.
4. ``q = Clip3(max(0, QP - 13), min(51, QP + 12), q)``.

The first ``2^m`` entries of ``DITHER`` lie ``16 / 2^m`` apart from 15 down, so without ``E`` a one-QG frame always rounds its QP up and a two-QG frame rounds up three times in four. With ``E`` a one-QG frame rounds to the nearest QP and a two-QG frame adds 4 and 12.

Every 16x16 block of the QG carries ``q``. The window of step 4 keeps every ``cu_qp_delta`` within -26 to 25, which H.265 allows at any bit depth. The CTU QP is the QP of QG 0, and ``RESULT_QP_SUM`` adds it up over the coded pass. The dither is applied in both passes, so the first pass measures the same QP map as the second at ``DQ = 0``.

``make test-top-frame-sizes`` measures the result on 56 frames from 64x64 to 416x240 (Verification document). It puts 26 within 5% of their target and none over the cap. Every 416x240 frame of testsrc2 and mandelbrot lands within 1.1% of its target. The one- to eight-CTU frames fare worse, for two reasons. A frame of one or two QGs gets one correction from its first pass by ``SLOPE`` and none after it, which leaves mandelbrot at 64x64 10% to 11% under its QP 36 target. And under a cap one eighth above target, the room of a frame of two to eight CTUs runs out before its last CTUs, because the two CTUs in flight are charged their bounds with the 3/2 factor, so those CTUs are coded minimally (mandelbrot at 100x58 30% to 35% under).

jr_rc also gives each CTU the frame room of the hard bit allowance, and stage 2 holds every CTU within H.265's per-CTU limit, 5 x RawCtuBits / 3 (81,920 bits at 8 bits and 102,400 at 10), and the coder budget (see Hard bit allowance and Coder allowance).

Fine decision
-------------

Costs
~~~~~

A candidate's cost is ``J = (SSE << 4) + ((lambda_q8 * R) >> 19)`` where SSE is the sum of squared differences between source and reconstruction, and ``R`` is the rate estimate in Q15 bits. ``lambda_q8`` is the table value for the CU's QP (luma) with the BD shift applied. Chroma costs use the same lambda. Every rate term is converted on its own as ``(lambda_q8 * R) >> 19`` and added, so a split flag or part_mode rate added in a comparison is converted separately from the candidate's rate. The cost of a node is the cost of the side it chose.

Rate estimate
~~~~~~~~~~~~~

A rate estimate codes the syntax with the context states of the lag-3 snapshot, without updating them. A regular bin with value ``b`` in state ``(pStateIdx, valMps)`` costs ``bits_q15[pStateIdx][b != valMps]``, where ``bits_q15[s][0] = round(-log2(1 - p(s)) * 32768)``, ``bits_q15[s][1] = round(-log2(p(s)) * 32768)`` and ``p(s) = 0.5 * ((0.01875 / 0.5)^(1 / 63))^s``. A bypass bin costs 32768. Context selection and Rice parameter evolution are exactly those of the coder.

The estimate of a luma candidate includes its TU's residual syntax (cbf_luma, transform_skip_flag, last position, coded_sub_block_flag, significance, greater-1, greater-2, signs and remainders, with sign hiding's missing sign bins) and its mode syntax (prev_intra_luma_pred_flag and mpm_idx or rem_intra_luma_pred_mode, with the MPM list of the decision pass). part_mode and split_cu_flag are added once, in the comparisons below. cu_qp_delta is not counted.

In the decision pass the MPM list of a PU is built from the best candidates already chosen for the left and above PUs of the same size inside the CTU, from the final modes in the left CTU, and from DC above the CTU. The split_cu_flag context uses the final depths outside the CTU and counts a neighbour inside the CTU as not deeper than the current node.

Same-depth references
~~~~~~~~~~~~~~~~~~~~~

The decision pass keeps one luma reconstruction of the CTU per level: the 4x4 level (the PUs of NxN CUs), 8x8, 16x16 and 32x32. When a PU's best candidate is chosen, its reconstruction is written into its level's plane at the PU's position. A PU reads its references inside the CTU from its own level's plane and nowhere else, and outside the CTU from the final reconstruction. An 8x8 PU therefore sees the best 8x8 candidates of the 8x8 PUs to its left and above, whether or not those CUs end up coded as 8x8.

Availability is that of H.265 clause 6.4.1 (z-scan order, picture edge, slices) with one addition. A sample inside the CTU is unavailable when the block of the current level that holds it crosses the picture edge, because no PU of that level is decided there. This only happens at 16x16 and 32x32, and only to above-right and below-left samples. For example, in a picture 24 rows high the 16x16 PU at (16, 16) crosses the bottom edge, so the 16x16 PU at (32, 0) finds its below-left samples (x = 31, y = 16 to 23) unavailable and substitutes them, although the 8x8 level has decided samples there. Substitution and filtering are otherwise those of clause 8.4.4.2.

The MPM neighbours of a PU are always decided PUs of its level, because the left and above PUs of its own size lie inside the picture whenever it does.

The 64x64 candidates run in each quadrant's 32x32 evaluation on the 32x32 level's references, so a 64x64 candidate that is also a candidate of the 32x32 PU shares its trial, as described under Decision order. Only the 32x32 PU's own best candidate is written into the 32x32 plane. In the reconstruction pass the second to fourth TUs of a 64x64 CU predict from its first TUs instead, so the 64x64 cost is an estimate.

Chroma is not reconstructed by the decision in the adopted set (``split_chroma`` 0), and the chroma decision on the decided partition reads source samples inside the CTU, as in the first build. With the chroma cost in the split decisions (``split_chroma`` 1, measured but not adopted) every level also keeps a Cb and a Cr plane. Each CU of a level then tries DM on the level's best luma mode (for the NxN alternative of an 8x8 CU, the mode of its first PU), predicted from the level's chroma planes, writes the reconstruction into them and adds the cost to its side of the comparison. The cost is the Cb and Cr SSE plus the rate of both TUs, cbf_cb, cbf_cr and the DM bin of intra_chroma_pred_mode. The 64x64 side adds the chroma costs of the four 32x32 CUs. The chroma decision then reads, for each CU, the chroma planes of the level at which it was decided (the 4x4 level for an NxN CU, the 32x32 level for a 64x64 CU).

The decision of a PU depends only on data that is fixed before stage 2 starts the CTU (the rough candidates, the QG QPs, the lag-3 context snapshot, and the final reconstruction and modes outside the CTU) and on the best candidates of the PUs of its own level that it touches (left, above, above-left, above-right and below-left). The comparisons read only the levels' best costs. Any issue order that decides every PU after those neighbours therefore gives the same candidates, costs, decisions and records, and the RTL can interleave the levels as it likes. The model uses the bottom-up z-order below, which is one such order. To keep this property, nothing that stops or skips work may depend on how far another PU has come when a candidate issues (see Early termination).

Decision order
~~~~~~~~~~~~~~

The model decides the CTU quadrant by quadrant (32x32, z-order). Inside a quadrant the work goes bottom-up in z-order: every 4x4 PU of each 8x8 CU, then the 8x8 CUs as 2Nx2N, then the 16x16 CUs, then the 32x32 CU. Each PU evaluates its candidates in candidate order. The best candidate of a PU is the one with the lowest J, the earlier one on a tie.

- An 8x8 CU is NxN when the sum of its four 4x4 PUs' best costs plus the NxN part_mode rate is below its best 2Nx2N cost plus the 2Nx2N part_mode rate.
- A 16x16 or 32x32 CU is split when the sum of its four children's costs plus the split flag's rate (value 1) is below its own best cost plus the split flag's rate (value 0). Ties go to the unsplit CU.
- The 32x32 evaluation of quadrant q runs the union of the 32x32 PU's candidates and the 64x64 PU's candidates, in that order with duplicates removed. When the quadrant's QG QP differs from QG 0's, the 64x64 candidates are run as separate evaluations at QG 0's QP. The 64x64 cost of mode m is the sum of its four quadrant costs plus its mode rate once, and the 64x64 CU is chosen when its best cost plus the split flag's rate (value 0) is at most the sum of the four quadrant costs plus the split flag's rate (value 1), so a tie goes to the unsplit CU. A 64x64 candidate's quadrant evaluation uses the cbf_luma context of transform depth 1 and carries no mode rate, which is added once to the 64x64 sum. A mode that is in both lists is evaluated once and costed both ways.
- A quadrant or node that crosses the picture edge is split without comparison, and its parts outside the picture are not evaluated.

A PU's candidates are its RDO_CAND rough candidates, followed by the first mode of its decision MPM list when the rough list lacks it. For example, a 4x4 PU with rough candidates 26, 10 and 1, whose left PU chose 18 and whose above PU chose 26, has the MPM list 18, 26, 0 and evaluates 26, 10, 1 and 18 in that order. The first MPM is the left neighbour's mode, or planar when both neighbours are planar or DC. The 64x64 list takes no MPM. The model's job option ``mpm_candidates`` N (0 to 3, default 1) appends the first N MPMs that the rough list lacks, in MPM order, and ``mpm_skip64`` 0 appends them to the 64x64 list too, from the MPM list built from the left CTU's final mode at (x0 - 1, y0) and DC above. Only the defaults are built in the RTL.

When the job enables transform skip, a 4x4 PU can also try candidates with transform skip, in the same issue as its candidates and never after their comparison. The model option ``ts_trial`` selects the trials: 1 gives the rough rank-1 candidate a transform-skip trial, and 2 gives every candidate one. A candidate's transform-skip trial comes right after its own trial in candidate order, its rate includes transform_skip_flag with value 1, and it wins only when it is strictly cheaper than every trial before it. The winner's flag goes to the reconstruction pass with its mode, and that 4x4 luma TB is coded with transform skip. Chroma TBs and larger TBs never use it. With ``ts_trial`` 0, the model's default and what the RTL does today, the PPS enables transform skip but every transform_skip_flag is 0. The model option ``ts_choice`` gives the rank-1 trial another mode, for measurements only (see Changes without stage-2 cycles).

Chroma is decided per CU on the decided partition. The five chroma modes are tried in the order DM, planar, vertical, horizontal, DC, and the cost is the Cb and Cr SSE plus the rate of intra_chroma_pred_mode and of both TUs with their cbf_cb and cbf_cr (for a 64x64 CU, the depth-0 flags and the depth-1 flags under a set one). The lowest cost wins, the earlier mode on a tie.

Decision schedule
~~~~~~~~~~~~~~~~~

The RTL does not follow the model's order. It keeps the datapath busy by running the four levels side by side, each in its own dependency order, and relies on the order independence described under Same-depth references for equal records.

Each level walks its PUs in a fixed issue order (``scripts/gen_rdo_order.py`` writes the tables). The order goes quadrant by quadrant, and inside a quadrant by the length of the longest chain of same-level neighbours that leads to the PU, with z-order on a tie. The 4x4 level, for example, starts 0, 1, 2, 3, 4, 8, 5, 6, 7, 9, 10, 16, so PU 8 (the first 4x4 PU of the 8x8 block below PU 0) goes before PU 5, which waits for PU 4. The longest chains over the CTU are 90, 38, 14 and 4 PUs.

A level walks each quadrant's part of its order with a cursor of its own, so the CTU has sixteen cursors. The quadrants of a level wait for each other only through the PUs they read. In the 4x4 level, for example, PU 128 (the first PU of quadrant 2) reads only PUs 42 and 43 of quadrant 0, so it can issue while quadrant 1 is still at work. With one cursor per level it waited for the last 4x4 PU of quadrant 1.

Every level has a scoreboard with one bit per PU (256, 64, 16 and 4 bits), cleared at CTU start. A PU's bit is set when its best candidate's edges have been copied into the level's edge store, so the bit means that any PU of the level can now read it. The PU at a cursor is ready when all of these hold:

- Every PU of its level that it reads is decided (left, above, above-left, and above-right or below-left when z-scan decides them earlier). A neighbour that is not evaluated, because it lies outside or crosses the picture edge, is unavailable and never waited for.
- For an 8x8, 16x16 or 32x32 PU, its four children are decided, because its comparison reads their costs when it retires.
- Fewer than three PUs are in flight (issued and not yet decided), because the reconstruction side holds the candidate edges of three PUs at a time.

A PU outside the picture is passed over. A cursor offers its PUs strictly in order, so a ready PU behind a waiting one of the same quadrant and level waits too.

Between two PUs the issue side picks the next piece of work in this priority:

1. The reconstruction pass, as before. It takes the datapath at any TU boundary.
2. The chroma decision of the next quadrant (0, 1, then 2), as one piece, once every cursor of that quadrant and of the quadrants before it has reached its end and all of the quadrant's luma evaluations have retired. Quadrant 3's chroma (or the whole CTU's when the 64x64 CU wins) still follows the 64x64 comparison.
3. The ready PU of the earliest quadrant, and of the smaller level when two are in the same quadrant.

A PU's candidates go out back to back, and the next PU is picked in the cycle of the previous PU's last block, so that the datapath sees no gap between PUs. The datapath returns TUs in the order they went in, so evaluations also come back, retire and are marked decided in issue order. A 4x4 PU issued behind a 32x32 PU with its 64x64 union gets its results only after that union's, whatever its own latency. Retiring out of issue order would therefore gain nothing until a small TU's result can overtake a larger one in the datapath.

A ready PU can wait for the piece of work already issuing, but not for anything that comes later. The longest pieces are the 32x32 PU with its 64x64 union, at most ``2 x RDO_CAND x 64`` blocks (256, 384 and 512 cycles at RDO_CAND 2, 3 and 4), and one quadrant's chroma decision, at most 160 blocks. The reconstruction pass can also hold it, one TU at a time. The pieces stay whole. A ready 4x4 or 8x8 PU let in between two TUs of a 32x32 piece would still get its result after the TU ahead of it, because results come back in issue order, so splitting the piece would shorten no chain.

The reconstruction pass of quadrant q starts as soon as the quadrant's luma and chroma are decided, so it runs under the decision of quadrant q + 1 (quadrant 3's waits for the 64x64 comparison). The walker keeps z-order, but a TU goes into the datapath as soon as the reconstruction scoreboard shows every block it reads, so it need not wait for the TU before it unless it reads that TU's samples. In an all-4x4 CTU that is still most of them, because 224 of the 255 4x4 TUs read the TU just before them in z-order. The z-order chain is then 1,318 cycles per quadrant at 23 cycles a link (5,206 over the CTU), and quadrant 3's chain is the tail.

The worst case of this schedule is an all-4x4 CTU wholly inside the picture that shares none of its 64x64 candidates with the quadrants. ``scripts/stage2_schedule.py`` models the schedule cycle by cycle. Run as ``scripts/stage2_schedule.py --lanes 1 --in-flight 3 --links measured --recon-link 23 --candidates 1,2,3,4 --case losing``, it models the datapath of today: one lane, three PUs in flight, the wait per link of the Work limit section (29, 54, 90 and 234 cycles after a PU's last block, of which 7 are scoring and the edge copy) and 23 cycles from a reconstruction-pass 4x4 TU to a TU that reads it, the link as it was measured when these figures were taken. A TU's result never comes before the result of the TU issued ahead of it. The model takes the reconstruction pass TU by TU as above, with 11 walker cycles per CU that overlap the datapath, and lets it in at every TU boundary of the decision. It gives these figures, in which D is the issue cycles of the Work limit section and RDO_CAND n keeps n candidates per PU:

.. list-table:: Worst-case stage cycles of the schedule, today's datapath
   :header-rows: 1

   * - Candidates kept per PU
     - Stage cycles
     - D
     - Stall and tail
     - Stage cycles with transform skip
   * - 1
     - 9,975
     - 2,304
     - 7,671
     - 10,049
   * - 2 (RDO_CAND 2)
     - 10,921
     - 3,584
     - 7,337
     - 10,936
   * - 3 (RDO_CAND 3)
     - 11,704
     - 4,864
     - 6,840
     - 11,826
   * - 4 (RDO_CAND 4)
     - 12,619
     - 6,144
     - 6,475
     - 12,652

An earlier version of the model with one cursor per level gave 11,175, 12,290 and 13,419 cycles at RDO_CAND 2, 3 and 4. The next table shows what the one-lane datapath would have to change. With the one-lane options above, ``--any-order`` lets a TU's result come after its own latency alone, and ``--waits 21,30,60,172 --recon-link 15`` in place of ``--links measured --recon-link 23`` takes the latency targets of that time:

.. list-table:: Worst-case stage cycles under datapath changes, one lane
   :header-rows: 1

   * - TU latencies
     - TU results
     - RDO_CAND 2
     - RDO_CAND 3
     - RDO_CAND 4
   * - today's
     - in issue order
     - 10,921
     - 11,704
     - 12,619
   * - today's
     - in any order
     - 8,632
     - 9,592
     - 10,636
   * - targets
     - in issue order
     - 7,723
     - 8,806
     - 9,839
   * - targets
     - in any order
     - 6,774
     - 7,755
     - 8,851

No row reaches 6,400. The constant ``C`` of the Work limit section (6,392 cycles) was taken from an earlier version of this model, in which results came back in any order and each level had one cursor. It no longer covers the one-lane worst case of 7,671 cycles. It is left as it is for now, because at the default budget no full CTU's plan fits with either value, and a new value changes the plans of CTUs at the picture edge in the RTL and the model alike.

Two lanes
^^^^^^^^^

The datapath is therefore being split into two lanes by TB size. The small lane takes every 4x4 and 8x8 TB, luma and chroma, and the large lane every 16x16 and 32x32 TB. Each lane takes one 4x4 block a cycle and returns its results in its own issue order, and the two lanes retire independently, so a 4x4 PU never waits for a 32x32 TB. The script models this by default. Each lane follows the rules above on its own: at every TU boundary it takes the reconstruction pass's next TB if that TB is its own, then the rest of its piece, then the next chroma decision whose TBs it carries, then the ready PU of the earliest quadrant among its own two levels. Eight PUs can be in flight over both lanes, and when both lanes pick in the same cycle the small lane takes the free place first.

The links are the design's targets (``--links targets``). A decision link runs from a PU's last block to its decided edges, and takes 21, 30, 60 and 172 cycles for 4x4 to 32x32. A reconstruction link runs from a TU's command to the command of a TU that reads it. Only its 4x4 target (12 cycles) is set, but the winning 64x64 CU below needs the 32x32 one, so we take the larger links as the decision link counted from the TU's first block less 9 cycles, which is the gap between the two 4x4 targets. That gives 24, 66 and 226 cycles. ``--links measured`` takes today's one-lane links instead (decision links of 29, 54, 90 and 234 cycles and reconstruction links of 16, 43, 91 and 283).

In the reconstruction pass the walker keeps z-order and sends each TB to its own lane once the scoreboard shows every 4x4 block it reads (left, below-left, above-left, above and above-right, where z-scan has coded them). One count unit gives the keep or drop verdicts in coding order for both lanes, and a TB writes its samples only after its own verdict. The model puts a TB's verdict no earlier than its samples could be read and at least one cycle per block after the verdict of the TB before it, so a TB that finishes ahead of an earlier TB in the other lane waits for it. This is on the safe side, because the count really ends within the lane's inverse-transform latency. In an all-4x4 CTU every TB is in the small lane and the wait costs nothing. With 16x16 or 32x32 CUs it costs 8 to 30 cycles a CTU, most of it the count of the last Cb and Cr TBs after the last luma TB.

When the 64x64 CU loses, quadrant 3's chroma decision and reconstruction follow the comparison, as in one lane. When it wins, the reconstruction work of the speculative epoch that has not issued yet is dropped, and the 64x64 CU's chroma decision follows the comparison as one piece of 640 large-lane blocks (its 16x16 Cb and Cr TBs in four TUs, five modes each). The CU's reconstruction waits for that decision and for the last TB of the old epoch. It then runs the four 32x32 luma TUs in coding order, each followed by its Cb and Cr TBs, and each luma TU reads the one before it. The winning tail is therefore 700 cycles of chroma decision, 11 walker cycles, four 32x32 links of 226 cycles and the verdicts of the last two chroma TBs, 1,646 cycles in every build. Every cycle of the 32x32 reconstruction link adds four. The first luma TU could start under the chroma decision, but the second one's verdict would still wait for the first TU's chroma, so that saves at most one link, and the model does not do it.

The options of the script are these:

.. list-table::
   :header-rows: 1

   * - Option
     - Effect
   * - ``--lanes 1``
     - every TB goes through one lane
   * - ``--in-flight N``
     - PUs issued and not yet decided, 8 by default
   * - ``--links targets`` or ``measured``, ``--waits``, ``--recon-links``, ``--recon-link``
     - the link set, or the decision links, the reconstruction links or the 4x4 reconstruction link alone, 4x4 to 32x32
   * - ``--any-order``
     - a TU's result may overtake the results of TUs issued before it in its lane
   * - ``--source-below-left``
     - the decision pass stops waiting for same-level below-left neighbours and reads source samples there, which cuts the chains to 46, 22, 10 and 4 PUs
   * - ``--mpm N``
     - the first N MPMs (1 by default, as built) are added to every candidate list of 4x4 to 32x32, and none of them is already in the list. The one-lane figures above and the two-lane figures that name no MPM were taken before the first MPM was built, and repeat with ``--mpm 0``
   * - ``--mpm-64x64``
     - the MPMs are added to the 64x64 list too
   * - ``--shared-64x64``
     - every 64x64 candidate is also a candidate of each quadrant's 32x32 PU
   * - ``--partition``
     - the luma TB size of every CU of each quadrant when the 64x64 CU loses (4 for NxN CUs, the default), one value or four
   * - ``--search``
     - the worst over quadrants of NxN, 8x8, 16x16 and 32x32 CUs, and the stall and tail constants below, in ``--jobs`` processes (2)
   * - ``--candidates``, ``--case``, ``--verbose``
     - the RDO_CAND values, the 64x64 case, and each lane's blocks and idle cycles

Every run is made with and without transform skip, which adds the rank-1 candidate's 4x4 trial to each 4x4 PU's piece.

Worst case per build
^^^^^^^^^^^^^^^^^^^^

With two lanes the all-4x4 CTU is no longer the worst. Its small-lane chains fit at the targets, but a quadrant of 32x32 CUs puts its chroma decision (160 blocks) and its reconstruction (96 blocks) into the large lane, under the decision of the next quadrant, where the 16x16 and 32x32 chains already keep the lane busy. ``make stage2-schedule`` (``scripts/stage2_schedule.py --search``) therefore tries every quadrant with NxN, 8x8, 16x16 or 32x32 CUs, 256 CTUs when the 64x64 CU loses and 64 when it wins (quadrant 3's partition is then never coded), and keeps the worst. Partitions that mix CU sizes inside a quadrant are not tried.

.. list-table:: Worst-case stage cycles per build, two lanes at the link targets (``make stage2-schedule``)
   :header-rows: 1

   * - RDO_CAND
     - Transform skip
     - 64x64 CU loses
     - Quadrants' CUs
     - Comparison at
     - Tail
     - 64x64 CU wins
     - Worst
   * - 2
     - no
     - 5,291
     - 32, 32, 32, NxN
     - 4,300
     - 991
     - 5,946
     - 5,946
   * - 2
     - yes
     - 5,374
     - all NxN
     - 3,745
     - 1,629
     - 5,984
     - 5,984
   * - 3
     - no
     - 5,968
     - 32, 32, 32, NxN
     - 4,977
     - 991
     - 6,623
     - 6,623
   * - 3
     - yes
     - 6,003
     - 32, 32, 32, NxN
     - 5,012
     - 991
     - 6,658
     - 6,658
   * - 4
     - no
     - 6,602
     - 32, 32, 32, NxN
     - 5,611
     - 991
     - 7,257
     - 7,257
   * - 4
     - yes
     - 6,680
     - 32, 32, 32, NxN
     - 5,689
     - 991
     - 7,335
     - 7,335

The winning case is the worse one in every build, with the same quadrants 0 to 2 of 32x32 CUs, and its tail is 1,646 cycles. RDO_CAND 2 meets 6,400, and RDO_CAND 3 and 4 do not. The figure is set chain by chain as follows. The script walks back from the last 32x32 PU to be decided through the neighbour or child that each PU waited for last:

- With 32x32 CUs in quadrants 0 to 2 the comparison waits for the 16x16 chain. The path runs over 38 links of the 4x4 chain, one 8x8 PU, 11 links of the 16x16 chain (1,347 to 1,549 cycles) and quadrant 3's 32x32 PU with its 64x64 union (427 to 683 cycles). Its ready PUs wait another 1,539 to 2,312 cycles in all for the large lane, which carries 2,304 decision blocks at RDO_CAND 3 and 768 chroma and reconstruction blocks of quadrants 0 to 2 before the comparison. Giving the large lane's ready PUs priority over its chroma and reconstruction work gained 36 cycles in a modified copy of the script, so the lane's work, not its order, sets these figures.
- The tail after the comparison is quadrant 3's all-4x4 reconstruction (991 cycles) when the 64x64 CU loses, and the winning CU's tail (1,646 cycles) when it wins.
- In the all-4x4 CTU (next table) the 4x4 chain sets the comparison at RDO_CAND 2, over 88 of its 90 links (all 90 with transform skip), and at RDO_CAND 3 the path runs over 68 4x4 links into five 16x16 links. At RDO_CAND 4 it runs over 38 4x4 links into 11 16x16 links, as above. The 8x8 chain of 38 PUs and the 32x32 chain of 4 are on no worst path.

.. list-table:: Stage cycles of the all-4x4 CTU, two lanes at the link targets (``scripts/stage2_schedule.py``)
   :header-rows: 1

   * - RDO_CAND
     - Transform skip
     - 64x64 CU loses
     - Comparison at
     - Tail when it loses
     - 64x64 CU wins
   * - 2
     - no
     - 5,258
     - 3,675
     - 1,583
     - 5,321
   * - 2
     - yes
     - 5,374
     - 3,745
     - 1,629
     - 5,391
   * - 3
     - no
     - 5,551
     - 4,200
     - 1,351
     - 5,846
   * - 3
     - yes
     - 5,681
     - 4,237
     - 1,444
     - 5,883
   * - 4
     - no
     - 5,971
     - 4,974
     - 997
     - 6,620
   * - 4
     - yes
     - 6,052
     - 5,052
     - 1,000
     - 6,698

With today's one-lane links on two lanes (``--links measured``) the all-4x4 CTU takes 7,653 cycles at RDO_CAND 3 when the 64x64 CU loses and 7,517 when it wins.

The stage-2 plan gives figures for the two lanes, and this model gives them exactly for the all-4x4 CTU when the 64x64 CU loses: 5,551 and 5,971 cycles at RDO_CAND 3 and 4, 6,448 at RDO_CAND 4 with the large lane's decision links at 90 and 234 cycles (``--waits 21,30,90,234``), and 5,221 and 5,648 at RDO_CAND 3 and 4 with the below-left option and those links (``--source-below-left --waits 21,30,90,234``). They differ in four places:

- The plan's MPM figures (5,798 cycles with the first MPM added at RDO_CAND 3, 6,783 with all three and 6,128 with all three and the below-left option) count no added MPM in the 64x64 list, as built, and the model gives exactly those (``--mpm 1``, its default, ``--mpm 3`` and ``--mpm 3 --source-below-left``). With ``--mpm-64x64`` the 64x64 list also gains N candidates that no quadrant shares: 5,971, 7,551 and 6,856 cycles.
- Transform skip on the rank-1 candidate adds 116, 130 and 81 cycles in the all-4x4 CTU at RDO_CAND 2, 3 and 4, not about 80, because at RDO_CAND 2 and 3 the 4x4 chain is on the worst path and each of its links gets a block longer.
- The winning tail is 295 cycles longer than the losing one at RDO_CAND 3 and 649 at RDO_CAND 4 in the all-4x4 CTU, against the estimate of 300 to 500. At RDO_CAND 4 the losing tail is quadrant 3's reconstruction alone, while at RDO_CAND 2 and 3 quadrant 2's is still running at the comparison and quadrant 3's waits for it. The winning tail rests on the assumed 32x32 reconstruction link of 226 cycles.
- The all-4x4 CTU is not the worst, as shown above, and RDO_CAND 3 misses 6,400 even at the link targets.

Lane work and the work limit
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The issue cycles of each lane in the worst-case CTU of the default build (all NxN, sharing no 64x64 candidate, no early termination) are these, one cycle per 4x4 block:

.. list-table::
   :header-rows: 1

   * - Work
     - Small lane
     - Large lane
   * - Luma candidates, 256 blocks x 3 per level
     - 768 at 4x4, 768 at 8x8
     - 768 at 16x16, 768 at 32x32
   * - 64x64 candidates that no quadrant shares
     -
     - at most 768
   * - Transform skip on the rank-1 candidate of each 4x4 PU
     - 256
     -
   * - Chroma decision, five modes, Cb and Cr, on 4x4 chroma TBs
     - 640
     -
   * - Reconstruction pass, every TB 4x4
     - 384
     -
   * - Total
     - 2,560 to 2,816
     - 2,304

The sums hold, and the two lanes together give the 4,864 issue cycles (5,120 with transform skip) of the Work limit section. A CTU of 32x32 CUs moves the 640 chroma-decision blocks and the 384 reconstruction blocks into the large lane, 3,328 in all, and leaves the small lane 1,536 to 1,792. At RDO_CAND n the small lane's luma work is 512 x n blocks and the large lane's 768 x n. The work limit plans a CTU before its partition is known, so each lane's ``D`` counts the chroma decision and the reconstruction pass in full: 512 x n + 1,024 (plus 256 with transform skip) in the small lane, and 768 x n + 1,024 in the large one, with 256 x n less when every 64x64 candidate is shared. The added MPM puts 512 more blocks in each lane.

The work limit then charges ``W`` as the larger of the two lanes' ``D`` plus that lane's stall and tail constant. A constant must cover every CTU the plan can leave, so ``--search`` takes it over the build's own candidate count and every count that the plan's drops lead to (ranks 3 and above dropped, then the unshared 64x64 candidates, then rank 2), with and without transform skip, in both 64x64 cases and over the quadrant partitions above. The search also runs the build's own count with the added MPM, which the plan drops first. That state sets no constant, because it adds as much to ``D`` as to the stage cycles or more, so the constants are those of the counts without the MPM.

.. list-table:: Stall and tail constants per lane (``make stage2-schedule``)
   :header-rows: 1

   * - RDO_CAND
     - Small lane
     - Set by
     - Large lane
     - Set by
     - ``W`` of a full CTU, no transform skip
     - The same with the added MPM
   * - 2
     - 3,898
     - 2 kept, 64x64 CU wins
     - 3,534
     - 1 kept, 64x64 candidates shared, transform skip, 64x64 CU wins
     - 6,094
     - 6,606
   * - 3
     - 4,063
     - 3 kept, 64x64 CU wins
     - 3,534
     - as above
     - 6,862
     - 7,374
   * - 4
     - 4,185
     - 4 kept, 64x64 CU wins
     - 3,534
     - as above
     - 7,630
     - 8,142

``W`` of a full CTU is set by the large lane in every build. At RDO_CAND 3 and 4 it passes the default budget of 6,336, so a full CTU of the default build cannot keep every candidate. The constants are a plan for the two-lane RTL and are not used by the block or the model yet.

Measured use of the datapath
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The testbenches count, for every CTU, the decision and reconstruction blocks issued per quadrant, the idle cycles that end in a decision or a reconstruction block, the idle tail after the last block, and when each quadrant was decided. The top-level report lists them as ``stage2 use`` lines, and the jr_rdo unit testbench prints them with ``+verbose``. The unit testbench also sorts a decided CTU's idle cycles by what the issue side waits for. The unit testbench's datapath has TU latencies of 14, 26, 66 and 226 cycles (plus up to 4 by seed), and its 19 decided CTUs of seed 1 with more than 3,000 cycles give these means per quadrant:

.. list-table:: Datapath use per quadrant, jr_rdo unit testbench, seed 1
   :header-rows: 1

   * - Quadrant
     - Decision blocks
     - Idle before a decision block
     - Reconstruction blocks
     - Idle before a reconstruction block
     - Decided at cycle
   * - 0
     - 1,075
     - 1,341
     - 101
     - 120
     - 3,165
   * - 1
     - 1,098
     - 1,314
     - 101
     - 138
     - 6,021
   * - 2
     - 1,031
     - 1,488
     - 97
     - 171
     - 8,236
   * - 3
     - 1,023
     - 1,631
     - 92
     - 250
     - 10,753

These CTUs take 8,547 to 13,055 cycles in stage 2 by the CTU cycle register, against 9,831 to 14,206 with one cursor per level. About 6,600 of their cycles are idle:

.. list-table:: Idle cycles per CTU by cause, jr_rdo unit testbench, seed 1, mean of the same CTUs
   :header-rows: 1

   * - The issue side waits
     - One cursor per level
     - One cursor per level and quadrant
   * - with no PU ready and fewer than three in flight
     - 4,934
     - 1,168
   * - with three PUs in flight and no other PU ready
     - 1,543
     - 1,383
   * - with three PUs in flight and a ready PU held back
     - 457
     - 3,208
   * - in another state (64x64 comparison, chroma walk, full evaluation queue)
     - 840
     - 829

The same testbench built with RDO_CAND 2 and 4 as well gives these stage-2 cycles for its 19 largest decided CTUs:

.. list-table:: Stage-2 cycles of the decided CTUs, jr_rdo unit testbench, seed 1
   :header-rows: 1

   * - Build
     - One cursor per level
     - One cursor per level and quadrant
   * - RDO_CAND 2
     - 9,014 to 13,063
     - 7,851 to 11,829
   * - RDO_CAND 3
     - 9,831 to 14,206
     - 8,547 to 13,055
   * - RDO_CAND 4
     - 10,256 to 15,238
     - 9,075 to 14,028

At the top level, with the full datapath, the largest CTU of each decided test moves as follows (default build unless named):

.. list-table:: Largest stage-2 cycles per CTU, top-level tests, seed 1
   :header-rows: 1

   * - Test
     - One cursor per level
     - One cursor per level and quadrant
   * - ``test-top-decision-64``
     - 12,675
     - 11,461
   * - ``test-top-decision-all4x4``
     - 12,845
     - 11,850
   * - ``test-top-decision-all8x8``
     - 11,884
     - 10,752
   * - ``test-top-decision-cutoff``
     - 13,498
     - 12,393
   * - ``test-top-decision-nxn``
     - 12,985
     - 11,876
   * - ``test-top-decision-qg2``
     - 12,595
     - 11,411
   * - ``test-top-decision-edge``
     - 9,732
     - 8,541
   * - ``test-top-decision-all4x4-c4`` (RDO_CAND 4)
     - not measured
     - 12,728
   * - ``test-top-decision-all8x8-c4`` (RDO_CAND 4)
     - not measured
     - 11,837

The three-PU window is now the largest cause. With three PUs in flight the datapath idles in about 4,600 cycles of a CTU, in 3,200 of them with a ready PU waiting, because the PUs in flight wait for their results behind the TUs issued before them.


Rough-only decision
~~~~~~~~~~~~~~~~~~~

A job can ask for the rough decision alone (``JOB_CODING.ROUGH_ONLY``), which skips the decision pass to save power. Every CU is then the largest that the picture edge allows (64x64 inside the picture), its luma mode is the rough best mode of its PU (PU 340 for a 64x64 CU), it is 2Nx2N, and chroma uses DM. Only the reconstruction pass runs.

Not yet built: the stop rule (early termination), the transform-skip trial, the work limit and the hard bit allowance. Their rules are fixed in this document so that the scheduler and the record format leave room for them.

Measured choices
~~~~~~~~~~~~~~~~

The figures of this section up to the first MPM's own part below were taken while the model's default added no MPM, and they repeat with ``--mpm-candidates 0`` added to their options (``--mpm-skip64 0`` where they name ``--mpm-candidates`` without ``--mpm-skip64``).

Three changes to the first build's decision pass were measured in the model, alone and together, with ``make model-bdrate MODEL_OPTIONS="..."`` (RDO_CAND 3, the other job fields at their defaults, QP 22, 27, 32 and 37 on the four pictures of that target, mean BD-rate against the exhaustive decision). They were measured before SAO was built, when every CTU coded SAO as off. The target is a mean YUV BD-rate of at most 3.0%.

.. list-table::
   :header-rows: 1

   * - Set
     - ``MODEL_OPTIONS``
     - BD-rate, luma
     - BD-rate, YUV 6:1:1
   * - first build
     - ``--same-depth 0``
     - 8.32%
     - 7.72%
   * - same-depth references
     - ``--same-depth 1``
     - 5.51%
     - 5.05%
   * - chroma cost in the split decisions
     - ``--same-depth 0 --split-chroma 1``
     - 8.68%
     - 8.03%
   * - missing MPMs added
     - ``--same-depth 0 --mpm-candidates 3``
     - 7.82%
     - 7.30%
   * - same-depth and chroma cost
     - ``--same-depth 1 --split-chroma 1``
     - 6.22%
     - 5.42%
   * - same-depth and MPMs
     - ``--same-depth 1 --mpm-candidates 3``
     - 4.39%
     - 4.13%
   * - chroma cost and MPMs
     - ``--same-depth 0 --split-chroma 1 --mpm-candidates 3``
     - 7.72%
     - 7.10%
   * - all three
     - ``--same-depth 1 --split-chroma 1 --mpm-candidates 3``
     - 4.65%
     - 4.12%
   * - same-depth, first MPM
     - ``--same-depth 1 --mpm-candidates 1``
     - 5.09%
     - 4.72%
   * - same-depth, first two MPMs
     - ``--same-depth 1 --mpm-candidates 2``
     - 4.95%
     - 4.60%
   * - same-depth, chroma cost, first MPM
     - ``--same-depth 1 --split-chroma 1 --mpm-candidates 1``
     - 5.58%
     - 4.92%
   * - same-depth at RDO_CAND 4
     - ``--same-depth 1 --rdo-candidates 4``
     - 5.51%
     - 5.12%

No set reaches 3.0%. The chroma cost makes every set worse or leaves it unchanged, so it is not adopted and the level chroma planes are not built. The MPM candidates help, but at a cost that the budget cannot carry. Their modes are not known before stage 2 starts the CTU (they come from the decisions of neighbouring PUs), so a work limit planned from data alone has to count each PU at RDO_CAND plus the number of MPMs added, and over the same 400 CTUs the decision pass alone already issues more 4x4 luma blocks than the 3,840 that RDO_CAND 3 plans for the four levels and the 64x64 candidates:

.. list-table::
   :header-rows: 1

   * - ``MODEL_OPTIONS``
     - mean blocks per CTU
     - largest
     - CTUs over 3,840
   * - ``--same-depth 1``
     - 2,739
     - 3,776
     - none
   * - ``--same-depth 1 --mpm-candidates 1``
     - 3,060
     - 4,716
     - 30.5%
   * - ``--same-depth 1 --mpm-candidates 2``
     - 3,442
     - 5,319
     - 47.2%
   * - ``--same-depth 1 --mpm-candidates 3``
     - 3,826
     - 6,242
     - 52.2%

The block counts come from the model's work report (see the reference model document) over the BD-rate pictures at the four QPs. The adopted set is the same-depth references alone, at 5.05%, which misses the target. With SAO built and the adopted set as the model's default, ``make model-bdrate`` measures 4.89% (luma 5.32%).

Transform skip was measured with ``BDRATE_OPTIONS="--transform-skip 1"``, which enables it for both encodes, so that the exhaustive decision also tries every 4x4 mode with and without it. Trying it on every candidate is clearly better than on the rank-1 candidate alone, mostly on the synthetic testsrc2 pictures, and we recommend the second quantise and rate lane that it needs. On that lane the trials run beside the candidates' own blocks and issue nothing more, while the rank-1 trial issues 256 more blocks per CTU:

.. list-table::
   :header-rows: 1

   * - ``MODEL_OPTIONS`` (same-depth references)
     - BD-rate, luma
     - BD-rate, YUV 6:1:1
   * - ``--same-depth 1`` (no trial)
     - 10.71%
     - 9.59%
   * - ``--same-depth 1 --ts-trial 1``
     - 8.93%
     - 8.14%
   * - ``--same-depth 1 --ts-trial 2``
     - 7.47%
     - 7.00%

Against the exhaustive decision without transform skip, ``--ts-trial 2`` gives 2.96% and ``--ts-trial 1`` 4.02%, but that only shows what transform skip is worth on these pictures. It is not a measure against the target.

The figures above leave the work limit out. The model plans it per CTU as the Work limit section does (``--work-limit 1``), and with the chain constant first derived for today's TU latencies (4,111 cycles, before the Decision schedule section's model) every CTU wholly inside the picture ends at the third step, one candidate per PU, with a planned 6,159 cycles. With the same-depth references that gives 9.89% (luma 10.83%), worse than the first build. A build of the model with the constant of the latency targets (2,950 cycles) stops most such CTUs at the first step, two candidates per PU, and gives 6.39% (luma 6.99%). The 5.05% of the adopted set therefore holds only once the chains leave room for every candidate under the budget.

Parts of the loss
^^^^^^^^^^^^^^^^^

With SAO built, we split the loss of the adopted set into its parts with a ladder of decisions. Each rung changes one thing, and each is measured against the exhaustive decision on the same four pictures and QPs at RDO_CAND 3 with ``make model-bdrate MODEL_OPTIONS="..."``. The first rungs are the exhaustive search limited to each PU's rough candidates (``--exhaustive 2``), first on the true reconstruction and then on same-depth references (``--search-same-depth 1``), which keep a plane per level as the decision pass does. The last rungs are the block's own decision. The options are described in the reference model document.

.. list-table:: The ladder, RDO_CAND 3
   :header-rows: 1

   * - Decision
     - ``MODEL_OPTIONS``
     - BD-rate, luma
     - BD-rate, YUV 6:1:1
   * - rough candidates, true references
     - ``--exhaustive 2``
     - 2.78%
     - 2.21%
   * - the same with the first MPM added
     - ``--exhaustive 2 --mpm-candidates 1``
     - 1.90%
     - 1.44%
   * - the same with the three MPMs added
     - ``--exhaustive 2 --mpm-candidates 3``
     - 0.83%
     - 0.50%
   * - rough candidates, same-depth references
     - ``--exhaustive 2 --search-same-depth 1``
     - 5.40%
     - 4.70%
   * - the same with the three MPMs added
     - ``--exhaustive 2 --search-same-depth 1 --mpm-candidates 3``
     - 3.35%
     - 2.91%
   * - the block's decision (the adopted set)
     - none
     - 5.32%
     - 4.89%
   * - the block's decision with the 64x64 CU evaluated exactly
     - ``--exact64 1``
     - 5.36%
     - 4.93%
   * - the block's decision with chroma decided inside each split decision
     - ``--split-chroma 2``
     - 5.40%
     - 4.77%

Four more rungs check the rate estimate and the references on their own:

.. list-table:: Side rungs
   :header-rows: 1

   * - Decision
     - ``MODEL_OPTIONS``
     - BD-rate, luma
     - BD-rate, YUV 6:1:1
   * - all 35 modes, rates from the lag-3 snapshot
     - ``--exhaustive 1 --search-snapshot 1``
     - -0.16%
     - -0.16%
   * - rough candidates, true references, lag-3 rates
     - ``--exhaustive 2 --search-snapshot 1``
     - 2.57%
     - 2.05%
   * - rough candidates, same-depth references, lag-3 rates
     - ``--exhaustive 2 --search-same-depth 1 --search-snapshot 1``
     - 5.03%
     - 4.33%
   * - all 35 modes, same-depth references
     - ``--exhaustive 1 --search-same-depth 1``
     - 3.42%
     - 3.05%

Taken as differences of the YUV figures, the parts are these:

.. list-table:: Parts of the adopted set's loss, YUV 6:1:1
   :header-rows: 1

   * - Part
     - Rungs compared
     - BD-rate
   * - the rough lists
     - rough candidates on true references against the exhaustive decision
     - 2.21%
   * - of that, what the three MPMs recover
     - rough candidates with and without the three MPMs
     - 1.71%
   * - the same-depth references
     - rough candidates on same-depth against true references
     - 2.49% (3.05% with all 35 modes)
   * - the dependency order, the 64x64 reuse and where chroma is decided
     - the block's decision against the rough candidates on same-depth references
     - 0.19%
   * - of that, the 64x64 reuse
     - the block's decision without and with the exact 64x64 CU
     - -0.04%
   * - of that, where chroma is decided
     - the block's decision without and with chroma in the split decisions
     - 0.12%
   * - the lag-3 snapshot
     - each side rung against its rung
     - -0.16% to -0.37%

The loss is two parts of about the same size, the rough lists and the same-depth references, and the rest of the block's decision costs little. The 64x64 reuse costs nothing that can be measured, and the 0.12% of the chroma is within the noise described below. The rate estimate from the lag-3 snapshot costs nothing either. Every rung with it came out a little better, by no more than that noise.

Most of the references' loss comes from near neighbours. The decision pass can read, outside a PU's own node of a given size, the luma of the CUs that the finished comparisons have decided instead of its level's plane (``--decided-refs``, see the reference model document). With nodes of 8x8 at every level the block's references come close to those of the exhaustive search. With 32x32 nodes it reads the decided CUs of the earlier quadrants only, and that gains nothing:

.. list-table:: References from the decided CUs, the block's decision, RDO_CAND 3
   :header-rows: 1

   * - Decided CUs read
     - ``MODEL_OPTIONS``
     - BD-rate, luma
     - BD-rate, YUV 6:1:1
   * - none (the adopted set)
     - none
     - 5.32%
     - 4.89%
   * - outside the 32x32 node, every level
     - ``--decided-refs 5``
     - 5.47%
     - 5.06%
   * - outside the 16x16 node, every level
     - ``--decided-refs 4``
     - 5.05%
     - 4.70%
   * - outside the 8x8 node, 4x4 and 8x8 PUs only
     - ``--decided-refs 3 --decided-top 3``
     - 4.70%
     - 4.44%
   * - outside the 8x8 node, PUs up to 16x16
     - ``--decided-refs 3 --decided-top 4``
     - 4.00%
     - 3.86%
   * - outside the 8x8 node, every level
     - ``--decided-refs 3``
     - 3.77%
     - 3.63%

Measurement noise
^^^^^^^^^^^^^^^^^

Four small pictures give a noisy mean. The pictures differ so much (the noise picture stays near 0.4% whatever the option, the 416x240 pictures are near 7%) that we judge a change by its differences per picture against the adopted set. Options that change little move single pictures by up to 1.2%, mostly testsrc2 at 200x120, and the standard error of the mean difference is 0.2% to 0.4%. For example RDO_CAND 4 moves the four pictures by -0.16%, -0.51%, +1.16% and -0.01%, a mean of +0.12% with a standard error of 0.36%. A change of less than about 0.5% in the mean of the four pictures is therefore not a result.

``make model-bdrate-wide`` adds the test set's other four 416x240 pictures (testsrc2 and mandelbrot in P010, noise in NV12 and P010) and prints the standard error of the mean as well. Its figures are not the target's. On the eight pictures:

.. list-table:: Four and eight pictures, YUV 6:1:1
   :header-rows: 1

   * - ``MODEL_OPTIONS``
     - four pictures
     - eight pictures
     - change on the eight
     - its standard error
   * - none (the adopted set)
     - 4.89%
     - 4.32%
     - 
     - 
   * - ``--exhaustive 2``
     - 2.21%
     - 1.85%
     - -2.47%
     - 0.67%
   * - ``--rdo-candidates 4``
     - 5.01%
     - 4.34%
     - +0.01%
     - 0.19%
   * - ``--mpm-candidates 1``
     - 4.57%
     - 4.02%
     - -0.30%
     - 0.15%
   * - ``--split-chroma 2``
     - 4.77%
     - 4.12%
     - -0.20%
     - 0.12%
   * - ``--decided-refs 3 --decided-top 3``
     - 4.44%
     - 3.85%
     - -0.47%
     - 0.25%

Every figure of the eight is lower than that of the four, because the two noise pictures added come out near zero whatever the option. The order of the options is the same on both sets. For the last four rows the standard error of a change falls from 0.16% to 0.45% on the four pictures to 0.12% to 0.25% on the eight. The first MPM and the decided 8x8 CUs then gain 0.30% and 0.47%, about two standard errors each, while RDO_CAND 4 gains nothing and the chroma in the split decisions stays below two standard errors.

Chroma in the split decisions
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The chroma cost made every measured set worse although the exhaustive decision counts chroma in its splits. Term by term, the two cost models agree on the distortion (the Cb and Cr SSE, with the weight of the luma SSE), the lambda (the luma lambda of the CU's QP in both), the rate terms (intra_chroma_pred_mode, cbf_cb and cbf_cr with their contexts, and both residuals) and the levels (every CU of every level, the NxN alternative of an 8x8 CU included). They differ in these ways:

- The block (``--split-chroma 1``) tries DM alone at each level. The exhaustive decision adds the best of the five chroma modes, and the CU keeps that mode.
- The block's 64x64 side adds the chroma of the four 32x32 CUs in their own luma modes, not the 64x64 CU's four 16x16 TBs in its mode.
- The block's option also moved the chroma decision on the decided partition from source samples to the level chroma planes, so the earlier measurement changed the final chroma modes as well.

DM alone is the error in the block's model. DM is the CU's final chroma mode only where it wins the chroma decision, so the cost added at each level is not the one the CU will pay, and the two sides of a comparison are charged for modes they may not use. Taken apart:

.. list-table:: Chroma in the split decisions, the block's decision, RDO_CAND 3
   :header-rows: 1

   * - Chroma cost in the splits
     - ``MODEL_OPTIONS``
     - BD-rate, luma
     - BD-rate, YUV 6:1:1
   * - none (the adopted set)
     - none
     - 5.32%
     - 4.89%
   * - DM, chroma decision on source samples
     - ``--split-chroma 3``
     - 5.64%
     - 5.06%
   * - DM, chroma decision on the level planes (the earlier option)
     - ``--split-chroma 1``
     - 6.04%
     - 5.31%
   * - best of five modes, kept by the CU
     - ``--split-chroma 2``
     - 5.40%
     - 4.77%

With the exhaustive decision's model the chroma cost helps, but by 0.12%, which is within the noise. It would need the level chroma planes and five chroma trials per CU at every level, 2,560 chroma blocks per full CTU instead of the 640 of today's chroma decision, so we do not propose it. The fix is in the model (``--split-chroma 2``, in ``level_chroma`` and ``decide_chroma`` of ``dv/model/decide.c``) and not in its default, because the RTL builds no split chroma.

RDO_CAND 4 and the rough ranking
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A fourth rough candidate helps the search. Over the rough candidates it takes the loss from 2.21% to 1.43% on true references (``--exhaustive 2 --rdo-candidates 4``) and from 4.70% to 3.97% on same-depth references (``--exhaustive 2 --search-same-depth 1 --rdo-candidates 4``), about what the first MPM gives. In the block's decision it measured 5.01% against 4.89% on the four pictures and 4.34% against 4.32% on the eight. So the gain is lost between the search on same-depth references and the block's decision, in what the ladder's last step changes: the MPM lists and split flag contexts from the same level's PUs, the 64x64 reuse with four 64x64 candidates, where chroma is decided, and the lag-3 rates. We did not measure which of these it is.

The rough ranking is not the cause. Doubling the weight of the mode bits in the rough cost (``--rough-weight 8``) takes the search over the rough candidates from 2.21% to 1.93% and leaves the block's decision at 4.90%. Halving it (``--rough-weight 2``) gives 2.24% and 5.45%. The rough MPM list is built from the rough best modes of the same-size PUs on source samples, not from the modes that the decision picks, so the ranking cannot favour the modes that the final coding codes cheaply as MPMs. In the search the three MPMs of the decision's own list recover 1.71%, against 0.78% for a fourth rough candidate, so they are worth more.

Proposed changes
^^^^^^^^^^^^^^^^

The two large parts call for different changes. The MPMs are cheap in stage 2 and recover most of the rough lists' part. The references' part can only be recovered by making PUs wait for decided CUs, which lengthens the chains, and only the 4x4 and 8x8 levels can afford that. We propose the changes below for the architecture. Of these the first MPM is now built (see below), and the others are not. The stage-2 cycles are the worst case of the two-lane schedule model (``scripts/stage2_schedule.py``, link targets, eight PUs in flight, RDO_CAND 3, no transform skip) for a 64x64 CU that loses and one that wins. The decided CUs' waits were added in a scratch copy of that model that the project does not keep, with each level's issue order sorted by the length of the chains that the waits give, so those figures are estimates.

.. list-table:: Proposed sets, RDO_CAND 3
   :header-rows: 1

   * - Set
     - ``MODEL_OPTIONS``
     - BD-rate, YUV 6:1:1
     - Candidate evaluations per PU
     - Stage-2 cycles, 64x64 CU loses and wins
   * - the adopted set
     - none
     - 4.89% (4.32% on the eight pictures)
     - 3
     - 5,551 and 5,846
   * - first MPM, not in the 64x64 list
     - ``--mpm-candidates 1 --mpm-skip64 1``
     - 4.55%
     - up to 4
     - 5,798 and 6,305
   * - three MPMs, not in the 64x64 list, below-left from source
     - ``--mpm-candidates 3 --mpm-skip64 1 --source-below-left 1``
     - 4.10%
     - up to 6
     - 6,128 and 6,765
   * - first MPM as above, and decided 8x8 CUs for the 4x4 and 8x8 PUs
     - ``--decided-refs 3 --decided-top 3 --mpm-candidates 1 --mpm-skip64 1 --source-below-left 1``
     - 4.24%
     - up to 4
     - 5,985 and 6,483

For comparison, the same model gives 5,220 and 5,236 cycles for the adopted set with the below-left relaxation alone (``--source-below-left 1``, which measures 5.24%), 5,971 and 6,620 with the first MPM also in the 64x64 list, 7,551 and 8,206 with all three MPMs and no relaxation, and 6,681 and 7,336 for the decided 8x8 CUs without the relaxation. With the first MPM in every list and no relaxation the decided 8x8 CUs measure 3.75% (``--decided-refs 3 --decided-top 3 --mpm-candidates 1``) at 7,128 and 7,783 cycles. The decided CUs of the earlier quadrants (``--decided-refs 5``) take 8,197 and 8,852 cycles and gain nothing, the decided 8x8 CUs up to the 16x16 PUs (``--decided-refs 3 --decided-top 4``) 10,073 and 10,728, and at every level 12,236 and 12,891. The best set measured, the decided 8x8 CUs at every level with the three MPMs (``--decided-refs 3 --mpm-candidates 3``), gives 2.63% (luma 2.49%), the only figure below 3.0%, but the schedule model gives it 15,815 and 16,470 cycles.

Only the first MPM fits the budget of 6,400 cycles whether the 64x64 CU loses or wins, and it gives 4.55%, a gain of 0.34% (standard error 0.18%) over the adopted set. The relaxation costs 0.35% by itself and takes most of what the decided CUs gain, so with it they reach 4.24%, and the three MPMs reach 4.10%. Both stay within the budget only when the 64x64 CU loses. We therefore propose to build the first MPM, left out of the 64x64 list, as the set within the budget and to list its 4.55% as a miss of the target. The three MPMs with the relaxation are the next step if the tail of a winning 64x64 CU can be shortened by about 370 cycles. The decided 8x8 CUs are worth building only if the 4x4 and 8x8 chains can take them without the relaxation, because that relaxation costs about as much as they gain.

Each added MPM is one more evaluation of the PU in its own lane, issued with the PU's candidates, and the work limit must count it whenever the rough list could lack it. The MPM list comes from the PU's same-level neighbours, which the PU waits for already. The decided CUs need, for the 4x4 and 8x8 levels, a copy of the edges of each 8x8 comparison's winner into an edge store of decided CUs, and a 4x4 or 8x8 PU must wait for the comparisons of the 8x8 CUs it reads. In the model the changes sit in ``candidate_list`` (the MPMs), in ``evaluate_pu``, ``decide_node`` and ``write_decided`` (the decided CUs) and in ``build_references`` (the below-left samples). None of them is a fix of a cost model that the RTL implements.

The first MPM, built
^^^^^^^^^^^^^^^^^^^^

The first MPM, left out of the 64x64 list, is now built in the RTL and is the model's default (``mpm_candidates`` 1 and ``mpm_skip64`` 1). The set that the model measured is the one the hardware can make. A PU's MPM list comes from the best candidates of its left and above PUs at the same level, which the picker waits for before it issues the PU, so the issue side knows the first MPM when it picks the PU and issues it right after the rough candidates. The rate of every candidate, the MPM included, is the mode rate of the decision's MPM list as before. The work limit counts the MPM of every PU of 4x4 to 32x32 and drops the MPMs first (Work limit).

.. list-table:: The built set, mean BD-rate against the exhaustive decision, RDO_CAND 3
   :header-rows: 1

   * - Measured with
     - BD-rate, luma
     - BD-rate, YUV 6:1:1
     - Without the MPM (the adopted set before)
   * - ``make model-bdrate``
     - 4.93%
     - 4.55%
     - 4.89%
   * - ``make model-bdrate-wide`` (eight pictures, not the target's set)
     - 4.26%
     - 4.01%
     - 4.32%

The gain is 0.34% on the four pictures and 0.31% on the eight, and the target of 3.0% is missed by 1.55%. The ladder's parts of the adopted set's loss still stand: the rough lists 2.21% (of which the first MPM recovers 0.77% in the search on true references), the same-depth references 2.49%, and about 0.2% for the rest of the block's decision.

The schedule model of the Two lanes section (``make stage2-schedule``, link targets) gives these stage-2 cycles with the MPM. Without it, RDO_CAND 3 takes 5,551 and 5,846 cycles in the all-4x4 CTU and 5,968 and 6,623 in the worst CTU of the search.

.. list-table:: Stage-2 cycles with the first MPM, two lanes at the link targets
   :header-rows: 1

   * - RDO_CAND
     - All-4x4 CTU, 64x64 CU loses and wins
     - The same with transform skip
     - Worst CTU of the search, 64x64 CU loses and wins
     - The same with transform skip
   * - 2
     - 5,562 and 5,778
     - 5,621 and 5,808
     - 5,712 and 6,367
     - 5,747 and 6,402
   * - 3
     - 5,798 and 6,305
     - 6,001 and 6,383
     - 6,346 and 7,001
     - 6,424 and 7,079
   * - 4
     - 6,488 and 7,143
     - 6,544 and 7,199
     - 7,074 and 7,729
     - 7,130 and 7,785

The all-4x4 CTU of the default build stays within 6,400 cycles whether the 64x64 CU loses or wins. The worst CTU of the search has 32x32 CUs in quadrants 0 to 2 and an NxN quadrant 3, as without the MPM, and at RDO_CAND 3 it passes 6,400 when the 64x64 CU wins, by 601 cycles where it passed by 223 before. The large lane's extra 512 blocks lengthen its 16x16 chain and the 32x32 piece, so the MPM costs more there than in the all-4x4 CTU.

In the block, whose datapath is still the one lane of today, the CTU of ``make test-top-decision-64`` issues 4,292 decision blocks (the model's work report) and takes 12,684 stage-2 cycles with the MPM, against 3,712 blocks and 12,070 cycles without it. It codes in 8,799 bits instead of 8,845.

Changes without stage-2 cycles
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Stage 2 has no cycles to spare, so we also measured changes that leave its work as it is. They sit in the rough decision (jr_rmd keeps its nine lanes, four batches and 4,096 cycles), in how the candidates are ranked and chosen, in the fine decision's cost model and in the mode of the rank-1 transform-skip trial. Each is a model option (see the reference model document). Every figure below comes from ``make model-bdrate-wide MODEL_OPTIONS="..." BDRATE_BASELINE=...``, which gives the mean YUV BD-rate of the eight pictures and the mean change per picture against the run named as baseline, with its standard error. The built set measures 4.01% there, and we judge a change by the rule of Measurement noise.

.. list-table:: Rough decision and candidate lists, eight pictures, against the built set
   :header-rows: 1

   * - Change
     - ``MODEL_OPTIONS``
     - BD-rate, YUV 6:1:1
     - Change
     - Standard error
   * - mode bits weighed 3/4
     - ``--rough-weight 3``
     - 4.12%
     - +0.11%
     - 0.06%
   * - mode bits weighed 6/4
     - ``--rough-weight 6``
     - 3.97%
     - -0.04%
     - 0.10%
   * - mode bits weighed 8/4
     - ``--rough-weight 8``
     - 4.06%
     - +0.05%
     - 0.08%
   * - mode bits 1, 3 and 6
     - ``--rough-bits 136``
     - 4.13%
     - +0.12%
     - 0.05%
   * - mode bits 1, 3 and 7
     - ``--rough-bits 137``
     - 4.10%
     - +0.09%
     - 0.07%
   * - mode bits 2, 3 and 7
     - ``--rough-bits 237``
     - 4.05%
     - +0.04%
     - 0.09%
   * - mode bits 2, 4 and 7
     - ``--rough-bits 247``
     - 4.15%
     - +0.14%
     - 0.05%
   * - 4x4 Hadamards for the 8x8 PUs
     - ``--rough-hadamard 3``
     - 4.38%
     - +0.37%
     - 0.13%
   * - 4x4 Hadamards for every PU
     - ``--rough-hadamard 5``
     - 4.42%
     - +0.41%
     - 0.14%
   * - unfiltered references
     - ``--rough-unfiltered 1``
     - 4.20%
     - +0.19%
     - 0.09%
   * - planar in the last place of a list that lacks it
     - ``--rough-planar 1``
     - 4.13%
     - +0.12%
     - 0.14%
   * - angular modes next to a listed one passed over
     - ``--rough-spread 1``
     - 4.48%
     - +0.47%
     - 0.19%
   * - next rough mode where the list holds the first MPM
     - ``--mpm-fill 1``
     - 4.04%
     - +0.02%
     - 0.12%
   * - next MPM where the list holds the first MPM
     - ``--mpm-fill 2``
     - 3.87%
     - -0.14%
     - 0.15%

The mode bits are 2, 3 and 6 for MPM 0, MPMs 1 and 2 and the other modes, and the weight is in quarters of ``sqrt_lambda``. The last two rows keep every PU at RDO_CAND + 1 evaluations, which the work limit already plans for, so their worst case is that of the built set.

None of these gains. To tell whether the rough lists got better and the block's decision merely hid it, we ran six of them again in the search over the rough candidates on true references (``--exhaustive 2``, 1.20% on the eight pictures). There they moved the mean by -0.06% (``--rough-bits 237``), -0.05% (``--rough-planar 1``), -0.03% (``--rough-weight 6``), +0.12% (``--rough-hadamard 3`` and ``--rough-unfiltered 1``) and +0.17% (``--rough-spread 1``), with standard errors of 0.05% to 0.14%. So the ranking by SATD and mode bits is already about as good as three candidates allow, and the 8x8 Hadamard is the better measure for PUs of 8x8 and up.

.. list-table:: Fine decision's cost model, eight pictures, against the built set
   :header-rows: 1

   * - Change
     - ``MODEL_OPTIONS``
     - BD-rate, YUV 6:1:1
     - Change
     - Standard error
   * - split side of the 16x16 to 64x64 decisions weighed 1 + 6/256
     - ``--split-bias 6``
     - 3.86%
     - -0.15%
     - 0.12%
   * - the same, 1 + 10/256
     - ``--split-bias 10``
     - 3.93%
     - -0.08%
     - 0.14%
   * - the same, 1 + 16/256
     - ``--split-bias 16``
     - 4.02%
     - +0.01%
     - 0.18%
   * - the same, 1 - 16/256
     - ``--split-bias -16``
     - 5.00%
     - +0.99%
     - 0.37%
   * - NxN side of the 8x8 decision weighed 1 + 6/256
     - ``--nxn-bias 6``
     - 4.16%
     - +0.15%
     - 0.07%
   * - the same, 1 + 16/256
     - ``--nxn-bias 16``
     - 4.02%
     - +0.01%
     - 0.08%
   * - the same, 1 - 16/256
     - ``--nxn-bias -16``
     - 4.19%
     - +0.18%
     - 0.08%
   * - lambda of the luma decisions 12/16
     - ``--decision-lambda 12``
     - 4.57%
     - +0.56%
     - 0.16%
   * - lambda of the luma decisions 20/16
     - ``--decision-lambda 20``
     - 4.18%
     - +0.17%
     - 0.18%
   * - chroma syntax rate in the split decisions
     - ``--split-chroma 4``
     - 4.09%
     - +0.08%
     - 0.09%
   * - split bias 6/256 with the rough mode bits weighed 6/4
     - ``--split-bias 6 --rough-weight 6``
     - 3.84%
     - -0.17%
     - 0.14%

The chroma syntax rate is the DM bin of intra_chroma_pred_mode and the likelier value of cbf_cb and cbf_cr, from the lag-3 snapshot, once per CU on each side. It needs no chroma prediction, so it would have been the cheap part of the chroma cost, but it gains nothing either. Only the split bias moves the mean below zero, and only through the two noise pictures, which gain about 0.65% each at +6, +10 and +16 while testsrc2 and mandelbrot lose up to 0.76%. Together with the best rough weight it reaches -0.17%, still near one standard error. That is a property of the content and not a fix of the cost model, so we do not propose it.

Transform skip is the exception. The rank-1 trial (``--ts-trial 1``) takes the rough rank-1 mode, which SATD ranks for a transformed residual. A transform-skip residual is coded as it stands, so we gave the trial the mode with the lowest rough SAD cost instead: ``(SAD + 1) >> 1`` of the 4x4 residual plus the same mode-bit cost as the rough cost. These runs set ``BDRATE_OPTIONS="--transform-skip 1"``, so the exhaustive decision also tries every 4x4 mode with and without transform skip, and the baseline is the built set with transform skip enabled and no trial (6.89% on the eight pictures).

.. list-table:: Mode of the transform-skip trial, eight pictures, transform skip enabled in both encodes
   :header-rows: 1

   * - Trial
     - ``MODEL_OPTIONS``
     - BD-rate, YUV 6:1:1
     - Change
     - Standard error
   * - none (the built set)
     - none
     - 6.89%
     -
     -
   * - the rank-1 candidate
     - ``--ts-trial 1``
     - 6.01%
     - -0.88%
     - 0.47%
   * - the first MPM of the decision's list
     - ``--ts-trial 1 --ts-choice 2``
     - 6.12%
     - -0.77%
     - 0.36%
   * - the lowest rough SAD cost of the PU's candidates
     - ``--ts-trial 1 --ts-choice 3``
     - 5.47%
     - -1.42%
     - 0.69%
   * - the lowest rough SAD cost of the 35 modes
     - ``--ts-trial 1 --ts-choice 1``
     - 5.12%
     - -1.76%
     - 0.77%
   * - every candidate (a trial per candidate)
     - ``--ts-trial 2``
     - 4.99%
     - -1.90%
     - 0.84%

Against the rank-1 trial, the lowest SAD cost of the 35 modes gains 0.89% (standard error 0.34%) on the eight pictures and 1.0% to 2.1% on each testsrc2 and mandelbrot picture, while the noise pictures lose 0.18% to 0.26%. It comes within 0.13% of a trial on every candidate with one trial per 4x4 PU. Choosing among the PU's own candidates by SAD already gives 0.54% (standard error 0.23%) of that, so most of the gain is the better ranking and the rest the wider choice. On the four pictures of ``make model-bdrate`` with transform skip enabled, the built set measures 8.50% (luma 9.40%), the rank-1 trial 7.26%, the SAD choice 6.17% (luma 6.68%) and a trial on every candidate 6.00%, so the SAD choice gains 1.09% (standard error 0.50%) over the rank-1 trial there.

We do not adopt it, because the transform-skip trial is not built in the RTL and the model's default (``ts_trial`` 0) makes no trial. We propose that the rank-1 trial, when it is built, take the mode of lowest rough SAD cost. jr_rmd then sums the absolute residual of every 4x4 PU's 35 predictions beside the 4x4 Hadamard, adds the mode-bit cost, keeps the mode of the lowest sum (the lower mode number on a tie) and hands it over with the candidate list, where the model keeps it as ``ts_mode`` in ``rough_pu`` of ``dv/model/rough.c``. Stage 2 runs the trial in that mode with that mode's rate, right after the rank-1 candidate's own trial, as today's rule places it. It issues the same 256 blocks per CTU as the rank-1 trial. Whether the extra minimum still fits the four cycles between 4x4 PUs in jr_rmd's decide step has not been checked.

The built set stays the model's default, and the RTL is unchanged.

Early termination
~~~~~~~~~~~~~~~~~

Early termination must never change a decision, so that the RTL saves work without leaving the model. Only one stop is exact.

Within a PU, candidate k (k >= 1) may stop as soon as ``(SSE of its reconstructed 4x4 blocks so far << 4) + (lambda_q8 * R_mode) >> 19`` reaches the best cost of candidates 0 to k - 1, where ``R_mode`` is the candidate's mode rate. Every term still to come is non-negative and the earlier candidate wins a tie, so a stopped candidate would have lost. The blocks are counted in z-order of the TU's 4x4 blocks, the order in which they leave reconstruction. The stop saves the rate estimate and comparison of the remaining blocks, not their issue, because all blocks of a TU are issued before its first block is reconstructed. Two kinds of candidate are exempt: a 32x32 candidate whose trial also gives a 64x64 candidate's quadrant cost, and the 64x64 candidates themselves, because their costs are summed over the quadrants later.

A parent's candidates are not stopped against the sum of its children. With same-depth references the best candidate of every PU is read by later PUs of its level, through its reconstruction and its mode, even when its level loses the comparison. Stopping a parent's candidate because its children are cheaper could change its level's best candidate and with it later decisions. The same holds for the mode alone with source references.

The 64x64 candidates are not dropped between quadrants. The drop that was planned (after quadrant q, drop a 64x64 candidate once its quadrant sum so far, its mode rate and the unsplit flag's rate pass the quadrant costs so far plus the split flag's rate) is not exact, because a 64x64 candidate can cost less than the quadrant's own cost in a later quadrant. It carries no mode rate there and may be a mode that the quadrant's list lacks. The model measures it with ``--drop64 1``. With the same-depth references it changes the decision of 28 of the 400 CTUs of the BD-rate pictures at the four QPs, and the mean YUV BD-rate moved from 5.05% to 4.94%, and with the same-depth references and three MPMs from 4.13% to 4.36%. Within the noise of the measurement it costs nothing, but it changes decisions, and it frees no cycles in the worst case that the work limit plans for. Every 64x64 candidate therefore runs in every quadrant, and only the work limit removes them, for the whole CTU.

The model counts per CTU what the stop and the 64x64 reuse save and what the drop would skip (see the work report in the reference model document). A directed test checks the exemption of the 64x64 candidates: a CTU in which the 64x64 CU loses, but would win if its cost in the last quadrant were cut off where the stop above would have stopped it.

Work limit
~~~~~~~~~~

The work limit is planned once per CTU, when stage 2 accepts it and before any of its work is issued. The plan uses only data that is known at that point: the build's RDO_CAND, the CTU's picture-edge geometry, the rough candidate lists of its 32x32 and 64x64 PUs, its QG QPs and the job's transform-skip and rough-only flags. The MPM of a PU is not known then, because it comes from the decisions of its neighbours, so the plan counts one added MPM in every PU of 4x4 to 32x32. It never looks at issue order, latencies, memory stalls or how far the coder has run, so the model computes the same plan and the decision is the same under every memory seed. Early termination does not enter the plan. Every candidate is counted at its full count. The block plans each CTU exactly as the model does, with the same constant ``C``, and the testbench compares the plan of every CTU with the model's.

The plan charges ``W = D + C``, where ``D`` is the datapath's issue cycles (one cycle per 4x4 block) and ``C`` the schedule's worst-case stall and tail cycles. ``D`` is the sum of these terms, each over the blocks inside the W8 x H8 picture:

.. list-table::
   :header-rows: 1

   * - Term
     - Blocks
     - Full CTU, RDO_CAND n
   * - Luma candidates of the 4x4, 8x8, 16x16 and 32x32 levels
     - kept candidates of every evaluated PU times its blocks (1, 4, 16, 64)
     - 4 x 256 x n
   * - Added MPMs of the same levels, until the first step drops them
     - one per evaluated PU times its blocks
     - 4 x 256
   * - 64x64 candidates that a quadrant does not share
     - 64 per quadrant for every kept 64x64 candidate that is not a kept candidate of that quadrant's 32x32 PU, or every kept 64x64 candidate where the quadrant's QP differs from QG 0's
     - at most 256 x n
   * - Transform-skip trial, when the job enables it
     - one per evaluated 4x4 PU
     - 256
   * - Chroma decision, five modes, Cb and Cr
     - 10 x the chroma blocks of one component
     - 640
   * - Reconstruction pass
     - every luma and chroma block once
     - 384

The 64x64 terms count only when the CTU lies wholly inside the picture. A rough-only job skips the plan.

``C`` is a constant of the datapath and the schedule, because the chains are fixed by the geometry and the issue of each link is already in ``D``. The latencies measured on the datapath today, from a TU's first block command to its SSE at jr_rdo, are 24, 52, 100 and 292 cycles for 4x4 to 32x32. A decision adds 3 scoring cycles and 2 more before a dependent PU can read the chosen edges, so a link waits 29, 54, 90 and 234 cycles after its PU's last block. A reconstruction-pass 4x4 TU can follow its neighbour 23 cycles after it was issued.

.. list-table:: Latency part of each chain, today's datapath
   :header-rows: 1

   * - Chain
     - Links
     - Wait per link
     - Cycles
   * - 4x4 decision
     - 90
     - 29
     - 2,610
   * - 8x8 decision
     - 38
     - 54
     - 2,052
   * - 16x16 decision
     - 14
     - 90
     - 1,260
   * - 32x32 decision, 64x64 union included
     - 4
     - 234
     - 936
   * - Chroma decision of the last CU
     - 1
     - 29
     - 29
   * - Reconstruction of one quadrant, all 4x4
     - 64
     - 23
     - 1,472

The chains do not simply add up. A quadrant's reconstruction waits for its decision and chroma, the four quadrants' reconstructions follow each other, and the levels share the datapath, so ``C`` is taken from the schedule model of the Decision schedule section. It is the largest stall and tail of the worst-case CTU in that model's first version, which came at one candidate per PU, so ``C = 6,392`` cycles (4,014 with the latency targets). The current model, with one cursor per level and quadrant and TU results in issue order, gives 7,671 (4,634), which ``C`` no longer covers. The chains with their issue cycles, which show how far each level alone is from the budget, are these (no transform skip, 32x32 with and without the 64x64 union):

.. list-table:: Chain length with issue, per build
   :header-rows: 1

   * - Chain
     - RDO_CAND 2
     - RDO_CAND 3
     - RDO_CAND 4
   * - 4x4, 90 links of n + 29
     - 2,790
     - 2,880
     - 2,970
   * - 8x8, 38 links of 4n + 54
     - 2,356
     - 2,508
     - 2,660
   * - 16x16, 14 links of 16n + 90
     - 1,708
     - 1,932
     - 2,156
   * - 32x32, 4 links of 64n to 128n + 234
     - 1,448 to 1,960
     - 1,704 to 2,472
     - 1,960 to 2,984

Transform skip adds one block to every 4x4 link (90 cycles on the 4x4 chain).

When ``W`` passes the budget, candidates are dropped for the whole CTU in this order, and ``W`` is computed again after each step:

1. The added MPMs are dropped at every level.
2. Candidates of rank 3 and above are dropped at every level, including the 64x64 list.
3. Every 64x64 candidate that is not shared by all four quadrants is dropped. The 64x64 CU is then costed from the shared candidates only, and with none left the CTU is split.
4. Candidates of rank 2 are dropped at every level, the 64x64 list included, so the 64x64 CU keeps at most the 64x64 list's rank-1 candidate, and only where it is the rank-1 candidate of all four quadrants at QG 0's QP.

A step that removes nothing (step 2 at RDO_CAND 2) still counts as a step. The budget is ``JOB_WORK_BUDGET``, and 0 selects the default of 6,336 (the 6,400 target less 64 cycles for the CTU's fixed control steps). The plan, the steps taken and the blocks they removed are reported per CTU. Note that ``W`` bounds the stage-2 cycles only when it ends at or below the budget. With today's latencies a full CTU cannot get there. At RDO_CAND 3 it starts at 12,280 cycles with no 64x64 candidate shared, and after step 3 ``W`` is 9,464 (9,720 with transform skip), and after step 4 it is 8,440 (8,696). Even at the TU latency targets of prediction to reconstruction (16, 28, 70 and 230 cycles) a full CTU gets there only after step 4 (``W`` of 6,062, or 6,318 with transform skip), because the reconstruction pass's chain of 4x4 TUs stays in ``C``. Until the reconstruction pass also issues in dependency order, every CTU's measured stage-2 cycles are checked against 6,400 separately.

Hard bit allowance
~~~~~~~~~~~~~~~~~~

The hard bit allowance keeps every CTU within H.265's per-CTU limit and every frame within its cap. It acts in the reconstruction pass, before a TB is reconstructed. A TB whose residual does not fit is coded with cbf 0 and its reconstruction is the prediction, so the stream stays conformant and the decoder sees exactly what the RTL reconstructs. The pass keeps a running bound ``B`` of the CTU's coded size and admits each residual only while ``B`` stays within both the CTU's limit and the room left in the frame.

Every bound is in bits of the arithmetic coder, counted as renormalization shifts like ``b(j)`` in Rate control. Emulation prevention is applied only where CTU bounds meet stream bytes, in the frame room ``V(k)`` below.

Bin charges
^^^^^^^^^^^

A regular bin of value ``b`` in state ``(pStateIdx, valMps)`` is charged ``COST[pStateIdx][b != valMps]``, the most that the bin can add to the coder's shifts at any range, in 1/256 bit rounded up:

``COST[s][lps] = max over range = 256 .. 510 of ceil(256 * log2(range / r'))``

where ``r' = rangeTabLps[s][(range >> 6) & 3]`` for an LPS and ``range`` less that value for an MPS. A bypass bin is charged 256 (one bit). The charges are exact bounds because the shifts of a run of bins equal the sum of ``log2(range / r')`` over its bins plus ``log2`` of the last range over the first, which is below 1. The 1 is part of the terminating bin's charge below. The table, in 1/256 bit, for states 0 to 62:

.. code-block:: text

   MPS
    0- 7:  295,  273,  256,  242,  223,  210,  195,  183
    8-15:  172,  160,  150,  141,  133,  124,  116,  111
   16-23:  103,   97,   92,   86,   83,   77,   74,   68
   24-31:   65,   62,   58,   55,   51,   50,   47,   45
   32-39:   42,   40,   37,   35,   34,   32,   31,   29
   40-47:   27,   26,   24,   23,   22,   21,   20,   18
   48-55:   18,   17,   17,   15,   15,   14,   14,   12
   56-62:   12,   11,   11,   11,   10,    9,    9
   LPS
    0- 7:  338,  338,  338,  352,  374,  390,  411,  429
    8-15:  448,  468,  489,  507,  525,  545,  566,  582
   16-23:  605,  624,  643,  663,  678,  700,  716,  741
   24-31:  758,  777,  796,  817,  838,  850,  874,  886
   32-39:  913,  929,  956,  972,  988, 1005, 1024, 1042
   40-47: 1062, 1083, 1106, 1130, 1155, 1155, 1182, 1212
   48-55: 1223, 1244, 1254, 1280, 1280, 1318, 1337, 1362
   56-62: 1386, 1411, 1411, 1429, 1468, 1479, 1492

For example, a sig_coeff_flag of 1 in state 40 with valMps 1 costs 27, and the same flag of 0 costs 1,062. The charges of a TB's bins are added in 1/256 bit and the sum is rounded up to whole bits once per TB, and those of a CU's other bins once per CU.

Coded syntax is charged at its adapted states. The pass keeps every context state except the two of SAO in coding order, exactly as the coder will adapt them. They take the initial states of the slice QP at the start of every independent slice and run on across CTUs and dependent segment breaks. A dropped TB codes no bins, so it leaves the states as they were. These states are not the lag-3 snapshot of the rate estimates, which the allowance never reads.

Syntax that is not coded yet is reserved without a state, 6 bits per regular bin (above every entry of ``COST``) and 1 per bypass bin. The SAO syntax is always charged that way, because jr_lf decides a CTU's SAO after stage 2 has moved on and the pass cannot follow its two contexts.

CTU charges
^^^^^^^^^^^

The fixed charges of a CTU are these, in bits:

.. list-table::
   :header-rows: 1

   * - Charge
     - Regular bins
     - Bypass bins
     - Bits
   * - 64x64 CU (mode, chroma mode, cbf_cb and cbf_cr at both depths, four cbf_luma)
     - 16
     - 7
     - 103
   * - 32x32 or 16x16 CU, 2Nx2N
     - 5
     - 7
     - 37
   * - 8x8 CU, 2Nx2N (part_mode included)
     - 6
     - 7
     - 43
   * - 8x8 CU, NxN (four modes of five bins)
     - 12
     - 22
     - 94
   * - split_cu_flag, for every node of the partition (a CU or a split node) of 16x16 to 64x64 that lies wholly inside the W8 x H8 picture
     - 1
     - 0
     - 6
   * - cu_qp_delta, per QG (magnitude up to 25)
     - 5
     - 10
     - 40
   * - end_of_slice_segment_flag of 1 (8), the range term (1), a segment's flush (1), stop bit (1) and alignment (7), and one emulation-prevention byte (8)
     -
     -
     - 26
   * - dependent segment header, only when a byte limit is set
     -
     -
     - 96

Every mode is charged as rem_intra_luma_pred_mode (five bypass bins), whatever it is. The cu_qp_delta charge counts every QG whose top-left sample lies inside the picture, and a CTU coded as one 64x64 CU counts it once. Note that a CTU charges the 26 bits of the terminating bin whether or not it ends a segment, because under a byte limit only the coder knows.

The SAO charge depends on the slice's SAO flags and the bit depth. With ``omax`` as in SAO, a set luma flag charges 1 regular and ``4 * omax + 10`` bypass bins, a set chroma flag 1 regular and ``8 * omax + 19`` bypass bins, and either flag adds the two merge flags as regular bins:

.. list-table::
   :header-rows: 1

   * - SAO flags
     - 8 bits
     - 10 bits
   * - luma only
     - 56
     - 152
   * - chroma only
     - 93
     - 285
   * - both
     - 137
     - 425
   * - neither
     - 0
     - 0

These charges are reservations. Once a CU is coded they give way to the CU's own bins at their adapted states (step 4 below). The non-residual reservation of a quadrant (32x32, z-order) uses its decided partition once it is known, and otherwise assumes that every 8x8 CU inside the picture is NxN. A full quadrant charged that way costs 16 x 94 + 5 x 6 = 1,534 bits, and a full CTU at QG depth 0 with both SAO flags at 8 bits starts at 137 + 26 + 6 + 4 x 1,534 + 40 = 6,345 bits.

The reserve ``R(k)`` of CTU ``k`` is the bound of its minimal coding, also charged without states. It counts 6 regular bins and 5 bypass bins for each CU of the minimal partition (9 regular bins for a 64x64 CU), the SAO flags coded as off (2 merge flags and one type bin per set flag, 6 bits each), the 26 bits of the terminating bin, and the 96 bits of a segment header when a byte limit is set. A CTU wholly inside the picture with both SAO flags set reserves 9 x 6 + 5 + 4 x 6 + 26 = 109 bits.

Minimal coding
^^^^^^^^^^^^^^

jr_rc marks a CTU minimal when its room is below its reserve with the 3/2 factor (Frame room), and stage 2 then codes it minimally without a decision. A CTU whose final bound does not fit is coded minimally after its pass (step 5 below). A CTU coded minimally has the partition that the picture edge forces, each node split only where it crosses the W8 x H8 edge, so every CU is the largest node wholly inside the picture (one 64x64 CU inside the picture). Every CU is 2Nx2N with the rough best mode of its PU (PU 340 for 64x64), chroma index 4 (DM), and every cbf 0. No cu_qp_delta is coded, so each CU's QpY is its qPY_PRED. SAO is off. jr_rdo tells jr_lf, which then codes the merge flags and type indices as 0 and applies no SAO to the CTU. A later CTU may merge with these parameters like with any others. The CTU QP of the record and of ``RESULT_QP_SUM`` stays QG 0's QP from rate control.

Frame room
^^^^^^^^^^

jr_rc forms the room ``V(k)`` of CTU ``k`` when it gives the CTU its QPs, from the reports that rate control already waits for (CTUs 0 to ``n - 1``, ``n = max(0, k - 2)``) and from the final bounds that stage 2 reports for CTUs ``n`` to ``k - 1``. With ``C`` the cap, in signed arithmetic:

``V(k) = C - 8 * PS - 96 * S - F(k) - 96 * n * Y - sum over j = n .. k-1 of Bs(j) - sum over j = k+1 .. N-1 of ceil(3 * R(j) / 2)``

.. list-table::
   :header-rows: 1

   * - Term
     - Meaning
   * - ``PS``
     - the bytes of the VPS, SPS and PPS NAL units as the packer wrote them, start codes included
   * - ``S``
     - the independent slices of the frame, each charged for its start code, NAL header, slice header and trailing bits
   * - ``F(k)``
     - the sum of the reported shifts ``b'(j)`` of CTUs 0 to ``n - 1`` (Frame quantities)
   * - ``Y``
     - 1 when a byte limit is set, so that every coded CTU is charged the header of a dependent segment, as its bound was
   * - ``Bs(j)``
     - the final bound of CTU ``j`` with the 3/2 factor, ``ceil(3 * Bd(j) / 2)``, as its REC_CTU word carries it. ``Bd(j)`` is its ``B`` after its last CU (the SAO charge, the terminating bin and every coded bin at its adapted state), or ``R(j)`` for a minimal CTU
   * - ``R(j)``
     - the reserve of CTU ``j``

The coded CTUs are charged the shifts that the coder reports for them, not their bytes in the stream. The coder reports the shifts of every CTU already, while its bytes after emulation prevention are known only once the packer has taken them, which depends on how far the stream has run. Shifts count every bit the coder has put out or still holds, and the flush of a segment's last CTU. The 96 bits of a slice cover its start code (32), NAL header (16), slice header and trailing bits. The packer gives ``PS`` once it has written the parameter sets, and jr_rc waits for it.

jr_rc hands stage 2 the allowance ``A(k)``, the largest final bound that fits both the per-CTU limit and the room:

``A(k) = min(L, floor(2 * V(k) / 3))``, and 0 when ``V(k) <= 0``

A bound ``B`` then fits when ``B <= A(k)``, which is ``B <= L`` and ``3 * B <= 2 * V(k)``. jr_rc takes the division as a multiply by 349,526 and a shift by 20, exact for ``2 * V`` below 2^19, and gives ``L`` outright when ``2 * V >= 3 * L``. It marks the CTU minimal when ``3 * R(k) > 2 * V(k)``, so that stage 2 codes it minimally from the start (Minimal coding).

Every term but ``Bs(k - 1)`` is known while stage 2 still codes CTU ``k - 1``, so jr_rc sums them first and hands CTU ``k`` on a few cycles after stage 2 has committed CTU ``k - 1``. The reserves of the CTUs to come are kept as the frame's total, formed from the four kinds of CTU (inside, last column, last row, corner), less the reserves of the CTUs already handed on. The slices of the frame are counted at frame start by stepping from slice start to slice start.

The 3/2 factor is the most that emulation prevention can add, one byte for every two. It applies to the bounds of CTUs in flight, to the reserves and to the CTU's own bound, and never to the per-CTU limit, which H.265 sets on the coded CTU before emulation prevention. Each ceiling is taken on its own term. With a cap of 0 the frame room is not checked and only the per-CTU limit acts. Nor is it checked in the first pass of a two-pass frame, whose sizes rate control uses to set the second pass's QPs. A first pass cut down to the cap would make rate control lower the QPs and leave the second pass to drop residuals instead. The per-CTU limit and the coder budget act in both passes.

For example, take a 64x64 frame at 8 bits with both SAO flags, one slice and a cap of 10,921 bits, whose parameter sets take 69 bytes. CTU 0 has ``V = 10,921 - 552 - 96 = 10,273`` and ``A = 6,848``, so a CTU whose final bound is 8,674 drops residual although the frame would code in 8,560 bits.

The allowance guarantees a cap only when the cap leaves room for the frame's minimal coding, ``8 * PS + 96 * S`` and the reserves of all CTUs with the 3/2 factor. Below that every CTU is minimal and the frame may pass the cap. A 416x240 frame in one slice with both SAO flags needs 7,126 bits (560 for the parameter sets, 96 for the slice and 6,470 for the 28 reserves), although its minimal coding is only about 950 bits. Emulation prevention bytes that the packer inserts into slice data already coded are not charged, so the cap holds up to those bytes.

Order in the reconstruction pass
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``L`` is H.265's per-CTU limit, 81,920 bits at 8 bits and 102,400 at 10. A bound ``B`` fits when ``B <= L`` and, with a cap set, ``3 * B <= 2 * V(k)``.

1. At the start of the CTU every quadrant is charged as undecided, whatever the decision has already done. The start charge ``B`` is the SAO charge, 26 bits for the terminating bin, the segment header when a byte limit is set, the 64x64 split flag when the CTU lies wholly inside the picture, the four quadrant charges and the cu_qp_delta charge.
2. When the pass starts quadrant ``q``, its undecided charge is replaced by the charge of its decided partition.
3. The TBs are taken in coding order (luma, Cb, Cr per TU, with an NxN CU's chroma after its fourth luma TB). A TB whose levels after sign hiding are all zero has nothing to admit. Otherwise its bound ``r`` is the charge of its residual_coding bins, transform_skip_flag included, at the adapted states. The TB is admitted when ``B + r`` fits and the coder allowance admits it too. Then ``B`` grows by ``r`` and the states advance. Otherwise the TB is dropped.
4. When the last TB of a CU has been judged, the CU's non-residual syntax is charged at the adapted states in coding order (the split flags that precede it, part_mode, the modes, the chroma mode, the cbf flags and a cu_qp_delta if the CU codes one) and the CU's reservation (its row of the table and those split flags) is released. The cu_qp_delta is coded in the first TU whose cbf is still set after the drops, as Quantization parameters describes. The reservation of a QG's cu_qp_delta is released once the pass has charged the CU that ends the QG in z-order.
5. After the CTU's last CU, ``B`` is the CTU's final bound. When it does not fit, or the coder count passes its budget, the pass rolls back and codes the CTU minimally. This happens only when even the CTU's non-residual syntax does not fit, because every admitted TB fitted.

The reconstruction pass runs the quadrants on the assumption that the 64x64 CU loses. When it wins, or the CTU turns out minimal, everything the pass did for the CTU is rolled back: ``B``, the context states, the coder count and the QpY predictor return to their values at the start of the CTU. A 64x64 CU is then coded from a start charge with the 64x64 partition (the split flag, 103 bits for the CU and one cu_qp_delta) in place of the quadrant charges. A minimal CTU is reconstructed again in its own partition, which costs stage 2 a second pass over the CTU, so the minimal check is the last step. The coder count follows the same steps, each CU's reservation giving way to its exact cycles.

Drops are counted per CTU in TBs (luma, Cb and Cr separately), separately for the limit that refused the TB. The per-CTU limit is checked first, then the frame room, then the coder budget, and a drop is counted under the first check that fails. The counts roll back with the rest of the pass, so they cover only the TBs of the CTU as coded. A minimal CTU counts no drops, and its minimal flag is reported instead.

The verdict on a TB depends only on ``B`` before it and on the TB's own levels, so the RTL may give it once the TB's last coefficient group is quantized. Each TB is judged on its own, and a dropped luma TB does not stop the chroma TBs of its TU from being admitted.

For example, take an 8-bit CTU wholly inside the picture with a cap set, both SAO flags and QG depth 0, whose ``V(k)`` is 9,000 bits and whose decision gives four 16x16 CUs in quadrant 0 and 8x8 2Nx2N CUs elsewhere. The pass starts at 6,345 bits, and ``3 x 6,345 = 19,035`` passes ``2 x 9,000 = 18,000``, so every TB of quadrant 0 that has levels is dropped (quadrant 0's own charge is already down to ``5 x 6 + 4 x 37 = 178`` bits, but quadrants 1 to 3 are still charged as all NxN). By the time the pass reaches quadrant 3, ``B`` is at most the decided reservation of ``137 + 26 + 6 + 178 + 3 x (5 x 6 + 16 x 43) + 40 = 2,541`` bits plus the admitted residuals, and less, because every coded CU's reservation has given way to its adapted charge (typically a third of it). The TBs of the later quadrants find room as the charges come down.

Coder allowance
~~~~~~~~~~~~~~~

The coder allowance keeps every CTU's coder cycles within the coder budget, so that stage 3 holds its 6,400 cycles whatever the residual. jr_rdo counts the coder cycles of the CTU's syntax in the reconstruction pass beside the bit bound, in the same steps, with the costs of Coder cycle costs (see Entropy coding). jr_cabac asserts that it spends exactly the counted cycles on every CTU.

The budget is ``JOB_CODER_BUDGET``. Its default (register value 0) is 6,400 less ``D_max`` (1,200 cycles, see SAO), less the CTU start (1 cycle), less the worst-case SAO cycles for the slice's SAO flags and the bit depth. The SAO syntax and the CTU start are therefore never counted against the budget, only the coding tree, the terminating bin and the slice and segment steps.

The worst-case SAO cycles count two merge flags and, for each type bin, one cycle and ``rest(t)`` for the longest string behind it. That string holds the second type bin, four offsets of ``omax`` bins and a band tail of four signs and five position bins (longer than an edge class), so ``t`` is ``4 * omax + 10`` for luma and ``8 * omax + 19`` for chroma, whose string carries Cb and Cr:

.. list-table::
   :header-rows: 1

   * - SAO flags
     - 8 bits
     - 10 bits
   * - luma only
     - 12 (budget 5,187)
     - 36 (5,163)
   * - chroma only
     - 21 (5,178)
     - 69 (5,130)
   * - both
     - 31 (5,168)
     - 103 (5,096)
   * - neither
     - 0 (5,199)
     - 0 (5,199)

The steps follow the bit allowance:

1. At the start of the CTU the count is charged with the worst-case cycles of all non-residual syntax of the coding tree. An undecided quadrant is counted as all its 8x8 CUs NxN with every mode as five-bin rem_intra_luma_pred_mode, and every QG with a cu_qp_delta of 25. The terminating bin is charged, a CTU that starts an independent slice is charged its slice start, and a CTU that ends a slice its segment end (and the frame end when it is the last CTU). When a byte limit is set, every CTU is also charged one dependent-segment break (2 cycles), because only the coder knows where breaks fall, and every CTU that does not end its slice the segment check (7 cycles).
2. When the pass starts quadrant ``q``, its undecided charge is replaced by the cycles of its decided partition, every mode still counted as five bypass bins, every cu_qp_delta at the worst case and the 64x64 CU's second-level chroma cbf flags counted.
3. For each TB with a nonzero level, the exact cycles of its residual_coding are computed. Its string of transform_skip_flag, last position, sub-block flags, significance, greater-1 and greater-2 flags, signs and remainders starts and ends with its own elements, so its cycles do not depend on what is coded around it. The TB is admitted when the count plus these cycles stays within the budget and the bit allowance admits it. Otherwise it is dropped as above.
4. When the last TB of a CU has been judged, the CU's reservation gives way to the exact cycles of its non-residual syntax, and a QG's cu_qp_delta reservation is released as in the bit allowance.
5. After the CTU's last CU, a count over the budget makes the CTU minimal (step 5 of the bit allowance).
6. A 64x64 win or a minimal CTU rolls the count back with the bit bound.

Charged that way, a 64x64 CU takes 17 cycles, a 32x32 or 16x16 CU 6, an 8x8 CU 7 as 2Nx2N and 16 as NxN, a split flag or the terminating bin 1 and a cu_qp_delta 7 (five prefix bins and ``rest(10)``), so a full undecided quadrant takes 261. Every reservation is at least the exact cycles it stands for, so the count never falls below the cycles still to come, and after the CTU's last CU it equals the exact cycles of its coding tree, terminating bin and slice steps. Stage 2 reports with each CTU its count as coded, with the CTU start but without the SAO syntax and without any segment check or dependent segment break, because jr_lf decides the SAO and only the coder decides the breaks. The coder's own count must equal it plus those three parts.

Loop filter
-----------

Deblocking
~~~~~~~~~~

Deblocking follows H.265 clause 8.7.2. The chroma index ``qPi`` of clause 8.7.2.5.5 is limited to 0..57 before table 8-10 is applied, as the reference decoder does.

jr_lf filters the picture one CTU at a time, in raster order. The pass of a CTU filters the edges in the table below, all its vertical edges before its horizontal ones. Which of these edges are actually filtered is decided by clause 8.7.2 (TU and CU edges inside the W8 x H8 picture, never at the picture's left or top boundary). The table only says in which pass an edge is filtered. Coordinates are in the component's own samples, with ``(x0, y0)`` the CTB's top-left sample.

.. list-table::
   :header-rows: 1

   * - edges of the pass
     - luma
     - chroma
   * - vertical
     - x0, x0+8, ..., x0+56, rows y0 to y0+63
     - x0, x0+8, x0+16, x0+24, rows y0 to y0+31
   * - horizontal
     - y0, y0+8, ..., y0+56, columns x0-4 to x0+59
     - y0, y0+8, y0+16, y0+24, columns x0-4 to x0+27

In the last CTU of a CTU row the horizontal edges also cover the CTB's last four columns (x0+60 to x0+63, chroma x0+28 to x0+31). The vertical edge at a CTB's right boundary is filtered in the pass of the next CTU, and the horizontal edge at its bottom boundary in the passes of the CTUs below.

SAO
~~~

jr_lf decides each CTU's SAO parameters from statistics of its deblocked samples against the source, hands them to the coder, and applies them to the samples it writes back. The parameters follow the syntax of H.265 clause 7.3.8.3, and SAO is applied as clause 8.7.3 applies it. This section fixes everything the encoder chooses. In it, ``S`` is the CTB size of the component (64 for luma, 32 for chroma), ``Wc`` x ``Hc`` the coded picture size of the component (W8 x H8 for luma, half of that for chroma), and ``omax = (1 << (Min(BD, 10) - 5)) - 1`` the largest offset magnitude (7 at 8 bits, 31 at 10 bits). A component takes part only when its slice SAO flag is set.

Samples seen by the statistics
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The statistics of CTU n compare the deblocked samples ``d`` with the source samples ``s`` of the same positions in the CTU's source slot (edge-replicated beyond W and H). They are taken right after the deblocking pass of CTU n, before any later pass. At that time the CTB's last three columns and last three rows have not yet met the edges at its right and bottom boundary, and its last four columns have not yet met its own horizontal edges unless the CTU ends its row. The statistics use these samples as they stand. Neighbours outside the CTB are read in the same state. The model reproduces this by deblocking CTU by CTU with the edge sets above and taking the statistics of CTU n after pass n. With deblocking disabled, ``d`` is the reconstruction.

For band offset, every sample of the CTB inside the coded picture is counted in band ``d >> (BD - 5)``.

For edge offset class ``c``, a sample of the CTB inside the coded picture is counted when both of its class-c neighbours (``hPos`` and ``vPos`` of clause 8.7.3) lie inside the coded picture, neither to the right of the CTB's last column nor below its last row. Its category is the ``edgeIdx`` of clause 8.7.3, and category 0 is not counted. Neighbours in the CTUs to the left and above are allowed, also across slice and segment edges.

As an example, take the luma CTB at (64, 0) of a 416x240 picture. Class 0 (horizontal) counts columns 64 to 126 of rows 0 to 63, because the right neighbour of column 127 lies in the next CTU. Class 1 (vertical) counts rows 1 to 62, because row 0 has no upper neighbour in the picture and the lower neighbour of row 63 lies in the CTU below. Classes 2 and 3 count columns 64 to 126 of rows 1 to 62.

For every band and for every class and category 1 to 4, the statistics hold the count ``N`` (13 bits) and the error sum ``E``, the sum of ``s - d`` over the counted samples (signed, 23 bits).

Offsets and distortion
^^^^^^^^^^^^^^^^^^^^^^

The offset of a band or category is the mean error ``E / N`` rounded to the nearest integer, halves toward zero, and clipped to ``omax``. We compute its magnitude without a divider as ``m``, the number of values ``j`` in 1..omax for which ``(2j - 1) * N < 2 * |E|``. A band's offset is ``m`` with the sign of ``E``. Edge categories 1 and 2 take ``m`` when ``E > 0`` and 0 otherwise, categories 3 and 4 take ``-m`` when ``E < 0`` and 0 otherwise, because the syntax fixes those signs.

Adding an offset ``o`` to every sample of a band or category changes the SSE by ``dD = N * o * o - 2 * o * E``. This ignores the clipping of the output to the sample range. The distortion change of a choice is the sum of ``dD`` over its four bands or four categories, and of a CTU the sum over its components.

For example, a category with ``N = 100`` and ``E = -250`` at 10 bits has a mean of -2.5. The condition holds for ``j`` = 1 and 2 (100 and 300 against 500) but not for 3 (500), so ``m = 2``. As category 3 or 4 it takes ``o = -2`` with ``dD = 400 - 1000 = -600``. As category 1 or 2 it takes 0.

Cost
^^^^

A choice costs ``J = (dD << 8) + lambda * R``, exactly, in signed 40-bit arithmetic. ``lambda`` is ``lambda_q8`` of the Lambda tables at the QpY of the CTU's top-left 8x8 block, shifted left by ``2 * (BD - 8)``. ``R`` counts the bins of the SAO syntax that the choice codes, every bin as one bit:

.. list-table::
   :header-rows: 1

   * - syntax element
     - bins
   * - ``sao_merge_left_flag``, ``sao_merge_up_flag``
     - 1 each, where present
   * - ``sao_type_idx_luma``, ``sao_type_idx_chroma``
     - 1 for off, 2 for band or edge offset
   * - ``sao_offset_abs`` of magnitude ``v``
     - ``v + 1``, or ``omax`` when ``v = omax``
   * - ``sao_offset_sign``
     - 1 per nonzero band offset
   * - ``sao_band_position``
     - 5
   * - ``sao_eo_class_luma``, ``sao_eo_class_chroma``
     - 2

The CTU's SAO syntax is therefore at most 405 bins at 10 bits and 117 bins at 8 bits, of which four are regular (the two merge flags and the first bin of each type).

Decision
^^^^^^^^

The decision follows the syntax. Luma is decided first, then the joint chroma type and class, and then the merge flags on the cost of all three components.

1. Band position. For each component and each position ``p`` from 0 to 31, the band choice covers bands ``p`` to ``p + 3``, taken modulo 32 as the syntax does, so position 30 covers bands 30, 31, 0 and 1. Its cost is ``J`` with the ``dD`` of its four bands and ``R`` the bins of their offsets, their signs and the band position. The lowest cost wins, the lower position on a tie.
2. Luma. The candidates are off, band offset at the luma band position, and edge offset in classes 0, 1, 2 and 3, each with the luma type bins. The lowest cost wins. A tie goes to the candidate earlier in that order.
3. Chroma. Cb and Cr share the type and the edge class but each has its own offsets and band position. The candidates are off, band offset (each component at its own band position) and edge offset in classes 0 to 3. The cost of band or edge offset is the sum of the Cb and Cr costs plus the chroma type bins, and for edge offset the class bins once. The lowest cost wins, with ties as for luma.
4. Merge. The new parameters cost the luma and chroma choices plus one bin for each merge flag that is present. Merge-left, where present, costs the ``dD`` of the left CTU's parameters on this CTU's statistics plus one bin. Merge-up, where present, costs the ``dD`` of the upper CTU's parameters plus its own bin and the merge-left bin if that is present. The lowest cost wins. A tie goes to merge-left, then merge-up, then the new parameters.

The merge flags are present as clause 7.3.8.3 gives them: merge-left when the CTU is not in the first column and its left neighbour is in the same slice, merge-up when it is not in the first row and the CTU above is in the same slice. A dependent segment edge does not stop a merge, an independent slice edge does. A merged CTU takes the neighbour's parameters for all three components, and these become its own parameters for later merges.

A CTU coded at its reserve has SAO off and does not merge. Whenever SAO is off for a CTU while a slice SAO flag is set, the CTU codes ``sao_merge_left_flag`` and ``sao_merge_up_flag`` as 0 where they are present and each present ``sao_type_idx`` as 0.

jr_lf raises ``sao_valid`` for a CTU at most ``D_max = 1,200`` cycles after the handshake of its descriptor. With the handshake in cycle h and ``sao_valid`` first high in cycle v, v - h is at most 1,200.

Application
^^^^^^^^^^^

The written-back reconstruction is the output of clause 8.7.3 applied to the completely deblocked picture with each CTU's parameters. Because both ``pps_loop_filter_across_slices_enabled_flag`` and ``slice_loop_filter_across_slices_enabled_flag`` are 1, edge offset reads its neighbours across CTU, slice and segment edges. Only a sample whose class neighbour lies outside the coded picture is left unchanged. The coded picture is W8 x H8, so the samples between W and W8 are filtered with the rest but are not written back.

Note that the statistics saw some samples before their last deblocking, while the application uses the final ones. The distortion at a CTB's right and bottom boundary can therefore differ slightly from what the decision counted.

Entropy coding
--------------

Coder cycle costs
~~~~~~~~~~~~~~~~~

The coder hands the arithmetic coder one step a cycle. A step is one regular bin followed by up to four bypass bins, a run of up to four bypass bins, or one of the control steps below. We cost the syntax by the steps it takes, so the coder allowance of stage 2 can count every CTU exactly, and jr_cabac asserts that no CTU takes a cycle more or less.

Bypass bins that follow each other form one string, whichever elements they belong to, so an element boundary inside a string costs no cycle. A string that follows a regular bin rides with it. That cycle carries the regular bin and the first four bypass bins, and the rest of the string goes four bins a cycle. A string that follows no regular bin starts a cycle of its own. For example, a CG whose greater-2 bin is followed by three signs and escape codes of 5, 1 and 2 bins has a string of 11 bins, so the greater-2 cycle carries four of them and two more cycles carry the other seven. In the table, ``ceil4(n)`` is ``(n + 3) >> 2`` and ``rest(n)`` is ``ceil4(max(0, n - 4))``.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Syntax
     - Cycles
   * - CTU start (SAO parameters taken)
     - 1 per CTU
   * - ``sao_merge_left_flag``, ``sao_merge_up_flag``
     - 1 each where coded
   * - ``sao_type_idx_luma``, ``sao_type_idx_chroma``, then a string of ``t`` bins: the second type bin, the four ``sao_offset_abs``, and ``sao_offset_sign`` and ``sao_band_position`` or the ``sao_eo_class``, with Cr's offsets, signs and band position continuing the chroma string
     - 1 each where coded, plus ``rest(t)``
   * - ``split_cu_flag``
     - 1 each
   * - ``part_mode``
     - 1 (8x8 CUs)
   * - ``prev_intra_luma_pred_flag``, then the ``mpm_idx`` and ``rem_intra_luma_pred_mode`` of all PUs as one string of ``m`` bins
     - 1 per PU, plus ``rest(m)``
   * - ``intra_chroma_pred_mode``
     - 1
   * - ``cbf_cb``, ``cbf_cr``
     - 1 each where coded
   * - ``cbf_luma``
     - 1 each
   * - ``cu_qp_delta_abs`` prefix, then its suffix and ``cu_qp_delta_sign_flag`` as one string of ``q`` bins
     - 1 per prefix bin, plus ``rest(q)``
   * - ``transform_skip_flag``
     - 1
   * - ``last_sig_coeff_x_prefix``
     - 1 per bin
   * - ``last_sig_coeff_y_prefix``, then both suffixes as one string of ``l`` bins
     - 1 per prefix bin, plus ``rest(l)``
   * - ``coded_sub_block_flag``
     - 1 where coded
   * - ``sig_coeff_flag``
     - 1 where coded, an inferred flag costs nothing
   * - ``coeff_abs_level_greater1_flag``, ``coeff_abs_level_greater2_flag``
     - 1 each
   * - ``coeff_sign_flag`` and ``coeff_abs_level_remaining`` of a CG, one string of ``g`` bins
     - ``rest(g)``, riding with the greater-2 bin, or with the last greater-1 bin when the CG codes no greater-2 bin
   * - ``end_of_slice_segment_flag``, with the flush when it is 1
     - 1
   * - Slice start (segment start, which loads the contexts)
     - 1
   * - Slice segment end
     - 1, and 1 more at the end of the frame
   * - Segment check before ``end_of_slice_segment_flag``, with a byte limit set, in a CTU that does not end its slice
     - 7

CUs, TUs, TBs and coded sub-blocks have no fixed cost of their own. The contexts are initialised once per frame from the slice QP, which every slice of the frame shares, while the pipeline fills. A slice start then only loads the prepared set, with its segment start step. A dependent segment break costs the segment end and a segment start, 2 cycles, and loads no contexts. The segment check waits for the next CTU's records and for the coder to put out every bit of the CTU before it compares sizes, and both waits are left out of the count. Its 7 cycles are the read of the next CTU's record word (2) and the size sum and comparison (5, from the cycle the coder is seen drained to the answer). The cycles of a segment or slice end belong to the CTU that ends it, and those of a slice start to the CTU that starts it.

For example, an 8x8 NxN CU in the middle of its CTU, with luma modes coded as ``mpm_idx`` 0, ``mpm_idx`` 2 and two ``rem_intra_luma_pred_mode`` values, no residual and ``intra_chroma_pred_mode`` 4, takes 1 (``split_cu_flag`` at depth 3 is not coded, so this is ``part_mode``) plus 4 flags, plus ``rest(1 + 2 + 5 + 5) = 3``, plus 1 for the chroma mode, plus 2 for the chroma cbf and 4 for ``cbf_luma``. That is 15 cycles, besides the split flags of the depths above it that fall on the CU.

A CTU's coder cycles run from the cycle after the coder takes its CTU word to the cycle in which its last step is taken. The coder reads the next CTU's word ahead once stage 2 has committed it and takes it with the last step of the CTU before, so on sustained data the CTU word costs no cycle. When the word arrives later, its read and take close the wait for the ring. Cycles in which the coder waits are not counted: for the CTU's records in the ring, for its SAO parameters, for stream space (the arithmetic coder's packet FIFO full), for the context set at the start of a frame, and the two waits of the segment check. The coder reports the count in its feedback, and it must equal the sum of the table over the CTU's syntax.

Slices
------

A slice starts every ``slice_ctus`` CTUs, so its first CTU can sit anywhere in a CTU row. Every unit that looks at a neighbouring CTU treats one with an address below the slice's first CTU as unavailable: intra prediction (clause 6.4.1, with the substitution of clause 8.4.4.2.2), the MPM derivation, the ``split_cu_flag`` contexts and the SAO merge candidates. The rough decision is the one exception (see Rough decision). Deblocking and SAO cross slice edges, because ``slice_loop_filter_across_slices_enabled_flag`` is 1 in every slice.

For example, a 416x240 picture is 7 CTUs wide and 4 high. With ``slice_ctus`` 5 the slices start at CTUs 0, 5, 10, 15, 20 and 25. CTU 12 at (5, 1) belongs to the slice that starts at CTU 10. Its left neighbour CTU 11 is available, while CTU 5 above it and CTU 6 above-right are in the previous slice and CTU 4 above-left in the first, so all three are unavailable.

Segment byte limit
~~~~~~~~~~~~~~~~~~

When ``JOB_SLICE.BYTES`` (the limit ``L``) is not 0, the PPS enables dependent slice segments and the coder cuts each slice into segments of at most ``L`` bytes. A dependent segment changes neither availability nor the contexts. The coder ends the segment after a CTU by coding its ``end_of_slice_segment_flag`` as 1 and flushing, and it starts the next segment with a dependent header, a fresh arithmetic coder (H.265 clause 9.3.2.5) and the context states it had at the end of the previous segment (clauses 9.3.1 and 9.3.2.4).

The size of a segment counts its NAL unit header, its slice segment header and its slice data, after emulation prevention. The four-byte start code is not counted. The check runs before every CTU ``k`` that does not start a slice, after the last bin of CTU ``k - 1`` and before its ``end_of_slice_segment_flag``. At that point:

- ``H`` is the number of bytes of the segment's NAL unit header and slice segment header, ``byte_alignment()`` included. Header fields here never produce two zero bytes in a row, so ``H`` needs no emulation prevention.
- ``N`` is the number of slice data bits the arithmetic coder has put out for the segment, one per renormalization shift and one per bypass bin, over every bin of the segment so far (the ``end_of_slice_segment_flag`` bins of its earlier CTUs included), less 1 once the first bit has been put out, because that bit is never written.
- ``S`` is the number of those bits that are settled (below), again without the first bit.
- ``E`` is the number of emulation prevention bytes that clause 7.4.2 inserts into the first ``floor(S / 8)`` bytes of the segment's slice data. The header's last byte holds the alignment bit, so the count starts afresh at the slice data.
- The segment's size is ``Z = H + ceil(N / 8) + E`` bytes.

The segment is ended after CTU ``k - 1`` when ``8 * Z + bound(k) > 8 * L``, where ``bound(k)`` is the bound that stage 2 writes into CTU ``k``'s ``REC_CTU`` word (bits, after the 3/2 factor of Hard bit allowance). A CTU that starts a segment is always coded in it, so a segment holds at least one CTU. A CTU whose own coding passes the limit makes a segment over the limit, and the frame's result entry then has ``OVERSIZE_SEG`` set. Every segment is checked for this by jr_nal, from its size as written.

A bit that the coder has put out can still change while a later carry can reach it. We keep track of the held bits as the coder does. There are none at the start of a segment. A 0 bit that is put out settles every held bit and is then the only one held. A 1 bit that is put out is held when any bit is held, and is settled otherwise. A carry turns the held bits ``0 1 ... 1`` into ``1 0 ... 0``, settles all of them but the last 0, and leaves that last 0 held, or nothing held when there was no 1 behind the 0. The carry of a bin arrives before the bits the bin puts out. Every bit that is not held is settled.

For example, take the 416x240 picture above, a limit of 1,400 bytes and a dependent segment that starts at CTU 8 (``H`` is 2 + 2 bytes with a 5-bit address). Before CTU 10, the coder has put out 9,001 bits (so ``N`` = 9,000), and the last bits are ``... 1 0 1 1`` with the 0 put out after the latest carry. Those three bits are held, so ``S`` = 8,997 and ``E`` counts the emulation prevention bytes among the first 1,124 bytes, say 1. Then ``Z = 4 + 1,125 + 1 = 1,130``. With a bound of 2,200 bits for CTU 10, ``8 * 1,130 + 2,200 = 11,240`` passes ``8 * 1,400 = 11,200``, so CTU 9 ends the segment and CTU 10 starts a dependent one.

The check needs CTU ``k``'s ``REC_CTU`` word, so the coder waits after CTU ``k - 1``'s last bin until stage 2 commits CTU ``k``, and then until every whole settled byte has left the coder. The first pass of a two-pass frame decides the same way, because nothing in the rule depends on the stream writes.
