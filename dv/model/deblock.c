/* Deblocking filter, H.265 clause 8.7.2, one CTU at a time */
#include <stdlib.h>
#include "model.h"

static int clip3(int low, int high, int value)
{
    return value < low ? low : value > high ? high : value;
}

/* An edge between two 4x4 blocks is filtered when it lies on a TU boundary */
static int tu_edge(const encoder *enc, int xp, int yp, int xq, int yq)
{
    return enc->tu_map[map_index(enc, xp, yp)] != enc->tu_map[map_index(enc, xq, yq)];
}

/* Samples across the edge: p[i] at offset -(i+1) steps, q[i] at i steps */
static void filter_luma_segment(encoder *enc, uint16_t *origin, int along, int across, int qp,
                                int bit_depth)
{
    const jr_model_job *job = &enc->job;
    int maximum = (1 << bit_depth) - 1;
    int q_beta = clip3(0, 51, qp + (job->beta_offset_div2 << 1));
    int q_tc = clip3(0, 53, qp + 2 + (job->tc_offset_div2 << 1));
    int beta = beta_table[q_beta] << (bit_depth - 8);
    int tc = tc_table[q_tc] << (bit_depth - 8);
#define P(line, i) origin[(line) * along - ((i) + 1) * across]
#define Q(line, i) origin[(line) * along + (i) * across]
    int dp0 = abs(P(0, 2) - 2 * P(0, 1) + P(0, 0));
    int dp3 = abs(P(3, 2) - 2 * P(3, 1) + P(3, 0));
    int dq0 = abs(Q(0, 2) - 2 * Q(0, 1) + Q(0, 0));
    int dq3 = abs(Q(3, 2) - 2 * Q(3, 1) + Q(3, 0));
    int dpq0 = dp0 + dq0, dpq3 = dp3 + dq3;
    int dp = dp0 + dp3, dq = dq0 + dq3;
    int d = dpq0 + dpq3;

    if (d >= beta)
        return;

    int strong0 = 2 * dpq0 < (beta >> 2) &&
                  abs(P(0, 3) - P(0, 0)) + abs(Q(0, 0) - Q(0, 3)) < (beta >> 3) &&
                  abs(P(0, 0) - Q(0, 0)) < ((5 * tc + 1) >> 1);
    int strong3 = 2 * dpq3 < (beta >> 2) &&
                  abs(P(3, 3) - P(3, 0)) + abs(Q(3, 0) - Q(3, 3)) < (beta >> 3) &&
                  abs(P(3, 0) - Q(3, 0)) < ((5 * tc + 1) >> 1);
    int strong = strong0 && strong3;
    int filter_p1 = dp < ((beta + (beta >> 1)) >> 3);
    int filter_q1 = dq < ((beta + (beta >> 1)) >> 3);

    for (int line = 0; line < 4; line++) {
        int p0 = P(line, 0), p1 = P(line, 1), p2 = P(line, 2), p3 = P(line, 3);
        int q0 = Q(line, 0), q1 = Q(line, 1), q2 = Q(line, 2), q3 = Q(line, 3);
        if (strong) {
            P(line, 0) = (uint16_t)clip3(p0 - 2 * tc, p0 + 2 * tc, (p2 + 2 * p1 + 2 * p0 + 2 * q0 + q1 + 4) >> 3);
            P(line, 1) = (uint16_t)clip3(p1 - 2 * tc, p1 + 2 * tc, (p2 + p1 + p0 + q0 + 2) >> 2);
            P(line, 2) = (uint16_t)clip3(p2 - 2 * tc, p2 + 2 * tc, (2 * p3 + 3 * p2 + p1 + p0 + q0 + 4) >> 3);
            Q(line, 0) = (uint16_t)clip3(q0 - 2 * tc, q0 + 2 * tc, (p1 + 2 * p0 + 2 * q0 + 2 * q1 + q2 + 4) >> 3);
            Q(line, 1) = (uint16_t)clip3(q1 - 2 * tc, q1 + 2 * tc, (p0 + q0 + q1 + q2 + 2) >> 2);
            Q(line, 2) = (uint16_t)clip3(q2 - 2 * tc, q2 + 2 * tc, (p0 + q0 + q1 + 3 * q2 + 2 * q3 + 4) >> 3);
            continue;
        }
        int delta = (9 * (q0 - p0) - 3 * (q1 - p1) + 8) >> 4;
        if (abs(delta) >= tc * 10)
            continue;
        delta = clip3(-tc, tc, delta);
        P(line, 0) = (uint16_t)clip3(0, maximum, p0 + delta);
        Q(line, 0) = (uint16_t)clip3(0, maximum, q0 - delta);
        if (filter_p1) {
            int delta_p = clip3(-(tc >> 1), tc >> 1, (((p2 + p0 + 1) >> 1) - p1 + delta) >> 1);
            P(line, 1) = (uint16_t)clip3(0, maximum, p1 + delta_p);
        }
        if (filter_q1) {
            int delta_q = clip3(-(tc >> 1), tc >> 1, (((q2 + q0 + 1) >> 1) - q1 - delta) >> 1);
            Q(line, 1) = (uint16_t)clip3(0, maximum, q1 + delta_q);
        }
    }
#undef P
#undef Q
}

static void filter_chroma_line(uint16_t *origin, int across, int tc, int bit_depth)
{
    int maximum = (1 << bit_depth) - 1;
    int p0 = origin[-across], p1 = origin[-2 * across];
    int q0 = origin[0], q1 = origin[across];
    int delta = clip3(-tc, tc, ((((q0 - p0) << 2) + p1 - q1 + 4) >> 3));

    origin[-across] = (uint16_t)clip3(0, maximum, p0 + delta);
    origin[0] = (uint16_t)clip3(0, maximum, q0 - delta);
}

static int chroma_tc(const encoder *enc, int component, int qp_average)
{
    int offset = component == 1 ? enc->job.cb_qp_offset : enc->job.cr_qp_offset;

    /* The index is limited to 57 as for the chroma QP of the residual, as decoders
       do; without the limit QP 51 with a large offset would map above 51. */
    int qpc = chroma_qp_mapping(clip3(0, 57, qp_average + offset));
    int q = clip3(0, 53, qpc + 2 + (enc->job.tc_offset_div2 << 1));

    return tc_table[q] << (enc->bit_depth - 8);
}

/* Luma edges of one direction whose segments start inside the region, clipped to the
   picture: vertical edges (direction 0) or horizontal (direction 1) */
static void deblock_luma(encoder *enc, plane *luma, int direction, int x_start, int x_end,
                         int y_start, int y_end)
{
    x_start = x_start < 0 ? 0 : x_start;
    x_end = x_end > enc->width8 ? enc->width8 : x_end;
    y_end = y_end > enc->height8 ? enc->height8 : y_end;
    for (int y = y_start; y < y_end; y += 4)
        for (int x = x_start; x < x_end; x += 4) {
            if (direction == 0 && (x == 0 || (x & 7)))
                continue;
            if (direction == 1 && (y == 0 || (y & 7)))
                continue;
            int xp = direction == 0 ? x - 1 : x, yp = direction == 0 ? y : y - 1;
            if (!tu_edge(enc, xp, yp, x, y))
                continue;
            int qp = (enc->qpy_map[map_index(enc, xp, yp)] + enc->qpy_map[map_index(enc, x, y)] + 1) >> 1;
            uint16_t *origin = luma->samples + y * luma->stride + x;
            if (direction == 0)
                filter_luma_segment(enc, origin, luma->stride, 1, qp, enc->bit_depth);
            else
                filter_luma_segment(enc, origin, 1, luma->stride, qp, enc->bit_depth);
        }
}

/* Chroma edges on the 8x8 chroma grid, one line at a time, in chroma samples */
static void deblock_chroma(encoder *enc, plane *chroma, int component, int direction,
                           int x_start, int x_end, int y_start, int y_end)
{
    x_start = x_start < 0 ? 0 : x_start;
    x_end = x_end > enc->width8 / 2 ? enc->width8 / 2 : x_end;
    y_end = y_end > enc->height8 / 2 ? enc->height8 / 2 : y_end;
    for (int y = y_start; y < y_end; y++)
        for (int x = x_start; x < x_end; x++) {
            if (direction == 0 && (x == 0 || (x & 7)))
                continue;
            if (direction == 1 && (y == 0 || (y & 7)))
                continue;
            int lx = 2 * x, ly = 2 * y;
            int xp = direction == 0 ? lx - 1 : lx, yp = direction == 0 ? ly : ly - 1;
            if (!tu_edge(enc, xp, yp, lx, ly))
                continue;
            int qp = (enc->qpy_map[map_index(enc, xp, yp)] + enc->qpy_map[map_index(enc, lx, ly)] + 1) >> 1;
            int tc = chroma_tc(enc, component, qp);
            uint16_t *origin = chroma->samples + y * chroma->stride + x;
            filter_chroma_line(origin, direction == 0 ? 1 : chroma->stride, tc, enc->bit_depth);
        }
}

/* Deblocking pass of one CTU, in the loop filter's order: the CTU's vertical edges, then
   its horizontal edges from four columns left of the CTB to four columns short of its
   right boundary. The last CTU of a row also takes those four columns. */
void deblock_ctu(encoder *enc, plane *planes, int address)
{
    int x0 = (address % enc->ctb_columns) << CTB_LOG2;
    int y0 = (address / enc->ctb_columns) << CTB_LOG2;
    int row_end = address % enc->ctb_columns == enc->ctb_columns - 1;

    deblock_luma(enc, &planes[0], 0, x0, x0 + 64, y0, y0 + 64);
    for (int c = 1; c < 3; c++)
        deblock_chroma(enc, &planes[c], c, 0, x0 / 2, x0 / 2 + 32, y0 / 2, y0 / 2 + 32);

    deblock_luma(enc, &planes[0], 1, x0 - 4, x0 + (row_end ? 64 : 60), y0, y0 + 64);
    for (int c = 1; c < 3; c++)
        deblock_chroma(enc, &planes[c], c, 1, x0 / 2 - 4, x0 / 2 + (row_end ? 32 : 28), y0 / 2,
                       y0 / 2 + 32);
}
