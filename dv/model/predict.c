/* Intra prediction, H.265 clause 8.4.4.2 */
#include <stdlib.h>
#include "model.h"

/* References are stored bottom-left first: entry 2N-1-y is p[-1][y],
   entry 2N is p[-1][-1] and entry 2N+1+x is p[x][-1]. */

int map_index(const encoder *enc, int x, int y)
{
    return (y >> 2) * enc->blocks_per_row + (x >> 2);
}

int block_available(const encoder *enc, int x_current, int y_current,
                    int x_neighbour, int y_neighbour, int use_slices)
{
    if (x_neighbour < 0 || y_neighbour < 0 || x_neighbour >= enc->width8 ||
        y_neighbour >= enc->height8)
        return 0;

    int ctb_neighbour = (y_neighbour >> CTB_LOG2) * enc->ctb_columns + (x_neighbour >> CTB_LOG2);
    int ctb_current = (y_current >> CTB_LOG2) * enc->ctb_columns + (x_current >> CTB_LOG2);

    if (ctb_neighbour > ctb_current)
        return 0;
    if (use_slices && ctb_neighbour < enc->slice_start[ctb_current])
        return 0;
    if (ctb_neighbour < ctb_current)
        return 1;
    return z_index((x_neighbour & 63) >> 2, (y_neighbour & 63) >> 2) <
           z_index((x_current & 63) >> 2, (y_current & 63) >> 2);
}

static int in_decided_region(const encoder *enc, int component, int x, int y)
{
    int shift = enc->decided_log2;

    return !component && enc->decided_plane && (x >> shift != enc->decided_x >> shift ||
                                                 y >> shift != enc->decided_y >> shift);
}

static int reference_sample(const encoder *enc, int component, int x, int y,
                            enum reference_source source)
{
    int scale = component ? 2 : 1;
    const plane *from = &enc->recon[component];

    if (source == REFS_SOURCE)
        from = &enc->source[component];
    else if (source == REFS_DECISION && (x * scale) >> CTB_LOG2 == enc->ctu_x &&
             (y * scale) >> CTB_LOG2 == enc->ctu_y) {
        int mask = (CTB_SIZE / scale) - 1;
        if (in_decided_region(enc, component, x, y))
            return enc->decided_plane[(y & mask) * CTB_SIZE + (x & mask)];
        if (enc->level_plane[component])
            return enc->level_plane[component][(y & mask) * (mask + 1) + (x & mask)];
        from = &enc->source[component];
    }
    return from->samples[y * from->stride + x];
}

/* A level block that crosses the picture edge has no decision at its level, so its
   samples are not available to the same-depth decision */
static int level_sample_available(const encoder *enc, int component, int x, int y)
{
    if (!enc->level_plane[component])
        return 1;
    if (x >> CTB_LOG2 != enc->ctu_x || y >> CTB_LOG2 != enc->ctu_y)
        return 1;
    if (in_decided_region(enc, component, x, y))
        return 1;

    int size = 1 << enc->level_log2;
    int block_x = x & ~(size - 1), block_y = y & ~(size - 1);
    return block_x + size <= enc->width8 && block_y + size <= enc->height8;
}

static void reference_position(int x, int y, int size, int i, int *xn, int *yn)
{
    if (i < 2 * size) {
        *xn = x - 1;
        *yn = y + 2 * size - 1 - i;
    } else if (i == 2 * size) {
        *xn = x - 1;
        *yn = y - 1;
    } else {
        *xn = x + i - 2 * size - 1;
        *yn = y - 1;
    }
}

int reference_availability(const encoder *enc, int component, int x, int y,
                           int log2_size, enum reference_source source,
                           int x_current, int y_current, uint8_t *available)
{
    int size = 1 << log2_size;
    int scale = component ? 2 : 1;
    int use_slices = source != REFS_SOURCE;
    int total = 0;

    for (int i = 0; i < 4 * size + 1; i++) {
        int xn, yn;
        reference_position(x, y, size, i, &xn, &yn);
        available[i] = (uint8_t)block_available(enc, x_current, y_current, xn * scale,
                                                yn * scale, use_slices);
        if (available[i] && source == REFS_DECISION)
            available[i] = (uint8_t)level_sample_available(enc, component, xn * scale, yn * scale);
        total += available[i];
    }
    return total;
}

void build_references(const encoder *enc, int component, int x, int y,
                      int log2_size, enum reference_source source,
                      int x_current, int y_current, int32_t *references)
{
    int size = 1 << log2_size;
    int count = 4 * size + 1;
    uint8_t available[129];
    int any = reference_availability(enc, component, x, y, log2_size, source, x_current,
                                     y_current, available);

    for (int i = 0; i < count; i++) {
        if (available[i]) {
            int xn, yn;
            reference_position(x, y, size, i, &xn, &yn);
            references[i] = reference_sample(enc, component, xn, yn, source);

            /* The model can stop the decision pass waiting for below-left neighbours */
            if (i < size && !component && source == REFS_DECISION &&
                enc->job.source_below_left && xn >> CTB_LOG2 == enc->ctu_x &&
                yn >> CTB_LOG2 == enc->ctu_y)
                references[i] = reference_sample(enc, component, xn, yn, REFS_SOURCE);
        }
    }

    /* Substitution, H.265 clause 8.4.4.2.2 */
    if (!any) {
        for (int i = 0; i < count; i++)
            references[i] = 1 << (enc->bit_depth - 1);
        return;
    }
    if (!available[0]) {
        int i = 1;
        while (!available[i])
            i++;
        references[0] = references[i];
    }
    for (int i = 1; i < count; i++)
        if (!available[i])
            references[i] = references[i - 1];
}

int mode_uses_filter(int mode, int log2_size)
{
    if (mode == 1 || log2_size == 2)
        return 0;
    int vertical = abs(mode - 26);
    int horizontal = abs(mode - 10);
    int distance = vertical < horizontal ? vertical : horizontal;
    int threshold = log2_size == 3 ? 7 : log2_size == 4 ? 1 : 0;
    return distance > threshold;
}

/* Filtered references for luma blocks of 8x8 and larger */
void filter_references(const int32_t *references, int log2_size, int bit_depth,
                       int32_t *filtered, int *strong)
{
    int size = 1 << log2_size;
    int last = 4 * size;
    int corner = references[2 * size];

    *strong = 0;
    if (log2_size == 5) {
        int bottom = references[0];
        int right = references[last];
        int left_mid = references[2 * size - size];
        int top_mid = references[2 * size + size];
        int limit = 1 << (bit_depth - 5);
        if (abs(corner + right - 2 * top_mid) < limit &&
            abs(corner + bottom - 2 * left_mid) < limit)
            *strong = 1;
    }

    if (*strong) {
        int bottom = references[0];
        int right = references[last];
        filtered[2 * size] = corner;
        for (int k = 0; k < 63; k++) {
            filtered[2 * size - 1 - k] = ((63 - k) * corner + (k + 1) * bottom + 32) >> 6;
            filtered[2 * size + 1 + k] = ((63 - k) * corner + (k + 1) * right + 32) >> 6;
        }
        filtered[0] = bottom;
        filtered[last] = right;
        return;
    }

    filtered[0] = references[0];
    filtered[last] = references[last];
    for (int i = 1; i < last; i++)
        filtered[i] = (references[i - 1] + 2 * references[i] + references[i + 1] + 2) >> 2;
}

static int clip_sample(int value, int bit_depth)
{
    int maximum = (1 << bit_depth) - 1;
    return value < 0 ? 0 : value > maximum ? maximum : value;
}

void predict_from_references(const int32_t *references, int component,
                             int log2_size, int mode, int bit_depth,
                             int32_t *prediction)
{
    int size = 1 << log2_size;
    const int32_t *corner = references + 2 * size;
#define LEFT(k) corner[-1 - (k)]
#define TOP(k) corner[1 + (k)]
    int edge_filters = component == 0 && log2_size < 5;

    /* Planar */
    if (mode == 0) {
        for (int y = 0; y < size; y++)
            for (int x = 0; x < size; x++)
                prediction[y * size + x] =
                    ((size - 1 - x) * LEFT(y) + (x + 1) * TOP(size) +
                     (size - 1 - y) * TOP(x) + (y + 1) * LEFT(size) + size) >>
                    (log2_size + 1);
        return;
    }

    /* DC */
    if (mode == 1) {
        int sum = size;
        for (int k = 0; k < size; k++)
            sum += LEFT(k) + TOP(k);
        int dc = sum >> (log2_size + 1);
        for (int i = 0; i < size * size; i++)
            prediction[i] = dc;
        if (edge_filters) {
            prediction[0] = (LEFT(0) + 2 * dc + TOP(0) + 2) >> 2;
            for (int k = 1; k < size; k++) {
                prediction[k] = (TOP(k) + 3 * dc + 2) >> 2;
                prediction[k * size] = (LEFT(k) + 3 * dc + 2) >> 2;
            }
        }
        return;
    }

    /* Angular */
    int angle = intra_angle[mode];
    int inverse = intra_inverse_angle[mode];
    int32_t buffer[3 * 64 + 1];
    int32_t *ref = buffer + 64;
    int vertical = mode >= 18;

    for (int k = 0; k <= size; k++)
        ref[k] = vertical ? corner[k] : corner[-k];
    if (angle < 0) {
        int start = (size * angle) >> 5;
        if (start < -1)
            for (int k = start; k <= -1; k++) {
                int offset = (k * inverse + 128) >> 8;
                ref[k] = vertical ? corner[-offset] : corner[offset];
            }
    } else {
        for (int k = size + 1; k <= 2 * size; k++)
            ref[k] = vertical ? corner[k] : corner[-k];
    }

    for (int j = 0; j < size; j++) {
        int index = ((j + 1) * angle) >> 5;
        int fraction = ((j + 1) * angle) & 31;
        for (int i = 0; i < size; i++) {
            int value;
            if (fraction)
                value = ((32 - fraction) * ref[i + index + 1] + fraction * ref[i + index + 2] + 16) >> 5;
            else
                value = ref[i + index + 1];
            if (vertical)
                prediction[j * size + i] = value;
            else
                prediction[i * size + j] = value;
        }
    }

    if (edge_filters && mode == 26)
        for (int y = 0; y < size; y++)
            prediction[y * size] = clip_sample(TOP(0) + ((LEFT(y) - corner[0]) >> 1), bit_depth);
    if (edge_filters && mode == 10)
        for (int x = 0; x < size; x++)
            prediction[x] = clip_sample(LEFT(0) + ((TOP(x) - corner[0]) >> 1), bit_depth);
#undef LEFT
#undef TOP
}

void predict_block(const encoder *enc, int component, int x, int y,
                   int log2_size, int mode, enum reference_source source,
                   int x_current, int y_current, int32_t *prediction)
{
    int32_t references[4 * 32 + 1];
    int32_t filtered[4 * 32 + 1];

    build_references(enc, component, x, y, log2_size, source, x_current, y_current,
                     references);
    if (component == 0 && mode_uses_filter(mode, log2_size)) {
        int strong;
        filter_references(references, log2_size, enc->bit_depth, filtered, &strong);
        predict_from_references(filtered, component, log2_size, mode, enc->bit_depth,
                                prediction);
        return;
    }
    predict_from_references(references, component, log2_size, mode, enc->bit_depth,
                            prediction);
}
