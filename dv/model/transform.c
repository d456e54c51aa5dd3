/* Forward and inverse transforms, quantization and sign data hiding */
#include <pthread.h>
#include <stdlib.h>
#include <string.h>
#include "model.h"

static int64_t round_shift(int64_t value, int shift)
{
    if (shift <= 0)
        return value << -shift;
    return (value + ((int64_t)1 << (shift - 1))) >> shift;
}

static int dct_matrix[32][32];
static pthread_once_t dct_once = PTHREAD_ONCE_INIT;

static void dct_init(void)
{
    for (int row = 0; row < 32; row++)
        for (int column = 0; column < 32; column++)
            dct_matrix[row][column] = dct_coefficient(32, row, column);
}

static inline int matrix_value(int log2_size, int use_dst, int row, int column)
{
    if (use_dst)
        return dst4[row][column];
    return dct_matrix[row << (5 - log2_size)][column];
}

void forward_transform(const int32_t *residual, int log2_size, int use_dst,
                       int bit_depth, int64_t *coefficients)
{
    int size = 1 << log2_size;
    int shift1 = log2_size - 1 + bit_depth - 8;
    int shift2 = log2_size + 6;
    int64_t rows[1024];

    pthread_once(&dct_once, dct_init);

    /* Rows */
    for (int y = 0; y < size; y++)
        for (int k = 0; k < size; k++) {
            int64_t sum = 0;
            for (int n = 0; n < size; n++)
                sum += (int64_t)residual[y * size + n] * matrix_value(log2_size, use_dst, k, n);
            rows[y * size + k] = round_shift(sum, shift1);
        }

    /* Columns */
    for (int k = 0; k < size; k++)
        for (int x = 0; x < size; x++) {
            int64_t sum = 0;
            for (int y = 0; y < size; y++)
                sum += rows[y * size + x] * matrix_value(log2_size, use_dst, k, y);
            coefficients[k * size + x] = round_shift(sum, shift2);
        }
}

static int32_t clip16(int64_t value)
{
    return value < -32768 ? -32768 : value > 32767 ? 32767 : (int32_t)value;
}

void inverse_transform(const int32_t *coefficients, int log2_size, int use_dst,
                       int bit_depth, int32_t *residual)
{
    int size = 1 << log2_size;
    int32_t columns[1024];
    int last_row = -1;

    pthread_once(&dct_once, dct_init);
    for (int i = 0; i < size * size; i++)
        if (coefficients[i])
            last_row = i / size;

    /* Columns first, clipped to 16 bits; rows below the last nonzero one add nothing */
    for (int x = 0; x < size; x++)
        for (int y = 0; y < size; y++) {
            int64_t sum = 0;
            for (int k = 0; k <= last_row; k++)
                sum += (int64_t)coefficients[k * size + x] * matrix_value(log2_size, use_dst, k, y);
            columns[y * size + x] = clip16((sum + 64) >> 7);
        }

    /* Rows, then the bit-depth shift of H.265 clause 8.6.2 */
    for (int y = 0; y < size; y++)
        for (int x = 0; x < size; x++) {
            int64_t sum = 0;
            for (int k = 0; k < size; k++)
                sum += (int64_t)columns[y * size + k] * matrix_value(log2_size, use_dst, k, x);
            residual[y * size + x] = (int32_t)round_shift(sum, 20 - bit_depth);
        }
}

/* Transform skip of a 4x4 block, both directions */
void forward_transform_skip(const int32_t *residual, int log2_size, int bit_depth,
                            int64_t *coefficients)
{
    for (int i = 0; i < 1 << (2 * log2_size); i++)
        coefficients[i] = (int64_t)residual[i] << (13 - bit_depth);
}

void inverse_transform_skip(const int32_t *coefficients, int log2_size, int bit_depth,
                            int32_t *residual)
{
    for (int i = 0; i < 1 << (2 * log2_size); i++)
        residual[i] = (int32_t)round_shift((int64_t)coefficients[i] << 7, 20 - bit_depth);
}

/* Sign data hiding on one coefficient group */
static void hide_sign(const int64_t *coefficients, int16_t *levels, const int32_t *delta,
                      const int *positions, int start)
{
    int first = -1, last = -1, sum = 0;

    for (int n = 0; n < 16; n++)
        if (levels[positions[n]]) {
            if (first < 0)
                first = n;
            last = n;
            sum += abs(levels[positions[n]]);
        }
    if (first < 0 || last - first < 4)
        return;

    int sign_first = levels[positions[first]] < 0;
    if ((sum & 1) == sign_first)
        return;

    int64_t best_cost = INT64_MAX;
    int best = -1, best_change = 0;
    for (int n = start; n >= 0; n--) {
        int p = positions[n];
        int64_t cost;
        int change;
        if (levels[p]) {
            if (delta[p] > 0) {
                cost = -delta[p];
                change = 1;
            } else {
                cost = delta[p];
                change = -1;
                if (n == first && abs(levels[p]) == 1)
                    cost = INT64_MAX;
            }
        } else if (n < first) {
            int sign = coefficients[p] < 0;
            cost = sign != sign_first ? INT64_MAX : -delta[p];
            change = 1;
        } else {
            cost = -delta[p];
            change = 1;
        }
        if (cost < best_cost) {
            best_cost = cost;
            best = n;
            best_change = change;
        }
    }
    if (best < 0)
        return;

    int p = positions[best];
    if (levels[p] == 32767 || levels[p] == -32768)
        best_change = -1;
    int magnitude = abs(levels[p]) + best_change;
    levels[p] = (int16_t)(coefficients[p] < 0 ? -magnitude : magnitude);
}

int quantize(const int64_t *coefficients, int log2_size, int qp, int bit_depth,
             int quant_offset, int sign_hiding, int scan_index, int16_t *levels)
{
    int size = 1 << log2_size;
    int shift = 15 - bit_depth - log2_size;
    int qbits = 14 + qp / 6 + shift;
    int64_t scale = quant_scale[qp % 6];
    int64_t rounding = (int64_t)quant_offset << (qbits - 9);
    int32_t delta[1024];

    for (int i = 0; i < size * size; i++) {
        int64_t c = coefficients[i];
        int64_t t = (c < 0 ? -c : c) * scale;
        int64_t level = (t + rounding) >> qbits;
        delta[i] = (int32_t)((t - (level << qbits)) >> (qbits - 8));
        if (c < 0)
            level = -level;
        levels[i] = (int16_t)(level < -32768 ? -32768 : level > 32767 ? 32767 : level);
    }

    if (sign_hiding) {
        int groups_log2 = log2_size - 2;
        int group_count = 1 << (2 * groups_log2);
        const uint8_t *group_scan = scan_order(groups_log2, scan_index);
        const uint8_t *inner_scan = scan_order(2, scan_index);
        int positions[64][16];
        int last_group = -1;

        for (int g = 0; g < group_count; g++) {
            int gx = group_scan[g] & ((1 << groups_log2) - 1);
            int gy = group_scan[g] >> groups_log2;
            for (int n = 0; n < 16; n++) {
                int x = gx * 4 + (inner_scan[n] & 3);
                int y = gy * 4 + (inner_scan[n] >> 2);
                positions[g][n] = y * size + x;
                if (levels[positions[g][n]])
                    last_group = g;
            }
        }
        for (int g = last_group; g >= 0; g--) {
            int start = 15;
            if (g == last_group)
                while (start > 0 && !levels[positions[g][start]])
                    start--;
            hide_sign(coefficients, levels, delta, positions[g], start);
        }
    }

    int nonzero = 0;
    for (int i = 0; i < size * size; i++)
        nonzero += levels[i] != 0;
    return nonzero;
}

void dequantize(const int16_t *levels, int log2_size, int qp, int bit_depth,
                int32_t *coefficients)
{
    int size = 1 << log2_size;
    int shift = bit_depth + log2_size - 5;
    int64_t scale = (int64_t)dequant_scale[qp % 6] * 16 << (qp / 6);

    for (int i = 0; i < size * size; i++)
        coefficients[i] = clip16(round_shift(levels[i] * scale, shift));
}

int component_qp(const encoder *enc, int qpy, int component)
{
    int offset = 6 * (enc->bit_depth - 8);

    if (component == 0)
        return qpy + offset;
    int qpi = qpy + (component == 1 ? enc->job.cb_qp_offset : enc->job.cr_qp_offset);
    qpi = qpi < -offset ? -offset : qpi > 57 ? 57 : qpi;
    return chroma_qp_mapping(qpi) + offset;
}

int scan_index_for(int log2_size, int component, int mode)
{
    if (log2_size == 2 || (log2_size == 3 && component == 0)) {
        if (mode >= 6 && mode <= 14)
            return 2;
        if (mode >= 22 && mode <= 30)
            return 1;
    }
    return 0;
}

int chroma_mode_from(int chroma_index, int luma_mode)
{
    static const int fixed[4] = {0, 26, 10, 1};

    if (chroma_index == 4)
        return luma_mode;
    return fixed[chroma_index] == luma_mode ? 34 : fixed[chroma_index];
}

block_result code_block(const encoder *enc, int component, int x, int y,
                        int log2_size, int mode, int qp,
                        enum reference_source source, int x_current,
                        int y_current, int scan_index, int transform_skip,
                        int16_t *levels, uint16_t *recon_out, int recon_stride)
{
    int size = 1 << log2_size;
    int count = size * size;
    int use_dst = component == 0 && log2_size == 2;
    int maximum = (1 << enc->bit_depth) - 1;
    const plane *source_plane = &enc->source[component];
    int32_t prediction[1024], residual[1024], scaled[1024];
    int64_t coefficients[1024];
    block_result result = {0, 0};

    predict_block(enc, component, x, y, log2_size, mode, source, x_current, y_current,
                  prediction);
    for (int j = 0; j < size; j++)
        for (int i = 0; i < size; i++)
            residual[j * size + i] =
                source_plane->samples[(y + j) * source_plane->stride + x + i] -
                prediction[j * size + i];

    if (transform_skip)
        forward_transform_skip(residual, log2_size, enc->bit_depth, coefficients);
    else
        forward_transform(residual, log2_size, use_dst, enc->bit_depth, coefficients);
    result.nonzero = quantize(coefficients, log2_size, qp, enc->bit_depth,
                              enc->job.quant_offset, enc->job.sign_hiding, scan_index,
                              levels);
    if (result.nonzero) {
        dequantize(levels, log2_size, qp, enc->bit_depth, scaled);
        if (transform_skip)
            inverse_transform_skip(scaled, log2_size, enc->bit_depth, residual);
        else
            inverse_transform(scaled, log2_size, use_dst, enc->bit_depth, residual);
    } else {
        memset(residual, 0, sizeof(int32_t) * (size_t)count);
    }

    for (int j = 0; j < size; j++)
        for (int i = 0; i < size; i++) {
            int value = prediction[j * size + i] + residual[j * size + i];
            value = value < 0 ? 0 : value > maximum ? maximum : value;
            int difference = value - source_plane->samples[(y + j) * source_plane->stride + x + i];
            result.sse += (uint64_t)((int64_t)difference * difference);
            if (recon_out)
                recon_out[j * recon_stride + i] = (uint16_t)value;
        }
    return result;
}

block_result code_block_qpy(const encoder *enc, int component, int x, int y,
                            int log2_size, int mode, int qpy,
                            enum reference_source source, int x_current,
                            int y_current, int scan_index, int transform_skip,
                            int16_t *levels, uint16_t *recon_out, int recon_stride)
{
    if (!enc->stimulus)
        return code_block(enc, component, x, y, log2_size, mode,
                          component_qp(enc, qpy, component), source, x_current, y_current,
                          scan_index, transform_skip, levels, recon_out, recon_stride);

    /* The stimulus has no samples, so the reconstruction is left flat */
    int size = 1 << log2_size;
    block_result result = enc->stimulus(component, x, y, log2_size, mode, qpy, source, levels);
    for (int j = 0; j < size && recon_out; j++)
        memset(&recon_out[j * recon_stride], 0, sizeof(uint16_t) * (size_t)size);
    return result;
}
