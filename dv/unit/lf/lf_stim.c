// Random reconstruction, maps and source for tb_lf, filtered by the reference model
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#define CTB 64

#include "unit_filter.h"

#ifdef __cplusplus
#define DPI_EXPORT extern "C"
#else
#define DPI_EXPORT
#endif

static int pic_w, pic_h, pic_w8, pic_h8, ctb_cols, ctb_rows, bit_depth;
static int grid_w, grid_h;
static uint16_t *rec[3];
static uint16_t *src[3];
static uint8_t *qp_map;
static uint8_t *edge_map;
static int32_t *tu_ids;
static int tu_count;
static uint8_t *minimal;
static uint32_t rng_state;
static int extreme;
static unit_filter filter;
static int filter_live;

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
    int base = c ? (extreme ? (level < 128 ? rnd_range(0, 8) : rnd_range(247, 255)) : rnd_range(60, 190))
                 : level;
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
      tu_ids[((cy * CTB + y) / 4 + j) * (grid_w / 4) + (cx * CTB + x) / 4 + i] = tu_count;
    }
  }
  tu_count++;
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
  if (extreme) level = rnd_range(0, 1) ? rnd_range(0, 6) : rnd_range(249, 255);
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

// New random picture: recon samples, TU partitions and QpY maps. With extreme set, the
// samples sit at both ends of the range, so that band offsets reach both end positions.
DPI_EXPORT void lfs_init(int width, int height, int depth, int seed, int qp_min, int qp_max,
                         int extreme_levels) {
  for (int c = 0; c < 3; c++) {
    free(rec[c]);
    free(src[c]);
  }
  free(qp_map);
  free(edge_map);
  free(tu_ids);
  free(minimal);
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
  extreme = extreme_levels;
  rng_state = 0x9e3779b9u ^ (uint32_t)seed * 2654435761u;
  if (rng_state == 0) rng_state = 1;
  for (int c = 0; c < 3; c++) {
    int n = (c ? grid_w * grid_h / 4 : grid_w * grid_h);
    rec[c] = (uint16_t *)malloc(sizeof(uint16_t) * n);
    src[c] = (uint16_t *)malloc(sizeof(uint16_t) * n);
    // Outside the picture the recon buffer holds anything
    for (int i = 0; i < n; i++) rec[c][i] = (uint16_t)(rnd() & ((1u << depth) - 1));
  }
  qp_map = (uint8_t *)calloc((size_t)ctb_cols * ctb_rows * 64, 1);
  edge_map = (uint8_t *)calloc((size_t)ctb_cols * ctb_rows * 256, 1);
  tu_ids = (int32_t *)calloc((size_t)(grid_w / 4) * (grid_h / 4), sizeof(int32_t));
  minimal = (uint8_t *)calloc((size_t)ctb_cols * ctb_rows, 1);
  tu_count = 0;
  for (int i = 0; i < ctb_cols * ctb_rows * 64; i++) qp_map[i] = (uint8_t)rnd_range(0, 51);
  picture_level = rnd_range(40, 215);
  for (int cy = 0; cy < ctb_rows; cy++)
    for (int cx = 0; cx < ctb_cols; cx++) gen_cu(cx, cy, 0, 0, 6);
}

DPI_EXPORT void lfs_set_minimal(int address) { minimal[address] = 1; }

// Source samples, edge-replicated beyond W and H as the source store holds them.
// Pattern 0 is the reconstruction itself, 1 adds a small fixed texture, 2 pulls dark
// samples up and bright ones down by far more than the largest offset, and 3 smooths
// the reconstruction along the edge class (cx + cy) % 4 of each CTU.
static int source_value(int c, int y, int x, int pattern) {
  static const int neighbours[4][2][2] = {{{-1, 0}, {1, 0}}, {{0, -1}, {0, 1}}, {{-1, -1}, {1, 1}},
                                          {{1, -1}, {-1, 1}}};
  int pw = c ? pic_w / 2 : pic_w, ph = c ? pic_h / 2 : pic_h;
  int maximum = (1 << bit_depth) - 1;
  int value;
  if (x >= pw) x = pw - 1;
  if (y >= ph) y = ph - 1;
  value = *at(rec[c], c, y, x);
  if (pattern == 1) value += ((x * 7 + y * 13 + c * 5) % 9) - 4 + ((x / 16 + y / 16) % 3);
  if (pattern == 2) value += value < (maximum + 1) / 2 ? (maximum + 1) / 4 : -(maximum + 1) / 4;
  if (pattern == 3) {
    int size = c ? CTB / 2 : CTB;
    int class_ = (x / size + y / size) % 4;
    int xa = clip3(0, pw - 1, x + neighbours[class_][0][0]);
    int ya = clip3(0, ph - 1, y + neighbours[class_][0][1]);
    int xb = clip3(0, pw - 1, x + neighbours[class_][1][0]);
    int yb = clip3(0, ph - 1, y + neighbours[class_][1][1]);
    value = (*at(rec[c], c, ya, xa) + 2 * value + *at(rec[c], c, yb, xb) + 2) >> 2;
  }
  return clip3(0, maximum, value);
}

// The reference model filters the picture with the job's settings
DPI_EXPORT void lfs_filter(int deblock_disable, int beta_offset, int tc_offset, int cb_offset,
                           int cr_offset, int sao_luma, int sao_chroma, int pattern,
                           int slice_ctus) {
  jr_model_job job;
  jr_model_defaults(&job);
  job.width = pic_w;
  job.height = pic_h;
  job.p010 = bit_depth == 10;
  job.deblock_disable = deblock_disable;
  job.beta_offset_div2 = beta_offset;
  job.tc_offset_div2 = tc_offset;
  job.cb_qp_offset = cb_offset;
  job.cr_qp_offset = cr_offset;
  job.sao_luma = sao_luma;
  job.sao_chroma = sao_chroma;
  job.slice_ctus = slice_ctus;
  if (filter_live) unit_filter_free(&filter);
  unit_filter_start(&filter, &job);
  filter_live = 1;

  encoder *enc = &filter.enc;
  for (int c = 0; c < 3; c++) {
    int pw = c ? grid_w / 2 : grid_w;
    int ph = c ? grid_h / 2 : grid_h;
    for (int y = 0; y < ph; y++)
      for (int x = 0; x < pw; x++) {
        src[c][y * pw + x] = (uint16_t)source_value(c, y, x, pattern);
        enc->source[c].samples[y * enc->source[c].stride + x] = src[c][y * pw + x];
        enc->recon[c].samples[y * enc->recon[c].stride + x] = *at(rec[c], c, y, x);
      }
  }
  for (int y = 0; y < grid_h; y += 4)
    for (int x = 0; x < grid_w; x += 4) {
      enc->qpy_map[map_index(enc, x, y)] = (int8_t)qpy_at(x, y);
      enc->tu_map[map_index(enc, x, y)] = tu_ids[(y / 4) * (grid_w / 4) + x / 4];
    }
  unit_filter_run(&filter, minimal);
}

DPI_EXPORT int lfs_rec(int c, int y, int x) { return *at(rec[c], c, y, x); }
DPI_EXPORT int lfs_source(int c, int y, int x) { return *at(src[c], c, y, x); }
DPI_EXPORT int lfs_qp(int cx, int cy, int i) { return *qp_cell(cx, cy, i); }
DPI_EXPORT int lfs_edge(int cx, int cy, int i) { return *edge_cell(cx, cy, i); }

// Written picture and deblocked picture of the model
DPI_EXPORT int model_out(int c, int y, int x) {
  const plane *p = &filter.enc.recon[c];
  return p->samples[y * p->stride + x];
}

DPI_EXPORT int model_deblocked(int c, int y, int x) {
  const plane *p = &filter.deblocked[c];
  return p->samples[y * p->stride + x];
}

// SAO parameters of a CTU in the fields of jr_sao_t: merge left, merge up, luma and chroma
// type, luma and chroma class, three band positions, then the offsets by component
DPI_EXPORT int model_sao_field(int address, int field) {
  const sao_params *params = &filter.enc.sao[address];
  switch (field) {
    case 0: return params->merge_left;
    case 1: return params->merge_up;
    case 2: return params->component[0].type;
    case 3: return params->component[1].type;
    case 4: return params->component[0].eo_class;
    case 5: return params->component[1].eo_class;
    default: break;
  }
  if (field < 9) return params->component[field - 6].band_position;
  return params->component[(field - 9) / 4].offset[(field - 9) % 4];
}

// Samples of the W8 x H8 picture that the model changed, to show coverage
DPI_EXPORT int model_changed(int c) {
  int count = 0;
  int sub = c ? 1 : 0;
  for (int y = 0; y < (pic_h8 >> sub); y++)
    for (int x = 0; x < (pic_w8 >> sub); x++) count += model_out(c, y, x) != *at(rec[c], c, y, x);
  return count;
}
