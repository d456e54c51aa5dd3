/* Rough mode decision on source samples */
#include <stdlib.h>
#include <string.h>
#include "model.h"

static const int level_base[4] = {0, 256, 320, 336};

static int pu_index(int log2_size, int column, int row)
{
    return level_base[log2_size - 2] + z_index(column, row);
}

static void z_position(int z, int *column, int *row)
{
    *column = 0;
    *row = 0;
    for (int bit = 0; bit < 4; bit++) {
        *column |= ((z >> (2 * bit)) & 1) << bit;
        *row |= ((z >> (2 * bit + 1)) & 1) << bit;
    }
}

static uint32_t hadamard4(const int32_t *difference, int stride)
{
    int32_t m[16], t[16];
    uint32_t sum = 0;

    for (int j = 0; j < 4; j++) {
        const int32_t *d = difference + j * stride;
        int32_t a = d[0] + d[3], b = d[1] + d[2], c = d[1] - d[2], e = d[0] - d[3];
        m[j * 4 + 0] = a + b;
        m[j * 4 + 1] = a - b;
        m[j * 4 + 2] = e + c;
        m[j * 4 + 3] = e - c;
    }
    for (int i = 0; i < 4; i++) {
        int32_t a = m[i] + m[12 + i], b = m[4 + i] + m[8 + i];
        int32_t c = m[4 + i] - m[8 + i], e = m[i] - m[12 + i];
        t[i] = a + b;
        t[4 + i] = a - b;
        t[8 + i] = e + c;
        t[12 + i] = e - c;
    }
    for (int i = 0; i < 16; i++)
        sum += (uint32_t)abs(t[i]);
    return (sum + 1) >> 1;
}

static void butterfly8(int32_t *v, int step)
{
    int32_t a[8], b[8];

    for (int i = 0; i < 4; i++) {
        a[i] = v[i * step] + v[(i + 4) * step];
        a[i + 4] = v[i * step] - v[(i + 4) * step];
    }
    for (int h = 0; h < 8; h += 4) {
        b[h] = a[h] + a[h + 2];
        b[h + 1] = a[h + 1] + a[h + 3];
        b[h + 2] = a[h] - a[h + 2];
        b[h + 3] = a[h + 1] - a[h + 3];
    }
    for (int i = 0; i < 8; i += 2) {
        v[i * step] = b[i] + b[i + 1];
        v[(i + 1) * step] = b[i] - b[i + 1];
    }
}

static uint32_t hadamard8(const int32_t *difference, int stride)
{
    int32_t m[64];
    uint32_t sum = 0;

    for (int j = 0; j < 8; j++)
        for (int i = 0; i < 8; i++)
            m[j * 8 + i] = difference[j * stride + i];
    for (int j = 0; j < 8; j++)
        butterfly8(m + j * 8, 1);
    for (int i = 0; i < 8; i++)
        butterfly8(m + i, 8);
    for (int i = 0; i < 64; i++)
        sum += (uint32_t)abs(m[i]);
    return (sum + 2) >> 2;
}

static uint32_t block_satd(const int32_t *difference, int log2_size, int largest4)
{
    int size = 1 << log2_size;
    uint32_t sum = 0;

    if (log2_size == 2)
        return hadamard4(difference, 4);
    if (log2_size <= largest4) {
        for (int j = 0; j < size; j += 4)
            for (int i = 0; i < size; i += 4)
                sum += hadamard4(difference + j * size + i, size);
        return sum;
    }
    for (int j = 0; j < size; j += 8)
        for (int i = 0; i < size; i += 8)
            sum += hadamard8(difference + j * size + i, size);
    return sum;
}

static int rough_mode_bits(const encoder *enc, int mode, const int *list)
{
    int digits = enc->job.rough_bits ? enc->job.rough_bits : 236;

    if (mode == list[0])
        return digits / 100;
    if (mode == list[1] || mode == list[2])
        return digits / 10 % 10;
    return digits % 10;
}

/* The model can weigh the mode bits differently, in quarters; the block's weight is 4 */
static uint32_t rough_rate(const encoder *enc, int sqrt_lambda, int mode, const int *list)
{
    int weight = enc->job.rough_weight ? enc->job.rough_weight : 4;

    return (uint32_t)(((int64_t)sqrt_lambda * rough_mode_bits(enc, mode, list) * weight + 512) >> 10);
}

static int next_to_kept(const uint8_t *taken, int mode)
{
    if (mode < 2)
        return 0;
    return (mode > 2 && taken[mode - 1]) || (mode < NUM_MODES - 1 && taken[mode + 1]);
}

static void keep_candidates(const encoder *enc, rough_result *rough, int index,
                            const uint32_t *cost, int keep)
{
    uint8_t taken[NUM_MODES] = {0};
    uint8_t passed[NUM_MODES] = {0};

    rough->count[index] = keep;
    for (int k = 0; k < keep; k++) {
        int best = -1;
        for (int m = 0; m < NUM_MODES; m++)
            if (!taken[m] && !passed[m] && (best < 0 || cost[m] < cost[best]))
                best = m;

        /* Pass over a mode next to a kept one while another mode is left */
        while (enc->job.rough_spread && k > 0 && next_to_kept(taken, best)) {
            passed[best] = 1;
            int other = -1;
            for (int m = 0; m < NUM_MODES; m++)
                if (!taken[m] && !passed[m] && (other < 0 || cost[m] < cost[other]))
                    other = m;
            if (other < 0)
                break;
            best = other;
        }
        taken[best] = 1;
        rough->mode[index][k] = best;
        rough->cost[index][k] = cost[best];
    }
    if (enc->job.rough_planar && keep > 1 && !taken[0]) {
        taken[rough->mode[index][keep - 1]] = 0;
        taken[0] = 1;
        rough->mode[index][keep - 1] = 0;
        rough->cost[index][keep - 1] = cost[0];
    }
    rough->best[index] = rough->mode[index][0];

    /* The next mode in rank, for the model's filled lists */
    rough->spare[index] = -1;
    for (int m = 0; m < NUM_MODES; m++)
        if (!taken[m] && (rough->spare[index] < 0 || cost[m] < cost[rough->spare[index]]))
            rough->spare[index] = m;
}

static void rough_pu(encoder *enc, int log2_size, int column, int row,
                     uint32_t satd32[4][NUM_MODES])
{
    rough_result *rough = &enc->rough;
    int size = 1 << log2_size;
    int grid = CTB_SIZE >> log2_size;
    int x0 = enc->ctu_x << CTB_LOG2, y0 = enc->ctu_y << CTB_LOG2;
    int x = x0 + column * size, y = y0 + row * size;
    int index = pu_index(log2_size, column, row);
    int32_t references[4 * 32 + 1], filtered[4 * 32 + 1];
    int32_t prediction[1024], difference[1024];
    uint32_t cost[NUM_MODES];
    int strong = 0, left, above, list[3];
    int sqrt_lambda = sqrt_lambda_q8(enc->job.qp, enc->bit_depth);
    const plane *source = &enc->source[0];

    build_references(enc, 0, x, y, log2_size, REFS_SOURCE, x, y, references);
    if (log2_size > 2 && !enc->job.rough_unfiltered)
        filter_references(references, log2_size, enc->bit_depth, filtered, &strong);
    else
        memcpy(filtered, references, sizeof(filtered));

    /* Neighbours at the same PU size. A neighbour position outside the picture is
       unavailable, as in H.265 6.4.1, which only matters for PUs that start outside it. */
    int left_inside = x > 0 && x - 1 < enc->width8 && y < enc->height8;
    int above_inside = row > 0 && x < enc->width8 && y - 1 < enc->height8;
    if (!left_inside)
        left = 1;
    else if (column > 0)
        left = rough->best[pu_index(log2_size, column - 1, row)];
    else if (enc->rough_left.valid)
        left = enc->rough_left.best[pu_index(log2_size, grid - 1, row)];
    else
        left = 1;
    above = above_inside ? rough->best[pu_index(log2_size, column, row - 1)] : 1;
    mpm_list(left, above, list);

    uint32_t ts_best = UINT32_MAX;
    for (int mode = 0; mode < NUM_MODES; mode++) {
        const int32_t *from = mode_uses_filter(mode, log2_size) ? filtered : references;
        predict_from_references(from, 0, log2_size, mode, enc->bit_depth, prediction);
        for (int j = 0; j < size; j++)
            for (int i = 0; i < size; i++)
                difference[j * size + i] =
                    source->samples[(y + j) * source->stride + x + i] - prediction[j * size + i];
        uint32_t satd = block_satd(difference, log2_size, enc->job.rough_hadamard);
        if (log2_size == 5)
            satd32[z_index(column, row)][mode] = satd;
        if (log2_size == 3)
            enc->rough_satd8[z_index(column, row)][mode] = satd;
        cost[mode] = satd + rough_rate(enc, sqrt_lambda, mode, list);

        /* A transform-skip residual is coded as it is, so its rough score is the SAD */
        if (log2_size == 2) {
            uint32_t sad = 0;
            for (int i = 0; i < 16; i++)
                sad += (uint32_t)abs(difference[i]);
            sad = ((sad + 1) >> 1) + rough_rate(enc, sqrt_lambda, mode, list);
            rough->sad_cost[index][mode] = sad;
            if (sad < ts_best) {
                ts_best = sad;
                rough->ts_mode[index] = mode;
            }
        }
    }
    keep_candidates(enc, rough, index, cost, enc->job.rdo_candidates);
}

void rough_decide(encoder *enc)
{
    rough_result *rough = &enc->rough;
    uint32_t satd32[4][NUM_MODES];
    uint32_t cost[NUM_MODES];
    int list[3];
    int sqrt_lambda = sqrt_lambda_q8(enc->job.qp, enc->bit_depth);

    memset(rough, 0, sizeof(*rough));
    for (int log2_size = 2; log2_size <= 5; log2_size++) {
        int grid = CTB_SIZE >> log2_size;
        for (int z = 0; z < grid * grid; z++) {
            int column, row;
            z_position(z, &column, &row);
            rough_pu(enc, log2_size, column, row, satd32);
        }
    }

    /* The 64x64 PU reuses the four 32x32 predictions */
    int left = (enc->ctu_x > 0 && enc->rough_left.valid) ? enc->rough_left.best[PU_64] : 1;
    mpm_list(left, 1, list);
    for (int mode = 0; mode < NUM_MODES; mode++) {
        uint32_t satd = satd32[0][mode] + satd32[1][mode] + satd32[2][mode] + satd32[3][mode];
        cost[mode] = satd + rough_rate(enc, sqrt_lambda, mode, list);
    }
    keep_candidates(enc, rough, PU_64, cost, enc->job.rdo_candidates);

    /* SATD for rate control, 8x8 PUs inside the picture only */
    for (int z = 0; z < 64; z++) {
        int column, row;
        z_position(z, &column, &row);
        int x = (enc->ctu_x << CTB_LOG2) + 8 * column;
        int y = (enc->ctu_y << CTB_LOG2) + 8 * row;
        if (x >= enc->width8 || y >= enc->height8)
            continue;
        uint32_t satd = enc->rough_satd8[z][rough->best[256 + z]];
        rough->satd_ctu += satd;
        rough->satd_qg[z >> 2] += satd;
    }
    rough->valid = 1;
}

/* Largest CUs that the picture edge allows, with the rough best modes */
static void rough_only_node(encoder *enc, int x, int y, int log2_size)
{
    int size = 1 << log2_size;
    ctu_decision *decision = &enc->decision;

    if (x >= enc->width8 || y >= enc->height8)
        return;
    if ((x + size > enc->width8 || y + size > enc->height8) && log2_size > 3) {
        int half = size >> 1;
        rough_only_node(enc, x, y, log2_size - 1);
        rough_only_node(enc, x + half, y, log2_size - 1);
        rough_only_node(enc, x, y + half, log2_size - 1);
        rough_only_node(enc, x + half, y + half, log2_size - 1);
        return;
    }

    cu_decision *cu = &decision->cu[decision->cu_count++];
    int index = log2_size == 6 ? PU_64
                : pu_index(log2_size, (x & 63) >> log2_size, (y & 63) >> log2_size);
    memset(cu, 0, sizeof(*cu));
    cu->x = x;
    cu->y = y;
    cu->log2_size = log2_size;
    cu->luma_mode[0] = enc->rough.best[index];
    cu->chroma_index = 4;
}

void rough_only_decide(encoder *enc)
{
    enc->decision.cu_count = 0;
    rough_only_node(enc, enc->ctu_x << CTB_LOG2, enc->ctu_y << CTB_LOG2, CTB_LOG2);
}
