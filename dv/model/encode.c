/* Picture loop, reconstruction pass, NAL packing and the library entry */
#include <stdlib.h>
#include <string.h>
#include "model.h"

/* Reconstruction pass */
static int16_t *take_levels(ctu_syntax *syntax, int log2_size)
{
    int16_t *levels = syntax->levels + syntax->levels_used;
    syntax->levels_used += 1 << (2 * log2_size);
    return levels;
}

static void reconstruct_block(encoder *enc, transform_block *block, int mode, int qp,
                              int x_current, int y_current, int transform_skip)
{
    plane *target = &enc->recon[block->component];

    block->levels = take_levels(&enc->syntax, block->log2_size);
    block->scan_index = scan_index_for(block->log2_size, block->component, mode);
    block->transform_skip = transform_skip;
    block_result result = code_block_qpy(enc, block->component, block->x, block->y,
                                         block->log2_size, mode, qp, REFS_RECON, x_current,
                                         y_current, block->scan_index, transform_skip,
                                         block->levels,
                                         target->samples + block->y * target->stride + block->x,
                                         target->stride);
    block->nonzero = allowance_block(enc, block, mode, x_current, y_current, result.nonzero);
    block->cbf = block->nonzero > 0;
}

static void set_block(transform_block *block, int component, int x, int y, int log2_size)
{
    memset(block, 0, sizeof(*block));
    block->component = component;
    block->x = x;
    block->y = y;
    block->log2_size = log2_size;
}

/* Quantization group state of the reconstruction pass, H.265 clause 8.6.1 */
typedef struct group_state {
    int predicted;
    int delta_coded;
    int delta;
} group_state;

static int qg_log2(const encoder *enc)
{
    return CTB_LOG2 - enc->job.qg_depth;
}

static void start_group(encoder *enc, group_state *group, int x, int y)
{
    int previous = enc->last_qpy;
    int left = previous, above = previous;
    int ctb = ((y >> CTB_LOG2) * enc->ctb_columns) + (x >> CTB_LOG2);

    if (block_available(enc, x, y, x - 1, y, 1) &&
        ((y >> CTB_LOG2) * enc->ctb_columns + ((x - 1) >> CTB_LOG2)) == ctb)
        left = enc->qpy_map[map_index(enc, x - 1, y)];
    if (block_available(enc, x, y, x, y - 1, 1) &&
        (((y - 1) >> CTB_LOG2) * enc->ctb_columns + (x >> CTB_LOG2)) == ctb)
        above = enc->qpy_map[map_index(enc, x, y - 1)];
    group->predicted = (left + above + 1) >> 1;
    group->delta_coded = 0;
    group->delta = 0;
}

/* QG QPs are held per 16x16 block in z-order */
int intended_qp(const encoder *enc, int x, int y)
{
    return enc->qg_qp[z_index((x & 63) >> 4, (y & 63) >> 4)];
}

/* CuQpDeltaVal wraps into its range (H.265 clause 7.4.9.14), and QpY follows clause 8.6.1 */
static int wrap_delta(int delta, int bit_depth)
{
    int offset = 6 * (bit_depth - 8);

    if (delta < -(26 + offset / 2))
        return delta + 52 + offset;
    if (delta > 25 + offset / 2)
        return delta - 52 - offset;
    return delta;
}

static int qpy_from_delta(int predicted, int delta, int bit_depth)
{
    int offset = 6 * (bit_depth - 8);

    return ((predicted + delta + 52 + 2 * offset) % (52 + offset)) - offset;
}

static void mark_delta(const encoder *enc, coding_unit *cu, group_state *group, int tu,
                       int has_residual)
{
    if (!has_residual || group->delta_coded)
        return;
    group->delta = wrap_delta(cu->qp - group->predicted, enc->bit_depth);
    group->delta_coded = 1;
    cu->qp_delta_coded = 1;
    cu->qp_delta = group->delta;
    cu->qp_delta_tu = tu;
}

static void reconstruct_cu(encoder *enc, const cu_decision *decision, group_state *group)
{
    coding_unit *cu = &enc->syntax.cu[enc->syntax.cu_count++];
    int x = decision->x, y = decision->y, log2_size = decision->log2_size;
    int size = 1 << log2_size;

    memset(cu, 0, sizeof(*cu));
    cu->x = x;
    cu->y = y;
    cu->log2_size = log2_size;
    cu->nxn = decision->nxn;
    cu->qp_delta_tu = -1;
    cu->chroma_index = decision->chroma_index;
    for (int p = 0; p < 4; p++)
        cu->luma_mode[p] = decision->nxn ? decision->luma_mode[p] : decision->luma_mode[0];
    cu->chroma_mode = chroma_mode_from(cu->chroma_index, cu->luma_mode[0]);
    cu->qp = intended_qp(enc, x, y);

    if (log2_size == 6) {
        cu->luma_count = 4;
        cu->chroma_count = 4;
        for (int t = 0; t < 4; t++) {
            int tx = x + (t & 1) * 32, ty = y + (t >> 1) * 32;
            set_block(&cu->luma[t], 0, tx, ty, 5);
            set_block(&cu->cb[t], 1, tx / 2, ty / 2, 4);
            set_block(&cu->cr[t], 2, tx / 2, ty / 2, 4);
            reconstruct_block(enc, &cu->luma[t], cu->luma_mode[0], cu->qp, tx, ty, 0);
            reconstruct_block(enc, &cu->cb[t], cu->chroma_mode, cu->qp, tx, ty, 0);
            reconstruct_block(enc, &cu->cr[t], cu->chroma_mode, cu->qp, tx, ty, 0);
            mark_delta(enc, cu, group, t, cu->luma[t].cbf || cu->cb[t].cbf || cu->cr[t].cbf);
        }
    } else if (cu->nxn) {
        cu->luma_count = 4;
        cu->chroma_count = 1;
        for (int t = 0; t < 4; t++) {
            int tx = x + (t & 1) * 4, ty = y + (t >> 1) * 4;
            set_block(&cu->luma[t], 0, tx, ty, 2);
            reconstruct_block(enc, &cu->luma[t], cu->luma_mode[t], cu->qp, tx, ty,
                              decision->transform_skip[t]);
        }
        set_block(&cu->cb[0], 1, x / 2, y / 2, 2);
        set_block(&cu->cr[0], 2, x / 2, y / 2, 2);
        reconstruct_block(enc, &cu->cb[0], cu->chroma_mode, cu->qp, x, y, 0);
        reconstruct_block(enc, &cu->cr[0], cu->chroma_mode, cu->qp, x, y, 0);
        int chroma = cu->cb[0].cbf || cu->cr[0].cbf;
        for (int t = 0; t < 4; t++)
            mark_delta(enc, cu, group, t, cu->luma[t].cbf || chroma);
    } else {
        cu->luma_count = 1;
        cu->chroma_count = 1;
        set_block(&cu->luma[0], 0, x, y, log2_size);
        set_block(&cu->cb[0], 1, x / 2, y / 2, log2_size - 1);
        set_block(&cu->cr[0], 2, x / 2, y / 2, log2_size - 1);
        reconstruct_block(enc, &cu->luma[0], cu->luma_mode[0], cu->qp, x, y, 0);
        reconstruct_block(enc, &cu->cb[0], cu->chroma_mode, cu->qp, x, y, 0);
        reconstruct_block(enc, &cu->cr[0], cu->chroma_mode, cu->qp, x, y, 0);
        mark_delta(enc, cu, group, 0, cu->luma[0].cbf || cu->cb[0].cbf || cu->cr[0].cbf);
    }

    cu->qpy = qpy_from_delta(group->predicted, group->delta, enc->bit_depth);
    enc->last_qpy = cu->qpy;

    /* Maps for prediction, syntax and the loop filter */
    for (int j = 0; j < size; j += 4)
        for (int i = 0; i < size; i += 4) {
            int index = map_index(enc, x + i, y + j);
            int part = cu->nxn ? (j >= 4) * 2 + (i >= 4) : 0;
            int tu_x = log2_size == 6 ? x + (i & 32) : cu->nxn ? x + (i & 4) : x;
            int tu_y = log2_size == 6 ? y + (j & 32) : cu->nxn ? y + (j & 4) : y;
            enc->mode_map[index] = (uint8_t)cu->luma_mode[part];
            enc->depth_map[index] = (uint8_t)(CTB_LOG2 - log2_size);
            enc->qpy_map[index] = (int8_t)cu->qpy;
            enc->tu_map[index] = map_index(enc, tu_x, tu_y);
        }
}

void reconstruct_ctu(encoder *enc)
{
    group_state group = {0, 0, 0};
    int group_size_log2 = qg_log2(enc);
    int group_mask = (1 << group_size_log2) - 1;

    enc->syntax.cu_count = 0;
    enc->syntax.levels_used = 0;
    for (int i = 0; i < enc->decision.cu_count; i++) {
        const cu_decision *decision = &enc->decision.cu[i];
        if (!(decision->x & group_mask) && !(decision->y & group_mask))
            start_group(enc, &group, decision->x, decision->y);
        allowance_cu_start(enc, decision);
        reconstruct_cu(enc, decision, &group);
        allowance_cu_end(enc, i, &enc->syntax.cu[enc->syntax.cu_count - 1]);
    }
}

/* NAL units */
static void write_nal(byte_buffer *stream, int type, const byte_buffer *rbsp)
{
    int zeros = 0;

    buffer_put(stream, 0);
    buffer_put(stream, 0);
    buffer_put(stream, 0);
    buffer_put(stream, 1);
    buffer_put(stream, (uint8_t)(type << 1));
    buffer_put(stream, 1);
    for (size_t i = 0; i < rbsp->size; i++) {
        uint8_t byte = rbsp->data[i];
        if (zeros >= 2 && byte <= 3) {
            buffer_put(stream, 3);
            zeros = 0;
        }
        buffer_put(stream, byte);
        zeros = byte == 0 ? zeros + 1 : 0;
    }
}

static void write_profile(bit_writer *bits, const encoder *enc)
{
    int profile = enc->job.p010 ? 2 : 1;

    bits_put(bits, 0, 2);
    bits_put(bits, 0, 1);
    bits_put(bits, (uint32_t)profile, 5);
    for (int j = 0; j < 32; j++)
        bits_put(bits, (j == 2) || (j == 1 && profile == 1), 1);
    bits_put(bits, 1, 1);
    bits_put(bits, 0, 1);
    bits_put(bits, 0, 1);
    bits_put(bits, 1, 1);
    bits_put(bits, 0, 32);
    bits_put(bits, 0, 11);
    bits_put(bits, 0, 1);
    bits_put(bits, 153, 8);
}

static void write_vps(encoder *enc)
{
    bit_writer bits = {0};

    bits_put(&bits, 0, 4);
    bits_put(&bits, 1, 1);
    bits_put(&bits, 1, 1);
    bits_put(&bits, 0, 6);
    bits_put(&bits, 0, 3);
    bits_put(&bits, 1, 1);
    bits_put(&bits, 0xffff, 16);
    write_profile(&bits, enc);
    bits_put(&bits, 1, 1);
    bits_ue(&bits, 0);
    bits_ue(&bits, 0);
    bits_ue(&bits, 0);
    bits_put(&bits, 0, 6);
    bits_ue(&bits, 0);
    bits_put(&bits, 0, 1);
    bits_put(&bits, 0, 1);
    bits_align_with_one(&bits);
    write_nal(&enc->stream, 32, &bits.bytes);
    buffer_free(&bits.bytes);
}

static void write_sps(encoder *enc)
{
    bit_writer bits = {0};
    const jr_model_job *job = &enc->job;
    int crop = enc->width8 != job->width || enc->height8 != job->height;

    bits_put(&bits, 0, 4);
    bits_put(&bits, 0, 3);
    bits_put(&bits, 1, 1);
    write_profile(&bits, enc);
    bits_ue(&bits, 0);
    bits_ue(&bits, 1);
    bits_ue(&bits, (uint32_t)enc->width8);
    bits_ue(&bits, (uint32_t)enc->height8);
    bits_put(&bits, (uint32_t)crop, 1);
    if (crop) {
        bits_ue(&bits, 0);
        bits_ue(&bits, (uint32_t)(enc->width8 - job->width) / 2);
        bits_ue(&bits, 0);
        bits_ue(&bits, (uint32_t)(enc->height8 - job->height) / 2);
    }
    bits_ue(&bits, (uint32_t)(enc->bit_depth - 8));
    bits_ue(&bits, (uint32_t)(enc->bit_depth - 8));
    bits_ue(&bits, 0);
    bits_put(&bits, 1, 1);
    bits_ue(&bits, 0);
    bits_ue(&bits, 0);
    bits_ue(&bits, 0);
    bits_ue(&bits, 0);
    bits_ue(&bits, 3);
    bits_ue(&bits, 0);
    bits_ue(&bits, 3);
    bits_ue(&bits, 0);
    bits_ue(&bits, 0);
    bits_put(&bits, 0, 1);
    bits_put(&bits, 0, 1);
    bits_put(&bits, 1, 1);
    bits_put(&bits, 0, 1);
    bits_ue(&bits, 0);
    bits_put(&bits, 0, 1);
    bits_put(&bits, 0, 1);
    bits_put(&bits, 1, 1);
    bits_put(&bits, 0, 1);
    bits_put(&bits, 0, 1);
    bits_align_with_one(&bits);
    write_nal(&enc->stream, 33, &bits.bytes);
    buffer_free(&bits.bytes);
}

static void write_pps(encoder *enc)
{
    bit_writer bits = {0};
    const jr_model_job *job = &enc->job;

    bits_ue(&bits, 0);
    bits_ue(&bits, 0);
    bits_put(&bits, job->slice_bytes != 0, 1);
    bits_put(&bits, 0, 1);
    bits_put(&bits, 0, 3);
    bits_put(&bits, (uint32_t)job->sign_hiding, 1);
    bits_put(&bits, 0, 1);
    bits_ue(&bits, 0);
    bits_ue(&bits, 0);
    bits_se(&bits, job->qp - 26);
    bits_put(&bits, 0, 1);
    bits_put(&bits, (uint32_t)job->transform_skip, 1);
    bits_put(&bits, 1, 1);
    bits_ue(&bits, (uint32_t)job->qg_depth);
    bits_se(&bits, job->cb_qp_offset);
    bits_se(&bits, job->cr_qp_offset);
    bits_put(&bits, 0, 1);
    bits_put(&bits, 0, 1);
    bits_put(&bits, 0, 1);
    bits_put(&bits, 0, 1);
    bits_put(&bits, 0, 1);
    bits_put(&bits, 0, 1);
    bits_put(&bits, 1, 1);
    bits_put(&bits, 1, 1);
    bits_put(&bits, 0, 1);
    bits_put(&bits, (uint32_t)job->deblock_disable, 1);
    if (!job->deblock_disable) {
        bits_se(&bits, job->beta_offset_div2);
        bits_se(&bits, job->tc_offset_div2);
    }
    bits_put(&bits, 0, 1);
    bits_put(&bits, 0, 1);
    bits_ue(&bits, 0);
    bits_put(&bits, 0, 1);
    bits_put(&bits, 0, 1);
    bits_align_with_one(&bits);
    write_nal(&enc->stream, 34, &bits.bytes);
    buffer_free(&bits.bytes);
}

void write_slice_header(const encoder *enc, bit_writer *bits, int address, int dependent)
{
    const jr_model_job *job = &enc->job;
    int address_bits = 0;

    while ((1 << address_bits) < enc->ctb_count)
        address_bits++;
    bits_put(bits, address == 0, 1);
    bits_put(bits, 0, 1);
    bits_ue(bits, 0);
    if (address != 0) {
        if (job->slice_bytes)
            bits_put(bits, (uint32_t)dependent, 1);
        bits_put(bits, (uint32_t)address, address_bits);
    }
    if (!dependent) {
        bits_ue(bits, 2);
        bits_put(bits, (uint32_t)job->sao_luma, 1);
        bits_put(bits, (uint32_t)job->sao_chroma, 1);
        bits_se(bits, 0);
        if (job->sao_luma || job->sao_chroma || !job->deblock_disable)
            bits_put(bits, 1, 1);
    }
    bits_align_with_one(bits);
}

/* Byte-limited segments */
/* Size of the segment so far as the algorithm document counts it: headers, the slice data
   bits put out without the first one, and the emulation prevention bytes among the whole
   bytes whose bits are all settled */
int64_t segment_bytes(const encoder *enc, const bit_writer *slice)
{
    const segment_bits *track = &enc->segment_track;
    size_t put = track->bits.size ? track->bits.size - 1 : 0;
    size_t settled = track->settled ? track->settled - 1 : 0;
    size_t inserted = 0;
    int zeros = 0;

    for (size_t byte = 0; byte < settled / 8; byte++) {
        int value = 0;
        for (int bit = 0; bit < 8; bit++)
            value = (value << 1) | track->bits.data[1 + 8 * byte + (size_t)bit];
        if (zeros >= 2 && value <= 3) {
            inserted++;
            zeros = 0;
        }
        zeros = value == 0 ? zeros + 1 : 0;
    }
    return (int64_t)(2 + slice->bytes.size + (put + 7) / 8 + inserted);
}

static void start_segment(encoder *enc, bit_writer *slice, int address, int dependent)
{
    cabac_start(&enc->coder);
    slice->bytes.size = 0;
    slice->count = 0;
    write_slice_header(enc, slice, address, dependent);
    enc->segment_track.bits.size = 0;
    enc->segment_track.settled = 0;
    enc->segment_track.held = 0;
    enc->segment_address = address;
    enc->segment_ctus = 0;
    enc->segment_dependent = dependent;
}

static void end_segment(encoder *enc, bit_writer *slice)
{
    size_t before = enc->stream.size;

    cabac_flush(&enc->coder, slice);
    write_nal(&enc->stream, 20, &slice->bytes);

    int bytes = (int)(enc->stream.size - before) - 4;
    int oversize = enc->job.slice_bytes && bytes > enc->job.slice_bytes;
    enc->oversize_segment |= oversize;
    buffer_printf(&enc->segment_report, "segment %d address %d ctus %d bytes %d %s%s\n",
                  enc->segment_count++, enc->segment_address, enc->segment_ctus, bytes,
                  enc->segment_dependent ? "dependent" : "independent",
                  oversize ? " oversize" : "");
}

/* Records */
static uint32_t levels_hash(const int16_t *levels, int count)
{
    uint32_t hash = 2166136261u;

    for (int i = 0; i < count; i++) {
        uint16_t value = (uint16_t)levels[i];
        hash = (hash ^ (value & 0xff)) * 16777619u;
        hash = (hash ^ (value >> 8)) * 16777619u;
    }
    return hash;
}

static void record_block(encoder *enc, const char *name, int index, const transform_block *block)
{
    if (!block->cbf)
        return;
    buffer_printf(&enc->records, " %s%d=%08x/%d%s", name, index,
                  levels_hash(block->levels, 1 << (2 * block->log2_size)), block->nonzero,
                  block->transform_skip ? "/ts" : "");
}

static void record_ctu(encoder *enc)
{
    const ctu_syntax *syntax = &enc->syntax;

    buffer_printf(&enc->records, "ctu %d x %d y %d qp %d cus %d", enc->ctu_address, enc->ctu_x,
                  enc->ctu_y, enc->qg_qp[0], syntax->cu_count);
    for (int i = 0; i < syntax->cu_count; i++) {
        const coding_unit *cu = &syntax->cu[i];
        buffer_printf(&enc->records, " | cu %d %d %d %s", cu->x & 63, cu->y & 63,
                      1 << cu->log2_size, cu->nxn ? "nxn" : "2nx2n");
        if (cu->nxn)
            buffer_printf(&enc->records, " luma %d,%d,%d,%d", cu->luma_mode[0], cu->luma_mode[1],
                          cu->luma_mode[2], cu->luma_mode[3]);
        else
            buffer_printf(&enc->records, " luma %d", cu->luma_mode[0]);
        buffer_printf(&enc->records, " chroma %d/%d cbf ", cu->chroma_index, cu->chroma_mode);
        for (int t = 0; t < cu->luma_count; t++)
            buffer_printf(&enc->records, "%d", cu->luma[t].cbf);
        buffer_printf(&enc->records, ",");
        for (int t = 0; t < cu->chroma_count; t++)
            buffer_printf(&enc->records, "%d", cu->cb[t].cbf);
        buffer_printf(&enc->records, ",");
        for (int t = 0; t < cu->chroma_count; t++)
            buffer_printf(&enc->records, "%d", cu->cr[t].cbf);
        buffer_printf(&enc->records, " qpy %d", cu->qpy);
        if (cu->qp_delta_coded)
            buffer_printf(&enc->records, " dqp %d@%d", cu->qp_delta, cu->qp_delta_tu);
        else
            buffer_printf(&enc->records, " dqp -");
        for (int t = 0; t < cu->luma_count; t++) {
            record_block(enc, "y", t, &cu->luma[t]);
            if (cu->log2_size == 6 || (!cu->nxn) || t == 3) {
                int c = cu->log2_size == 6 ? t : 0;
                record_block(enc, "cb", c, &cu->cb[c]);
                record_block(enc, "cr", c, &cu->cr[c]);
            }
        }
    }
    buffer_printf(&enc->records, "\n");
}

static void record_candidates(encoder *enc)
{
    const rough_result *rough = &enc->rough;

    buffer_printf(&enc->candidates, "ctu %d satd %u qg", enc->ctu_address, rough->satd_ctu);
    for (int i = 0; i < 16; i++)
        buffer_printf(&enc->candidates, " %u", rough->satd_qg[i]);
    buffer_printf(&enc->candidates, "\n");
    for (int pu = 0; pu < PU_COUNT; pu++) {
        buffer_printf(&enc->candidates, "pu %d", pu);
        for (int k = 0; k < rough->count[pu]; k++)
            buffer_printf(&enc->candidates, " %d:%u", rough->mode[pu][k], rough->cost[pu][k]);
        buffer_printf(&enc->candidates, "\n");
    }
}

static void record_work(encoder *enc)
{
    const work_count *work = &enc->work;

    buffer_printf(&enc->work_report,
                  "ctu %d candidates %d blocks %d reuse64 %d stopped %d dropped64 %d changed64 %d "
                  "truncated64 %d plan %d steps %d removed %d",
                  enc->ctu_address, work->candidates, work->blocks, work->reuse64, work->stopped,
                  work->dropped64, work->changed64, work->truncated64, work->plan,
                  work->plan_steps, work->plan_removed);
    allowance_record(enc);
    buffer_printf(&enc->work_report, " exempt64 %d unexempt64 %d", work->exempt64,
                  work->unexempt64);
    if (work->spec_cus > 0)
        buffer_printf(&enc->work_report, " spec64 %d,%d,%d,%d", work->spec_cus, work->spec_nxn,
                      work->spec_small, work->spec_large);
    else
        buffer_printf(&enc->work_report, " spec64 -");
    buffer_printf(&enc->work_report, "\n");
}

/* Set-up and the picture loop */
static void load_plane(plane *target, const uint8_t *data, size_t stride, int width, int height,
                       int interleave, int offset, int p010)
{
    for (int y = 0; y < target->height; y++) {
        int sy = y < height ? y : height - 1;
        for (int x = 0; x < target->width; x++) {
            int sx = x < width ? x : width - 1;
            size_t column = (size_t)sx * (size_t)interleave + (size_t)offset;
            uint16_t value;
            if (p010) {
                const uint8_t *p = data + (size_t)sy * stride + 2 * column;
                value = (uint16_t)((p[0] | (p[1] << 8)) >> 6);
            } else {
                value = data[(size_t)sy * stride + column];
            }
            target->samples[y * target->stride + x] = value;
        }
    }
}

void plane_alloc(plane *target, int width, int height)
{
    target->width = width;
    target->height = height;
    target->stride = width;
    target->samples = calloc((size_t)width * (size_t)height, sizeof(uint16_t));
}

/* Job and picture geometry of an encoder */
void encoder_geometry(encoder *enc, const jr_model_job *job)
{
    enc->job = *job;
    enc->bit_depth = job->p010 ? 10 : 8;
    enc->width8 = (job->width + 7) & ~7;
    enc->height8 = (job->height + 7) & ~7;
    enc->ctb_columns = (job->width + 63) >> 6;
    enc->ctb_rows = (job->height + 63) >> 6;
    enc->ctb_count = enc->ctb_columns * enc->ctb_rows;
}

/* Geometry and source and recon planes padded to whole CTUs, for the unit entries */
void unit_encoder_start(encoder *enc, const jr_model_job *job)
{
    encoder_geometry(enc, job);
    enc->blocks_per_row = enc->ctb_columns * CTB_SIZE / 4;

    int width = enc->ctb_columns * CTB_SIZE, height = enc->ctb_rows * CTB_SIZE;
    for (int c = 0; c < 3; c++) {
        int shift = c ? 1 : 0;
        plane_alloc(&enc->source[c], width >> shift, height >> shift);
        plane_alloc(&enc->recon[c], width >> shift, height >> shift);
    }
}

static void encoder_init(encoder *enc, const jr_model_job *job, const jr_model_source *source)
{
    memset(enc, 0, sizeof(*enc));
    encoder_geometry(enc, job);

    int padded_width = enc->ctb_columns * CTB_SIZE, padded_height = enc->ctb_rows * CTB_SIZE;
    for (int c = 0; c < 3; c++) {
        int shift = c ? 1 : 0;
        plane_alloc(&enc->source[c], padded_width >> shift, padded_height >> shift);
        plane_alloc(&enc->recon[c], padded_width >> shift, padded_height >> shift);
        plane_alloc(&enc->filtered[c], padded_width >> shift, padded_height >> shift);
    }
    load_plane(&enc->source[0], source->luma, source->luma_stride, job->width, job->height, 1, 0,
               job->p010);
    load_plane(&enc->source[1], source->chroma, source->chroma_stride, job->width / 2,
               job->height / 2, 2, 0, job->p010);
    load_plane(&enc->source[2], source->chroma, source->chroma_stride, job->width / 2,
               job->height / 2, 2, 1, job->p010);

    enc->blocks_per_row = padded_width / 4;
    size_t blocks = (size_t)(padded_width / 4) * (size_t)(padded_height / 4);
    enc->mode_map = calloc(blocks, 1);
    enc->depth_map = calloc(blocks, 1);
    enc->qpy_map = calloc(blocks, 1);
    enc->tu_map = calloc(blocks, sizeof(int32_t));
    enc->slice_start = calloc((size_t)enc->ctb_count, sizeof(int));
    enc->snapshots = calloc((size_t)enc->ctb_count, NUM_CTX);
    enc->sao = calloc((size_t)enc->ctb_count, sizeof(sao_params));
    for (int i = 0; i < enc->ctb_count; i++)
        enc->slice_start[i] = job->slice_ctus ? (i / job->slice_ctus) * job->slice_ctus : 0;
    if (job->slice_bytes)
        enc->coder.track = &enc->segment_track;
}

static void encoder_free(encoder *enc)
{
    for (int c = 0; c < 3; c++) {
        free(enc->source[c].samples);
        free(enc->recon[c].samples);
        free(enc->filtered[c].samples);
    }
    free(enc->mode_map);
    free(enc->depth_map);
    free(enc->qpy_map);
    free(enc->tu_map);
    free(enc->slice_start);
    free(enc->snapshots);
    free(enc->sao);
    allowance_free(enc);
    buffer_free(&enc->coder.out);
    buffer_free(&enc->segment_track.bits);
}

static void write_recon(const encoder *enc, jr_model_result *result)
{
    int width = enc->job.width, height = enc->job.height;
    int bytes = enc->job.p010 ? 2 : 1;
    size_t luma_size = (size_t)width * (size_t)height * (size_t)bytes;
    size_t size = luma_size + luma_size / 2;
    uint8_t *out = malloc(size);

    for (int y = 0; y < height; y++)
        for (int x = 0; x < width; x++) {
            size_t at = ((size_t)y * (size_t)width + (size_t)x) * (size_t)bytes;
            uint16_t value = enc->recon[0].samples[y * enc->recon[0].stride + x];
            if (bytes == 2) {
                out[at] = (uint8_t)(value << 6);
                out[at + 1] = (uint8_t)((value << 6) >> 8);
            } else {
                out[at] = (uint8_t)value;
            }
        }
    for (int y = 0; y < height / 2; y++)
        for (int x = 0; x < width; x++) {
            int c = 1 + (x & 1);
            size_t at = luma_size + ((size_t)y * (size_t)width + (size_t)x) * (size_t)bytes;
            uint16_t value = enc->recon[c].samples[y * enc->recon[c].stride + x / 2];
            if (bytes == 2) {
                out[at] = (uint8_t)(value << 6);
                out[at + 1] = (uint8_t)((value << 6) >> 8);
            } else {
                out[at] = (uint8_t)value;
            }
        }
    result->recon = out;
    result->recon_size = size;
}

/* Fixed QP, or the spread pattern of the test hook */
static void set_group_qps(encoder *enc)
{
    int spread = enc->job.qp_spread;
    int shift = 2 * (2 - enc->job.qg_depth);

    for (int i = 0; i < 16; i++) {
        int qp = enc->job.qp;
        if (spread) {
            int group = i >> shift;
            qp += (enc->ctu_address * 7 + group * 5) % (2 * spread + 1) - spread;
            qp = qp < 0 ? 0 : qp > 51 ? 51 : qp;
        }
        enc->qg_qp[i] = qp;
    }
}

/* The end_of_slice_segment_flag of a CTU inside a slice waits for the next CTU, because a
   byte-limited segment ends before the CTU whose bound no longer fits. */
static uint64_t end_ctu(encoder *enc, bit_writer *slice, int address, uint64_t shifts, int last)
{
    cabac_terminate(&enc->coder, last);
    /* A segment's last CTU also counts the 3 bits that the flush writes */
    uint64_t bits = cabac_shifts(&enc->coder) - shifts + (last ? 3 : 0);
    if (enc->rc)
        ratectl_report(enc->rc, enc->rc->pass == 1, address, bits);
    if (last)
        end_segment(enc, slice);
    return bits;
}

static void encode_picture(encoder *enc)
{
    bit_writer slice = {0};
    bin_sink sink = {0};
    int open_address = -1;
    uint64_t open_shifts = 0;

    write_vps(enc);
    write_sps(enc);
    write_pps(enc);
    allowance_frame_start(enc);

    sink.coder = &enc->coder;
    sink.contexts = enc->contexts;
    for (int address = 0; address < enc->ctb_count; address++) {
        int first = enc->slice_start[address];

        enc->ctu_address = address;
        enc->ctu_x = address % enc->ctb_columns;
        enc->ctu_y = address / enc->ctb_columns;
        if (address == first) {
            contexts_init(enc->contexts, enc->job.qp);
            start_segment(enc, &slice, address, 0);
            enc->last_qpy = enc->job.qp;
        }
        if (enc->ctu_x == 0)
            enc->rough_left.valid = 0;

        /* Decision with the context states three CTUs back in the slice */
        if (address - 3 >= first)
            memcpy(enc->estimate_contexts, enc->snapshots[address - 3], NUM_CTX);
        else
            contexts_init(enc->estimate_contexts, enc->job.qp);
        rough_decide(enc);
        if (enc->rc && enc->rc->enabled)
            ratectl_ctu(enc->rc, address, address == first, enc->rough.satd_ctu,
                        enc->rough.satd_qg, enc->qg_qp);
        else
            set_group_qps(enc);
        memset(&enc->work, 0, sizeof(enc->work));
        if (allowance_room(enc)) {
            plan_minimal_ctu(enc);
            rough_only_decide(enc);
        } else if (enc->job.exhaustive) {
            /* The software reference sees the coder's current states */
            if (!enc->job.search_snapshot)
                memcpy(enc->estimate_contexts, enc->contexts, NUM_CTX);
            exhaustive_decide(enc);
        } else if (enc->job.rough_only) {
            rough_only_decide(enc);
        } else {
            fine_decide(enc);
        }
        allowance_ctu_start(enc);
        reconstruct_ctu(enc);
        allowance_ctu_finish(enc);
        loop_filter_ctu(enc);

        /* Segment break before this CTU */
        if (open_address >= 0) {
            int split = 0;
            if (enc->job.slice_bytes)
                split = 8 * segment_bytes(enc, &slice) + allowance_segment_bound(enc) >
                        8 * (int64_t)enc->job.slice_bytes;
            end_ctu(enc, &slice, open_address, open_shifts, split);
            if (split)
                start_segment(enc, &slice, address, 1);
        }

        open_shifts = cabac_shifts(&enc->coder);
        code_ctu(enc, &sink);
        enc->segment_ctus++;
        memcpy(enc->snapshots[address], enc->contexts, NUM_CTX);
        record_ctu(enc);
        record_candidates(enc);
        record_sao(enc);

        int last = address + 1 == enc->ctb_count || enc->slice_start[address + 1] == address + 1;
        enc->qp_sum += (uint32_t)enc->qg_qp[0];

        /* Without a byte limit the terminating bin is known at once. With one, a CTU that
           does not end its slice is closed only when the next CTU's bound decides the break,
           and its allowance figures take the terminating bin as 0, which is exact unless a
           break follows. */
        uint64_t ctu_bits;
        if (last || !enc->job.slice_bytes) {
            ctu_bits = end_ctu(enc, &slice, address, open_shifts, last);
            open_address = -1;
        } else {
            ctu_bits = cabac_shifts(&enc->coder) - open_shifts + (enc->coder.range - 2 < 256 ? 1 : 0);
            open_address = address;
        }
        allowance_ctu_end(enc, ctu_bits);
        record_work(enc);
        enc->rough_left = enc->rough;
    }
    buffer_free(&slice.bytes);

    loop_filter_finish(enc);
}

void jr_model_defaults(jr_model_job *job)
{
    memset(job, 0, sizeof(*job));
    job->width = 416;
    job->height = 240;
    job->qp = 32;
    job->sao_luma = 1;
    job->sao_chroma = 1;
    job->quant_offset = 171;
    job->rdo_candidates = 3;
    job->same_depth = 1;
    job->mpm_candidates = 1;
    job->mpm_skip64 = 1;
}

int jr_model_check(const jr_model_job *job)
{
    if (job->width < 8 || job->height < 8 || job->width > 4096 || job->height > 4096 ||
        (job->width & 1) || (job->height & 1))
        return -1;
    if (job->qp < 0 || job->qp > 51 || job->qg_depth < 0 || job->qg_depth > 2)
        return -2;
    if (job->beta_offset_div2 < -6 || job->beta_offset_div2 > 6 || job->tc_offset_div2 < -6 ||
        job->tc_offset_div2 > 6)
        return -3;
    if (job->cb_qp_offset < -12 || job->cb_qp_offset > 12 || job->cr_qp_offset < -12 ||
        job->cr_qp_offset > 12)
        return -4;
    if (job->quant_offset < 0 || job->quant_offset > 511 || job->rdo_candidates < 1 ||
        job->rdo_candidates > MAX_CANDIDATES || job->slice_ctus < 0 || job->qp_spread < 0 ||
        job->qp_spread > 12 ||
        job->exhaustive < 0 || job->exhaustive > 2 || job->rc_enable < 0 || job->rc_enable > 1 ||
        job->two_pass_ctus < 0 || job->two_pass_ctus > 127 || job->sao_pattern < 0)
        return -5;
    if (job->same_depth < 0 || job->same_depth > 1 || job->split_chroma < 0 ||
        job->split_chroma > 4 || job->mpm_candidates < 0 || job->mpm_candidates > 3 ||
        job->drop64 < 0 || job->drop64 > 1 || job->work_limit < 0 || job->work_limit > 1 ||
        job->ts_trial < 0 || job->ts_trial > 2 || job->early_stop < 0 || job->early_stop > 1 ||
        job->work_budget < 0 || job->work_budget > 65535 || job->bit_allowance < 0 ||
        job->bit_allowance > 1 || job->coder_allowance < 0 || job->coder_allowance > 1 ||
        job->coder_budget < 0 || job->coder_budget > 65535)
        return -6;
    if (job->slice_bytes < 0 || job->slice_bytes > 65535)
        return -7;
    if (job->search_same_depth < 0 || job->search_same_depth > 1 || job->search_snapshot < 0 ||
        job->search_snapshot > 1 || job->exact64 < 0 || job->exact64 > 1 ||
        job->rough_weight < 0 || job->rough_weight > 16 ||
        (job->decided_refs && (job->decided_refs < 3 || job->decided_refs > 5)) ||
        (job->decided_top && (job->decided_top < job->decided_refs || job->decided_top > 5)) ||
        job->mpm_skip64 < 0 || job->mpm_skip64 > 1 || job->source_below_left < 0 ||
        job->source_below_left > 1)
        return -8;
    if (job->rough_bits < 0 || job->rough_bits > 777 || job->rough_hadamard < 0 ||
        job->rough_hadamard > 5 || job->rough_unfiltered < 0 || job->rough_unfiltered > 1 ||
        job->split_bias < -128 || job->split_bias > 128 || job->nxn_bias < -128 ||
        job->nxn_bias > 128 || job->decision_lambda < 0 || job->decision_lambda > 64 ||
        job->ts_choice < 0 || job->ts_choice > 3 || job->mpm_fill < 0 || job->mpm_fill > 2 ||
        job->rough_planar < 0 || job->rough_planar > 1 || job->rough_spread < 0 ||
        job->rough_spread > 1)
        return -8;
    return 0;
}

int jr_model_encode(const jr_model_job *job, const jr_model_source *source,
                    jr_model_result *result)
{
    int status = jr_model_check(job);

    memset(result, 0, sizeof(*result));
    if (status)
        return status;

    /* A two-pass frame codes the picture once for its bit counts and drops the outputs */
    encoder *enc = malloc(sizeof(encoder));
    rate_control rc;
    int columns = (job->width + 63) >> 6, rows = (job->height + 63) >> 6;
    ratectl_init(&rc, job, columns * rows);
    if (rc.two_pass) {
        ratectl_start_pass(&rc, 1);
        encoder_init(enc, job, source);
        enc->rc = &rc;
        encode_picture(enc);
        buffer_free(&enc->stream);
        buffer_free(&enc->records);
        buffer_free(&enc->candidates);
        buffer_free(&enc->sao_records);
        buffer_free(&enc->work_report);
        buffer_free(&enc->segment_report);
        encoder_free(enc);
    }
    ratectl_start_pass(&rc, rc.two_pass ? 2 : 0);
    encoder_init(enc, job, source);
    enc->rc = &rc;
    encode_picture(enc);
    ratectl_free(&rc);

    write_recon(enc, result);
    result->qp_sum = enc->qp_sum;
    result->stream = enc->stream.data;
    result->stream_size = enc->stream.size;
    result->records = (char *)enc->records.data;
    result->records_size = enc->records.size;
    result->candidates = (char *)enc->candidates.data;
    result->candidates_size = enc->candidates.size;
    result->sao = (char *)enc->sao_records.data;
    result->sao_size = enc->sao_records.size;
    result->work = (char *)enc->work_report.data;
    result->work_size = enc->work_report.size;
    result->segments = (char *)enc->segment_report.data;
    result->segments_size = enc->segment_report.size;
    result->oversize_segment = enc->oversize_segment;
    encoder_free(enc);
    free(enc);
    return 0;
}

void jr_model_release(jr_model_result *result)
{
    free(result->stream);
    free(result->recon);
    free(result->records);
    free(result->candidates);
    free(result->sao);
    free(result->work);
    free(result->segments);
    memset(result, 0, sizeof(*result));
}

int jr_model_encode_flat(const int *job_fields, int field_count, const uint8_t *source,
                         uint8_t *stream, int stream_capacity, int *stream_size,
                         uint8_t *recon, int recon_capacity, int *recon_size,
                         char *records, int records_capacity, int *records_size)
{
    jr_model_job job;
    int *fields = (int *)&job;
    int total = (int)(sizeof(job) / sizeof(int));

    jr_model_defaults(&job);
    for (int i = 0; i < field_count && i < total; i++)
        fields[i] = job_fields[i];

    size_t stride = (size_t)job.width * (job.p010 ? 2 : 1);
    jr_model_source planes = {source, source + stride * (size_t)job.height, stride, stride};
    jr_model_result result;
    int status = jr_model_encode(&job, &planes, &result);
    if (status)
        return status;

    *stream_size = (int)result.stream_size;
    *recon_size = (int)result.recon_size;
    *records_size = (int)result.records_size;
    if (result.stream_size > (size_t)stream_capacity || result.recon_size > (size_t)recon_capacity ||
        result.records_size > (size_t)records_capacity) {
        status = -10;
    } else {
        memcpy(stream, result.stream, result.stream_size);
        memcpy(recon, result.recon, result.recon_size);
        memcpy(records, result.records, result.records_size);
    }
    jr_model_release(&result);
    return status;
}
