// Reference for the forward and inverse transform paths, written from
// H.265 clauses 6.5.3 to 6.5.5, 7.4.9.11 and 8.6, and the encoding algorithm
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif
int xfm_ref_fwd(int log2n, int comp, int mode, int qpy, int ts, int bd, int cb_off, int cr_off,
                int sdh, int qoff, const int *res, int *lvl);
void xfm_ref_inv(int log2n, int comp, int qpy, int ts, int bd, int cb_off, int cr_off,
                 const int *lvl, int *resid);
#ifdef __cplusplus
}
#endif

static int mat32[32][32];
static int mat_ready;

static const int dst4[4][4] = {
    {29, 55, 74, 84}, {74, 74, 0, -74}, {84, -29, -74, 55}, {55, -84, 74, -29}};

// 8-point matrix as printed in H.265 clause 8.6.4.2, used to check the build
static const int dct8[8][8] = {
    {64, 64, 64, 64, 64, 64, 64, 64},     {89, 75, 50, 18, -18, -50, -75, -89},
    {83, 36, -36, -83, -83, -36, 36, 83}, {75, -18, -89, -50, 50, 89, 18, -75},
    {64, -64, -64, 64, 64, -64, -64, 64}, {50, -89, 18, 75, -75, -18, 89, -50},
    {36, -83, 83, -36, -36, 83, -83, 36}, {18, -50, 75, -89, 89, -75, 50, -18}};

// Odd-row coefficients of each size, first half of row 1 of each level
static const int odd32[16] = {90, 90, 88, 85, 82, 78, 73, 67, 61, 54, 46, 38, 31, 22, 13, 4};
static const int odd16[8] = {90, 87, 80, 70, 57, 43, 25, 9};

// Build the 32-point matrix from the cosine symmetry: entry (k, n) has
// angle (2n+1)k pi/64, and the magnitude depends only on that angle.
static void build_matrix(void) {
  int wave[33];
  for (int m = 0; m <= 32; m++) wave[m] = 0;
  for (int i = 0; i < 16; i++) wave[2 * i + 1] = odd32[i];
  for (int i = 0; i < 8; i++) wave[4 * i + 2] = odd16[i];
  for (int i = 0; i < 4; i++) wave[8 * i + 4] = dct8[1][i];
  wave[8] = 83;
  wave[24] = 36;
  wave[16] = 64;
  for (int k = 0; k < 32; k++) {
    for (int n = 0; n < 32; n++) {
      if (k == 0) {
        mat32[k][n] = 64;
        continue;
      }
      int a = ((2 * n + 1) * k) % 128;
      if (a > 64) a = 128 - a;
      mat32[k][n] = a <= 32 ? wave[a] : -wave[64 - a];
    }
  }
  for (int k = 0; k < 8; k++)
    for (int n = 0; n < 8; n++)
      if (mat32[k * 4][n] != dct8[k][n]) {
        fprintf(stderr, "xfm_ref: matrix build error at %d %d\n", k, n);
        exit(2);
      }
  // Rows are near-orthogonal with norm about 64*64*32
  for (int a = 0; a < 32; a++)
    for (int b = 0; b < 32; b++) {
      long s = 0;
      for (int n = 0; n < 32; n++) s += (long)mat32[a][n] * mat32[b][n];
      long want = a == b ? 131072 : 0;
      if (labs(s - want) > 600) {
        fprintf(stderr, "xfm_ref: matrix rows %d %d not orthogonal (%ld)\n", a, b, s);
        exit(2);
      }
    }
  mat_ready = 1;
}

static int coef(int n_size, int dst, int k, int n) {
  if (!mat_ready) build_matrix();
  if (dst) return dst4[k][n];
  return mat32[k * (32 / n_size)][n];
}

static int64_t rshift_round(int64_t v, int s) { return (v + ((int64_t)1 << (s - 1))) >> s; }

static int clip3(int lo, int hi, int64_t v) { return v < lo ? lo : v > hi ? hi : (int)v; }

static int comp_qp(int comp, int qpy, int bd, int cb_off, int cr_off) {
  int off = 6 * (bd - 8);
  if (comp == 0) return qpy + off;
  static const int tab[14] = {29, 30, 31, 32, 33, 33, 34, 34, 35, 35, 36, 36, 37, 37};
  int qpi = clip3(-off, 57, qpy + (comp == 1 ? cb_off : cr_off));
  int qpc = qpi < 30 ? qpi : qpi > 43 ? qpi - 6 : tab[qpi - 30];
  return qpc + off;
}

static int scan_index(int log2n, int comp, int mode) {
  if (log2n == 2 || (log2n == 3 && comp == 0)) {
    if (mode >= 6 && mode <= 14) return 2;
    if (mode >= 22 && mode <= 30) return 1;
  }
  return 0;
}

// Scan order arrays of H.265 clauses 6.5.3 to 6.5.5, as (x, y) pairs
static void scan_order(int size, int scan, int *xs, int *ys) {
  int i = 0;
  if (scan == 0) {
    int x = 0, y = 0;
    while (i < size * size) {
      while (y >= 0) {
        if (x < size && y < size) {
          xs[i] = x;
          ys[i] = y;
          i++;
        }
        y--;
        x++;
      }
      y = x;
      x = 0;
    }
  } else if (scan == 1) {
    for (int y = 0; y < size; y++)
      for (int x = 0; x < size; x++) {
        xs[i] = x;
        ys[i] = y;
        i++;
      }
  } else {
    for (int x = 0; x < size; x++)
      for (int y = 0; y < size; y++) {
        xs[i] = x;
        ys[i] = y;
        i++;
      }
  }
}

// Returns the number of groups in which sign hiding changed a level
int xfm_ref_fwd(int log2n, int comp, int mode, int qpy, int ts, int bd, int cb_off, int cr_off,
                int sdh, int qoff, const int *res, int *lvl) {
  int n_size = 1 << log2n;
  int dst = comp == 0 && log2n == 2 && !ts;
  static int64_t mid[32][32];
  static int64_t c[32][32];
  static int64_t delta[32][32];
  static int level[32][32];

  if (ts) {
    for (int y = 0; y < n_size; y++)
      for (int x = 0; x < n_size; x++) c[y][x] = (int64_t)res[y * n_size + x] << (13 - bd);
  } else {
    int s1 = log2n - 1 + bd - 8;
    int s2 = log2n + 6;
    for (int y = 0; y < n_size; y++)
      for (int k = 0; k < n_size; k++) {
        int64_t s = 0;
        for (int x = 0; x < n_size; x++) s += (int64_t)coef(n_size, dst, k, x) * res[y * n_size + x];
        mid[y][k] = rshift_round(s, s1);
      }
    for (int v = 0; v < n_size; v++)
      for (int u = 0; u < n_size; u++) {
        int64_t s = 0;
        for (int y = 0; y < n_size; y++) s += coef(n_size, dst, v, y) * mid[y][u];
        c[v][u] = rshift_round(s, s2);
      }
  }

  static const int qscale[6] = {26214, 23302, 20560, 18396, 16384, 14564};
  int qp = comp_qp(comp, qpy, bd, cb_off, cr_off);
  int qbits = 14 + qp / 6 + (15 - bd - log2n);
  for (int v = 0; v < n_size; v++)
    for (int u = 0; u < n_size; u++) {
      int64_t a = c[v][u] < 0 ? -c[v][u] : c[v][u];
      int64_t t = a * qscale[qp % 6];
      int64_t l = (t + ((int64_t)qoff << (qbits - 9))) >> qbits;
      delta[v][u] = (t - (l << qbits)) >> (qbits - 8);
      int64_t sl = c[v][u] < 0 ? -l : l;
      level[v][u] = clip3(-32768, 32767, sl);
    }

  int flips = 0;
  if (sdh) {
    int scan = scan_index(log2n, comp, mode);
    int cg_size = n_size / 4;
    int cgx[64], cgy[64], px[16], py[16];
    scan_order(cg_size, scan, cgx, cgy);
    scan_order(4, scan, px, py);
    int last_cg = -1, last_n = -1;
    for (int s = 0; s < cg_size * cg_size; s++)
      for (int n = 0; n < 16; n++)
        if (level[cgy[s] * 4 + py[n]][cgx[s] * 4 + px[n]] != 0) {
          last_cg = s;
          last_n = n;
        }
    for (int s = 0; s <= last_cg; s++) {
      int *lv[16];
      int64_t cc[16], dd[16];
      for (int n = 0; n < 16; n++) {
        int v = cgy[s] * 4 + py[n], u = cgx[s] * 4 + px[n];
        lv[n] = &level[v][u];
        cc[n] = c[v][u];
        dd[n] = delta[v][u];
      }
      int first = 16, last = -1, sum = 0;
      for (int n = 0; n < 16; n++)
        if (*lv[n] != 0) {
          if (first == 16) first = n;
          last = n;
          sum += abs(*lv[n]);
        }
      if (last < 0 || last - first < 4) continue;
      int signbit = *lv[first] < 0;
      if ((sum & 1) == signbit) continue;
      int64_t best = INT64_MAX;
      int best_n = -1, best_change = 0;
      int top = s == last_cg ? last_n : 15;
      for (int n = top; n >= 0; n--) {
        int64_t cost;
        int change;
        if (*lv[n] != 0) {
          if (dd[n] > 0) {
            cost = -dd[n];
            change = 1;
          } else {
            change = -1;
            cost = (n == first && abs(*lv[n]) == 1) ? INT64_MAX : dd[n];
          }
        } else if (n < first) {
          int sb = cc[n] < 0;
          if (sb != signbit) {
            cost = INT64_MAX;
            change = 1;
          } else {
            cost = -dd[n];
            change = 1;
          }
        } else {
          cost = -dd[n];
          change = 1;
        }
        if (cost < best) {
          best = cost;
          best_n = n;
          best_change = change;
        }
      }
      if (best_n < 0) {
        fprintf(stderr, "xfm_ref: no sign hiding candidate\n");
        exit(2);
      }
      if (*lv[best_n] == 32767 || *lv[best_n] == -32768) best_change = -1;
      int mag = abs(*lv[best_n]) + best_change;
      *lv[best_n] = cc[best_n] < 0 ? -mag : mag;
      flips++;
    }
  }

  for (int v = 0; v < n_size; v++)
    for (int u = 0; u < n_size; u++) lvl[v * n_size + u] = level[v][u];
  return flips;
}

void xfm_ref_inv(int log2n, int comp, int qpy, int ts, int bd, int cb_off, int cr_off,
                 const int *lvl, int *resid) {
  static const int level_scale[6] = {40, 45, 51, 57, 64, 72};
  int n_size = 1 << log2n;
  int dst = comp == 0 && log2n == 2 && !ts;
  int qp = comp_qp(comp, qpy, bd, cb_off, cr_off);
  int bd_shift = bd + log2n - 5;
  static int d[32][32];
  static int g[32][32];
  static int64_t r[32][32];
  for (int v = 0; v < n_size; v++)
    for (int u = 0; u < n_size; u++) {
      int64_t x = (int64_t)lvl[v * n_size + u] * 16 * level_scale[qp % 6];
      x = x * ((int64_t)1 << (qp / 6));
      d[v][u] = clip3(-32768, 32767, rshift_round(x, bd_shift));
    }
  if (ts) {
    for (int y = 0; y < n_size; y++)
      for (int x = 0; x < n_size; x++) r[y][x] = (int64_t)d[y][x] << 7;
  } else {
    for (int y = 0; y < n_size; y++)
      for (int x = 0; x < n_size; x++) {
        int64_t s = 0;
        for (int k = 0; k < n_size; k++) s += (int64_t)coef(n_size, dst, k, y) * d[k][x];
        g[y][x] = clip3(-32768, 32767, (s + 64) >> 7);
      }
    for (int y = 0; y < n_size; y++)
      for (int x = 0; x < n_size; x++) {
        int64_t s = 0;
        for (int k = 0; k < n_size; k++) s += (int64_t)coef(n_size, dst, k, x) * g[y][k];
        r[y][x] = s;
      }
  }
  int shift = 20 - bd;
  for (int y = 0; y < n_size; y++)
    for (int x = 0; x < n_size; x++) resid[y * n_size + x] = (int)rshift_round(r[y][x], shift);
}
