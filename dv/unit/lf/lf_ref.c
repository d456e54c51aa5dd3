// Deblocking reference (H.265 clause 8.7.2) and picture generator for tb_lf
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#define CTB 64

#ifdef __cplusplus
#define DPI_EXPORT extern "C"
#else
#define DPI_EXPORT
#endif

static int pic_w, pic_h, pic_w8, pic_h8, ctb_cols, ctb_rows, bit_depth;
static int grid_w, grid_h;
static uint16_t *rec[3];
static uint16_t *out[3];
static uint8_t *qp_map;
static uint8_t *edge_map;
static uint32_t rng_state;
static int strong_count, weak_count, chroma_count;

static const int beta_table[52] = {
    0,  0,  0,  0,  0,  0,  0,  0,  0,  0,  0,  0,  0,  0,  0,  0,  6,  7,
    8,  9,  10, 11, 12, 13, 14, 15, 16, 17, 18, 20, 22, 24, 26, 28, 30, 32,
    34, 36, 38, 40, 42, 44, 46, 48, 50, 52, 54, 56, 58, 60, 62, 64};

static const int tc_table[54] = {
    0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0,  0,  0,  0,
    1, 1, 1, 1, 1, 1, 1, 1, 1, 2, 2, 2, 2, 3, 3,  3,  3,  4,
    4, 4, 5, 5, 6, 6, 7, 8, 9, 10, 11, 13, 14, 16, 18, 20, 22, 24};

static uint32_t rnd(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 17;
  rng_state ^= rng_state << 5;
  return rng_state;
}

static int rnd_range(int lo, int hi) { return lo + (int)(rnd() % (uint32_t)(hi - lo + 1)); }

static int clip3(int lo, int hi, int v) { return v < lo ? lo : (v > hi ? hi : v); }

static int plane_w(int c) { return c ? grid_w / 2 : grid_w; }

static uint16_t *at(uint16_t *plane, int c, int y, int x) { return &plane[y * plane_w(c) + x]; }

// Picture maps, one per CTU, indexed as the recon buffer side data
static uint8_t *qp_cell(int cx, int cy, int i) { return &qp_map[(cy * ctb_cols + cx) * 64 + i]; }
static uint8_t *edge_cell(int cx, int cy, int i) { return &edge_map[(cy * ctb_cols + cx) * 256 + i]; }

static int qpy_at(int x, int y) { return *qp_cell(x >> 6, y >> 6, ((y & 63) >> 3) * 8 + ((x & 63) >> 3)); }
static int edge_at(int x, int y, int bit) {
  return (*edge_cell(x >> 6, y >> 6, ((y & 63) >> 2) * 16 + ((x & 63) >> 2)) >> bit) & 1;
}

// Sample content of one transform block
static void fill_block(int x, int y, int size, int level) {
  int max = (1 << bit_depth) - 1;
  int scale = 1 << (bit_depth - 8);
  // Mostly smooth blocks, so every filter decision is taken often
  int kind = rnd_range(0, 9);
  int noise = kind < 6 ? (kind < 3 ? 0 : 1) : (kind < 8 ? 3 : 40);
  int gx = kind < 3 ? 0 : rnd_range(-2, 2);
  int gy = kind < 3 ? 0 : rnd_range(-2, 2);
  for (int c = 0; c < 3; c++) {
    int sub = c ? 1 : 0;
    int base = c ? rnd_range(60, 190) : level;
    for (int j = 0; j < (size >> sub); j++) {
      for (int i = 0; i < (size >> sub); i++) {
        int v = base + gx * i + gy * j + rnd_range(-noise, noise);
        *at(rec[c], c, (y >> sub) + j, (x >> sub) + i) = (uint16_t)clip3(0, max, v * scale + rnd_range(0, scale - 1));
      }
    }
  }
}

static void mark_tu(int cx, int cy, int x, int y, int size) {
  for (int j = 0; j < size / 4; j++) {
    for (int i = 0; i < size / 4; i++) {
      uint8_t *e = edge_cell(cx, cy, ((y / 4) + j) * 16 + (x / 4) + i);
      *e |= (uint8_t)((i == 0 ? 1 : 0) | (j == 0 ? 2 : 0));
    }
  }
}

static int qp_lo, qp_hi, picture_level;

static void gen_cu(int cx, int cy, int x, int y, int log2) {
  int size = 1 << log2;
  int ax = cx * CTB + x;
  int ay = cy * CTB + y;
  if (ax >= pic_w8 || ay >= pic_h8) return;
  int inside = ax + size <= pic_w8 && ay + size <= pic_h8;
  int split = 0;
  if (log2 > 3) split = !inside || rnd_range(0, 9) < (log2 == 6 ? 6 : 5);
  if (split) {
    int half = size / 2;
    gen_cu(cx, cy, x, y, log2 - 1);
    gen_cu(cx, cy, x + half, y, log2 - 1);
    gen_cu(cx, cy, x, y + half, log2 - 1);
    gen_cu(cx, cy, x + half, y + half, log2 - 1);
    return;
  }
  int qp = rnd_range(qp_lo, qp_hi);
  for (int j = 0; j < size / 8; j++)
    for (int i = 0; i < size / 8; i++) *qp_cell(cx, cy, ((y / 8) + j) * 8 + (x / 8) + i) = (uint8_t)qp;
  int level = rnd_range(0, 1) ? picture_level + rnd_range(-6, 6) : rnd_range(20, 235);
  if (log2 == 6) {
    for (int q = 0; q < 4; q++) {
      mark_tu(cx, cy, x + (q & 1) * 32, y + (q >> 1) * 32, 32);
      fill_block(ax + (q & 1) * 32, ay + (q >> 1) * 32, 32, level + rnd_range(-6, 6));
    }
  } else if (log2 == 3 && rnd_range(0, 3) == 0) {
    fill_block(ax, ay, 8, level);
    for (int q = 0; q < 4; q++) mark_tu(cx, cy, x + (q & 1) * 4, y + (q >> 1) * 4, 4);
  } else {
    mark_tu(cx, cy, x, y, size);
    fill_block(ax, ay, size, level);
  }
}

// New random picture: recon samples, TU partitions and QpY maps
DPI_EXPORT void lfr_init(int width, int height, int depth, int seed, int qp_min, int qp_max) {
  for (int c = 0; c < 3; c++) {
    free(rec[c]);
    free(out[c]);
  }
  free(qp_map);
  free(edge_map);
  pic_w = width;
  pic_h = height;
  pic_w8 = (width + 7) & ~7;
  pic_h8 = (height + 7) & ~7;
  ctb_cols = (pic_w8 + CTB - 1) / CTB;
  ctb_rows = (pic_h8 + CTB - 1) / CTB;
  grid_w = ctb_cols * CTB;
  grid_h = ctb_rows * CTB;
  bit_depth = depth;
  qp_lo = qp_min;
  qp_hi = qp_max;
  rng_state = 0x9e3779b9u ^ (uint32_t)seed * 2654435761u;
  if (rng_state == 0) rng_state = 1;
  for (int c = 0; c < 3; c++) {
    int n = (c ? grid_w * grid_h / 4 : grid_w * grid_h);
    rec[c] = (uint16_t *)malloc(sizeof(uint16_t) * n);
    out[c] = (uint16_t *)malloc(sizeof(uint16_t) * n);
    // Outside the picture the recon buffer holds anything
    for (int i = 0; i < n; i++) rec[c][i] = (uint16_t)(rnd() & ((1u << depth) - 1));
  }
  qp_map = (uint8_t *)calloc((size_t)ctb_cols * ctb_rows * 64, 1);
  edge_map = (uint8_t *)calloc((size_t)ctb_cols * ctb_rows * 256, 1);
  for (int i = 0; i < ctb_cols * ctb_rows * 64; i++) qp_map[i] = (uint8_t)rnd_range(0, 51);
  picture_level = rnd_range(40, 215);
  for (int cy = 0; cy < ctb_rows; cy++)
    for (int cx = 0; cx < ctb_cols; cx++) gen_cu(cx, cy, 0, 0, 6);
}

DPI_EXPORT int lfr_rec(int c, int y, int x) { return *at(rec[c], c, y, x); }
DPI_EXPORT int lfr_qp(int cx, int cy, int i) { return *qp_cell(cx, cy, i); }
DPI_EXPORT int lfr_edge(int cx, int cy, int i) { return *edge_cell(cx, cy, i); }
DPI_EXPORT int lfr_out(int c, int y, int x) { return *at(out[c], c, y, x); }

// Luma segments filtered strong and weak, chroma segments with tc above 0
DPI_EXPORT int lfr_segments(int kind) { return kind == 0 ? strong_count : (kind == 1 ? weak_count : chroma_count); }

// Samples of the W8 x H8 picture that the filter changed, to show coverage
DPI_EXPORT int lfr_changed(int c) {
  int count = 0;
  int sub = c ? 1 : 0;
  for (int y = 0; y < (pic_h8 >> sub); y++)
    for (int x = 0; x < (pic_w8 >> sub); x++) count += *at(out[c], c, y, x) != *at(rec[c], c, y, x);
  return count;
}

// Luma edge segment of four lines, clause 8.7.2.5.3 and 8.7.2.5.7
static void luma_segment(int x, int y, int vertical, int beta_offset, int tc_offset) {
  uint16_t *p[4][4];
  uint16_t *q[4][4];
  for (int k = 0; k < 4; k++) {
    for (int i = 0; i < 4; i++) {
      p[k][i] = vertical ? at(out[0], 0, y + k, x - 1 - i) : at(out[0], 0, y - 1 - i, x + k);
      q[k][i] = vertical ? at(out[0], 0, y + k, x + i) : at(out[0], 0, y + i, x + k);
    }
  }
  int qp_p = vertical ? qpy_at(x - 1, y) : qpy_at(x, y - 1);
  int qp_q = qpy_at(x, y);
  int qpl = (qp_q + qp_p + 1) >> 1;
  int beta = beta_table[clip3(0, 51, qpl + beta_offset * 2)] * (1 << (bit_depth - 8));
  int tc = tc_table[clip3(0, 53, qpl + 2 * (2 - 1) + tc_offset * 2)] * (1 << (bit_depth - 8));
  int max = (1 << bit_depth) - 1;
#define P(k, i) (*p[k][i])
#define Q(k, i) (*q[k][i])
  int dp0 = abs(P(0, 2) - 2 * P(0, 1) + P(0, 0));
  int dp3 = abs(P(3, 2) - 2 * P(3, 1) + P(3, 0));
  int dq0 = abs(Q(0, 2) - 2 * Q(0, 1) + Q(0, 0));
  int dq3 = abs(Q(3, 2) - 2 * Q(3, 1) + Q(3, 0));
  int dpq0 = dp0 + dq0;
  int dpq3 = dp3 + dq3;
  int dp = dp0 + dp3;
  int dq = dq0 + dq3;
  int d = dpq0 + dpq3;
  if (d >= beta) return;
  int sam[2];
  for (int n = 0; n < 2; n++) {
    int k = n ? 3 : 0;
    int dpq = 2 * (n ? dpq3 : dpq0);
    sam[n] = dpq < (beta >> 2) && abs(P(k, 3) - P(k, 0)) + abs(Q(k, 0) - Q(k, 3)) < (beta >> 3) &&
             abs(P(k, 0) - Q(k, 0)) < ((5 * tc + 1) >> 1);
  }
  int strong = sam[0] && sam[1];
  if (strong) strong_count++;
  else weak_count++;
  int dep = dp < ((beta + (beta >> 1)) >> 3);
  int deq = dq < ((beta + (beta >> 1)) >> 3);
  for (int k = 0; k < 4; k++) {
    int p0 = P(k, 0), p1 = P(k, 1), p2 = P(k, 2), p3 = P(k, 3);
    int q0 = Q(k, 0), q1 = Q(k, 1), q2 = Q(k, 2), q3 = Q(k, 3);
    if (strong) {
      *p[k][0] = (uint16_t)clip3(p0 - 2 * tc, p0 + 2 * tc, (p2 + 2 * p1 + 2 * p0 + 2 * q0 + q1 + 4) >> 3);
      *p[k][1] = (uint16_t)clip3(p1 - 2 * tc, p1 + 2 * tc, (p2 + p1 + p0 + q0 + 2) >> 2);
      *p[k][2] = (uint16_t)clip3(p2 - 2 * tc, p2 + 2 * tc, (2 * p3 + 3 * p2 + p1 + p0 + q0 + 4) >> 3);
      *q[k][0] = (uint16_t)clip3(q0 - 2 * tc, q0 + 2 * tc, (p1 + 2 * p0 + 2 * q0 + 2 * q1 + q2 + 4) >> 3);
      *q[k][1] = (uint16_t)clip3(q1 - 2 * tc, q1 + 2 * tc, (p0 + q0 + q1 + q2 + 2) >> 2);
      *q[k][2] = (uint16_t)clip3(q2 - 2 * tc, q2 + 2 * tc, (p0 + q0 + q1 + 3 * q2 + 2 * q3 + 4) >> 3);
    } else {
      int delta = (9 * (q0 - p0) - 3 * (q1 - p1) + 8) >> 4;
      if (abs(delta) >= tc * 10) continue;
      delta = clip3(-tc, tc, delta);
      *p[k][0] = (uint16_t)clip3(0, max, p0 + delta);
      *q[k][0] = (uint16_t)clip3(0, max, q0 - delta);
      if (dep) {
        int dlp = clip3(-(tc >> 1), tc >> 1, (((p2 + p0 + 1) >> 1) - p1 + delta) >> 1);
        *p[k][1] = (uint16_t)clip3(0, max, p1 + dlp);
      }
      if (deq) {
        int dlq = clip3(-(tc >> 1), tc >> 1, (((q2 + q0 + 1) >> 1) - q1 - delta) >> 1);
        *q[k][1] = (uint16_t)clip3(0, max, q1 + dlq);
      }
    }
  }
#undef P
#undef Q
}

// Table 8-10, ChromaArrayType 1
static int chroma_qp(int qpi) {
  static const int mid[14] = {29, 30, 31, 32, 33, 33, 34, 34, 35, 35, 36, 36, 37, 37};
  if (qpi < 30) return qpi;
  if (qpi > 43) return qpi - 6;
  return mid[qpi - 30];
}

// Chroma edge segment of four lines, clause 8.7.2.5.5 and 8.7.2.5.8
static void chroma_segment(int c, int xc, int yc, int vertical, int qp_offset, int tc_offset) {
  int qp_p = vertical ? qpy_at(2 * xc - 1, 2 * yc) : qpy_at(2 * xc, 2 * yc - 1);
  int qp_q = qpy_at(2 * xc, 2 * yc);
  int qpc = chroma_qp(((qp_q + qp_p + 1) >> 1) + qp_offset);
  int tc = tc_table[clip3(0, 53, qpc + 2 + tc_offset * 2)] * (1 << (bit_depth - 8));
  int max = (1 << bit_depth) - 1;
  if (tc > 0) chroma_count++;
  for (int k = 0; k < 4; k++) {
    uint16_t *p0 = vertical ? at(out[c], c, yc + k, xc - 1) : at(out[c], c, yc - 1, xc + k);
    uint16_t *p1 = vertical ? at(out[c], c, yc + k, xc - 2) : at(out[c], c, yc - 2, xc + k);
    uint16_t *q0 = vertical ? at(out[c], c, yc + k, xc) : at(out[c], c, yc, xc + k);
    uint16_t *q1 = vertical ? at(out[c], c, yc + k, xc + 1) : at(out[c], c, yc + 1, xc + k);
    int delta = clip3(-tc, tc, ((((*q0 - *p0) * 4) + *p1 - *q1 + 4) >> 3));
    int np0 = clip3(0, max, *p0 + delta);
    int nq0 = clip3(0, max, *q0 - delta);
    *p0 = (uint16_t)np0;
    *q0 = (uint16_t)nq0;
  }
}

// Whole-picture deblocking: every vertical edge, then every horizontal edge
DPI_EXPORT void lfr_deblock(int disable, int beta_offset, int tc_offset, int cb_offset, int cr_offset) {
  for (int c = 0; c < 3; c++) {
    int n = (c ? grid_w * grid_h / 4 : grid_w * grid_h);
    memcpy(out[c], rec[c], sizeof(uint16_t) * n);
  }
  strong_count = 0;
  weak_count = 0;
  chroma_count = 0;
  if (disable) return;
  for (int dir = 1; dir >= 0; dir--) {
    for (int y = 0; y < pic_h8; y += 4) {
      for (int x = 0; x < pic_w8; x += 4) {
        int on_grid = dir ? (x % 8 == 0 && x > 0) : (y % 8 == 0 && y > 0);
        if (on_grid && edge_at(x, y, dir ? 0 : 1)) luma_segment(x, y, dir, beta_offset, tc_offset);
      }
    }
    for (int yc = 0; yc < pic_h8 / 2; yc += 4) {
      for (int xc = 0; xc < pic_w8 / 2; xc += 4) {
        int on_grid = dir ? (xc % 8 == 0 && xc > 0) : (yc % 8 == 0 && yc > 0);
        if (on_grid && edge_at(2 * xc, 2 * yc, dir ? 0 : 1)) {
          chroma_segment(1, xc, yc, dir, cb_offset, tc_offset);
          chroma_segment(2, xc, yc, dir, cr_offset, tc_offset);
        }
      }
    }
  }
}
