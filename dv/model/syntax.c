/* Binarization and context selection of the CTU syntax, H.265 clause 7.3.8 */
#include <stdlib.h>
#include "model.h"

static const uint8_t sig_map_4x4[16] = {0, 1, 4, 5, 2, 3, 4, 5, 6, 6, 8, 8, 7, 7, 8, 8};
static const uint8_t last_group_index[32] = {
    0, 1, 2, 3, 4, 4, 5, 5, 6, 6, 6, 6, 7, 7, 7, 7,
    8, 8, 8, 8, 8, 8, 8, 8, 9, 9, 9, 9, 9, 9, 9, 9
};
static const uint8_t last_group_minimum[10] = {0, 1, 2, 3, 4, 6, 8, 12, 16, 24};

static void code_last_prefix(bin_sink *sink, int base, int value, int log2_size, int component)
{
    int offset, shift;
    int maximum = (log2_size << 1) - 1;

    if (component == 0) {
        offset = 3 * (log2_size - 2) + ((log2_size - 1) >> 2);
        shift = (log2_size + 1) >> 2;
    } else {
        offset = 15;
        shift = log2_size - 2;
    }
    for (int i = 0; i < value; i++)
        sink_bin(sink, base + offset + (i >> shift), 1);
    if (value < maximum)
        sink_bin(sink, base + offset + (value >> shift), 0);
}

static void code_last_suffix(bin_sink *sink, int position)
{
    int prefix = last_group_index[position];

    if (prefix > 3)
        sink_bypass(sink, (uint32_t)(position - last_group_minimum[prefix]), (prefix >> 1) - 1);
}

static int significance_context(int component, int log2_size, int scan_index,
                                int x, int y, int previous_flags)
{
    int context;

    if (log2_size == 2) {
        context = sig_map_4x4[(y << 2) + x];
    } else if (x + y == 0) {
        context = 0;
    } else {
        int xp = x & 3, yp = y & 3;
        if (previous_flags == 0)
            context = xp + yp == 0 ? 2 : xp + yp < 3 ? 1 : 0;
        else if (previous_flags == 1)
            context = yp == 0 ? 2 : yp == 1 ? 1 : 0;
        else if (previous_flags == 2)
            context = xp == 0 ? 2 : xp == 1 ? 1 : 0;
        else
            context = 2;
        if (component == 0) {
            if ((x >> 2) > 0 || (y >> 2) > 0)
                context += 3;
            if (log2_size == 3)
                context += scan_index == 0 ? 9 : 15;
            else
                context += 21;
        } else {
            context += log2_size == 3 ? 9 : 12;
        }
    }
    return CTX_SIG + (component ? 27 : 0) + context;
}

/* The codes of a CG continue the string of its signs */
static void code_remaining(bin_sink *sink, int value, int rice)
{
    if (value < (3 << rice)) {
        int prefix = value >> rice;
        sink_bypass(sink, (1u << (prefix + 1)) - 2, prefix + 1);
        sink_bypass(sink, (uint32_t)(value & ((1 << rice) - 1)), rice);
        return;
    }
    int length = rice;
    value -= 3 << rice;
    while (value >= (1 << length)) {
        value -= 1 << length;
        length++;
    }
    int prefix_length = 3 + length + 1 - rice;
    sink_bypass(sink, (1u << prefix_length) - 2, prefix_length);
    sink_bypass(sink, (uint32_t)value, length);
}

void code_residual(bin_sink *sink, const int16_t *levels, int log2_size,
                   int component, int scan_index, int sign_hiding,
                   int transform_skip_enabled, int transform_skip)
{
    int size = 1 << log2_size;
    int groups_log2 = log2_size - 2;
    int groups = 1 << groups_log2;
    int group_count = groups * groups;
    const uint8_t *group_scan = scan_order(groups_log2, scan_index);
    const uint8_t *inner_scan = scan_order(2, scan_index);
    uint8_t coded_groups[8][8] = {{0}};
    int last_group = -1, last_position = -1;

    sink->in_residual = 1;

    if (transform_skip_enabled && log2_size == 2)
        sink_bin(sink, CTX_TS_FLAG + (component ? 1 : 0), transform_skip);

    /* Last significant position */
    for (int g = group_count - 1; g >= 0 && last_group < 0; g--) {
        int gx = group_scan[g] & (groups - 1), gy = group_scan[g] >> groups_log2;
        for (int n = 15; n >= 0; n--) {
            int x = gx * 4 + (inner_scan[n] & 3), y = gy * 4 + (inner_scan[n] >> 2);
            if (levels[y * size + x]) {
                last_group = g;
                last_position = n;
                break;
            }
        }
    }
    {
        int gx = group_scan[last_group] & (groups - 1), gy = group_scan[last_group] >> groups_log2;
        int last_x = gx * 4 + (inner_scan[last_position] & 3);
        int last_y = gy * 4 + (inner_scan[last_position] >> 2);
        if (scan_index == 2) {
            int swap = last_x;
            last_x = last_y;
            last_y = swap;
        }
        code_last_prefix(sink, CTX_LAST_X, last_group_index[last_x], log2_size, component);
        code_last_prefix(sink, CTX_LAST_Y, last_group_index[last_y], log2_size, component);
        code_last_suffix(sink, last_x);
        code_last_suffix(sink, last_y);
    }

    int greater1_state = 1;
    for (int g = last_group; g >= 0; g--) {
        int gx = group_scan[g] & (groups - 1), gy = group_scan[g] >> groups_log2;
        int values[16], positions[16], count = 0;
        int any = 0, infer_dc = 0;

        for (int n = 0; n < 16; n++) {
            int x = gx * 4 + (inner_scan[n] & 3), y = gy * 4 + (inner_scan[n] >> 2);
            positions[n] = y * size + x;
            any |= levels[positions[n]] != 0;
        }

        /* Coded sub-block flag */
        int previous_flags = 0;
        if (gx < groups - 1)
            previous_flags += coded_groups[gx + 1][gy];
        if (gy < groups - 1)
            previous_flags += coded_groups[gx][gy + 1] << 1;
        if (g < last_group && g > 0) {
            int context = CTX_CSBF + (component ? 2 : 0) + (previous_flags ? 1 : 0);
            sink_bin(sink, context, any);
            coded_groups[gx][gy] = (uint8_t)any;
            infer_dc = 1;
        } else {
            coded_groups[gx][gy] = 1;
        }
        if (!coded_groups[gx][gy])
            continue;

        /* Significance */
        int start = 15;
        if (g == last_group) {
            start = last_position - 1;
            values[count] = levels[positions[last_position]];
            positions[count] = last_position;
            count++;
        }
        for (int n = start; n >= 0; n--) {
            int p = gx * 4 + (inner_scan[n] & 3) + (gy * 4 + (inner_scan[n] >> 2)) * size;
            int level = levels[p];
            if (n > 0 || !infer_dc) {
                int x = p % size, y = p / size;
                sink_bin(sink, significance_context(component, log2_size, scan_index, x, y,
                                                    previous_flags), level != 0);
                if (level)
                    infer_dc = 0;
            }
            if (level) {
                values[count] = level;
                positions[count] = n;
                count++;
            }
        }

        /* Greater-1 and greater-2 flags */
        int context_set = (g > 0 && component == 0) ? 2 : 0;
        if (greater1_state == 0)
            context_set++;
        greater1_state = 1;
        int first_greater1 = -1;
        for (int i = 0; i < count && i < 8; i++) {
            int bin = abs(values[i]) > 1;
            int context = CTX_GT1 + (component ? 16 : 0) + context_set * 4 + greater1_state;
            sink_bin(sink, context, bin);
            if (bin) {
                greater1_state = 0;
                if (first_greater1 < 0)
                    first_greater1 = i;
            } else if (greater1_state > 0 && greater1_state < 3) {
                greater1_state++;
            }
        }
        if (first_greater1 >= 0)
            sink_bin(sink, CTX_GT2 + (component ? 4 : 0) + context_set,
                     abs(values[first_greater1]) > 2);

        /* Signs */
        int hidden = sign_hiding && positions[0] - positions[count - 1] > 3;
        for (int i = 0; i < count; i++)
            if (!(hidden && i == count - 1))
                sink_bypass(sink, values[i] < 0, 1);

        /* Remaining levels */
        int rice = 0;
        for (int i = 0; i < count; i++) {
            int magnitude = abs(values[i]);
            int base = i < 8 ? (i == first_greater1 ? 3 : 2) : 1;
            if (magnitude >= base) {
                code_remaining(sink, magnitude - base, rice);
                if (magnitude > 3 * (1 << rice))
                    rice = rice + 1 < 4 ? rice + 1 : 4;
            }
        }
    }
    sink->in_residual = 0;
    sink_string_end(sink);
}

/* Most probable modes, H.265 clause 8.4.2 */
void mpm_list(int left, int above, int *list)
{
    if (left == above) {
        if (left < 2) {
            list[0] = 0;
            list[1] = 1;
            list[2] = 26;
        } else {
            list[0] = left;
            list[1] = 2 + ((left + 29) % 32);
            list[2] = 2 + ((left - 2 + 1) % 32);
        }
        return;
    }
    list[0] = left;
    list[1] = above;
    if (left != 0 && above != 0)
        list[2] = 0;
    else if (left != 1 && above != 1)
        list[2] = 1;
    else
        list[2] = 26;
}

static int mpm_position(int mode, const int *list)
{
    for (int i = 0; i < 3; i++)
        if (list[i] == mode)
            return i;
    return -1;
}

static void code_mode_flag(bin_sink *sink, int mode, const int *list)
{
    sink_bin(sink, CTX_PREV_INTRA, mpm_position(mode, list) >= 0);
}

static void code_mode_rest(bin_sink *sink, int mode, const int *list)
{
    int index = mpm_position(mode, list);

    if (index == 0) {
        sink_bypass(sink, 0, 1);
    } else if (index > 0) {
        sink_bypass(sink, index == 1 ? 2 : 3, 2);
    } else {
        int sorted[3] = {list[0], list[1], list[2]};
        for (int i = 0; i < 2; i++)
            for (int j = i + 1; j < 3; j++)
                if (sorted[j] < sorted[i]) {
                    int swap = sorted[i];
                    sorted[i] = sorted[j];
                    sorted[j] = swap;
                }
        int remaining = mode;
        for (int i = 2; i >= 0; i--)
            if (mode > sorted[i])
                remaining--;
        sink_bypass(sink, (uint32_t)remaining, 5);
    }
}

void code_luma_mode(bin_sink *sink, int mode, const int *list)
{
    code_mode_flag(sink, mode, list);
    code_mode_rest(sink, mode, list);
}

void code_chroma_index(bin_sink *sink, int chroma_index)
{
    if (chroma_index == 4) {
        sink_bin(sink, CTX_CHROMA_MODE, 0);
        return;
    }
    sink_bin(sink, CTX_CHROMA_MODE, 1);
    sink_bypass(sink, (uint32_t)chroma_index, 2);
}

/* Final luma mode of a neighbour as the decoder sees it */
int neighbour_mode(const encoder *enc, int x, int y, int x_neighbour, int y_neighbour)
{
    if (!block_available(enc, x, y, x_neighbour, y_neighbour, 1))
        return 1;
    if (y_neighbour < ((y >> CTB_LOG2) << CTB_LOG2))
        return 1;
    return enc->mode_map[map_index(enc, x_neighbour, y_neighbour)];
}

static void code_qp_delta(bin_sink *sink, int delta)
{
    int magnitude = abs(delta);
    int prefix = magnitude < 5 ? magnitude : 5;

    for (int i = 0; i < prefix; i++)
        sink_bin(sink, CTX_QP_DELTA + (i ? 1 : 0), 1);
    if (prefix < 5)
        sink_bin(sink, CTX_QP_DELTA + (prefix ? 1 : 0), 0);
    if (magnitude >= 5) {
        int value = magnitude - 5, k = 0;
        while (value >= (1 << k)) {
            sink_bypass(sink, 1, 1);
            value -= 1 << k;
            k++;
        }
        sink_bypass(sink, 0, 1);
        sink_bypass(sink, (uint32_t)value, k);
    }
    if (magnitude)
        sink_bypass(sink, delta < 0, 1);
}

static void code_block_residual(const encoder *enc, bin_sink *sink, const transform_block *block)
{
    code_residual(sink, block->levels, block->log2_size, block->component, block->scan_index,
                  enc->job.sign_hiding, enc->job.transform_skip, block->transform_skip);
}

/* Transform units of one CU, H.265 clauses 7.3.8.8 to 7.3.8.10 */
static void code_transform_tree(const encoder *enc, bin_sink *sink, const coding_unit *cu)
{
    if (cu->log2_size == 6) {
        int cb_any = 0, cr_any = 0;
        for (int t = 0; t < 4; t++) {
            cb_any |= cu->cb[t].cbf;
            cr_any |= cu->cr[t].cbf;
        }
        sink_bin(sink, CTX_CBF_CHROMA + 0, cb_any);
        sink_bin(sink, CTX_CBF_CHROMA + 0, cr_any);
        for (int t = 0; t < 4; t++) {
            if (cb_any)
                sink_bin(sink, CTX_CBF_CHROMA + 1, cu->cb[t].cbf);
            if (cr_any)
                sink_bin(sink, CTX_CBF_CHROMA + 1, cu->cr[t].cbf);
            sink_bin(sink, CTX_CBF_LUMA + 0, cu->luma[t].cbf);
            if (cu->qp_delta_tu == t)
                code_qp_delta(sink, cu->qp_delta);
            if (cu->luma[t].cbf)
                code_block_residual(enc, sink, &cu->luma[t]);
            if (cu->cb[t].cbf)
                code_block_residual(enc, sink, &cu->cb[t]);
            if (cu->cr[t].cbf)
                code_block_residual(enc, sink, &cu->cr[t]);
        }
        return;
    }

    sink_bin(sink, CTX_CBF_CHROMA + 0, cu->cb[0].cbf);
    sink_bin(sink, CTX_CBF_CHROMA + 0, cu->cr[0].cbf);
    if (!cu->nxn) {
        sink_bin(sink, CTX_CBF_LUMA + 1, cu->luma[0].cbf);
        if (cu->qp_delta_tu == 0)
            code_qp_delta(sink, cu->qp_delta);
        if (cu->luma[0].cbf)
            code_block_residual(enc, sink, &cu->luma[0]);
        if (cu->cb[0].cbf)
            code_block_residual(enc, sink, &cu->cb[0]);
        if (cu->cr[0].cbf)
            code_block_residual(enc, sink, &cu->cr[0]);
        return;
    }
    for (int t = 0; t < 4; t++) {
        sink_bin(sink, CTX_CBF_LUMA + 0, cu->luma[t].cbf);
        if (cu->qp_delta_tu == t)
            code_qp_delta(sink, cu->qp_delta);
        if (cu->luma[t].cbf)
            code_block_residual(enc, sink, &cu->luma[t]);
    }
    if (cu->cb[0].cbf)
        code_block_residual(enc, sink, &cu->cb[0]);
    if (cu->cr[0].cbf)
        code_block_residual(enc, sink, &cu->cr[0]);
}

void code_coding_unit(const encoder *enc, bin_sink *sink, const coding_unit *cu)
{
    int parts = cu->nxn ? 4 : 1;
    int half = 1 << (cu->log2_size - 1);
    int lists[4][3];

    if (cu->log2_size == 3)
        sink_bin(sink, CTX_PART_MODE, !cu->nxn);
    for (int p = 0; p < parts; p++) {
        int x = cu->x + (p & 1) * half * (parts == 4);
        int y = cu->y + (p >> 1) * half * (parts == 4);
        mpm_list(neighbour_mode(enc, x, y, x - 1, y), neighbour_mode(enc, x, y, x, y - 1),
                 lists[p]);
        code_mode_flag(sink, cu->luma_mode[p], lists[p]);
    }
    for (int p = 0; p < parts; p++)
        code_mode_rest(sink, cu->luma_mode[p], lists[p]);
    code_chroma_index(sink, cu->chroma_index);
    code_transform_tree(enc, sink, cu);
}

int split_flag_context(const encoder *enc, int x, int y, int depth)
{
    int context = 0;

    if (block_available(enc, x, y, x - 1, y, 1) &&
        enc->depth_map[map_index(enc, x - 1, y)] > depth)
        context++;
    if (block_available(enc, x, y, x, y - 1, 1) &&
        enc->depth_map[map_index(enc, x, y - 1)] > depth)
        context++;
    return context;
}

static void code_quadtree(const encoder *enc, bin_sink *sink, int x, int y, int log2_size,
                          int *next)
{
    int size = 1 << log2_size;
    int inside = x + size <= enc->width8 && y + size <= enc->height8;
    const coding_unit *cu;
    int split;

    if (x >= enc->width8 || y >= enc->height8 || *next >= enc->syntax.cu_count)
        return;
    cu = &enc->syntax.cu[*next];
    split = !(cu->x == x && cu->y == y && cu->log2_size == log2_size);
    if (inside && log2_size > 3)
        sink_bin(sink, CTX_SPLIT_CU + split_flag_context(enc, x, y, CTB_LOG2 - log2_size), split);
    if (split) {
        int half = size >> 1;
        code_quadtree(enc, sink, x, y, log2_size - 1, next);
        code_quadtree(enc, sink, x + half, y, log2_size - 1, next);
        code_quadtree(enc, sink, x, y + half, log2_size - 1, next);
        code_quadtree(enc, sink, x + half, y + half, log2_size - 1, next);
        return;
    }
    code_coding_unit(enc, sink, cu);
    (*next)++;
}

void code_ctu(encoder *enc, bin_sink *sink)
{
    int next = 0;

    code_sao(enc, sink);
    code_quadtree(enc, sink, enc->ctu_x << CTB_LOG2, enc->ctu_y << CTB_LOG2, CTB_LOG2, &next);
}
