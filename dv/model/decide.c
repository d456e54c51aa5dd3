/* Fine mode decision: the decision pass and the chroma decision */
#include <stdlib.h>
#include <string.h>
#include "model.h"

enum { MAX_LIST = MAX_CANDIDATES + 3, LEVELS = 4 };

/* Work limit: the schedule's worst-case chain cycles with today's TU latencies, and the
   budget that a JOB_WORK_BUDGET of 0 selects */
enum { WORK_CHAIN_CYCLES = 6392, WORK_BUDGET_DEFAULT = 6336 };

typedef struct luma_trial {
    uint64_t sse;
    uint64_t residual_bits;
    int cbf;
    uint64_t block_sse[64];
    uint16_t recon[32 * 32];
} luma_trial;

typedef struct decision_state {
    encoder *enc;
    int x0;
    int y0;
    int best_mode[LEVELS][256];
    int best_skip[256];
    int64_t best_cost[LEVELS][256];
    int split[LEVELS][256];
    int list64[MAX_LIST];
    int count64;
    int64_t quadrant64[4][MAX_LIST];
    int64_t truncated64[4][MAX_LIST];
    int64_t unexempt64[4][MAX_LIST];
    int shared64[4][MAX_LIST];
    int64_t quadrant_cost[4];
    int64_t chroma32[4];
    int whole64;
    int choose64;
    int mode64;
    int mpm;
    int rank;
    int shared64_only;
    uint16_t level_luma[LEVELS][CTB_SIZE * CTB_SIZE];
    uint16_t level_chroma[LEVELS][2][32 * 32];
    int chroma_choice[LEVELS][256];
    int chroma64;
    uint16_t plane64[CTB_SIZE * CTB_SIZE];
    uint16_t chroma_plane64[2][32 * 32];
    uint16_t decided_luma[CTB_SIZE * CTB_SIZE];
} decision_state;

static const int level_base[4] = {0, 256, 320, 336};
static const int chroma_order[5] = {4, 0, 1, 2, 3};

uint64_t bin_bits(const encoder *enc, int context, int bin)
{
    uint8_t state = enc->estimate_contexts[context];
    return bits_q15(state >> 1, bin != (state & 1));
}

int64_t rate_cost(int lambda, uint64_t bits)
{
    return (int64_t)(((uint64_t)lambda * bits) >> 19);
}

int64_t trial_cost(int lambda, uint64_t sse, uint64_t bits)
{
    return (int64_t)(sse << 4) + rate_cost(lambda, bits);
}

uint64_t residual_bits(const encoder *enc, const int16_t *levels, int log2_size, int component,
                              int scan_index)
{
    bin_sink sink = {.contexts = (uint8_t *)enc->estimate_contexts, .estimate = 1};

    code_residual(&sink, levels, log2_size, component, scan_index, enc->job.sign_hiding,
                  enc->job.transform_skip, 0);
    return sink.bits_q15;
}

/* Lambda of the luma decisions, scaled when the model measures another weight */
static int luma_lambda(const encoder *enc, int qp)
{
    int lambda = lambda_q8(qp, enc->bit_depth);

    if (enc->job.decision_lambda)
        lambda = (int)(((int64_t)lambda * enc->job.decision_lambda + 8) >> 4);
    return lambda;
}

/* A side of a comparison weighed by a bias in 1/256 */
static int64_t biased(int64_t cost, int bias)
{
    return cost + ((cost * bias) >> 8);
}

/* References of the decision pass: the level's own plane, or source samples inside the CTU */
static void use_level(decision_state *state, int level, int chroma, int log2_block)
{
    encoder *enc = state->enc;
    int same_depth = enc->job.same_depth;

    enc->level_plane[0] = same_depth && !chroma ? state->level_luma[level] : NULL;
    enc->level_plane[1] = same_depth && chroma ? state->level_chroma[level][0] : NULL;
    enc->level_plane[2] = same_depth && chroma ? state->level_chroma[level][1] : NULL;
    enc->level_log2 = log2_block;
}

static void try_luma(encoder *enc, int x, int y, int log2_size, int mode, int qp,
                     int transform_skip, luma_trial *trial)
{
    int16_t levels[1024];
    int size = 1 << log2_size;
    int scan_index = scan_index_for(log2_size, 0, mode);
    const plane *source = &enc->source[0];
    block_result result = code_block_qpy(enc, 0, x, y, log2_size, mode, qp, REFS_DECISION, x, y,
                                         scan_index, transform_skip, levels, trial->recon, size);
    bin_sink sink = {.contexts = enc->estimate_contexts, .estimate = 1};

    trial->sse = result.sse;
    trial->cbf = result.nonzero > 0;
    if (trial->cbf)
        code_residual(&sink, levels, log2_size, 0, scan_index, enc->job.sign_hiding,
                      enc->job.transform_skip, transform_skip);
    trial->residual_bits = sink.bits_q15;

    /* SSE per 4x4 block in z-order, the order in which the blocks leave reconstruction */
    for (int b = 0; b < (size * size) >> 4; b++) {
        int bx = 0, by = 0;
        for (int bit = 0; bit < 3; bit++) {
            bx |= ((b >> (2 * bit)) & 1) << bit;
            by |= ((b >> (2 * bit + 1)) & 1) << bit;
        }
        uint64_t sse = 0;
        for (int j = 4 * by; j < 4 * by + 4; j++)
            for (int i = 4 * bx; i < 4 * bx + 4; i++) {
                int difference = trial->recon[j * size + i] -
                                 source->samples[(y + j) * source->stride + x + i];
                sse += (uint64_t)((int64_t)difference * difference);
            }
        trial->block_sse[b] = sse;
    }
}

uint64_t mode_bits(const encoder *enc, int mode, const int *list)
{
    bin_sink sink = {.contexts = (uint8_t *)enc->estimate_contexts, .estimate = 1};

    code_luma_mode(&sink, mode, list);
    return sink.bits_q15;
}

/* MPM neighbours: chosen PUs of the same size inside the CTU, final modes outside */
static int decision_neighbour(const decision_state *state, int x, int y, int x_neighbour,
                              int y_neighbour, int log2_size)
{
    const encoder *enc = state->enc;

    if (!block_available(enc, x, y, x_neighbour, y_neighbour, 1))
        return 1;
    if (y_neighbour < state->y0)
        return 1;
    if (x_neighbour < state->x0)
        return enc->mode_map[map_index(enc, x_neighbour, y_neighbour)];
    int column = (x_neighbour - state->x0) >> log2_size;
    int row = (y_neighbour - state->y0) >> log2_size;
    return state->best_mode[log2_size - 2][z_index(column, row)];
}

static void decision_mpm(const decision_state *state, int x, int y, int log2_size, int *list)
{
    mpm_list(decision_neighbour(state, x, y, x - 1, y, log2_size),
             decision_neighbour(state, x, y, x, y - 1, log2_size), list);
}

static int kept_count(const decision_state *state, int index)
{
    int count = state->enc->rough.count[index];
    return count < state->rank ? count : state->rank;
}

static int kept_candidate(const decision_state *state, int index, int mode)
{
    for (int k = 0; k < kept_count(state, index); k++)
        if (state->enc->rough.mode[index][k] == mode)
            return 1;
    return 0;
}

int add_missing_mpms(int *modes, int count, const int *mpm, int added)
{
    for (int i = 0; i < added; i++) {
        int present = 0;
        for (int k = 0; k < count; k++)
            present |= modes[k] == mpm[i];
        if (!present)
            modes[count++] = mpm[i];
    }
    return count;
}

/* The rough candidates that the work limit keeps, then those of the first most probable
   modes that they lack, unless the work limit dropped them */
static int candidate_list(const decision_state *state, int index, const int *mpm, int *modes)
{
    const encoder *enc = state->enc;
    const rough_result *rough = &enc->rough;
    int count = 0;
    int added = index == PU_64 && enc->job.mpm_skip64 ? 0 : state->mpm;

    for (int k = 0; k < kept_count(state, index); k++)
        modes[count++] = rough->mode[index][k];
    int rough_count = count;
    count = add_missing_mpms(modes, count, mpm, added);

    /* The model can fill the slot of an MPM that the rough list already holds, with the
       next MPM or the next rough mode */
    for (int i = added; enc->job.mpm_fill == 2 && i < 3 && count < rough_count + added; i++) {
        int present = 0;
        for (int k = 0; k < count; k++)
            present |= modes[k] == mpm[i];
        if (!present)
            modes[count++] = mpm[i];
    }
    if (enc->job.mpm_fill == 1 && added && count < rough_count + added &&
        rough_count == rough->count[index] && rough->spare[index] >= 0) {
        int present = 0;
        for (int k = 0; k < count; k++)
            present |= modes[k] == rough->spare[index];
        if (!present)
            modes[count++] = rough->spare[index];
    }
    return count;
}

/* The split flag context sees only final depths outside the CTU */
static int split_context(const decision_state *state, int x, int y, int depth)
{
    const encoder *enc = state->enc;
    int context = 0;

    if (x - 1 < state->x0 && block_available(enc, x, y, x - 1, y, 1) &&
        enc->depth_map[map_index(enc, x - 1, y)] > depth)
        context++;
    if (y - 1 < state->y0 && block_available(enc, x, y, x, y - 1, 1) &&
        enc->depth_map[map_index(enc, x, y - 1)] > depth)
        context++;
    return context;
}

static uint64_t split_bits(const decision_state *state, int x, int y, int log2_size, int split)
{
    int depth = CTB_LOG2 - log2_size;
    return bin_bits(state->enc, CTX_SPLIT_CU + split_context(state, x, y, depth), split);
}

static int pu_index(int log2_size, int x, int y)
{
    return level_base[log2_size - 2] + z_index((x & 63) >> log2_size, (y & 63) >> log2_size);
}

/* The 4x4 block of a candidate at which its partial cost reaches the best cost so far,
   or -1 when it never does */
static int stop_block(const luma_trial *trial, int log2_size, int64_t floor_cost,
                      int64_t best_cost, uint64_t *sse_out)
{
    int blocks = 1 << (2 * log2_size - 4);
    uint64_t sse = 0;

    for (int b = 0; b < blocks; b++) {
        sse += trial->block_sse[b];
        if ((int64_t)(sse << 4) + floor_cost >= best_cost) {
            *sse_out = sse;
            return b;
        }
    }
    return -1;
}

/* Output blocks of a candidate after the point where it can no longer win, and the
   partial cost there */
static int stopped_blocks(const luma_trial *trial, int log2_size, int64_t floor_cost,
                          int64_t best_cost, int64_t *partial)
{
    uint64_t sse;
    int b = stop_block(trial, log2_size, floor_cost, best_cost, &sse);

    if (b < 0)
        return 0;
    *partial = (int64_t)(sse << 4) + floor_cost;
    return (1 << (2 * log2_size - 4)) - 1 - b;
}

/* Cb and Cr of one CU in one intra_chroma_pred_mode, written to the planes when given */
static int64_t chroma_trial(encoder *enc, int x, int y, int log2_size, int luma_mode,
                            int chroma_index, uint16_t *const *recon_out)
{
    int lambda = lambda_q8(intended_qp(enc, x, y), enc->bit_depth);
    int qp = intended_qp(enc, x, y);
    int blocks = log2_size == 6 ? 4 : 1;
    int log2_chroma = log2_size == 6 ? 4 : log2_size - 1;
    int chroma_mode = chroma_mode_from(chroma_index, luma_mode);
    bin_sink sink = {.contexts = enc->estimate_contexts, .estimate = 1};
    uint64_t sse = 0;

    code_chroma_index(&sink, chroma_index);
    uint64_t bits = sink.bits_q15;
    for (int component = 1; component < 3; component++) {
        int cbf[4] = {0, 0, 0, 0}, any = 0;
        for (int t = 0; t < blocks; t++) {
            int lx = x + (blocks == 4 ? (t & 1) * 32 : 0);
            int ly = y + (blocks == 4 ? (t >> 1) * 32 : 0);
            int16_t levels[1024];
            int scan_index = scan_index_for(log2_chroma, component, chroma_mode);
            uint16_t *out = recon_out ? recon_out[component - 1] + ((ly & 63) / 2) * 32 +
                                            (lx & 63) / 2
                                      : NULL;
            block_result result = code_block_qpy(enc, component, lx / 2, ly / 2, log2_chroma,
                                                 chroma_mode, qp, REFS_DECISION, lx, ly,
                                                 scan_index, 0, levels, out, 32);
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
    return trial_cost(lambda, sse, bits);
}

/* DM on the level's best luma candidate, or the best of the five chroma modes, added to
   the level's side of a split decision */
static int64_t level_chroma(decision_state *state, int x, int y, int log2_size, int level,
                            int luma_mode)
{
    encoder *enc = state->enc;
    uint16_t *planes[2] = {state->level_chroma[level][0], state->level_chroma[level][1]};
    int z = z_index((x & 63) >> log2_size, (y & 63) >> log2_size);
    int chosen = 4;

    if (!enc->job.split_chroma)
        return 0;

    /* Chroma syntax alone: the DM bin and the likelier value of cbf_cb and cbf_cr */
    if (enc->job.split_chroma == 4) {
        bin_sink sink = {.contexts = enc->estimate_contexts, .estimate = 1};
        code_chroma_index(&sink, 4);
        uint64_t bits = sink.bits_q15;
        uint64_t zero = bin_bits(enc, CTX_CBF_CHROMA + 0, 0);
        uint64_t one = bin_bits(enc, CTX_CBF_CHROMA + 0, 1);
        bits += 2 * (zero < one ? zero : one);
        state->chroma_choice[level][z] = 4;
        return rate_cost(luma_lambda(enc, intended_qp(enc, x, y)), bits);
    }
    use_level(state, level, 1, log2_size);
    if (enc->job.split_chroma == 2) {
        int64_t best = INT64_MAX;
        for (int k = 0; k < 5; k++) {
            int64_t cost = chroma_trial(enc, x, y, log2_size, luma_mode, chroma_order[k], NULL);
            if (cost < best) {
                best = cost;
                chosen = chroma_order[k];
            }
        }
    }
    state->chroma_choice[level][z] = chosen;
    return chroma_trial(enc, x, y, log2_size, luma_mode, chosen, planes);
}

/* PUs and comparisons of this size take part in the decided-CU references */
static int decided_size(const encoder *enc, int log2_size)
{
    int top = enc->job.decided_top ? enc->job.decided_top : 5;

    return enc->job.decided_refs && log2_size <= top;
}

/* Candidates of one PU of 4x4 to 16x16, or of a 32x32 PU with the 64x64 candidates */
static void evaluate_pu(decision_state *state, int x, int y, int log2_size, int cbf_context)
{
    encoder *enc = state->enc;
    work_count *work = &enc->work;
    int level = log2_size - 2;
    int size = 1 << log2_size;
    int blocks = 1 << (2 * log2_size - 4);
    int index = pu_index(log2_size, x, y);
    int qp = intended_qp(enc, x, y);
    int lambda = luma_lambda(enc, qp);
    int z = z_index((x & 63) >> log2_size, (y & 63) >> log2_size);
    int list[3], modes[MAX_LIST];
    int64_t best_cost = INT64_MAX;
    int best_mode = 0;
    const luma_trial *best_trial = NULL;
    int skip_trials = log2_size == 2 && enc->job.transform_skip ? enc->job.ts_trial : 0;

    decision_mpm(state, x, y, log2_size, list);
    int count = candidate_list(state, index, list, modes);
    luma_trial *trials = malloc(sizeof(luma_trial) * MAX_LIST);
    luma_trial *skipped = malloc(sizeof(luma_trial) * MAX_LIST);

    /* Own candidates that also serve a 64x64 candidate are never stopped */
    int with64 = log2_size == 5 && state->whole64;
    int qp64 = intended_qp(enc, state->x0, state->y0);
    int exempt[MAX_LIST] = {0};
    for (int k = 0; k < count && with64 && qp64 == qp; k++)
        for (int i = 0; i < state->count64; i++)
            exempt[k] |= modes[k] == state->list64[i];

    /* Where an exempt candidate would have stopped, as the quadrant cost its 64x64
       candidate would then have taken */
    int64_t cut_cost[MAX_LIST];

    use_level(state, level, 0, log2_size);
    if (decided_size(enc, log2_size)) {
        enc->decided_plane = state->decided_luma;
        enc->decided_log2 = enc->job.decided_refs;
        enc->decided_x = x;
        enc->decided_y = y;
    }
    for (int k = 0; k < count; k++) {
        luma_trial *trial = &trials[k];
        uint64_t rate_mode = mode_bits(enc, modes[k], list);
        try_luma(enc, x, y, log2_size, modes[k], qp, 0, trial);
        uint64_t bits = trial->residual_bits + bin_bits(enc, cbf_context, trial->cbf) + rate_mode;
        int64_t cost = trial_cost(lambda, trial->sse, bits);
        work->candidates++;
        work->blocks += blocks;
        cut_cost[k] = -1;
        if (k > 0) {
            int64_t floor_cost = rate_cost(lambda, rate_mode);
            uint64_t sse;
            int b = stop_block(trial, log2_size, floor_cost, best_cost, &sse);
            if (!exempt[k] && b >= 0) {
                work->stopped += blocks - 1 - b;
                if (enc->job.early_stop)
                    cost = (int64_t)(sse << 4) + floor_cost;
            }
            if (exempt[k] && b >= 0 && b < blocks - 1) {
                work->exempt64 += blocks - 1 - b;
                cut_cost[k] = (int64_t)(sse << 4);
            }
        }
        if (cost < best_cost) {
            best_cost = cost;
            best_mode = modes[k];
            best_trial = trial;
            if (level == 0)
                state->best_skip[z] = 0;
        }

        /* The transform-skip trial follows its candidate's own trial */
        if (skip_trials == 2 || (skip_trials == 1 && k == 0)) {
            int skip_mode = modes[k];
            if (skip_trials == 1 && enc->job.ts_choice == 1)
                skip_mode = enc->rough.ts_mode[index];
            if (skip_trials == 1 && enc->job.ts_choice == 2)
                skip_mode = list[0];
            for (int i = 1; skip_trials == 1 && enc->job.ts_choice == 3 && i < count; i++)
                if (enc->rough.sad_cost[index][modes[i]] < enc->rough.sad_cost[index][skip_mode])
                    skip_mode = modes[i];
            trial = &skipped[k];
            try_luma(enc, x, y, log2_size, skip_mode, qp, 1, trial);
            bits = trial->residual_bits + bin_bits(enc, cbf_context, trial->cbf) +
                   mode_bits(enc, skip_mode, list);
            cost = trial_cost(lambda, trial->sse, bits);
            work->candidates++;
            work->blocks += blocks;
            if (cost < best_cost) {
                best_cost = cost;
                best_mode = skip_mode;
                best_trial = trial;
                state->best_skip[z] = 1;
            }
        }
    }
    state->best_mode[level][z] = best_mode;
    state->best_cost[level][z] = best_cost;
    for (int j = 0; j < size; j++)
        memcpy(&state->level_luma[level][((y & 63) + j) * CTB_SIZE + (x & 63)],
               &best_trial->recon[j * size], sizeof(uint16_t) * (size_t)size);

    /* 64x64 candidates share the trial when the quadrant runs at QG 0's QP */
    if (with64) {
        int lambda64 = luma_lambda(enc, qp64);
        luma_trial *trial = malloc(sizeof(luma_trial));
        for (int k = 0; k < state->count64; k++) {
            const luma_trial *used = trial;
            int shared = -1;
            for (int i = 0; i < count && qp64 == qp; i++)
                if (modes[i] == state->list64[k])
                    shared = i;
            if (shared >= 0) {
                used = &trials[shared];
                work->reuse64 += blocks;
            } else {
                try_luma(enc, x, y, 5, state->list64[k], qp64, 0, trial);
                work->candidates++;
                work->blocks += blocks;
            }
            uint64_t bits = used->residual_bits + bin_bits(enc, CTX_CBF_LUMA + 0, used->cbf);
            state->quadrant64[z][k] = trial_cost(lambda64, used->sse, bits);
            state->shared64[z][k] = shared >= 0;

            /* What the sum would be if the quadrant's stop cut this candidate short */
            int64_t partial = state->quadrant64[z][k];
            stopped_blocks(used, 5, 0, best_cost, &partial);
            state->truncated64[z][k] = partial;

            /* and if the shared candidate lost its exemption from the stop */
            state->unexempt64[z][k] = state->quadrant64[z][k];
            if (shared >= 0 && cut_cost[shared] >= 0)
                state->unexempt64[z][k] = cut_cost[shared];
        }
        free(trial);
    }
    enc->decided_plane = NULL;
    free(trials);
    free(skipped);
}

/* Luma of the CUs that a node has decided, copied from their levels' planes */
static void write_decided(decision_state *state, int x, int y, int log2_size)
{
    encoder *enc = state->enc;
    int size = 1 << log2_size, half = size >> 1;
    int level = log2_size - 2;
    int z = z_index((x & 63) >> log2_size, (y & 63) >> log2_size);

    if (x >= enc->width8 || y >= enc->height8)
        return;
    if (log2_size == 3)
        level = state->split[1][z] ? 0 : 1;
    else if (state->split[level][z]) {
        for (int c = 0; c < 4; c++)
            write_decided(state, x + (c & 1) * half, y + (c >> 1) * half, log2_size - 1);
        return;
    }
    for (int j = 0; j < size; j++)
        memcpy(&state->decided_luma[((y & 63) + j) * CTB_SIZE + (x & 63)],
               &state->level_luma[level][((y & 63) + j) * CTB_SIZE + (x & 63)],
               sizeof(uint16_t) * (size_t)size);
}

/* Bottom-up decision of one node; returns its cost */
static int64_t decide_node(decision_state *state, int x, int y, int log2_size)
{
    encoder *enc = state->enc;
    int size = 1 << log2_size;
    int half = size >> 1;
    int level = log2_size - 2;
    int z = z_index((x & 63) >> log2_size, (y & 63) >> log2_size);
    int lambda = luma_lambda(enc, intended_qp(enc, x, y));

    if (log2_size == 3) {
        int64_t nxn = 0;
        for (int p = 0; p < 4; p++) {
            int px = x + (p & 1) * 4, py = y + (p >> 1) * 4;
            evaluate_pu(state, px, py, 2, CTX_CBF_LUMA + 0);
            nxn += state->best_cost[0][z_index((px & 63) >> 2, (py & 63) >> 2)];
        }
        nxn += rate_cost(lambda, bin_bits(enc, CTX_PART_MODE, 0));
        nxn += level_chroma(state, x, y, 3, 0, state->best_mode[0][z_index((x & 63) >> 2,
                                                                          (y & 63) >> 2)]);
        evaluate_pu(state, x, y, 3, CTX_CBF_LUMA + 1);
        int64_t whole = state->best_cost[1][z] + rate_cost(lambda, bin_bits(enc, CTX_PART_MODE, 1));
        whole += level_chroma(state, x, y, 3, 1, state->best_mode[1][z]);
        state->split[1][z] = biased(nxn, enc->job.nxn_bias) < whole;
        if (decided_size(enc, 3))
            write_decided(state, x, y, 3);
        return state->split[1][z] ? nxn : whole;
    }

    int inside = x + size <= enc->width8 && y + size <= enc->height8;
    int64_t children = 0;
    for (int c = 0; c < 4; c++) {
        int cx = x + (c & 1) * half, cy = y + (c >> 1) * half;
        if (cx < enc->width8 && cy < enc->height8)
            children += decide_node(state, cx, cy, log2_size - 1);
    }
    if (!inside) {
        state->split[level][z] = 1;
        if (decided_size(enc, log2_size) && log2_size >= enc->job.decided_refs)
            write_decided(state, x, y, log2_size);
        return children;
    }

    children += rate_cost(lambda, split_bits(state, x, y, log2_size, 1));
    evaluate_pu(state, x, y, log2_size, CTX_CBF_LUMA + 1);
    int64_t chroma = level_chroma(state, x, y, log2_size, level, state->best_mode[level][z]);
    int64_t own = state->best_cost[level][z] + chroma +
                  rate_cost(lambda, split_bits(state, x, y, log2_size, 0));
    if (log2_size == 5)
        state->chroma32[z] = chroma;
    state->split[level][z] = biased(children, enc->job.split_bias) < own;
    if (decided_size(enc, log2_size) && log2_size >= enc->job.decided_refs)
        write_decided(state, x, y, log2_size);
    return state->split[level][z] ? children : own;
}

/* The 64x64 CU against the four quadrants, with the candidates that the
   between-quadrant drop leaves when asked */
static void choose_ctu64(decision_state *state, int64_t (*costs)[MAX_LIST], const int *dropped,
                         int *choose, int *mode)
{
    encoder *enc = state->enc;
    int x0 = state->x0, y0 = state->y0;
    int lambda = luma_lambda(enc, intended_qp(enc, x0, y0));
    int list[3];
    int64_t best = INT64_MAX, quadrants = 0, chroma = 0;

    mpm_list(decision_neighbour(state, x0, y0, x0 - 1, y0, 6), 1, list);
    *mode = state->list64[0];
    for (int k = 0; k < state->count64; k++) {
        if (dropped && dropped[k])
            continue;
        int64_t cost = rate_cost(lambda, mode_bits(enc, state->list64[k], list));
        for (int q = 0; q < 4; q++)
            cost += costs[q][k];
        if (cost < best) {
            best = cost;
            *mode = state->list64[k];
        }
    }
    for (int q = 0; q < 4; q++) {
        quadrants += state->quadrant_cost[q];
        chroma += state->chroma32[q];
    }

    /* The chroma syntax of the 64x64 CU is coded once, not once per quadrant */
    if (enc->job.split_chroma == 4)
        chroma = state->chroma32[0];
    if (best == INT64_MAX) {
        *choose = 0;
        return;
    }
    int64_t own = best + chroma + rate_cost(lambda, split_bits(state, x0, y0, 6, 0));
    int64_t split = quadrants + rate_cost(lambda, split_bits(state, x0, y0, 6, 1));
    *choose = !(biased(split, enc->job.split_bias) < own);
}

/* The 64x64 CU as the reconstruction pass codes it, four 32x32 TUs in z-order that
   predict from the ones before them, with its own chroma when the split decisions count
   chroma. The model uses it to measure what the 64x64 reuse costs. */
static void choose_exact64(decision_state *state)
{
    encoder *enc = state->enc;
    int x0 = state->x0, y0 = state->y0;
    int qp64 = intended_qp(enc, x0, y0);
    int lambda = lambda_q8(qp64, enc->bit_depth);
    int list[3];
    int64_t best = INT64_MAX, quadrants = 0, chroma = 0;
    luma_trial *trial = malloc(sizeof(luma_trial));

    mpm_list(decision_neighbour(state, x0, y0, x0 - 1, y0, 6), 1, list);
    enc->decided_plane = NULL;
    enc->level_plane[0] = state->plane64;
    enc->level_plane[1] = enc->level_plane[2] = NULL;
    enc->level_log2 = CTB_LOG2;
    state->mode64 = state->list64[0];
    for (int k = 0; k < state->count64; k++) {
        int64_t cost = rate_cost(lambda, mode_bits(enc, state->list64[k], list));
        for (int t = 0; t < 4; t++) {
            int tx = x0 + (t & 1) * 32, ty = y0 + (t >> 1) * 32;
            try_luma(enc, tx, ty, 5, state->list64[k], qp64, 0, trial);
            cost += trial_cost(lambda, trial->sse,
                               trial->residual_bits + bin_bits(enc, CTX_CBF_LUMA + 0, trial->cbf));
            for (int j = 0; j < 32; j++)
                memcpy(&state->plane64[((ty & 63) + j) * CTB_SIZE + (tx & 63)],
                       &trial->recon[j * 32], sizeof(uint16_t) * 32);
        }
        if (cost < best) {
            best = cost;
            state->mode64 = state->list64[k];
        }
    }
    free(trial);

    /* Its chroma TUs also predict from the ones before them, so every trial writes them */
    state->chroma64 = -1;
    if (enc->job.split_chroma && best != INT64_MAX) {
        uint16_t *planes[2] = {state->chroma_plane64[0], state->chroma_plane64[1]};
        int count = enc->job.split_chroma == 2 ? 5 : 1;
        enc->level_plane[0] = NULL;
        enc->level_plane[1] = state->chroma_plane64[0];
        enc->level_plane[2] = state->chroma_plane64[1];
        chroma = INT64_MAX;
        for (int k = 0; k < count; k++) {
            int64_t cost = chroma_trial(enc, x0, y0, 6, state->mode64, chroma_order[k], planes);
            if (cost < chroma) {
                chroma = cost;
                state->chroma64 = chroma_order[k];
            }
        }
    }
    for (int c = 0; c < 3; c++)
        enc->level_plane[c] = NULL;

    for (int q = 0; q < 4; q++)
        quadrants += state->quadrant_cost[q];
    if (best == INT64_MAX) {
        state->choose64 = 0;
        return;
    }
    int64_t own = best + chroma + rate_cost(lambda, split_bits(state, x0, y0, 6, 0));
    int64_t split = quadrants + rate_cost(lambda, split_bits(state, x0, y0, 6, 1));
    state->choose64 = !(split < own);
}

/* Between quadrants a 64x64 candidate is dropped once its running sum, its mode
   rate and the unsplit flag pass the quadrants' costs so far and the split flag */
static void drop_ctu64(decision_state *state, int *dropped)
{
    encoder *enc = state->enc;
    int x0 = state->x0, y0 = state->y0;
    int lambda = lambda_q8(intended_qp(enc, x0, y0), enc->bit_depth);
    int list[3];
    int64_t own_fixed = rate_cost(lambda, split_bits(state, x0, y0, 6, 0));
    int64_t split_fixed = rate_cost(lambda, split_bits(state, x0, y0, 6, 1));

    mpm_list(decision_neighbour(state, x0, y0, x0 - 1, y0, 6), 1, list);
    for (int k = 0; k < state->count64; k++) {
        int64_t running = rate_cost(lambda, mode_bits(enc, state->list64[k], list)) + own_fixed;
        int64_t alternative = split_fixed;
        dropped[k] = 0;
        for (int q = 0; q < 3 && !dropped[k]; q++) {
            running += state->quadrant64[q][k] + state->chroma32[q];
            alternative += state->quadrant_cost[q];
            if (running > alternative) {
                dropped[k] = 1;
                for (int later = q + 1; later < 4; later++)
                    if (!state->shared64[later][k])
                        enc->work.dropped64 += 64;
            }
        }
    }
}

/* The quadrants' own partition that a winning 64x64 CU discards: its CUs and NxN CUs,
   and the TBs of quadrant 2 in the small lane (4x4 and 8x8) and the large lane */
static void count_discarded(decision_state *state, int x, int y, int log2_size, int quadrant)
{
    encoder *enc = state->enc;
    work_count *work = &enc->work;
    int half = 1 << (log2_size - 1);
    int z = z_index((x & 63) >> log2_size, (y & 63) >> log2_size);

    if (x >= enc->width8 || y >= enc->height8)
        return;
    if (log2_size > 3 && state->split[log2_size - 2][z]) {
        for (int c = 0; c < 4; c++)
            count_discarded(state, x + (c & 1) * half, y + (c >> 1) * half, log2_size - 1,
                            quadrant);
        return;
    }
    int nxn = log2_size == 3 && state->split[1][z];
    work->spec_cus++;
    work->spec_nxn += nxn;
    if (quadrant != 2)
        return;
    /* Luma TBs, then the two chroma TBs of half the size */
    if (log2_size <= 3)
        work->spec_small += nxn ? 4 : 1;
    else
        work->spec_large++;
    if (log2_size - 1 <= 3)
        work->spec_small += 2;
    else
        work->spec_large += 2;
}

static void emit_cu(encoder *enc, int x, int y, int log2_size, int nxn, const int *modes,
                    const int *skips)
{
    cu_decision *cu = &enc->decision.cu[enc->decision.cu_count++];

    memset(cu, 0, sizeof(*cu));
    cu->x = x;
    cu->y = y;
    cu->log2_size = log2_size;
    cu->nxn = nxn;
    for (int p = 0; p < (nxn ? 4 : 1); p++) {
        cu->luma_mode[p] = modes[p];
        cu->transform_skip[p] = nxn ? skips[p] : 0;
    }
    cu->chroma_index = 4;
}

static void emit_node(decision_state *state, int x, int y, int log2_size)
{
    encoder *enc = state->enc;
    int half = 1 << (log2_size - 1);
    int z = z_index((x & 63) >> log2_size, (y & 63) >> log2_size);

    if (x >= enc->width8 || y >= enc->height8)
        return;
    if (log2_size == 6 && state->choose64) {
        emit_cu(enc, x, y, 6, 0, &state->mode64, NULL);
        return;
    }
    if (log2_size == 3) {
        int modes[4], skips[4];
        int nxn = state->split[1][z];
        for (int p = 0; p < 4; p++) {
            int px = x + (p & 1) * 4, py = y + (p >> 1) * 4;
            int z4 = z_index((px & 63) >> 2, (py & 63) >> 2);
            modes[p] = nxn ? state->best_mode[0][z4] : state->best_mode[1][z];
            skips[p] = state->best_skip[z4];
        }
        emit_cu(enc, x, y, 3, nxn, modes, skips);
        return;
    }
    if (log2_size == 6 || state->split[log2_size - 2][z]) {
        emit_node(state, x, y, log2_size - 1);
        emit_node(state, x + half, y, log2_size - 1);
        emit_node(state, x, y + half, log2_size - 1);
        emit_node(state, x + half, y + half, log2_size - 1);
        return;
    }
    emit_cu(enc, x, y, log2_size, 0, &state->best_mode[log2_size - 2][z], NULL);
}

/* Chroma: DM, planar, vertical, horizontal, DC on the decided CU. With the level
   chroma built, a CU reads the chroma plane of the level it was decided at. */
static void decide_chroma(decision_state *state, cu_decision *cu)
{
    const int *order = chroma_order;
    encoder *enc = state->enc;
    int64_t best = INT64_MAX;

    int level = cu->log2_size == 6 ? 3 : cu->nxn ? 0 : cu->log2_size - 2;

    /* A CU whose chroma mode was chosen inside the split decisions keeps it */
    if (enc->job.split_chroma == 2 && cu->log2_size < 6) {
        cu->chroma_index = state->chroma_choice[level][z_index((cu->x & 63) >> cu->log2_size,
                                                               (cu->y & 63) >> cu->log2_size)];
        return;
    }
    if (enc->job.split_chroma == 2 && state->chroma64 >= 0) {
        cu->chroma_index = state->chroma64;
        return;
    }

    /* Split chroma 3 counts DM in the split decisions but decides on source samples */
    use_level(state, level, 1, cu->log2_size == 6 ? 5 : cu->log2_size);
    if (!enc->job.split_chroma || enc->job.split_chroma >= 3)
        enc->level_plane[1] = enc->level_plane[2] = NULL;
    for (int k = 0; k < 5; k++) {
        int64_t cost = chroma_trial(enc, cu->x, cu->y, cu->log2_size, cu->luma_mode[0], order[k],
                                    NULL);
        if (cost < best) {
            best = cost;
            cu->chroma_index = order[k];
        }
    }
}

/* A 64x64 candidate shares a quadrant's trial when it is a kept candidate of the
   quadrant's 32x32 PU and the quadrant runs at QG 0's QP */
static int shared_in_quadrant(const decision_state *state, int quadrant, int mode)
{
    const encoder *enc = state->enc;
    int x = state->x0 + (quadrant & 1) * 32, y = state->y0 + (quadrant >> 1) * 32;

    return intended_qp(enc, x, y) == intended_qp(enc, state->x0, state->y0) &&
           kept_candidate(state, level_base[3] + quadrant, mode);
}

/* Worst-case stage-2 cycles of a CTU at one rank and 64x64 rule, with 'mpm' added MPMs in
   every PU. Every PU inside the picture has the same number of rough candidates, so only
   the 32x32 and 64x64 lists matter. An MPM counts wherever the rough list could lack it. */
static int plan_cycles(const work_plan_input *in, int mpm, int rank, int shared64_only)
{
    int kept = in->rdo_candidates < rank ? in->rdo_candidates : rank;
    int whole64 = in->width == CTB_SIZE && in->height == CTB_SIZE;
    int blocks = 0;

    for (int log2_size = 2; log2_size <= 5; log2_size++) {
        int size = 1 << log2_size;
        blocks += (kept + mpm) * (in->width / size) * (in->height / size) << (2 * log2_size - 4);
    }
    for (int q = 0; q < 4 && whole64 && !shared64_only; q++) {
        for (int k = 0; k < kept; k++) {
            int shared = 0;
            for (int j = 0; j < kept; j++)
                shared |= !in->qp_differs[q] && in->list32[q][j] == in->list64[k];
            if (!shared)
                blocks += 64;
        }
        if (in->mpm64)
            blocks += 64 * mpm;
    }

    int luma_blocks = (in->width / 4) * (in->height / 4);
    int chroma_blocks = (in->width / 8) * (in->height / 8);
    if (in->transform_skip)
        blocks += luma_blocks;
    blocks += 10 * chroma_blocks;
    blocks += luma_blocks + 2 * chroma_blocks;
    return blocks + WORK_CHAIN_CYCLES;
}

/* Drops candidates for the whole CTU until the plan fits the budget, or nothing is left:
   the added MPMs, then ranks 3 and above, then the 64x64 candidates that some quadrant
   lacks, then rank 2 */
void plan_work_limit(const work_plan_input *in, work_plan *plan)
{
    int budget = in->budget ? in->budget : WORK_BUDGET_DEFAULT;

    plan->mpm = in->mpm_candidates;
    plan->rank = MAX_CANDIDATES;
    plan->shared64_only = 0;
    plan->steps = 0;
    plan->cycles = plan_cycles(in, plan->mpm, plan->rank, 0);
    int first = plan->cycles;
    for (int step = 1; step <= 4 && plan->cycles > budget && in->work_limit; step++) {
        if (step == 1)
            plan->mpm = 0;
        if (step == 2 && plan->rank > 2)
            plan->rank = 2;
        if (step == 3)
            plan->shared64_only = 1;
        if (step == 4)
            plan->rank = 1;
        plan->cycles = plan_cycles(in, plan->mpm, plan->rank, plan->shared64_only);
        plan->steps = step;
    }
    plan->removed = first - plan->cycles;
}

static void plan_work(decision_state *state)
{
    encoder *enc = state->enc;
    work_plan_input in;
    work_plan plan;
    int qp0 = intended_qp(enc, state->x0, state->y0);

    memset(&in, 0, sizeof(in));
    in.rdo_candidates = enc->rough.count[PU_64];
    in.width = enc->width8 - state->x0 < CTB_SIZE ? enc->width8 - state->x0 : CTB_SIZE;
    in.height = enc->height8 - state->y0 < CTB_SIZE ? enc->height8 - state->y0 : CTB_SIZE;
    for (int q = 0; q < 4; q++) {
        int x = state->x0 + (q & 1) * 32, y = state->y0 + (q >> 1) * 32;
        in.qp_differs[q] = intended_qp(enc, x, y) != qp0;
        for (int k = 0; k < MAX_CANDIDATES; k++)
            in.list32[q][k] = enc->rough.mode[level_base[3] + q][k];
    }
    for (int k = 0; k < MAX_CANDIDATES; k++)
        in.list64[k] = enc->rough.mode[PU_64][k];
    in.transform_skip = enc->job.transform_skip;
    in.budget = enc->job.work_budget;
    in.work_limit = enc->job.work_limit;
    in.mpm_candidates = enc->job.mpm_candidates;
    in.mpm64 = !enc->job.mpm_skip64;

    plan_work_limit(&in, &plan);
    state->mpm = plan.mpm;
    state->rank = plan.rank;
    state->shared64_only = plan.shared64_only;
    enc->work.plan = plan.cycles;
    enc->work.plan_steps = plan.steps;
    enc->work.plan_removed = plan.removed;
}

/* Work plan of a CTU that rate control marked minimal: stage 2 plans every CTU before it
   starts it, whether or not the CTU is decided */
void plan_minimal_ctu(encoder *enc)
{
    decision_state *state = calloc(1, sizeof(decision_state));

    state->enc = enc;
    state->x0 = enc->ctu_x << CTB_LOG2;
    state->y0 = enc->ctu_y << CTB_LOG2;
    plan_work(state);
    free(state);
}

void fine_decide(encoder *enc)
{
    decision_state *state = calloc(1, sizeof(decision_state));
    int mpm64[3];

    state->enc = enc;
    state->chroma64 = -1;
    state->x0 = enc->ctu_x << CTB_LOG2;
    state->y0 = enc->ctu_y << CTB_LOG2;
    state->whole64 = state->x0 + CTB_SIZE <= enc->width8 && state->y0 + CTB_SIZE <= enc->height8;
    plan_work(state);
    mpm_list(decision_neighbour(state, state->x0, state->y0, state->x0 - 1, state->y0, 6), 1,
             mpm64);
    state->count64 = candidate_list(state, PU_64, mpm64, state->list64);

    /* After the plan's second step only the 64x64 candidates that every quadrant shares run */
    if (state->shared64_only) {
        int kept = 0;
        for (int k = 0; k < state->count64; k++) {
            int everywhere = 1;
            for (int q = 0; q < 4; q++)
                everywhere &= shared_in_quadrant(state, q, state->list64[k]);
            if (everywhere)
                state->list64[kept++] = state->list64[k];
        }
        state->count64 = kept;
    }

    /* Luma, quadrant by quadrant */
    for (int q = 0; q < 4; q++) {
        int x = state->x0 + (q & 1) * 32, y = state->y0 + (q >> 1) * 32;
        if (x < enc->width8 && y < enc->height8)
            state->quadrant_cost[q] = decide_node(state, x, y, 5);
    }
    if (state->whole64) {
        int dropped[MAX_LIST], choose, mode;
        choose_ctu64(state, state->quadrant64, NULL, &state->choose64, &state->mode64);
        choose_ctu64(state, state->truncated64, NULL, &choose, &mode);
        enc->work.truncated64 = choose != state->choose64 || (choose && mode != state->mode64);
        choose_ctu64(state, state->unexempt64, NULL, &choose, &mode);
        enc->work.unexempt64 = choose != state->choose64 || (choose && mode != state->mode64);
        drop_ctu64(state, dropped);
        choose_ctu64(state, state->quadrant64, dropped, &choose, &mode);
        enc->work.changed64 = choose != state->choose64 || (choose && mode != state->mode64);
        if (enc->job.drop64) {
            state->choose64 = choose;
            state->mode64 = mode;
        }
        if (enc->job.exact64)
            choose_exact64(state);
    }

    if (state->choose64) {
        enc->work.spec_cus = 0;
        for (int q = 0; q < 4; q++)
            count_discarded(state, state->x0 + (q & 1) * 32, state->y0 + (q >> 1) * 32, 5, q);
    } else {
        enc->work.spec_cus = -1;
    }

    enc->decision.cu_count = 0;
    emit_node(state, state->x0, state->y0, CTB_LOG2);

    for (int i = 0; i < enc->decision.cu_count; i++)
        decide_chroma(state, &enc->decision.cu[i]);
    for (int c = 0; c < 3; c++)
        enc->level_plane[c] = NULL;
    free(state);
}
