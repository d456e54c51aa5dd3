/* Stage-2 reference for the jr_rdo unit test: stimulus hashes and the expected
 * CTU records of the rough-only reconstruction pass, written from H.265 clauses
 * 6.5.3 to 6.5.5, 7.3.8, 8.4.2 and 8.6.1 and the encoding algorithm document. */
#include <stdint.h>
#include <string.h>
#include <stdlib.h>
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define WORD_BITS 296
#define WORD_U32 10
#define MAX_WORDS 460
#define MODE_PLANAR 0
#define MODE_DC 1
#define MODE_VER 26

enum { KIND_CG = 0, KIND_CTU = 1, KIND_CU = 2, KIND_TU = 3 };

static struct {
  int pic_w8, pic_h8, slice_qp, qg_depth, bit_depth;
  uint64_t seed;
} cfg;

/* State carried from CTU to CTU */
static int last_qpy;
static int left_modes[16];

/* Expected output of the current CTU */
static uint32_t words[MAX_WORDS][WORD_U32];
static int nwords;
static uint32_t cus[64][4];
static int ncus;

static uint64_t mix(uint64_t x) {
  x += 0x9e3779b97f4a7c15ull;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
  return x ^ (x >> 31);
}

static uint64_t hash(int a, int b, int c, int d, int e, int f, int g, int h) {
  uint64_t x = cfg.seed;
  int v[8] = {a, b, c, d, e, f, g, h};
  for (int i = 0; i < 8; i++) x = mix(x ^ (uint64_t)(uint32_t)v[i] ^ ((uint64_t)i << 40));
  return x;
}

static void set_bits(uint32_t *w, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int b = lsb + i;
    if ((value >> i) & 1) w[b / 32] |= 1u << (b % 32);
    else w[b / 32] &= ~(1u << (b % 32));
  }
}

/* Packs fields from the most significant end, as a packed struct does */
typedef struct {
  uint32_t *w;
  int pos;
} packer_t;

static void put(packer_t *p, int width, uint64_t value) {
  p->pos -= width;
  set_bits(p->w, p->pos, width, value & ((width == 64) ? ~0ull : ((1ull << width) - 1)));
}

void ref_config(int pic_w, int pic_h, int slice_qp, int qg_depth, int bit_depth, int seed) {
  cfg.pic_w8 = (pic_w + 7) & ~7;
  cfg.pic_h8 = (pic_h + 7) & ~7;
  cfg.slice_qp = slice_qp;
  cfg.qg_depth = qg_depth;
  cfg.bit_depth = bit_depth;
  cfg.seed = mix((uint64_t)seed * 7919u + 17u);
  last_qpy = slice_qp;
  for (int i = 0; i < 16; i++) left_modes[i] = MODE_DC;
}

int ref_cand_mode(int addr, int pu, int k) {
  uint64_t h = hash(1, addr, pu, k, 0, 0, 0, 0);
  /* Favour the modes that change the scan and the MPM corner cases */
  static const int favoured[8] = {0, 1, 10, 26, 6, 14, 22, 30};
  if ((h & 3) == 0) return favoured[(h >> 8) & 7];
  return (int)((h >> 16) % 35);
}

int ref_qg_qp(int addr, int idx16) {
  int shift = 2 * (2 - cfg.qg_depth);
  int origin = (idx16 >> shift) << shift;
  uint64_t h = hash(2, addr, origin, 0, 0, 0, 0, 0);
  int qp;
  switch (h & 15) {
  case 0: qp = 0; break;
  case 1: qp = 51; break;
  default: qp = cfg.slice_qp + (int)((h >> 8) % 9) - 4; break;
  }
  if (qp < 0) qp = 0;
  if (qp > 51) qp = 51;
  return qp;
}

static int tb_level(int addr, int comp, int log2, int x4, int y4, int cg, int mode, int qp, int pos) {
  uint64_t tb = hash(3, addr, comp, log2, x4, y4, mode, qp);
  uint64_t cgh = hash(4, (int)tb, (int)(tb >> 32), cg, 0, 0, 0, 0);
  uint64_t ch = hash(5, (int)cgh, (int)(cgh >> 32), pos, 0, 0, 0, 0);
  if ((tb % 10) < 4) return 0;
  if ((cgh % 10) < 5 && cg != 0) return 0;
  if ((ch % 10) < 7) return 0;
  int mag = 1 + (int)((ch >> 8) % 4);
  if (((ch >> 20) & 63) == 0) mag = 1000 + (int)((ch >> 28) % 31768);
  return ((ch >> 4) & 1) ? -mag : mag;
}

void ref_levels(int addr, int comp, int log2, int x4, int y4, int cg, int mode, int qp, svBitVecVal *out) {
  for (int i = 0; i < 8; i++) out[i] = 0;
  for (int p = 0; p < 16; p++) {
    int v = tb_level(addr, comp, log2, x4, y4, cg, mode, qp, p);
    set_bits(out, 16 * p, 16, (uint16_t)(int16_t)v);
  }
}

int ref_sse(int addr, int comp, int x4, int y4) { return (int)(hash(6, addr, comp, x4, y4, 0, 0, 0) & 0xffff); }

/* Scans of H.265 clause 6.5.3 to 6.5.5: order[i] = {x, y} */
static void make_scan(int scan, int size, int order[][2]) {
  int i = 0;
  if (scan == 0) {
    int x = 0, y = 0;
    while (i < size * size) {
      while (y >= 0) {
        if (x < size && y < size) {
          order[i][0] = x;
          order[i][1] = y;
          i++;
        }
        y--;
        x++;
      }
      y = x;
      x = 0;
    }
  } else {
    for (int a = 0; a < size; a++)
      for (int b = 0; b < size; b++) {
        order[i][0] = (scan == 1) ? b : a;
        order[i][1] = (scan == 1) ? a : b;
        i++;
      }
  }
}

static int scan_index(int comp, int log2, int mode) {
  if (log2 == 2 || (log2 == 3 && comp == 0)) {
    if (mode >= 6 && mode <= 14) return 2;
    if (mode >= 22 && mode <= 30) return 1;
  }
  return 0;
}

/* One CTU */
static int ctu_addr, lim8x, lim8y, left_avail;
static int mode_map[16][16];
static int qpy_map[8][8];
static int qg_qps[16];
static int first_qg_in_slice;
static int qg_pred, qg_delta_coded, qg_delta;

static int pu_index(int x8, int y8, int log2) {
  int z8 = 0;
  for (int b = 0; b < 3; b++) z8 |= ((x8 >> b) & 1) << (2 * b) | ((y8 >> b) & 1) << (2 * b + 1);
  switch (log2) {
  case 6: return 340;
  case 5: return 336 + (z8 >> 4);
  case 4: return 320 + (z8 >> 2);
  default: return 256 + z8;
  }
}

static int mpm_fields(int x4, int y4, int mode, int *flag, int *idx, int *rem) {
  int a, b, c[3];
  if (x4 > 0) a = mode_map[y4][x4 - 1];
  else a = left_avail ? left_modes[y4] : MODE_DC;
  b = (y4 > 0) ? mode_map[y4 - 1][x4] : MODE_DC; /* above the CTB counts as DC */
  if (a == b) {
    if (a < 2) {
      c[0] = MODE_PLANAR;
      c[1] = MODE_DC;
      c[2] = MODE_VER;
    } else {
      c[0] = a;
      c[1] = 2 + ((a + 29) % 32);
      c[2] = 2 + ((a - 2 + 1) % 32);
    }
  } else {
    c[0] = a;
    c[1] = b;
    if (a != MODE_PLANAR && b != MODE_PLANAR) c[2] = MODE_PLANAR;
    else if (a != MODE_DC && b != MODE_DC) c[2] = MODE_DC;
    else c[2] = MODE_VER;
  }
  *flag = 0;
  *idx = 0;
  *rem = 0;
  for (int i = 0; i < 3; i++)
    if (c[i] == mode) {
      *flag = 1;
      *idx = i;
      return 0;
    }
  /* Sort ascending and step down past each smaller candidate */
  for (int i = 0; i < 2; i++)
    for (int j = i + 1; j < 3; j++)
      if (c[i] > c[j]) {
        int t = c[i];
        c[i] = c[j];
        c[j] = t;
      }
  int r = mode;
  for (int i = 2; i >= 0; i--)
    if (r > c[i]) r--;
  *rem = r;
  return 0;
}

/* Codes one TB; returns its cbf */
static int code_tb(int comp, int log2, int x4, int y4, int mode, int qp) {
  int n = 1 << log2, m = n / 4;
  int lv[32][32];
  for (int cg = 0; cg < m * m; cg++)
    for (int p = 0; p < 16; p++)
      lv[(cg / m) * 4 + p / 4][(cg % m) * 4 + p % 4] = tb_level(ctu_addr, comp, log2, x4, y4, cg, mode, qp, p);
  int scan = scan_index(comp, log2, mode);
  int sub[64][2], in[16][2];
  make_scan(scan, m, sub);
  make_scan(scan, 4, in);
  int last_x = -1, last_y = -1;
  for (int s = m * m - 1; s >= 0 && last_x < 0; s--)
    for (int k = 15; k >= 0; k--) {
      int x = sub[s][0] * 4 + in[k][0], y = sub[s][1] * 4 + in[k][1];
      if (lv[y][x] != 0) {
        last_x = x;
        last_y = y;
        break;
      }
    }
  if (last_x < 0) return 0;
  for (int cg = 0; cg < m * m; cg++) {
    uint32_t *w = words[nwords++];
    memset(w, 0, sizeof(words[0]));
    for (int p = 0; p < 16; p++) set_bits(w, 16 * p, 16, (uint16_t)(int16_t)lv[(cg / m) * 4 + p / 4][(cg % m) * 4 + p % 4]);
    if (cg == 0) {
      packer_t pk = {w, 256 + 33};
      put(&pk, 2, comp);
      put(&pk, 3, log2);
      put(&pk, 4, x4);
      put(&pk, 4, y4);
      put(&pk, 1, 0);
      put(&pk, 2, scan);
      put(&pk, 5, last_x);
      put(&pk, 5, last_y);
      put(&pk, 7, m * m);
      set_bits(w, 294, 2, KIND_TU);
    } else {
      set_bits(w, 294, 2, KIND_CG);
    }
  }
  return 1;
}

static void code_cu(int x8, int y8, int log2) {
  int size8 = 1 << (log2 - 3), x4 = 2 * x8, y4 = 2 * y8;
  int mode = ref_cand_mode(ctu_addr, pu_index(x8, y8, log2), 0);
  int flag, idx, rem;
  mpm_fields(x4, y4, mode, &flag, &idx, &rem);
  for (int y = y4; y < y4 + 2 * size8; y++)
    for (int x = x4; x < x4 + 2 * size8; x++) mode_map[y][x] = mode;

  /* Quantization group of H.265 clause 8.6.1 */
  int qg8 = 8 >> cfg.qg_depth;
  int xq = x8 & ~(qg8 - 1), yq = y8 & ~(qg8 - 1);
  int qg_start = (xq == x8 && yq == y8);
  int z16 = ((yq >> 2) & 1) << 3 | ((xq >> 2) & 1) << 2 | ((yq >> 1) & 1) << 1 | ((xq >> 1) & 1);
  int intended = qg_qps[z16];
  if (qg_start) {
    int prev = first_qg_in_slice ? cfg.slice_qp : last_qpy;
    first_qg_in_slice = 0;
    int qa = (xq > 0) ? qpy_map[yq][xq - 1] : prev;
    int qb = (yq > 0) ? qpy_map[yq - 1][xq] : prev;
    qg_pred = (qa + qb + 1) >> 1;
    qg_delta_coded = 0;
    qg_delta = 0;
  }

  int cu_word = nwords++;
  memset(words[cu_word], 0, sizeof(words[0]));
  int cbf_l = 0, cbf_cb = 0, cbf_cr = 0, delta_here = 0;
  int ntu = (log2 == 6) ? 4 : 1;
  for (int t = 0; t < ntu; t++) {
    int tl = (log2 == 6) ? 5 : log2;
    int lx = x4 + ((log2 == 6) ? (t & 1) * 8 : 0), ly = y4 + ((log2 == 6) ? (t >> 1) * 4 * 2 : 0);
    int cx = x8 + ((log2 == 6) ? (t & 1) * 4 : 0), cy = y8 + ((log2 == 6) ? (t >> 1) * 4 : 0);
    int c0 = code_tb(0, tl, lx, ly, mode, intended);
    int c1 = code_tb(1, tl - 1, cx, cy, mode, intended);
    int c2 = code_tb(2, tl - 1, cx, cy, mode, intended);
    cbf_l |= c0 << t;
    cbf_cb |= c1 << t;
    cbf_cr |= c2 << t;
    if ((c0 || c1 || c2) && !qg_delta_coded) {
      int off = 6 * (cfg.bit_depth - 8);
      int d = intended - qg_pred;
      if (d > 25 + off / 2) d -= 52 + off;
      if (d < -(26 + off / 2)) d += 52 + off;
      qg_delta = d;
      qg_delta_coded = 1;
      delta_here = 1;
    }
  }
  int off = 6 * (cfg.bit_depth - 8);
  int dval = qg_delta_coded ? qg_delta : 0;
  int qpy = ((qg_pred + dval + 52 + 2 * off) % (52 + off)) - off;
  for (int y = y8; y < y8 + size8; y++)
    for (int x = x8; x < x8 + size8; x++) qpy_map[y][x] = qpy;
  last_qpy = qpy;

  uint32_t *w = words[cu_word];
  packer_t pk = {w, 100};
  put(&pk, 3, x8);
  put(&pk, 3, y8);
  put(&pk, 2, log2 - 3);
  put(&pk, 1, 0);
  put(&pk, 4, flag);
  put(&pk, 8, idx);
  put(&pk, 20, rem);
  put(&pk, 24, mode);
  put(&pk, 3, 4);
  put(&pk, 6, mode);
  put(&pk, 4, cbf_l);
  put(&pk, 4, cbf_cb);
  put(&pk, 4, cbf_cr);
  put(&pk, 1, delta_here);
  put(&pk, 7, delta_here ? qg_delta : 0);
  put(&pk, 6, qpy);
  set_bits(w, 294, 2, KIND_CU);
  memcpy(cus[ncus++], w, 16);
}

/* Coding quadtree of H.265 clause 7.3.8.4 with the rough-only rule */
static void quadtree(int x8, int y8, int log2, uint32_t *split) {
  int size8 = 1 << (log2 - 3);
  if (x8 >= lim8x || y8 >= lim8y) return;
  int inside = (x8 + size8 <= lim8x) && (y8 + size8 <= lim8y);
  if (log2 > 3 && !inside) {
    int h = size8 / 2;
    quadtree(x8, y8, log2 - 1, split);
    quadtree(x8 + h, y8, log2 - 1, split);
    quadtree(x8, y8 + h, log2 - 1, split);
    quadtree(x8 + h, y8 + h, log2 - 1, split);
    return;
  }
  code_cu(x8, y8, log2);
}

static uint32_t split_flags(void) {
  uint32_t s = 0;
  s |= (uint32_t)!(lim8x >= 8 && lim8y >= 8);
  for (int q = 0; q < 4; q++) {
    int x = (q & 1) * 4, y = (q >> 1) * 4;
    s |= (uint32_t)!(x + 4 <= lim8x && y + 4 <= lim8y) << (1 + q);
    for (int i = 0; i < 4; i++) {
      int xx = x + (i & 1) * 2, yy = y + (i >> 1) * 2;
      s |= (uint32_t)!(xx + 2 <= lim8x && yy + 2 <= lim8y) << (5 + 4 * q + i);
    }
  }
  return s;
}

int ref_ctu(int tag, int addr, int x, int y, int slice_addr, int first_in_slice, int last_in_slice,
            int last_in_frame, int pass1, int ctu_qp, const int *qps) {
  ctu_addr = addr;
  lim8x = (cfg.pic_w8 - 64 * x) >= 64 ? 8 : (cfg.pic_w8 - 64 * x) / 8;
  lim8y = (cfg.pic_h8 - 64 * y) >= 64 ? 8 : (cfg.pic_h8 - 64 * y) / 8;
  left_avail = (x > 0) && (addr > slice_addr);
  for (int i = 0; i < 16; i++) qg_qps[i] = qps[i];
  first_qg_in_slice = first_in_slice;
  nwords = 1;
  ncus = 0;
  memset(words[0], 0, sizeof(words[0]));
  uint32_t split = split_flags();
  quadtree(0, 0, 6, &split);
  for (int i = 0; i < 16; i++) left_modes[i] = mode_map[i][15];

  packer_t pk = {words[0], 114};
  put(&pk, 2, tag);
  put(&pk, 12, addr);
  put(&pk, 6, x);
  put(&pk, 6, y);
  put(&pk, 12, slice_addr);
  put(&pk, 1, first_in_slice);
  put(&pk, 1, last_in_slice);
  put(&pk, 1, last_in_frame);
  put(&pk, 1, pass1);
  put(&pk, 1, 0);
  put(&pk, 21, split);
  put(&pk, 6, ctu_qp);
  put(&pk, 32, 0);
  put(&pk, 12, nwords);
  set_bits(words[0], 294, 2, KIND_CTU);
  return nwords;
}

void ref_word(int i, svBitVecVal *out) {
  for (int k = 0; k < WORD_U32; k++) out[k] = words[i][k];
}

int ref_num_cus(void) { return ncus; }

void ref_cu(int i, svBitVecVal *out) {
  for (int k = 0; k < 4; k++) out[k] = cus[i][k];
}

/* Residual rate of one TB (H.265 clause 7.3.8.11 with the context selection of
 * clause 9.3.4.2), in Q15 bits, with the contexts left unchanged */
#include <math.h>

enum {
  CTX_TS = 16, CTX_LX = 18, CTX_LY = 36, CTX_CSBF = 54, CTX_SIG = 58, CTX_G1 = 100, CTX_G2 = 124
};

static long long bin_q15(int state, int bin) {
  int s = state & 63, mps = (state >> 6) & 1;
  double alpha = pow(0.01875 / 0.5, 1.0 / 63.0);
  double p_lps = 0.5 * pow(alpha, s);
  double p = (bin != mps) ? p_lps : 1.0 - p_lps;
  return (long long)floor(-log2(p) * 32768.0 + 0.5);
}

static long long last_bins(int v, int log2, int chroma, int base, const int *ctx, int *bypass) {
  static const int group[32] = {0, 1, 2, 3, 4, 4, 5, 5, 6, 6, 6, 6, 7, 7, 7, 7,
                                8, 8, 8, 8, 8, 8, 8, 8, 9, 9, 9, 9, 9, 9, 9, 9};
  int prefix = group[v], cmax = (log2 << 1) - 1;
  int off = chroma ? 15 : 3 * (log2 - 2) + ((log2 - 1) >> 2);
  int shift = chroma ? log2 - 2 : (log2 + 1) >> 2;
  long long r = 0;
  for (int i = 0; i < prefix; i++) r += bin_q15(ctx[base + off + (i >> shift)], 1);
  if (prefix < cmax) r += bin_q15(ctx[base + off + (prefix >> shift)], 0);
  if (prefix > 3) *bypass += (prefix >> 1) - 1;
  return r;
}

static int rem_bins(int v, int k) {
  if ((v >> k) < 4) return (v >> k) + 1 + k;
  int s = v - (4 << k), kk = k + 1, n = 4;
  while (s >= (1 << kk)) {
    s -= 1 << kk;
    kk++;
    n++;
  }
  return n + 1 + kk;
}

long long ref_rate(int comp, int log2, int mode, int ts, const int *lv, const int *ctx, int sdh, int ts_en) {
  int n = 1 << log2, m = n / 4, chroma = comp != 0;
  int scan = scan_index(comp, log2, mode);
  int sub[64][2], in[16][2];
  make_scan(scan, m, sub);
  make_scan(scan, 4, in);
  long long r = 0;
  int bypass = 0;
  int last_sb = -1, last_n = -1;
  for (int s = m * m - 1; s >= 0 && last_sb < 0; s--)
    for (int k = 15; k >= 0; k--)
      if (lv[(sub[s][1] * 4 + in[k][1]) * n + sub[s][0] * 4 + in[k][0]]) {
        last_sb = s;
        last_n = k;
        break;
      }
  if (last_sb < 0) return 0;
  if (ts_en && log2 == 2) r += bin_q15(ctx[CTX_TS + chroma], ts);
  int lx = sub[last_sb][0] * 4 + in[last_n][0], ly = sub[last_sb][1] * 4 + in[last_n][1];
  if (scan == 2) {
    int t = lx;
    lx = ly;
    ly = t;
  }
  r += last_bins(lx, log2, chroma, CTX_LX, ctx, &bypass);
  r += last_bins(ly, log2, chroma, CTX_LY, ctx, &bypass);

  int csbf[8][8];
  memset(csbf, 0, sizeof(csbf));
  int greater1_prev = 1;
  for (int i = last_sb; i >= 0; i--) {
    int xs = sub[i][0], ys = sub[i][1];
    int a[16], any = 0;
    for (int k = 0; k < 16; k++) {
      a[k] = lv[(ys * 4 + in[k][1]) * n + xs * 4 + in[k][0]];
      any |= a[k] != 0;
    }
    int infer_dc = 0;
    int right = (xs + 1 < m) ? csbf[xs + 1][ys] : 0, below = (ys + 1 < m) ? csbf[xs][ys + 1] : 0;
    if (i < last_sb && i > 0) {
      r += bin_q15(ctx[CTX_CSBF + ((right | below) ? 1 : 0) + (chroma ? 2 : 0)], any);
      csbf[xs][ys] = any;
      infer_dc = 1;
    } else {
      csbf[xs][ys] = 1;
    }
    int prev = right + 2 * below;
    for (int k = (i == last_sb) ? last_n - 1 : 15; k >= 0; k--) {
      int xc = xs * 4 + in[k][0], yc = ys * 4 + in[k][1];
      if (csbf[xs][ys] && (k > 0 || !infer_dc)) {
        int sig;
        if (log2 == 2) {
          static const int map[16] = {0, 1, 4, 5, 2, 3, 4, 5, 6, 6, 8, 8, 7, 7, 8, 0};
          sig = map[(yc << 2) + xc];
        } else if (xc + yc == 0) {
          sig = 0;
        } else {
          int xp = xc & 3, yp = yc & 3;
          if (prev == 0) sig = (xp + yp == 0) ? 2 : (xp + yp < 3) ? 1 : 0;
          else if (prev == 1) sig = (yp == 0) ? 2 : (yp == 1) ? 1 : 0;
          else if (prev == 2) sig = (xp == 0) ? 2 : (xp == 1) ? 1 : 0;
          else sig = 2;
          if (!chroma && (xs > 0 || ys > 0)) sig += 3;
          if (log2 == 3) sig += (scan == 0) ? 9 : 15;
          else sig += chroma ? 12 : 21;
        }
        r += bin_q15(ctx[CTX_SIG + (chroma ? 27 : 0) + sig], a[k] != 0);
        if (a[k]) infer_dc = 0;
      }
    }
    if (!any) continue;
    int ctx_set = (i == 0 || chroma) ? 0 : 2;
    if (greater1_prev == 0) ctx_set++;
    int g1 = 1, count = 0, g2_done = 0, first = -1, last = -1;
    int base[16];
    for (int k = 15; k >= 0; k--) {
      if (!a[k]) continue;
      int mag = abs(a[k]);
      if (last < 0) last = k;
      first = k;
      base[k] = 1;
      if (count < 8) {
        r += bin_q15(ctx[CTX_G1 + (chroma ? 16 : 0) + ctx_set * 4 + g1], mag > 1);
        base[k] = 2;
        if (mag > 1) {
          if (!g2_done) {
            r += bin_q15(ctx[CTX_G2 + (chroma ? 4 : 0) + ctx_set], mag > 2);
            g2_done = 1;
            base[k] = 3;
          }
          g1 = 0;
        } else if (g1 > 0 && g1 < 3) {
          g1++;
        }
      }
      count++;
    }
    greater1_prev = g1;
    bypass += count;
    if (sdh && last - first > 3) bypass--;
    int rice = 0;
    for (int k = 15; k >= 0; k--) {
      if (!a[k]) continue;
      int mag = abs(a[k]);
      if (mag >= base[k]) {
        bypass += rem_bins(mag - base[k], rice);
        if (mag > 3 * (1 << rice) && rice < 4) rice++;
      }
    }
  }
  return r + (long long)bypass * 32768;
}

#ifdef __cplusplus
}
#endif
