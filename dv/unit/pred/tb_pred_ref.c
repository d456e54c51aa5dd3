/* H.265 intra prediction reference (clause 8.4.4.2) for the jr_pred testbench */
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define MAX_W 576
#define MAX_H 320
#define BENCHES 2

struct picture {
  int w8, h8;        /* picture size rounded up to 8 */
  int plane_w, plane_h;
  int bd;
  uint16_t src[3][MAX_H][MAX_W];
  uint16_t rec[3][MAX_H][MAX_W];
};

static struct picture pics[BENCHES];
static uint32_t rng_state[BENCHES];
static int strong_count[BENCHES];
static int substitute_count[BENCHES];

int pred_strong_count(int bench) { return strong_count[bench]; }
int pred_substitute_count(int bench) { return substitute_count[bench]; }

static uint32_t next_random(int bench) {
  uint32_t x = rng_state[bench];
  x ^= x << 13;
  x ^= x >> 17;
  x ^= x << 5;
  rng_state[bench] = x;
  return x;
}

static int clip(int v, int lo, int hi) { return v < lo ? lo : (v > hi ? hi : v); }

/* One of three textures: noise, smooth ramps with a little noise, near flat */
static int texture(int bench, int kind, int comp, int x, int y, int bd) {
  int max = (1 << bd) - 1;
  int v;
  switch (kind) {
    case 0:
      v = (int)(next_random(bench) & (uint32_t)max);
      break;
    case 1:
      v = ((x * (3 + comp) + y * (5 - comp)) << (bd - 8)) / 2 + (int)(next_random(bench) % 3);
      v = v % (max + 1);
      break;
    default:
      v = (100 << (bd - 8)) + (int)(next_random(bench) % 2) + (x > 40 ? 1 : 0);
      break;
  }
  return clip(v, 0, max);
}

void pred_gen(int bench, int seed, int pic_w, int pic_h, int bd, int kind) {
  struct picture *p = &pics[bench];
  rng_state[bench] = (uint32_t)seed * 2654435761u + 1u;
  p->w8 = (pic_w + 7) & ~7;
  p->h8 = (pic_h + 7) & ~7;
  p->plane_w = (pic_w + 63) & ~63;
  p->plane_h = (pic_h + 63) & ~63;
  p->bd = bd;
  for (int c = 0; c < 3; c++) {
    int w = c ? p->plane_w / 2 : p->plane_w;
    int h = c ? p->plane_h / 2 : p->plane_h;
    for (int y = 0; y < h; y++) {
      for (int x = 0; x < w; x++) {
        p->src[c][y][x] = (uint16_t)texture(bench, kind, c, x, y, bd);
        p->rec[c][y][x] = (uint16_t)texture(bench, kind, c, x + 7, y + 3, bd);
      }
    }
  }
}

int pred_src(int bench, int comp, int x, int y) {
  struct picture *p = &pics[bench];
  int w = comp ? p->plane_w / 2 : p->plane_w;
  int h = comp ? p->plane_h / 2 : p->plane_h;
  if (x < 0 || y < 0 || x >= w || y >= h) return 0;
  return p->src[comp][y][x];
}

int pred_rec(int bench, int comp, int x, int y) {
  struct picture *p = &pics[bench];
  int w = comp ? p->plane_w / 2 : p->plane_w;
  int h = comp ? p->plane_h / 2 : p->plane_h;
  if (x < 0 || y < 0 || x >= w || y >= h) return 0;
  return p->rec[comp][y][x];
}

/* z-scan order address of the minimum TB holding luma (x, y), clause 6.5.2 */
static long zscan(int x, int y, int ctbs_per_row) {
  int ctb = (y >> 6) * ctbs_per_row + (x >> 6);
  int bx = (x & 63) >> 2, by = (y & 63) >> 2;
  long m = 0;
  for (int i = 0; i < 4; i++) {
    m |= (long)((bx >> i) & 1) << (2 * i);
    m |= (long)((by >> i) & 1) << (2 * i + 1);
  }
  return (long)ctb * 256 + m;
}

/* Availability, clause 6.4.1, with slices starting at slice_addr */
static int available(const struct picture *p, int xcur, int ycur, int xn, int yn, int slice_addr) {
  int cpr = p->plane_w / 64;
  if (xn < 0 || yn < 0 || xn >= p->w8 || yn >= p->h8) return 0;
  int nb_ctb = (yn >> 6) * cpr + (xn >> 6);
  if (nb_ctb < slice_addr) return 0;
  return zscan(xn, yn, cpr) < zscan(xcur, ycur, cpr);
}

/* Whether the block of size n holding luma (x, y) lies in the picture, for samples of the
   current CTU */
static int level_inside(const struct picture *p, int x, int y, int n, int ctu_x, int ctu_y) {
  if (x >> 6 != ctu_x || y >> 6 != ctu_y) return 1;
  int bx = x & ~(n - 1), by = y & ~(n - 1);
  return bx + n <= p->w8 && by + n <= p->h8;
}

static const int angle_table[35] = {0,  0,   32,  26,  21,  17,  13,  9,   5,   2,   0,   -2,
                                    -5, -9,  -13, -17, -21, -26, -32, -26, -21, -17, -13, -9,
                                    -5, -2,  0,   2,   5,   9,   13,  17,  21,  26,  32};

/*
 * Predict the TU at component position (x0, y0) within the CTU (ctu_x, ctu_y).
 * recon selects the reference values: 0 is the decision pass, which reads source inside the
 * CTU for chroma and the reconstruction (standing in for the level's edges) for luma.
 */
void pred_ref(int bench, int comp, int x0, int y0, int log2n, int mode, int recon, int ctu_x,
              int ctu_y, int slice_addr, int *out) {
  const struct picture *p = &pics[bench];
  int n = 1 << log2n;
  int sub = comp ? 1 : 0;
  int ctb = 64 >> sub;
  int gx0 = ctu_x * ctb + x0;
  int gy0 = ctu_y * ctb + y0;
  int bd = p->bd;
  /* ref[k]: k = 0..2n-1 left from the top, 2n corner, 2n+1.. top */
  int left[64], top[64], corner;
  int lav[64], tav[64], cav;

#define SAMPLE(gx, gy)                                                                    \
  ((!recon && comp != 0 && (gx) >= ctu_x * ctb && (gx) < ctu_x * ctb + ctb &&             \
    (gy) >= ctu_y * ctb && (gy) < ctu_y * ctb + ctb)                                      \
       ? pred_src(bench, comp, gx, gy)                                                    \
       : pred_rec(bench, comp, gx, gy))

  for (int i = 0; i < 2 * n; i++) {
    left[i] = SAMPLE(gx0 - 1, gy0 + i);
    lav[i] = available(p, gx0 << sub, gy0 << sub, (gx0 - 1) << sub, (gy0 + i) << sub, slice_addr);
    top[i] = SAMPLE(gx0 + i, gy0 - 1);
    tav[i] = available(p, gx0 << sub, gy0 << sub, (gx0 + i) << sub, (gy0 - 1) << sub, slice_addr);
  }
  corner = SAMPLE(gx0 - 1, gy0 - 1);
  cav = available(p, gx0 << sub, gy0 << sub, (gx0 - 1) << sub, (gy0 - 1) << sub, slice_addr);

  /* Same-depth luma decision: a sample inside the CTU needs its block of this size inside
     the picture */
  if (!recon && comp == 0) {
    for (int i = 0; i < 2 * n; i++) {
      lav[i] = lav[i] && level_inside(p, gx0 - 1, gy0 + i, n, ctu_x, ctu_y);
      tav[i] = tav[i] && level_inside(p, gx0 + i, gy0 - 1, n, ctu_x, ctu_y);
    }
    cav = cav && level_inside(p, gx0 - 1, gy0 - 1, n, ctu_x, ctu_y);
  }

  /* Substitution, clause 8.4.4.2.2, in the order bottom-left up, then right */
  int seq[129], sav[129], len = 4 * n + 1;
  for (int i = 0; i < 2 * n; i++) {
    seq[i] = left[2 * n - 1 - i];
    sav[i] = lav[2 * n - 1 - i];
  }
  seq[2 * n] = corner;
  sav[2 * n] = cav;
  for (int i = 0; i < 2 * n; i++) {
    seq[2 * n + 1 + i] = top[i];
    sav[2 * n + 1 + i] = tav[i];
  }
  int any = 0;
  for (int i = 0; i < len; i++) any |= sav[i];
  if (!any) {
    for (int i = 0; i < len; i++) seq[i] = 1 << (bd - 1);
  } else {
    for (int i = 0; i < len; i++) substitute_count[bench] += !sav[i];
    if (!sav[0]) {
      for (int i = 1; i < len; i++) {
        if (sav[i]) {
          seq[0] = seq[i];
          break;
        }
      }
    }
    for (int i = 1; i < len; i++) {
      if (!sav[i]) seq[i] = seq[i - 1];
    }
  }

  /* Filtering, clause 8.4.4.2.3, luma only */
  int filter = 0;
  if (comp == 0 && mode != 1 && n != 4) {
    int d1 = abs(mode - 26), d2 = abs(mode - 10);
    int dmin = d1 < d2 ? d1 : d2;
    int thres = n == 8 ? 7 : (n == 16 ? 1 : 0);
    filter = dmin > thres;
  }
  int fseq[129];
  memcpy(fseq, seq, sizeof(fseq));
  if (filter) {
    int c = seq[2 * n], tl = seq[4 * n], tm = seq[2 * n + n], ll = seq[0], lm = seq[n];
    int strong = n == 32 && abs(c + tl - 2 * tm) < (1 << (bd - 5)) &&
                 abs(c + ll - 2 * lm) < (1 << (bd - 5));
    if (strong) {
      strong_count[bench]++;
      /* left p[-1][y] = seq[2n-1-y], top p[x][-1] = seq[2n+1+x] */
      for (int y = 0; y < 63; y++) fseq[2 * n - 1 - y] = ((63 - y) * c + (y + 1) * ll + 32) >> 6;
      for (int x = 0; x < 63; x++) fseq[2 * n + 1 + x] = ((63 - x) * c + (x + 1) * tl + 32) >> 6;
    } else {
      for (int i = 1; i < len - 1; i++) fseq[i] = (seq[i - 1] + 2 * seq[i] + seq[i + 1] + 2) >> 2;
    }
  }
  /* P(x, y) with x, y = -1 .. 2n-1 */
#define PL(y) fseq[2 * n - 1 - (y)]
#define PT(x) fseq[2 * n + 1 + (x)]
#define PC fseq[2 * n]

  int edge = comp == 0 && n < 32;
  int maxv = (1 << bd) - 1;
  for (int y = 0; y < n; y++) {
    for (int x = 0; x < n; x++) {
      int v;
      if (mode == 0) {
        v = ((n - 1 - x) * PL(y) + (x + 1) * PT(n) + (n - 1 - y) * PT(x) + (y + 1) * PL(n) + n) >>
            (log2n + 1);
      } else if (mode == 1) {
        int sum = n;
        for (int i = 0; i < n; i++) sum += PT(i) + PL(i);
        int dc = sum >> (log2n + 1);
        v = dc;
        if (edge && x == 0 && y == 0)
          v = (PL(0) + 2 * dc + PT(0) + 2) >> 2;
        else if (edge && y == 0)
          v = (PT(x) + 3 * dc + 2) >> 2;
        else if (edge && x == 0)
          v = (PL(y) + 3 * dc + 2) >> 2;
      } else {
        int angle = angle_table[mode];
        int refbuf[200];
        int *ref = refbuf + 64;
        int vertical = mode >= 18;
        /* main side and side, 8.4.4.2.6 */
        ref[0] = PC;
        for (int i = 1; i <= 2 * n; i++) ref[i] = vertical ? PT(i - 1) : PL(i - 1);
        if (angle < 0 && (n * angle) >> 5 < -1) {
          static const int inv_table[35] = {0,     0,     0,     0,     0,    0,    0,    0,    0,
                                            0,     0,     -4096, -1638, -910, -630, -482, -390, -315,
                                            -256,  -315,  -390,  -482,  -630, -910, -1638, -4096};
          int inv = inv_table[mode];
          for (int k = (n * angle) >> 5; k <= -1; k++) {
            int s = -1 + ((k * inv + 128) >> 8);
            ref[k] = s < 0 ? PC : (vertical ? PL(s) : PT(s));
          }
        }
        int along = vertical ? y : x;
        int across = vertical ? x : y;
        int pos = (along + 1) * angle;
        int idx = pos >> 5, fact = pos & 31;
        if (fact)
          v = ((32 - fact) * ref[across + idx + 1] + fact * ref[across + idx + 2] + 16) >> 5;
        else
          v = ref[across + idx + 1];
        if (edge && mode == 26 && x == 0) v = clip(PT(0) + ((PL(y) - PC) >> 1), 0, maxv);
        if (edge && mode == 10 && y == 0) v = clip(PL(0) + ((PT(x) - PC) >> 1), 0, maxv);
      }
      out[y * n + x] = v;
    }
  }
}

#ifdef __cplusplus
}
#endif
