/* Coder of given CTU syntax, for the unit testbenches of jr_cabac */
#include <stdlib.h>
#include <string.h>
#include "unit_coder.h"

enum {
    CTU_START_CYCLES = 1,
    SLICE_START_CYCLES = 1,
    SEGMENT_CHECK_CYCLES = 7,
    TERMINATE_BITS = 26,
    SEGMENT_HEADER_BITS = 96
};

static void push_token(unit_coder *coder, int kind, int data, int dependent, int address)
{
    if (coder->token_count == coder->token_capacity) {
        coder->token_capacity = coder->token_capacity ? 2 * coder->token_capacity : 65536;
        coder->tokens = realloc(coder->tokens, (size_t)coder->token_capacity * sizeof(unit_token));
        if (!coder->tokens)
            abort();
    }
    coder->tokens[coder->token_count++] = (unit_token){kind, data, dependent, address};
}

void unit_coder_start(unit_coder *coder, const jr_model_job *job)
{
    encoder *enc = &coder->enc;

    memset(coder, 0, sizeof(*coder));
    encoder_geometry(enc, job);
    enc->blocks_per_row = enc->ctb_columns * CTB_SIZE / 4;

    size_t blocks = (size_t)enc->blocks_per_row * (size_t)(enc->ctb_rows * CTB_SIZE / 4);
    enc->mode_map = calloc(blocks, 1);
    enc->depth_map = calloc(blocks, 1);
    enc->slice_start = calloc((size_t)enc->ctb_count, sizeof(int));
    enc->sao = calloc((size_t)enc->ctb_count, sizeof(sao_params));
    coder->ctu = calloc((size_t)enc->ctb_count, sizeof(unit_ctu_result));
    for (int i = 0; i < enc->ctb_count; i++)
        enc->slice_start[i] = job->slice_ctus ? (i / job->slice_ctus) * job->slice_ctus : 0;
    if (job->slice_bytes)
        enc->coder.track = &enc->segment_track;
    coder->open_address = -1;
}

void unit_coder_free(unit_coder *coder)
{
    encoder *enc = &coder->enc;

    free(enc->mode_map);
    free(enc->depth_map);
    free(enc->slice_start);
    free(enc->sao);
    buffer_free(&enc->coder.out);
    buffer_free(&enc->segment_track.bits);
    buffer_free(&enc->segment_report);
    buffer_free(&coder->header.bytes);
    free(coder->ctu);
    free(coder->tokens);
    memset(coder, 0, sizeof(*coder));
}

/* CTU set-up */
void unit_coder_begin_ctu(unit_coder *coder, int address)
{
    encoder *enc = &coder->enc;

    enc->ctu_address = address;
    enc->ctu_x = address % enc->ctb_columns;
    enc->ctu_y = address / enc->ctb_columns;
    enc->syntax.cu_count = 0;
    enc->syntax.levels_used = 0;
    memset(&enc->sao[address], 0, sizeof(sao_params));
}

int16_t *unit_coder_levels(unit_coder *coder, int log2_size)
{
    ctu_syntax *syntax = &coder->enc.syntax;
    int16_t *levels = syntax->levels + syntax->levels_used;

    syntax->levels_used += 1 << (2 * log2_size);
    memset(levels, 0, sizeof(int16_t) << (2 * log2_size));
    return levels;
}

void unit_coder_place_cu(unit_coder *coder, const coding_unit *cu)
{
    encoder *enc = &coder->enc;
    int size = 1 << cu->log2_size;

    for (int j = 0; j < size; j += 4)
        for (int i = 0; i < size; i += 4) {
            int index = map_index(enc, cu->x + i, cu->y + j);
            int part = cu->nxn ? (j >= 4) * 2 + (i >= 4) : 0;
            enc->mode_map[index] = (uint8_t)cu->luma_mode[part];
            enc->depth_map[index] = (uint8_t)(CTB_LOG2 - cu->log2_size);
        }
}

/* prev_intra_luma_pred_flag with mpm_idx or rem_intra_luma_pred_mode of one PU */
void unit_coder_mode_syntax(const unit_coder *coder, const coding_unit *cu, int part,
                            int *flag, int *mpm_index, int *remaining)
{
    unit_mode_syntax(&coder->enc, cu, part, flag, mpm_index, remaining);
}

void unit_mode_syntax(const encoder *enc, const coding_unit *cu, int part, int *flag,
                      int *mpm_index, int *remaining)
{
    int half = cu->nxn ? 4 : 0;
    int x = cu->x + (part & 1) * half, y = cu->y + (part >> 1) * half;
    int mode = cu->luma_mode[part];
    int list[3];

    mpm_list(neighbour_mode(enc, x, y, x - 1, y), neighbour_mode(enc, x, y, x, y - 1), list);
    *flag = 0;
    *mpm_index = 0;
    *remaining = mode;
    for (int i = 0; i < 3; i++)
        if (list[i] == mode) {
            *flag = 1;
            *mpm_index = i;
            *remaining = 0;
            return;
        }
    for (int i = 0; i < 3; i++)
        if (list[i] < mode)
            (*remaining)--;
}

/* Last significant position in the block's scan, as (x, y) in the block */
void unit_coder_last_position(const transform_block *block, int *x, int *y)
{
    int size = 1 << block->log2_size;
    int groups_log2 = block->log2_size - 2;
    const uint8_t *group_scan = scan_order(groups_log2, block->scan_index);
    const uint8_t *inner_scan = scan_order(2, block->scan_index);

    *x = 0;
    *y = 0;
    for (int g = 0; g < 1 << (2 * groups_log2); g++)
        for (int n = 0; n < 16; n++) {
            int gx = group_scan[g] % (1 << groups_log2), gy = group_scan[g] >> groups_log2;
            int px = gx * 4 + (inner_scan[n] & 3), py = gy * 4 + (inner_scan[n] >> 2);
            if (block->levels[py * size + px]) {
                *x = px;
                *y = py;
            }
        }
}

void unit_coder_resolve_sao(unit_coder *coder)
{
    encoder *enc = &coder->enc;

    sao_resolve(enc, enc->ctu_address, &enc->sao[enc->ctu_address]);
}

/* Worst-case SAO syntax for the slice's SAO flags, in bits */
static int64_t sao_charge(const encoder *enc)
{
    int limit = sao_offset_limit(enc->bit_depth);
    int luma = enc->job.sao_luma, chroma = enc->job.sao_chroma;
    int regular = (luma || chroma) ? 2 + luma + chroma : 0;

    return 6 * regular + luma * (4 * limit + 10) + chroma * (8 * limit + 19);
}

/* Bound passes over a copy of the adapted states: the whole CTU, then its SAO syntax alone.
   Gives the CTU's bound without the SAO bins, in 1/256 bit, and the cycles of both passes. */
static void bound_passes(encoder *enc, uint64_t *tree_q8, int *all_cycles, int *sao_cycles)
{
    uint8_t contexts[NUM_CTX];
    bin_sink sink = {0};

    memcpy(contexts, enc->contexts, NUM_CTX);
    sink.contexts = contexts;
    sink.bound = 1;
    code_ctu(enc, &sink);
    *tree_q8 = sink.bound_q8;
    *all_cycles = sink.cycles;

    memset(&sink, 0, sizeof(sink));
    memcpy(contexts, enc->contexts, NUM_CTX);
    sink.contexts = contexts;
    sink.bound = 1;
    code_sao(enc, &sink);
    *tree_q8 -= sink.bound_q8;
    *sao_cycles = sink.cycles;
}

/* Final bound of the CTU: its coding tree at the adapted states, the SAO charge, the
   terminating bin and, under a byte limit, a segment header. The SAO bins are charged by
   the worst case, so their share of the bound sink is taken out. */
int64_t unit_coder_bound(unit_coder *coder)
{
    encoder *enc = &coder->enc;
    uint64_t tree_q8;
    int all_cycles, sao_cycles;

    bound_passes(enc, &tree_q8, &all_cycles, &sao_cycles);

    int64_t bits = (int64_t)((tree_q8 + 255) >> 8) + sao_charge(enc) + TERMINATE_BITS;
    if (enc->job.slice_bytes)
        bits += SEGMENT_HEADER_BITS;
    return (3 * bits + 1) / 2;
}

/* Segments */
void unit_coder_flush(cabac_coder *coder, byte_buffer *out)
{
    bit_writer bits = {0};

    cabac_flush(coder, &bits);
    buffer_append(out, bits.bytes.data, bits.bytes.size);
    buffer_free(&bits.bytes);
}

static void start_segment(unit_coder *coder, int address, int dependent)
{
    encoder *enc = &coder->enc;

    cabac_start(&enc->coder);
    coder->header.bytes.size = 0;
    coder->header.count = 0;
    coder->header.accumulator = 0;
    write_slice_header(enc, &coder->header, address, dependent);
    enc->segment_track.bits.size = 0;
    enc->segment_track.settled = 0;
    enc->segment_track.held = 0;
    enc->segment_address = address;
    enc->segment_ctus = 0;
    enc->segment_dependent = dependent;
    push_token(coder, UNIT_TOKEN_SEGMENT_START, 0, dependent, address);
}

static void end_segment(unit_coder *coder)
{
    encoder *enc = &coder->enc;
    byte_buffer rbsp = {0};
    size_t header_size = coder->header.bytes.size;

    buffer_append(&rbsp, coder->header.bytes.data, header_size);
    unit_coder_flush(&enc->coder, &rbsp);
    for (size_t i = header_size; i < rbsp.size; i++)
        push_token(coder, UNIT_TOKEN_BYTE, rbsp.data[i], 0, 0);
    push_token(coder, UNIT_TOKEN_SEGMENT_END, 0, 0, 0);

    const byte_buffer no_header = {0};
    int bytes = 2 + (int)escaped_size(&no_header, rbsp.data, rbsp.size);
    int oversize = enc->job.slice_bytes && bytes > enc->job.slice_bytes;
    enc->oversize_segment |= oversize;
    buffer_printf(&enc->segment_report, "segment %d address %d ctus %d bytes %d %s%s\n",
                  enc->segment_count++, enc->segment_address, enc->segment_ctus, bytes,
                  enc->segment_dependent ? "dependent" : "independent",
                  oversize ? " oversize" : "");
    buffer_free(&rbsp);
}

static uint64_t coded_bins(const cabac_coder *coder)
{
    return coder->regular_bins + coder->bypass_bins;
}

/* The terminating bin of the open CTU, and the segment end when it is 1 */
static void close_ctu(unit_coder *coder, int end)
{
    encoder *enc = &coder->enc;
    unit_ctu_result *result = &coder->ctu[coder->open_address];

    cabac_terminate(&enc->coder, end);
    result->bits = (uint32_t)(cabac_shifts(&enc->coder) - coder->open_shifts + (end ? 3 : 0));
    result->bins = (uint32_t)(coded_bins(&enc->coder) - coder->open_bins + 1);
    if (end)
        end_segment(coder);
    coder->open_address = -1;
}

static int ends_slice(const encoder *enc, int address)
{
    return address + 1 == enc->ctb_count || enc->slice_start[address + 1] == address + 1;
}

void unit_coder_ctu(unit_coder *coder, int64_t bound)
{
    encoder *enc = &coder->enc;
    int address = enc->ctu_address;
    unit_ctu_result *result = &coder->ctu[address];
    int last = ends_slice(enc, address);
    bin_sink sink = {0};

    memset(result, 0, sizeof(*result));

    if (enc->slice_start[address] == address) {
        contexts_init(enc->contexts, enc->job.qp);
        start_segment(coder, address, 0);
        result->cycles += SLICE_START_CYCLES;
    } else if (coder->open_address >= 0) {
        int split = 8 * segment_bytes(enc, &coder->header) + bound > 8 * (int64_t)enc->job.slice_bytes;
        if (split)
            coder->ctu[coder->open_address].cycles++;
        close_ctu(coder, split);
        if (split) {
            start_segment(coder, address, 1);
            result->dependent_start = 1;
            result->cycles++;
        }
    }

    /* Cycles by the cost table, from a copy of the states */
    uint64_t tree_q8;
    int all, sao_cycles;
    bound_passes(enc, &tree_q8, &all, &sao_cycles);
    result->tree_cycles = CTU_START_CYCLES + all - sao_cycles + 1 +
                          (enc->slice_start[address] == address ? SLICE_START_CYCLES : 0) +
                          (last ? (address + 1 == enc->ctb_count ? 2 : 1) : 0);
    result->cycles += CTU_START_CYCLES + all + 1;
    if (last)
        result->cycles += address + 1 == enc->ctb_count ? 2 : 1;
    else if (enc->job.slice_bytes)
        result->cycles += SEGMENT_CHECK_CYCLES;

    /* Coding */
    memset(&sink, 0, sizeof(sink));
    sink.coder = &enc->coder;
    sink.contexts = enc->contexts;
    coder->open_address = address;
    coder->open_shifts = cabac_shifts(&enc->coder);
    coder->open_bins = coded_bins(&enc->coder);
    code_ctu(enc, &sink);
    enc->segment_ctus++;
    memcpy(result->contexts, enc->contexts, NUM_CTX);

    if (last || !enc->job.slice_bytes)
        close_ctu(coder, last);
}

void unit_coder_finish(unit_coder *coder)
{
    push_token(coder, UNIT_TOKEN_FRAME_END, 0, 0, 0);
}

/* Outstanding-bit stimulus. A held run starts with a 0 put out and grows by 1s without a
   carry. We also keep bit 9 of the window set, because a run whose window drops below 512
   ends within a few bins. */
int unit_coder_held_bypass(const cabac_coder *coder)
{
    uint32_t low = coder->track && coder->track->held ? 1536 : 512;

    for (int bin = 0; bin < 2; bin++) {
        uint32_t window = ((coder->low & 1023u) << 1) + (bin ? coder->range : 0);
        if (window >= low && window < low + 512)
            return bin;
    }
    return -1;
}

int unit_coder_held(const cabac_coder *coder)
{
    return coder->track ? (int)coder->track->held : 0;
}

int unit_coder_hardware_state(int state)
{
    return ((state & 1) << 6) | (state >> 1);
}
