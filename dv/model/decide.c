/* Fine mode decision: the decision pass and the chroma decision */
#include <string.h>
#include "model.h"

typedef struct luma_trial {
    uint64_t sse;
    uint64_t residual_bits;
    int cbf;
} luma_trial;

typedef struct decision_state {
    encoder *enc;
    int x0;
    int y0;
    int best_mode[4][256];
    int64_t best_cost[4][256];
    int split[4][256];
    int64_t quadrant64[4][MAX_CANDIDATES];
    int whole64;
    int choose64;
    int mode64;
} decision_state;

static const int level_base[4] = {0, 256, 320, 336};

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
    bin_sink sink = {NULL, (uint8_t *)enc->estimate_contexts, 1, 0};

    code_residual(&sink, levels, log2_size, component, scan_index, enc->job.sign_hiding,
                  enc->job.transform_skip, 0);
    return sink.bits_q15;
}

static luma_trial try_luma(encoder *enc, int x, int y, int log2_size, int mode, int qp)
{
    int16_t levels[1024];
    int scan_index = scan_index_for(log2_size, 0, mode);
    luma_trial trial = {0, 0, 0};
    block_result result = code_block(enc, 0, x, y, log2_size, mode, component_qp(enc, qp, 0),
                                     REFS_DECISION, x, y, scan_index, levels, NULL, 0);

    trial.sse = result.sse;
    trial.cbf = result.nonzero > 0;
    if (trial.cbf)
        trial.residual_bits = residual_bits(enc, levels, log2_size, 0, scan_index);
    return trial;
}

uint64_t mode_bits(const encoder *enc, int mode, const int *list)
{
    bin_sink sink = {NULL, (uint8_t *)enc->estimate_contexts, 1, 0};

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

/* Candidates of one PU of 4x4 to 16x16, or of a 32x32 PU with the 64x64 candidates */
static void evaluate_pu(decision_state *state, int x, int y, int log2_size, int cbf_context)
{
    encoder *enc = state->enc;
    const rough_result *rough = &enc->rough;
    int index = pu_index(log2_size, x, y);
    int qp = intended_qp(enc, x, y);
    int lambda = lambda_q8(qp, enc->bit_depth);
    int z = z_index((x & 63) >> log2_size, (y & 63) >> log2_size);
    int list[3];
    int64_t best_cost = INT64_MAX;
    int best_mode = rough->mode[index][0];

    decision_mpm(state, x, y, log2_size, list);

    /* 64x64 candidates share the trial when the quadrant runs at QG 0's QP */
    int with64 = log2_size == 5 && state->whole64;
    int qp64 = intended_qp(enc, state->x0, state->y0);
    int lambda64 = lambda_q8(qp64, enc->bit_depth);
    int quadrant = z;
    luma_trial shared[NUM_MODES];
    uint8_t tried[NUM_MODES] = {0};

    for (int k = 0; k < rough->count[index]; k++) {
        int mode = rough->mode[index][k];
        luma_trial trial = try_luma(enc, x, y, log2_size, mode, qp);
        uint64_t bits = trial.residual_bits + bin_bits(enc, cbf_context, trial.cbf) +
                        mode_bits(enc, mode, list);
        int64_t cost = trial_cost(lambda, trial.sse, bits);
        shared[mode] = trial;
        tried[mode] = 1;
        if (cost < best_cost) {
            best_cost = cost;
            best_mode = mode;
        }
    }
    state->best_mode[log2_size - 2][z] = best_mode;
    state->best_cost[log2_size - 2][z] = best_cost;

    if (!with64)
        return;
    for (int k = 0; k < rough->count[PU_64]; k++) {
        int mode = rough->mode[PU_64][k];
        luma_trial trial;
        if (qp64 == qp && tried[mode]) {
            trial = shared[mode];
        } else {
            trial = try_luma(enc, x, y, 5, mode, qp64);
            if (qp64 == qp) {
                shared[mode] = trial;
                tried[mode] = 1;
            }
        }
        uint64_t bits = trial.residual_bits + bin_bits(enc, CTX_CBF_LUMA + 0, trial.cbf);
        state->quadrant64[quadrant][k] = trial_cost(lambda64, trial.sse, bits);
    }
}

/* Bottom-up decision of one node; returns its cost */
static int64_t decide_node(decision_state *state, int x, int y, int log2_size)
{
    encoder *enc = state->enc;
    int size = 1 << log2_size;
    int half = size >> 1;
    int z = z_index((x & 63) >> log2_size, (y & 63) >> log2_size);
    int lambda = lambda_q8(intended_qp(enc, x, y), enc->bit_depth);

    if (log2_size == 3) {
        int64_t nxn = 0;
        for (int p = 0; p < 4; p++) {
            int px = x + (p & 1) * 4, py = y + (p >> 1) * 4;
            evaluate_pu(state, px, py, 2, CTX_CBF_LUMA + 0);
            nxn += state->best_cost[0][z_index((px & 63) >> 2, (py & 63) >> 2)];
        }
        nxn += rate_cost(lambda, bin_bits(enc, CTX_PART_MODE, 0));
        evaluate_pu(state, x, y, 3, CTX_CBF_LUMA + 1);
        int64_t whole = state->best_cost[1][z] + rate_cost(lambda, bin_bits(enc, CTX_PART_MODE, 1));
        state->split[1][z] = nxn < whole;
        return nxn < whole ? nxn : whole;
    }

    int inside = x + size <= enc->width8 && y + size <= enc->height8;
    int64_t children = 0;
    for (int c = 0; c < 4; c++) {
        int cx = x + (c & 1) * half, cy = y + (c >> 1) * half;
        if (cx < enc->width8 && cy < enc->height8)
            children += decide_node(state, cx, cy, log2_size - 1);
    }
    if (!inside) {
        state->split[log2_size - 2][z] = 1;
        return children;
    }

    children += rate_cost(lambda, split_bits(state, x, y, log2_size, 1));
    evaluate_pu(state, x, y, log2_size, CTX_CBF_LUMA + 1);
    int64_t own = state->best_cost[log2_size - 2][z] +
                  rate_cost(lambda, split_bits(state, x, y, log2_size, 0));
    state->split[log2_size - 2][z] = children < own;
    return children < own ? children : own;
}

static void decide_ctu64(decision_state *state, int64_t quadrants)
{
    encoder *enc = state->enc;
    int x0 = state->x0, y0 = state->y0;
    int lambda = lambda_q8(intended_qp(enc, x0, y0), enc->bit_depth);
    int list[3];
    int64_t best = INT64_MAX;

    mpm_list(decision_neighbour(state, x0, y0, x0 - 1, y0, 6), 1, list);
    for (int k = 0; k < enc->rough.count[PU_64]; k++) {
        int mode = enc->rough.mode[PU_64][k];
        int64_t cost = rate_cost(lambda, mode_bits(enc, mode, list));
        for (int q = 0; q < 4; q++)
            cost += state->quadrant64[q][k];
        if (cost < best) {
            best = cost;
            state->mode64 = mode;
        }
    }
    int64_t own = best + rate_cost(lambda, split_bits(state, x0, y0, 6, 0));
    int64_t split = quadrants + rate_cost(lambda, split_bits(state, x0, y0, 6, 1));
    state->choose64 = !(split < own);
}

static void emit_cu(encoder *enc, int x, int y, int log2_size, int nxn, const int *modes)
{
    cu_decision *cu = &enc->decision.cu[enc->decision.cu_count++];

    memset(cu, 0, sizeof(*cu));
    cu->x = x;
    cu->y = y;
    cu->log2_size = log2_size;
    cu->nxn = nxn;
    for (int p = 0; p < (nxn ? 4 : 1); p++)
        cu->luma_mode[p] = modes[p];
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
        emit_cu(enc, x, y, 6, 0, &state->mode64);
        return;
    }
    if (log2_size == 3) {
        int modes[4];
        int nxn = state->split[1][z];
        for (int p = 0; p < 4; p++) {
            int px = x + (p & 1) * 4, py = y + (p >> 1) * 4;
            modes[p] = nxn ? state->best_mode[0][z_index((px & 63) >> 2, (py & 63) >> 2)]
                           : state->best_mode[1][z];
        }
        emit_cu(enc, x, y, 3, nxn, modes);
        return;
    }
    if (log2_size == 6 || state->split[log2_size - 2][z]) {
        emit_node(state, x, y, log2_size - 1);
        emit_node(state, x + half, y, log2_size - 1);
        emit_node(state, x, y + half, log2_size - 1);
        emit_node(state, x + half, y + half, log2_size - 1);
        return;
    }
    emit_cu(enc, x, y, log2_size, 0, &state->best_mode[log2_size - 2][z]);
}

/* Chroma: DM, planar, vertical, horizontal, DC on the decided CU */
static void decide_chroma(encoder *enc, cu_decision *cu)
{
    static const int order[5] = {4, 0, 1, 2, 3};
    int lambda = lambda_q8(intended_qp(enc, cu->x, cu->y), enc->bit_depth);
    int qp = intended_qp(enc, cu->x, cu->y);
    int blocks = cu->log2_size == 6 ? 4 : 1;
    int log2_chroma = cu->log2_size == 6 ? 4 : cu->log2_size - 1;
    int64_t best = INT64_MAX;

    for (int k = 0; k < 5; k++) {
        int chroma_mode = chroma_mode_from(order[k], cu->luma_mode[0]);
        bin_sink sink = {NULL, enc->estimate_contexts, 1, 0};
        uint64_t sse = 0;

        code_chroma_index(&sink, order[k]);
        uint64_t bits = sink.bits_q15;
        for (int component = 1; component < 3; component++) {
            int cbf[4] = {0, 0, 0, 0}, any = 0;
            for (int t = 0; t < blocks; t++) {
                int lx = cu->x + (blocks == 4 ? (t & 1) * 32 : 0);
                int ly = cu->y + (blocks == 4 ? (t >> 1) * 32 : 0);
                int16_t levels[1024];
                int scan_index = scan_index_for(log2_chroma, component, chroma_mode);
                block_result result = code_block(enc, component, lx / 2, ly / 2, log2_chroma,
                                                 chroma_mode, component_qp(enc, qp, component),
                                                 REFS_DECISION, lx, ly, scan_index, levels, NULL, 0);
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
        int64_t cost = trial_cost(lambda, sse, bits);
        if (cost < best) {
            best = cost;
            cu->chroma_index = order[k];
        }
    }
}

void fine_decide(encoder *enc)
{
    decision_state state;
    int64_t quadrants = 0;

    memset(&state, 0, sizeof(state));
    state.enc = enc;
    state.x0 = enc->ctu_x << CTB_LOG2;
    state.y0 = enc->ctu_y << CTB_LOG2;
    state.whole64 = state.x0 + CTB_SIZE <= enc->width8 && state.y0 + CTB_SIZE <= enc->height8;

    /* Luma, quadrant by quadrant */
    for (int q = 0; q < 4; q++) {
        int x = state.x0 + (q & 1) * 32, y = state.y0 + (q >> 1) * 32;
        if (x < enc->width8 && y < enc->height8)
            quadrants += decide_node(&state, x, y, 5);
    }
    if (state.whole64)
        decide_ctu64(&state, quadrants);

    enc->decision.cu_count = 0;
    emit_node(&state, state.x0, state.y0, CTB_LOG2);

    for (int i = 0; i < enc->decision.cu_count; i++)
        decide_chroma(enc, &enc->decision.cu[i]);
}
