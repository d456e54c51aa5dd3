/* Rough mode decision reference for the jr_rmd unit testbench */
#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define CTB 64
#define MAX_W 4096
#define MAX_H 2176
#define NUM_PU 341
#define NUM_MODES 35

/* Picture, padded to whole CTUs with replicated samples */
static int pic_w, pic_h, pic_w8, pic_h8, ctus_w, ctus_h, bit_depth;
static uint16_t *src;
static uint32_t rng_state;

/* Rough best modes per level on the 4x4 grid, plus the 64x64 mode per CTU */
static uint8_t *best_map[4];
static uint8_t *best64;

/* Results of the last CTU */
static int cand[NUM_PU][4];
static uint32_t satd_ctu;
static uint32_t satd_qg[16];

static const int angle_table[35] = {0,   0,   32,  26,  21,  17,  13,  9,   5,   2,   0,  -2,
                                    -5,  -9,  -13, -17, -21, -26, -32, -26, -21, -17, -13, -9,
                                    -5,  -2,  0,   2,   5,   9,   13,  17,  21,  26,  32};

static uint32_t next_random(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 17;
  rng_state ^= rng_state << 5;
  return rng_state;
}

static int clip3(int lo, int hi, int v) { return v < lo ? lo : (v > hi ? hi : v); }

static int sample(int x, int y) { return src[y * ctus_w * CTB + x]; }

/* Picture content kinds: 0 noise, 1 smooth ramps, 2 flat with edges, 3 mixed */
void rmd_ref_picture(int w, int h, int bd, int seed, int kind) {
  int max = (1 << bd) - 1;
  pic_w = w;
  pic_h = h;
  pic_w8 = (w + 7) & ~7;
  pic_h8 = (h + 7) & ~7;
  ctus_w = (pic_w8 + CTB - 1) / CTB;
  ctus_h = (pic_h8 + CTB - 1) / CTB;
  bit_depth = bd;
  rng_state = 0x9E3779B9u ^ (uint32_t)seed;
  free(src);
  src = (uint16_t *)calloc((size_t)ctus_w * CTB * ctus_h * CTB, sizeof(uint16_t));
  for (int y = 0; y < ctus_h * CTB; y++) {
    for (int x = 0; x < ctus_w * CTB; x++) {
      int v;
      int r = (int)(next_random() & 0xFFFF);
      switch (kind) {
        case 0: v = r & max; break;
        case 1: v = (x * 3 + y * 2) * (max + 1) / 1024 + (r & 1); break;
        case 2: v = ((x / 24 + y / 40) & 1) ? max * 3 / 4 : max / 5; break;
        default:
          v = (x < 96) ? (x * 5 + y * 7) % (max + 1) : ((y & 8) ? max : 0) + ((r & 15) - 8);
          break;
      }
      src[y * ctus_w * CTB + x] = (uint16_t)clip3(0, max, v);
    }
  }
  /* Replicate right of and below the picture, as the fetch does */
  for (int y = 0; y < ctus_h * CTB; y++) {
    for (int x = 0; x < ctus_w * CTB; x++) {
      int sx = x < w ? x : w - 1;
      int sy = y < h ? y : h - 1;
      src[y * ctus_w * CTB + x] = src[sy * ctus_w * CTB + sx];
    }
  }
  for (int l = 0; l < 4; l++) {
    free(best_map[l]);
    best_map[l] = (uint8_t *)calloc((size_t)(ctus_w * 16) * (ctus_h * 16), 1);
  }
  free(best64);
  best64 = (uint8_t *)calloc((size_t)ctus_w * ctus_h, 1);
}

int rmd_ref_sample(int x, int y) { return sample(x, y); }

/* H.265 6.4.1 with whole-picture raster CTU order and no slices */
static int zscan(int x, int y) {
  int bx = (x & 63) >> 2, by = (y & 63) >> 2, z = 0;
  for (int b = 0; b < 4; b++) {
    z |= ((bx >> b) & 1) << (2 * b);
    z |= ((by >> b) & 1) << (2 * b + 1);
  }
  return z;
}

static int available(int xc, int yc, int xn, int yn) {
  if (xn < 0 || yn < 0 || xn >= pic_w8 || yn >= pic_h8) return 0;
  int ctu_n = (yn >> 6) * ctus_w + (xn >> 6);
  int ctu_c = (yc >> 6) * ctus_w + (xc >> 6);
  if (ctu_n != ctu_c) return ctu_n < ctu_c;
  return zscan(xn, yn) < zscan(xc, yc);
}

/* Reference samples after substitution and filtering (H.265 8.4.4.2.2, 8.4.4.2.3).
   left[i] is p[-1][i-1] for i = 0..2N, top[i] is p[i-1][-1]. */
static void build_refs(int x0, int y0, int n, int mode, int *left, int *top) {
  int line[129], avail[129], count = 4 * n + 1, any = 0;
  /* line[0] = p[-1][2N-1] ... line[2N] = p[-1][-1] ... line[4N] = p[2N-1][-1] */
  for (int i = 0; i < count; i++) {
    int xn, yn;
    if (i < 2 * n) {
      xn = x0 - 1;
      yn = y0 + 2 * n - 1 - i;
    } else if (i == 2 * n) {
      xn = x0 - 1;
      yn = y0 - 1;
    } else {
      xn = x0 + i - 2 * n - 1;
      yn = y0 - 1;
    }
    avail[i] = available(x0, y0, xn, yn);
    line[i] = avail[i] ? sample(xn, yn) : 0;
    any |= avail[i];
  }
  if (!any) {
    for (int i = 0; i < count; i++) line[i] = 1 << (bit_depth - 1);
  } else {
    if (!avail[0]) {
      for (int i = 1; i < count; i++) {
        if (avail[i]) {
          line[0] = line[i];
          break;
        }
      }
    }
    for (int i = 1; i < count; i++) {
      if (!avail[i]) line[i] = line[i - 1];
    }
  }

  int filter = 0;
  if (mode != 1 && n != 4) {
    int dist = abs(mode - 26) < abs(mode - 10) ? abs(mode - 26) : abs(mode - 10);
    int thres = n == 8 ? 7 : (n == 16 ? 1 : 0);
    filter = dist > thres;
  }
  int out[129];
  memcpy(out, line, sizeof(out));
  if (filter) {
    int corner = line[2 * n], bottom = line[0], right = line[4 * n];
    int thr = 1 << (bit_depth - 5);
    if (n == 32 && abs(corner + right - 2 * line[2 * n + n]) < thr &&
        abs(corner + bottom - 2 * line[2 * n - n]) < thr) {
      for (int y = 0; y < 63; y++) out[2 * n - 1 - y] = ((63 - y) * corner + (y + 1) * bottom + 32) >> 6;
      for (int x = 0; x < 63; x++) out[2 * n + 1 + x] = ((63 - x) * corner + (x + 1) * right + 32) >> 6;
    } else {
      for (int i = 1; i < count - 1; i++) out[i] = (line[i - 1] + 2 * line[i] + line[i + 1] + 2) >> 2;
    }
  }
  for (int i = 0; i <= 2 * n; i++) left[i] = out[2 * n - i];
  for (int i = 0; i <= 2 * n; i++) top[i] = out[2 * n + i];
}

/* H.265 8.4.4.2.4 to 8.4.4.2.6, luma, edge filters below 32x32 */
static void predict(int x0, int y0, int n, int mode, int pred[32][32]) {
  int left[65], top[65];
  int max = (1 << bit_depth) - 1;
  int log2n = n == 4 ? 2 : n == 8 ? 3 : n == 16 ? 4 : 5;
  build_refs(x0, y0, n, mode, left, top);
  /* left[y + 1] = p[-1][y], top[x + 1] = p[x][-1], left[0] = top[0] = p[-1][-1] */
  if (mode == 0) {
    for (int y = 0; y < n; y++)
      for (int x = 0; x < n; x++)
        pred[y][x] = ((n - 1 - x) * left[y + 1] + (x + 1) * top[n + 1] + (n - 1 - y) * top[x + 1] +
                      (y + 1) * left[n + 1] + n) >> (log2n + 1);
    return;
  }
  if (mode == 1) {
    int sum = n;
    for (int i = 1; i <= n; i++) sum += left[i] + top[i];
    int dc = sum >> (log2n + 1);
    for (int y = 0; y < n; y++)
      for (int x = 0; x < n; x++) pred[y][x] = dc;
    if (n < 32) {
      pred[0][0] = (left[1] + 2 * dc + top[1] + 2) >> 2;
      for (int x = 1; x < n; x++) pred[0][x] = (top[x + 1] + 3 * dc + 2) >> 2;
      for (int y = 1; y < n; y++) pred[y][0] = (left[y + 1] + 3 * dc + 2) >> 2;
    }
    return;
  }
  int angle = angle_table[mode];
  int inv = 0;
  if (angle < 0) {
    static const int inv_table[33] = {0, 0, -4096, 0, 0, -1638, 0, 0, 0, -910, 0, 0, 0, -630,
                                      0, 0, 0, -482, 0, 0, 0, -390, 0, 0, 0, 0,  -315, 0,
                                      0, 0, 0, 0, -256};
    inv = inv_table[-angle];
  }
  int refbuf[200], *ref = refbuf + 64;
  int vertical = mode >= 18;
  int *main_side = vertical ? top : left;
  int *other_side = vertical ? left : top;
  for (int i = 0; i <= 2 * n; i++) ref[i] = main_side[i];
  if (angle < 0 && ((n * angle) >> 5) < -1) {
    for (int x = (n * angle) >> 5; x <= -1; x++) ref[x] = other_side[((x * inv + 128) >> 8)];
  }
  for (int a = 0; a < n; a++) {
    int idx = ((a + 1) * angle) >> 5;
    int fact = ((a + 1) * angle) & 31;
    for (int b = 0; b < n; b++) {
      int v;
      if (fact)
        v = ((32 - fact) * ref[b + idx + 1] + fact * ref[b + idx + 2] + 16) >> 5;
      else
        v = ref[b + idx + 1];
      if (vertical)
        pred[a][b] = v;
      else
        pred[b][a] = v;
    }
  }
  if (n < 32 && mode == 26) {
    for (int y = 0; y < n; y++) pred[y][0] = clip3(0, max, top[1] + ((left[y + 1] - left[0]) >> 1));
  }
  if (n < 32 && mode == 10) {
    for (int x = 0; x < n; x++) pred[0][x] = clip3(0, max, left[1] + ((top[x + 1] - top[0]) >> 1));
  }
}

static int hadamard_sum(int *res, int size) {
  int out = 0;
  for (int u = 0; u < size; u++) {
    for (int v = 0; v < size; v++) {
      int acc = 0;
      for (int i = 0; i < size; i++) {
        for (int j = 0; j < size; j++) {
          int sign = (__builtin_popcount(u & i) + __builtin_popcount(v & j)) & 1;
          acc += sign ? -res[i * size + j] : res[i * size + j];
        }
      }
      out += abs(acc);
    }
  }
  return out;
}

static int satd(int x0, int y0, int n, int pred[32][32]) {
  int total = 0;
  if (n == 4) {
    int res[16];
    for (int y = 0; y < 4; y++)
      for (int x = 0; x < 4; x++) res[y * 4 + x] = sample(x0 + x, y0 + y) - pred[y][x];
    return (hadamard_sum(res, 4) + 1) >> 1;
  }
  for (int by = 0; by < n; by += 8) {
    for (int bx = 0; bx < n; bx += 8) {
      int res[64];
      for (int y = 0; y < 8; y++)
        for (int x = 0; x < 8; x++) res[y * 8 + x] = sample(x0 + bx + x, y0 + by + y) - pred[by + y][bx + x];
      total += (hadamard_sum(res, 8) + 2) >> 2;
    }
  }
  return total;
}

static void mpm_list(int cand_a, int cand_b, int *mpm) {
  if (cand_a == cand_b) {
    if (cand_a < 2) {
      mpm[0] = 0;
      mpm[1] = 1;
      mpm[2] = 26;
    } else {
      mpm[0] = cand_a;
      mpm[1] = 2 + ((cand_a + 29) % 32);
      mpm[2] = 2 + ((cand_a - 2 + 1) % 32);
    }
  } else {
    mpm[0] = cand_a;
    mpm[1] = cand_b;
    mpm[2] = (cand_a != 0 && cand_b != 0) ? 0 : ((cand_a != 1 && cand_b != 1) ? 1 : 26);
  }
}

static int sqrt_lambda(int qp) {
  double v = sqrt(0.57 * pow(2.0, (qp - 12) / 3.0)) * 256.0;
  return (int)floor(v + 0.5) << (bit_depth - 8);
}

/* Sorts 35 costs and keeps the lowest, ties to the lower mode */
static void choose(const int64_t *cost, int *list, int keep) {
  int used[NUM_MODES] = {0};
  for (int k = 0; k < keep; k++) {
    int best = -1;
    for (int m = 0; m < NUM_MODES; m++) {
      if (!used[m] && (best < 0 || cost[m] < cost[best])) best = m;
    }
    used[best] = 1;
    list[k] = best;
  }
}

static int64_t pu_cost(int s, int mode, const int *mpm, int sql) {
  int bits = mode == mpm[0] ? 2 : ((mode == mpm[1] || mode == mpm[2]) ? 3 : 6);
  return s + ((sql * bits + 128) >> 8);
}

static int pu_index(int level, int px, int py) {
  static const int base[4] = {0, 256, 320, 336};
  int z = 0;
  for (int b = 0; b < 4; b++) {
    z |= ((px >> b) & 1) << (2 * b);
    z |= ((py >> b) & 1) << (2 * b + 1);
  }
  return base[level] + z;
}

/* Rough decision of CTU (cx, cy); CTUs must come in raster order */
void rmd_ref_ctu(int cx, int cy, int qp, int keep) {
  int sql = sqrt_lambda(qp);
  int grid_w = ctus_w * 16;
  static int satd32[4][NUM_MODES];
  memset(satd_qg, 0, sizeof(satd_qg));
  satd_ctu = 0;
  for (int level = 0; level < 4; level++) {
    int n = 4 << level;
    int per_side = CTB / n;
    /* Z-order walk so that neighbours are decided first */
    for (int z = 0; z < per_side * per_side; z++) {
      int px = 0, py = 0;
      for (int b = 0; b < 4; b++) {
        px |= ((z >> (2 * b)) & 1) << b;
        py |= ((z >> (2 * b + 1)) & 1) << b;
      }
      int x0 = cx * CTB + px * n, y0 = cy * CTB + py * n;
      int s[NUM_MODES];
      static int pred[32][32];
      for (int m = 0; m < NUM_MODES; m++) {
        predict(x0, y0, n, m, pred);
        s[m] = satd(x0, y0, n, pred);
        if (level == 3) satd32[z][m] = s[m];
      }
      int cand_a = 1, cand_b = 1;
      if (available(x0, y0, x0 - 1, y0)) cand_a = best_map[level][(y0 >> 2) * grid_w + ((x0 - 1) >> 2)];
      if (available(x0, y0, x0, y0 - 1) && ((y0 - 1) >> 6) == (y0 >> 6))
        cand_b = best_map[level][((y0 - 1) >> 2) * grid_w + (x0 >> 2)];
      int mpm[3];
      mpm_list(cand_a, cand_b, mpm);
      int64_t cost[NUM_MODES];
      for (int m = 0; m < NUM_MODES; m++) cost[m] = pu_cost(s[m], m, mpm, sql);
      int list[4];
      choose(cost, list, keep);
      int pu = pu_index(level, px, py);
      for (int k = 0; k < keep; k++) cand[pu][k] = list[k];
      for (int y = 0; y < n / 4; y++)
        for (int x = 0; x < n / 4; x++) best_map[level][((y0 >> 2) + y) * grid_w + (x0 >> 2) + x] = (uint8_t)list[0];
      if (level == 1 && x0 < pic_w8 && y0 < pic_h8) {
        satd_ctu += (uint32_t)s[list[0]];
        satd_qg[z >> 2] += (uint32_t)s[list[0]];
      }
    }
  }
  /* 64x64 from the four 32x32 SATDs */
  int s64[NUM_MODES];
  for (int m = 0; m < NUM_MODES; m++) s64[m] = satd32[0][m] + satd32[1][m] + satd32[2][m] + satd32[3][m];
  int cand_a = (cx > 0) ? best64[cy * ctus_w + cx - 1] : 1;
  int mpm[3];
  mpm_list(cand_a, 1, mpm);
  int64_t cost[NUM_MODES];
  for (int m = 0; m < NUM_MODES; m++) cost[m] = pu_cost(s64[m], m, mpm, sql);
  int list[4];
  choose(cost, list, keep);
  for (int k = 0; k < keep; k++) cand[340][k] = list[k];
  best64[cy * ctus_w + cx] = (uint8_t)list[0];
}

int rmd_ref_cand(int pu, int k) { return cand[pu][k]; }
int rmd_ref_satd_ctu(void) { return (int)satd_ctu; }
int rmd_ref_satd_qg(int i) { return (int)satd_qg[i]; }
int rmd_ref_ctus_w(void) { return ctus_w; }
int rmd_ref_ctus_h(void) { return ctus_h; }

#ifdef __cplusplus
}
#endif
