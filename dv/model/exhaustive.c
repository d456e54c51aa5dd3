/* Exhaustive decision for rate comparisons: every luma mode with full RDO on
   reconstructed neighbours, CU by CU in coding order, as a software encoder does */
#include <stdlib.h>
#include <string.h>
#include "model.h"

enum { SEARCH_LEVELS = 5, SEARCH_LIST = NUM_MODES };

typedef struct region_state {
    uint16_t luma[64 * 64];
    uint16_t chroma[2][32 * 32];
    uint8_t modes[16 * 16];
    uint8_t depths[16 * 16];
} region_state;

/* With same-depth references every level, the 64x64 CU included, keeps its own
   luma and chroma plane of the CTU, as the decision pass does */
typedef struct search_state {
    encoder *enc;
    int split[5][256];
    int mode[5][256];
    int chroma[5][256];
    int nxn_modes[64][4];
    int nxn_skips[64][4];
    int same_depth;
    uint16_t level_luma[SEARCH_LEVELS][CTB_SIZE * CTB_SIZE];
    uint16_t level_chroma[SEARCH_LEVELS][2][32 * 32];
} search_state;

static const int chroma_order[5] = {4, 0, 1, 2, 3};

static int node_index(int x, int y, int log2_size)
{
    return z_index((x & 63) >> log2_size, (y & 63) >> log2_size);
}

static int level_of(int log2_size)
{
    return log2_size == 6 ? 4 : log2_size - 2;
}

static void copy_region(encoder *enc, int x, int y, int log2_size, region_state *state, int save)
{
    int size = 1 << log2_size;

    for (int c = 0; c < 3; c++) {
        plane *p = &enc->recon[c];
        int shift = c ? 1 : 0;
        int side = size >> shift;
        uint16_t *buffer = c ? state->chroma[c - 1] : state->luma;
        for (int j = 0; j < side; j++) {
            uint16_t *row = p->samples + ((y >> shift) + j) * p->stride + (x >> shift);
            if (save)
                memcpy(buffer + j * side, row, sizeof(uint16_t) * (size_t)side);
            else
                memcpy(row, buffer + j * side, sizeof(uint16_t) * (size_t)side);
        }
    }
    for (int j = 0; j < size / 4; j++)
        for (int i = 0; i < size / 4; i++) {
            int index = map_index(enc, x + 4 * i, y + 4 * j);
            if (save) {
                state->modes[j * 16 + i] = enc->mode_map[index];
                state->depths[j * 16 + i] = enc->depth_map[index];
            } else {
                enc->mode_map[index] = state->modes[j * 16 + i];
                enc->depth_map[index] = state->depths[j * 16 + i];
            }
        }
}

static void set_maps(encoder *enc, int x, int y, int size, int mode, int depth)
{
    for (int j = 0; j < size; j += 4)
        for (int i = 0; i < size; i += 4) {
            int index = map_index(enc, x + i, y + j);
            enc->mode_map[index] = (uint8_t)mode;
            enc->depth_map[index] = (uint8_t)depth;
        }
}

/* References of a trial inside the CTU: the final reconstruction, or the plane of the
   trial's level */
static void use_level(search_state *state, int level, int chroma, int log2_block)
{
    encoder *enc = state->enc;

    for (int c = 0; c < 3; c++)
        enc->level_plane[c] = NULL;
    if (!state->same_depth)
        return;
    if (chroma) {
        enc->level_plane[1] = state->level_chroma[level][0];
        enc->level_plane[2] = state->level_chroma[level][1];
    } else {
        enc->level_plane[0] = state->level_luma[level];
    }
    enc->level_log2 = log2_block;
}

/* One luma TB in one mode; writes the reconstruction when asked */
static int64_t luma_trial(search_state *state, int level, int x, int y, int log2_size, int mode,
                          int qp, int cbf_context, int transform_skip, int write)
{
    encoder *enc = state->enc;
    plane *target = &enc->recon[0];
    uint16_t *out = target->samples + y * target->stride + x;
    int stride = target->stride;
    int16_t levels[1024];
    int scan_index = scan_index_for(log2_size, 0, mode);

    if (state->same_depth) {
        out = state->level_luma[level] + (y & 63) * CTB_SIZE + (x & 63);
        stride = CTB_SIZE;
    }
    block_result result = code_block(enc, 0, x, y, log2_size, mode, component_qp(enc, qp, 0),
                                     state->same_depth ? REFS_DECISION : REFS_RECON, x, y,
                                     scan_index, transform_skip, levels, write ? out : NULL,
                                     stride);
    bin_sink sink = {.contexts = enc->estimate_contexts, .estimate = 1};

    sink_bin(&sink, cbf_context, result.nonzero > 0);
    if (result.nonzero)
        code_residual(&sink, levels, log2_size, 0, scan_index, enc->job.sign_hiding,
                      enc->job.transform_skip, transform_skip);
    return trial_cost(lambda_q8(qp, enc->bit_depth), result.sse, sink.bits_q15);
}

/* Modes of a PU of 4x4 to 32x32, or of the 64x64 CU as four TUs: all 35, or the PU's
   rough candidates, with the first MPMs that they lack when the job asks for them */
static int64_t search_luma(search_state *state, int x, int y, int log2_size, int cbf_context,
                           int *chosen, int *skip)
{
    static const int level_base[5] = {0, 256, 320, 336, 340};
    encoder *enc = state->enc;
    int pu = level_base[log2_size - 2] + (log2_size == 6 ? 0 : node_index(x, y, log2_size));
    int level = level_of(log2_size);
    int qp = intended_qp(enc, x, y);
    int lambda = lambda_q8(qp, enc->bit_depth);
    int list[3], modes[SEARCH_LIST], count = 0;
    int64_t best = INT64_MAX;
    int tus = log2_size == 6 ? 4 : 1;
    int tu_log2 = log2_size == 6 ? 5 : log2_size;
    int skips = log2_size == 2 && enc->job.transform_skip ? 2 : 1;

    mpm_list(neighbour_mode(enc, x, y, x - 1, y), neighbour_mode(enc, x, y, x, y - 1), list);
    if (enc->job.exhaustive == 2) {
        for (int k = 0; k < enc->rough.count[pu]; k++)
            modes[count++] = enc->rough.mode[pu][k];
        count = add_missing_mpms(modes, count, list, enc->job.mpm_candidates);
    } else {
        for (int mode = 0; mode < NUM_MODES; mode++)
            modes[count++] = mode;
    }

    use_level(state, level, 0, log2_size);
    *skip = 0;
    for (int k = 0; k < count; k++)
        for (int ts = 0; ts < skips; ts++) {
            int mode = modes[k];
            int64_t cost = rate_cost(lambda, mode_bits(enc, mode, list));
            for (int t = 0; t < tus; t++)
                cost += luma_trial(state, level, x + (t & 1) * 32, y + (t >> 1) * 32, tu_log2,
                                   mode, qp, cbf_context, ts, tus > 1);
            if (cost < best) {
                best = cost;
                *chosen = mode;
                *skip = ts;
            }
        }
    for (int t = 0; t < tus; t++)
        luma_trial(state, level, x + (t & 1) * 32, y + (t >> 1) * 32, tu_log2, *chosen, qp,
                   cbf_context, *skip, 1);
    return best;
}

/* Chroma of one CU in one intra_chroma_pred_mode */
static int64_t chroma_trial(search_state *state, int level, int x, int y, int log2_size,
                            int luma_mode, int chroma_index)
{
    encoder *enc = state->enc;
    int qp = intended_qp(enc, x, y);
    int blocks = log2_size == 6 ? 4 : 1;
    int log2_chroma = log2_size == 6 ? 4 : log2_size - 1;
    int chroma_mode = chroma_mode_from(chroma_index, luma_mode);
    bin_sink sink = {.contexts = enc->estimate_contexts, .estimate = 1};
    uint64_t sse = 0;

    code_chroma_index(&sink, chroma_index);
    uint64_t bits = sink.bits_q15;
    for (int component = 1; component < 3; component++) {
        plane *target = &enc->recon[component];
        int cbf[4] = {0, 0, 0, 0}, any = 0;
        for (int t = 0; t < blocks; t++) {
            int lx = x + (blocks == 4 ? (t & 1) * 32 : 0);
            int ly = y + (blocks == 4 ? (t >> 1) * 32 : 0);
            int16_t levels[1024];
            int scan_index = scan_index_for(log2_chroma, component, chroma_mode);
            uint16_t *out = target->samples + (ly / 2) * target->stride + lx / 2;
            int stride = target->stride;
            if (state->same_depth) {
                out = state->level_chroma[level][component - 1] + ((ly & 63) / 2) * 32 +
                      (lx & 63) / 2;
                stride = 32;
            }
            block_result result = code_block(enc, component, lx / 2, ly / 2, log2_chroma,
                                             chroma_mode, component_qp(enc, qp, component),
                                             state->same_depth ? REFS_DECISION : REFS_RECON, lx,
                                             ly, scan_index, 0, levels, out, stride);
            sse += result.sse;
            cbf[t] = result.nonzero > 0;
            any |= cbf[t];
            if (cbf[t])
                bits += residual_bits(enc, levels, log2_chroma, component, scan_index);
        }
        bits += bin_bits(enc, CTX_CBF_CHROMA + 0, any);
        if (blocks == 4 && any)
            for (int t = 0; t < 4; t++)
                bits += bin_bits(enc, CTX_CBF_CHROMA + 1, cbf[t]);
    }
    return trial_cost(lambda_q8(qp, enc->bit_depth), sse, bits);
}

/* The chroma of the NxN alternative of an 8x8 CU is kept at the 4x4 level */
static int64_t search_chroma(search_state *state, int level, int x, int y, int log2_size,
                             int luma_mode, int *chosen)
{
    int64_t best = INT64_MAX;

    use_level(state, level, 1, log2_size);
    for (int k = 0; k < 5; k++) {
        int64_t cost = chroma_trial(state, level, x, y, log2_size, luma_mode, chroma_order[k]);
        if (cost < best) {
            best = cost;
            *chosen = chroma_order[k];
        }
    }
    chroma_trial(state, level, x, y, log2_size, luma_mode, *chosen);
    return best;
}

/* An 8x8 CU as 2Nx2N or NxN */
static int64_t search_cu8(search_state *state, int x, int y)
{
    encoder *enc = state->enc;
    int z = node_index(x, y, 3);
    int lambda = lambda_q8(intended_qp(enc, x, y), enc->bit_depth);
    region_state *saved = malloc(sizeof(region_state));
    int mode, skip, chroma_whole, chroma_split, modes[4], skips[4];

    int64_t whole = search_luma(state, x, y, 3, CTX_CBF_LUMA + 1, &mode, &skip);
    set_maps(enc, x, y, 8, mode, 3);
    whole += search_chroma(state, 1, x, y, 3, mode, &chroma_whole);
    whole += rate_cost(lambda, bin_bits(enc, CTX_PART_MODE, 1));
    copy_region(enc, x, y, 3, saved, 1);

    int64_t split = rate_cost(lambda, bin_bits(enc, CTX_PART_MODE, 0));
    for (int p = 0; p < 4; p++) {
        int px = x + (p & 1) * 4, py = y + (p >> 1) * 4;
        split += search_luma(state, px, py, 2, CTX_CBF_LUMA + 0, &modes[p], &skips[p]);
        set_maps(enc, px, py, 4, modes[p], 3);
    }
    split += search_chroma(state, 0, x, y, 3, modes[0], &chroma_split);

    state->mode[1][z] = mode;
    state->split[1][z] = split < whole;
    state->chroma[1][z] = split < whole ? chroma_split : chroma_whole;
    memcpy(state->nxn_modes[z], modes, sizeof(modes));
    memcpy(state->nxn_skips[z], skips, sizeof(skips));
    if (!(split < whole))
        copy_region(enc, x, y, 3, saved, 0);
    free(saved);
    return split < whole ? split : whole;
}

static int64_t search_node(search_state *state, int x, int y, int log2_size)
{
    encoder *enc = state->enc;
    int size = 1 << log2_size, half = size >> 1;
    int inside = x + size <= enc->width8 && y + size <= enc->height8;
    int z = node_index(x, y, log2_size);
    int level = log2_size - 2;
    int lambda = lambda_q8(intended_qp(enc, x, y), enc->bit_depth);
    int depth = CTB_LOG2 - log2_size;

    if (log2_size == 3)
        return search_cu8(state, x, y);

    int split_context = inside ? split_flag_context(enc, x, y, depth) : 0;
    int64_t split = 0;
    for (int c = 0; c < 4; c++) {
        int cx = x + (c & 1) * half, cy = y + (c >> 1) * half;
        if (cx < enc->width8 && cy < enc->height8)
            split += search_node(state, cx, cy, log2_size - 1);
    }
    state->split[level][z] = 1;
    if (!inside)
        return split;
    split += rate_cost(lambda, bin_bits(enc, CTX_SPLIT_CU + split_context, 1));

    region_state *saved = malloc(sizeof(region_state));
    copy_region(enc, x, y, log2_size, saved, 1);
    int mode, skip, chroma;
    int64_t whole = search_luma(state, x, y, log2_size, CTX_CBF_LUMA + (log2_size == 6 ? 0 : 1),
                                &mode, &skip);
    set_maps(enc, x, y, size, mode, depth);
    whole += search_chroma(state, level_of(log2_size), x, y, log2_size, mode, &chroma);
    whole += rate_cost(lambda, bin_bits(enc, CTX_SPLIT_CU + split_context, 0));

    if (split < whole) {
        copy_region(enc, x, y, log2_size, saved, 0);
    } else {
        state->split[level][z] = 0;
        state->mode[level][z] = mode;
        state->chroma[level][z] = chroma;
    }
    free(saved);
    return split < whole ? split : whole;
}

static void emit_node(search_state *state, int x, int y, int log2_size)
{
    encoder *enc = state->enc;
    int half = 1 << (log2_size - 1);
    int z = node_index(x, y, log2_size);
    int level = log2_size - 2;

    if (x >= enc->width8 || y >= enc->height8)
        return;
    if (log2_size > 3 && state->split[level][z]) {
        emit_node(state, x, y, log2_size - 1);
        emit_node(state, x + half, y, log2_size - 1);
        emit_node(state, x, y + half, log2_size - 1);
        emit_node(state, x + half, y + half, log2_size - 1);
        return;
    }

    cu_decision *cu = &enc->decision.cu[enc->decision.cu_count++];
    memset(cu, 0, sizeof(*cu));
    cu->x = x;
    cu->y = y;
    cu->log2_size = log2_size;
    cu->chroma_index = state->chroma[level][z];
    if (log2_size == 3 && state->split[1][z]) {
        cu->nxn = 1;
        memcpy(cu->luma_mode, state->nxn_modes[z], sizeof(cu->luma_mode));
        memcpy(cu->transform_skip, state->nxn_skips[z], sizeof(cu->transform_skip));
    } else {
        cu->luma_mode[0] = state->mode[level][z];
    }
}

/* With same-depth references the search leaves the final reconstruction alone, and the
   reconstruction pass codes the decided CUs from it */
void exhaustive_decide(encoder *enc)
{
    search_state *state = calloc(1, sizeof(search_state));
    int x0 = enc->ctu_x << CTB_LOG2, y0 = enc->ctu_y << CTB_LOG2;

    state->enc = enc;
    state->same_depth = enc->job.search_same_depth;
    search_node(state, x0, y0, CTB_LOG2);
    enc->decision.cu_count = 0;
    emit_node(state, x0, y0, CTB_LOG2);
    for (int c = 0; c < 3; c++)
        enc->level_plane[c] = NULL;
    free(state);
}
