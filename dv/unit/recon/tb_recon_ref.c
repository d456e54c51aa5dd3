/* Scaling and inverse transform reference (H.265 clauses 8.6.2 to 8.6.4) for the jr_recon testbench */
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Quarter-wave magnitudes of the 32-point DCT, for angles m * pi / 64 */
static const int wave[32] = {64, 90, 90, 90, 89, 88, 87, 85, 83, 82, 80, 78, 75, 73, 70, 67,
                             64, 61, 57, 54, 50, 46, 43, 38, 36, 31, 25, 22, 18, 13, 9,  4};

static const int dst4[4][4] = {{29, 55, 74, 84}, {74, 74, 0, -74}, {84, -29, -74, 55},
                               {55, -84, 74, -29}};

static const int level_scale[6] = {40, 45, 51, 57, 64, 72};

/* Row k, column n of the N-point DCT matrix, from the 32-point one */
static int dct(int log2n, int k, int n) {
  int row = k << (5 - log2n);
  if (row == 0) return 64;
  int m = (row * (2 * n + 1)) % 128;
  if (m <= 32) return m == 32 ? 0 : wave[m];
  if (m <= 64) return -wave[64 - m];
  if (m <= 96) return -wave[m - 64];
  return wave[128 - m];
}

static int64_t clip(int64_t v, int64_t lo, int64_t hi) { return v < lo ? lo : (v > hi ? hi : v); }

static int chroma_qp(int qpi) {
  static const int table[14] = {29, 30, 31, 32, 33, 33, 34, 34, 35, 35, 36, 36, 37, 37};
  if (qpi < 30) return qpi;
  if (qpi > 43) return qpi - 6;
  return table[qpi - 30];
}

void recon_resid(int comp, int log2n, int qpy, int cb_offset, int cr_offset, int bd, int ts,
                 const int *levels, int *resid) {
  int n = 1 << log2n;
  int offset = 6 * (bd - 8);
  int qp;
  int64_t d[1024], g[1024];

  if (comp == 0) {
    qp = qpy + offset;
  } else {
    int qpi = (int)clip(qpy + (comp == 1 ? cb_offset : cr_offset), -offset, 57);
    qp = chroma_qp(qpi) + offset;
  }

  /* Scaling with m = 16 */
  int scale_shift = bd + log2n - 5;
  for (int i = 0; i < n * n; i++) {
    int64_t v = ((int64_t)levels[i] * 16 * level_scale[qp % 6]) << (qp / 6);
    d[i] = clip((v + ((int64_t)1 << (scale_shift - 1))) >> scale_shift, -32768, 32767);
  }

  int shift = 20 - bd;
  if (ts) {
    for (int i = 0; i < n * n; i++) {
      resid[i] = (int)(((d[i] << 7) + ((int64_t)1 << (shift - 1))) >> shift);
    }
    return;
  }

  int use_dst = comp == 0 && log2n == 2;
  /* Columns: g[y][x] from d[k][x] */
  for (int x = 0; x < n; x++) {
    for (int y = 0; y < n; y++) {
      int64_t e = 0;
      for (int k = 0; k < n; k++) e += d[k * n + x] * (use_dst ? dst4[k][y] : dct(log2n, k, y));
      g[y * n + x] = clip((e + 64) >> 7, -32768, 32767);
    }
  }
  /* Rows, then the bit-depth shift */
  for (int y = 0; y < n; y++) {
    for (int x = 0; x < n; x++) {
      int64_t r = 0;
      for (int k = 0; k < n; k++) r += g[y * n + k] * (use_dst ? dst4[k][x] : dct(log2n, k, x));
      resid[y * n + x] = (int)((r + ((int64_t)1 << (shift - 1))) >> shift);
    }
  }
}

#ifdef __cplusplus
}
#endif
