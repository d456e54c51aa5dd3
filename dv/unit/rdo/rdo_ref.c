/* Stage-2 reference for the jr_rdo unit test: stimulus hashes and the expected
 * CTU records of the rough-only reconstruction pass, written from H.265 clauses
 * 6.5.3 to 6.5.5, 7.3.8, 8.4.2 and 8.6.1 and the encoding algorithm document. */
#include <stdint.h>
#include <string.h>
#include <stdlib.h>
#include <math.h>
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

static int decided, cfg_rdo_cand;

void ref_config(int pic_w, int pic_h, int slice_qp, int qg_depth, int bit_depth, int seed, int rough_only,
                int rdo_cand) {
  decided = !rough_only;
  cfg_rdo_cand = rdo_cand;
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

/* sig_coeff_flag context increment within its luma or chroma set (H.265 9.3.4.2.5) */
static int sig_ctx_inc(int log2, int xc, int yc, int prev, int chroma, int not_first_sb, int scan) {
  static const int map[16] = {0, 1, 4, 5, 2, 3, 4, 5, 6, 6, 8, 8, 7, 7, 8, 0};
  int sig;
  if (log2 == 2) return map[(yc << 2) + xc];
  if (xc + yc == 0) return 0;
  int xp = xc & 3, yp = yc & 3;
  if (prev == 0) sig = (xp + yp == 0) ? 2 : (xp + yp < 3) ? 1 : 0;
  else if (prev == 1) sig = (yp == 0) ? 2 : (yp == 1) ? 1 : 0;
  else if (prev == 2) sig = (xp == 0) ? 2 : (xp == 1) ? 1 : 0;
  else sig = 2;
  if (!chroma && not_first_sb) sig += 3;
  if (log2 == 3) sig += (scan == 0) ? 9 : 15;
  else sig += chroma ? 12 : 21;
  return sig;
}

static int scan_index(int comp, int log2, int mode) {
  if (log2 == 2 || (log2 == 3 && comp == 0)) {
    if (mode >= 6 && mode <= 14) return 2;
    if (mode >= 22 && mode <= 30) return 1;
  }
  return 0;
}

/* One CTU */
static int ctu_addr, lim8x, lim8y, left_avail, cur_ctu_x;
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

/* Coder cycles of the CTU's syntax, from the coder's cost per element and bin group */
static int ctu_cycles;
static int minimal_now;

/* Hard bit bound of the CTU, from bins at their adapted states (defined at the end) */
static long long bound_bits;
static uint32_t cur_split;
static void bound_residual(int comp, int log2, int mode, int ts, int lv[32][32]);
static void bound_cu(int x8, int y8, int log2, int nxn, const int *flag, const int *idx, int pm,
                     int cbf_l, int cbf_cb, int cbf_cr, int delta_here, int delta);
static void bound_ctu_start(int first_in_slice);
static long long bound_ctu_end(void);
static int sdh_now, ts_now;

/* A bypass string that rides with a regular bin */
static int ride4(int n) { return n > 4 ? (n - 4 + 3) / 4 : 0; }

static int last_group(int v) {
  static const int group[32] = {0, 1, 2, 3, 4, 4, 5, 5, 6, 6, 6, 6, 7, 7, 7, 7,
                                8, 8, 8, 8, 8, 8, 8, 8, 9, 9, 9, 9, 9, 9, 9, 9};
  return group[v];
}

/* coeff_abs_level_remaining as H.265 clause 9.3.3.11 binarizes it */
static int remaining_bins(int value, int rice) {
  int cmax = 4 << rice;
  if (value < cmax) return (value >> rice) + 1 + rice;
  int sym = value - cmax, k = rice + 1, ones = 0;
  while (sym >= (1 << k)) {
    sym -= 1 << k;
    k++;
    ones++;
  }
  return 4 + ones + 1 + k;
}

/* residual_coding of one coded TB, in coding order */
static int tb_cycles(int lv[32][32], int log2, int sub[64][2], int in[16][2], int last_x, int last_y) {
  int m = 1 << (log2 - 2), cmax = 2 * log2 - 1;
  int gx = last_group(last_x), gy = last_group(last_y);
  int cycles = gx + (gx < cmax) + gy + (gy < cmax);
  cycles += ride4((gx > 3 ? (gx >> 1) - 1 : 0) + (gy > 3 ? (gy >> 1) - 1 : 0));
  if (ts_now && log2 == 2) cycles++;
  int last_s = -1, last_k = -1;
  for (int s = m * m - 1; s >= 0 && last_s < 0; s--)
    for (int k = 15; k >= 0; k--)
      if (lv[sub[s][1] * 4 + in[k][1]][sub[s][0] * 4 + in[k][0]] != 0) {
        last_s = s;
        last_k = k;
        break;
      }
  for (int s = last_s; s >= 0; s--) {
    int level[16], any = 0;
    for (int k = 0; k < 16; k++) {
      level[k] = abs(lv[sub[s][1] * 4 + in[k][1]][sub[s][0] * 4 + in[k][0]]);
      any |= level[k] != 0;
    }
    if (s < last_s && s > 0) {
      cycles++;
      if (!any) continue;
    }
    int infer = (s < last_s && s > 0);
    for (int k = (s == last_s) ? last_k - 1 : 15; k >= 0; k--) {
      if (k == 0 && infer) break;
      cycles++;
      if (level[k]) infer = 0;
    }
    int count = 0, high = -1, low = -1, gt2_at = -1;
    for (int k = 15; k >= 0; k--) {
      if (!level[k]) continue;
      if (high < 0) high = k;
      low = k;
      if (count < 8) {
        cycles++;
        if (level[k] > 1 && gt2_at < 0) {
          gt2_at = k;
          cycles++;
        }
      }
      count++;
    }
    /* Signs and remainders form one string */
    int string_bins = count - (sdh_now && high - low > 3);
    int rice = 0, seen = 0;
    for (int k = 15; k >= 0; k--) {
      if (!level[k]) continue;
      int base = (seen < 8) ? ((k == gt2_at) ? 3 : 2) : 1;
      if (level[k] >= base) {
        string_bins += remaining_bins(level[k] - base, rice);
        if (level[k] > (3 << rice) && rice < 4) rice++;
      }
      seen++;
    }
    cycles += ride4(string_bins);
  }
  return cycles;
}

/* Codes one TB; returns its cbf */
static int code_tb(int comp, int log2, int x4, int y4, int mode, int qp) {
  if (minimal_now) return 0;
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
  ctu_cycles += tb_cycles(lv, log2, sub, in, last_x, last_y);
  bound_residual(comp, log2, mode, 0, lv);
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

/* Decided partition and modes of the current CTU */
static int dec_split[21], dec_nxn[64], dec_mode64, dec_map4[256], dec_map8[64], dec_map16[16], dec_map32[4];
static int dec_pm[64];
static int ctx_now[130];
static int left_depth[8], above_line[512], above_avail;

static int z8_of(int x8, int y8) {
  int z = 0;
  for (int b = 0; b < 3; b++) z |= ((x8 >> b) & 1) << (2 * b) | ((y8 >> b) & 1) << (2 * b + 1);
  return z;
}

static int z4_of(int x4, int y4) {
  int z = 0;
  for (int b = 0; b < 4; b++) z |= ((x4 >> b) & 1) << (2 * b) | ((y4 >> b) & 1) << (2 * b + 1);
  return z;
}

static int qp_at(int x8, int y8) {
  int qg8 = 8 >> cfg.qg_depth;
  int xq = x8 & ~(qg8 - 1), yq = y8 & ~(qg8 - 1);
  return qg_qps[((yq >> 2) & 1) << 3 | ((xq >> 2) & 1) << 2 | ((yq >> 1) & 1) << 1 | ((xq >> 1) & 1)];
}

static void code_cu(int x8, int y8, int log2, int nxn, const int *modes, int pm) {
  int size8 = 1 << (log2 - 3), x4 = 2 * x8, y4 = 2 * y8;
  int flag[4] = {0, 0, 0, 0}, idx[4] = {0, 0, 0, 0}, rem[4] = {0, 0, 0, 0};
  for (int y = y4; y < y4 + 2 * size8; y++)
    for (int x = x4; x < x4 + 2 * size8; x++) mode_map[y][x] = nxn ? modes[2 * (y - y4) + (x - x4)] : modes[0];
  for (int p = 0; p < (nxn ? 4 : 1); p++) mpm_fields(x4 + (p & 1), y4 + (p >> 1), modes[p], &flag[p], &idx[p], &rem[p]);
  int cmode = modes[0];
  static const int fixed[4] = {0, 26, 10, 1};
  if (pm != 4) {
    cmode = fixed[pm];
    if (cmode == modes[0]) cmode = 34;
  }

  /* Quantization group of H.265 clause 8.6.1 */
  int qg8 = 8 >> cfg.qg_depth;
  int xq = x8 & ~(qg8 - 1), yq = y8 & ~(qg8 - 1);
  int qg_start = (xq == x8 && yq == y8);
  int intended = qp_at(x8, y8);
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
  int cbf_l = 0, cbf_cb = 0, cbf_cr = 0, delta_here = 0, any = 0;
  if (nxn) {
    for (int t = 0; t < 4; t++) cbf_l |= code_tb(0, 2, x4 + (t & 1), y4 + (t >> 1), modes[t], intended) << t;
    cbf_cb = code_tb(1, 2, x8, y8, cmode, intended);
    cbf_cr = code_tb(2, 2, x8, y8, cmode, intended);
    any = cbf_l || cbf_cb || cbf_cr;
  } else {
    int ntu = (log2 == 6) ? 4 : 1;
    for (int t = 0; t < ntu; t++) {
      int tl = (log2 == 6) ? 5 : log2;
      int lx = x4 + ((log2 == 6) ? (t & 1) * 8 : 0), ly = y4 + ((log2 == 6) ? (t >> 1) * 8 : 0);
      int cx = x8 + ((log2 == 6) ? (t & 1) * 4 : 0), cy = y8 + ((log2 == 6) ? (t >> 1) * 4 : 0);
      int c0 = code_tb(0, tl, lx, ly, modes[0], intended);
      int c1 = code_tb(1, tl - 1, cx, cy, cmode, intended);
      int c2 = code_tb(2, tl - 1, cx, cy, cmode, intended);
      cbf_l |= c0 << t;
      cbf_cb |= c1 << t;
      cbf_cr |= c2 << t;
      any |= c0 || c1 || c2;
    }
  }
  if (any && !qg_delta_coded) {
    int off = 6 * (cfg.bit_depth - 8);
    int d = intended - qg_pred;
    if (d > 25 + off / 2) d -= 52 + off;
    if (d < -(26 + off / 2)) d += 52 + off;
    qg_delta = d;
    qg_delta_coded = 1;
    delta_here = 1;
  }
  int mode_bins = 0;
  for (int p = 0; p < (nxn ? 4 : 1); p++) mode_bins += flag[p] ? (idx[p] ? 2 : 1) : 5;
  ctu_cycles += (log2 == 3) + (nxn ? 4 : 1) + ride4(mode_bins) + 1 + 2;
  ctu_cycles += (nxn || log2 == 6) ? 4 : 1;
  if (log2 == 6) ctu_cycles += (cbf_cb ? 4 : 0) + (cbf_cr ? 4 : 0);
  if (delta_here) {
    int a = abs(qg_delta), tail = (a > 0);
    if (a >= 5) {
      int v = a - 5 + 1, bits = 0;
      while (v >> (bits + 1)) bits++;
      tail += 2 * bits + 1;
    }
    ctu_cycles += (a < 5 ? a + 1 : 5) + ride4(tail);
  }
  bound_cu(x8, y8, log2, nxn, flag, idx, pm, cbf_l, cbf_cb, cbf_cr, delta_here, qg_delta);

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
  put(&pk, 1, nxn);
  put(&pk, 4, flag[3] << 3 | flag[2] << 2 | flag[1] << 1 | flag[0]);
  put(&pk, 8, idx[3] << 6 | idx[2] << 4 | idx[1] << 2 | idx[0]);
  put(&pk, 20, rem[3] << 15 | rem[2] << 10 | rem[1] << 5 | rem[0]);
  put(&pk, 24, nxn ? ((uint64_t)modes[3] << 18 | modes[2] << 12 | modes[1] << 6 | modes[0]) : (uint64_t)modes[0]);
  put(&pk, 3, pm);
  put(&pk, 6, cmode);
  put(&pk, 4, cbf_l);
  put(&pk, 4, cbf_cb);
  put(&pk, 4, cbf_cr);
  put(&pk, 1, delta_here);
  put(&pk, 7, delta_here ? qg_delta : 0);
  put(&pk, 6, qpy);
  set_bits(w, 294, 2, KIND_CU);
  memcpy(cus[ncus++], w, 16);
}

/* split_cu_flag of every node of 16x16 and up that lies wholly inside the picture */
static void split_cycles(int x8, int y8, int log2, uint32_t split) {
  int size8 = 1 << (log2 - 3);
  if (x8 >= lim8x || y8 >= lim8y || log2 == 3) return;
  if (x8 + size8 <= lim8x && y8 + size8 <= lim8y) ctu_cycles++;
  int bit = (log2 == 6) ? 0 : (log2 == 5) ? 1 + z8_of(x8, y8) / 16 : 5 + z8_of(x8, y8) / 4;
  if (!((split >> bit) & 1)) return;
  int h = size8 / 2;
  split_cycles(x8, y8, log2 - 1, split);
  split_cycles(x8 + h, y8, log2 - 1, split);
  split_cycles(x8, y8 + h, log2 - 1, split);
  split_cycles(x8 + h, y8 + h, log2 - 1, split);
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

/* Coding quadtree of H.265 clause 7.3.8.4 over the final split flags */
static void quadtree(int x8, int y8, int log2, uint32_t split) {
  int size8 = 1 << (log2 - 3);
  if (x8 >= lim8x || y8 >= lim8y) return;
  int z8 = z8_of(x8, y8);
  int bit = (log2 == 6) ? 0 : (log2 == 5) ? 1 + (z8 >> 4) : (log2 == 4) ? 5 + (z8 >> 2) : -1;
  if (bit >= 0 && ((split >> bit) & 1)) {
    int h = size8 / 2;
    quadtree(x8, y8, log2 - 1, split);
    quadtree(x8 + h, y8, log2 - 1, split);
    quadtree(x8, y8 + h, log2 - 1, split);
    quadtree(x8 + h, y8 + h, log2 - 1, split);
    return;
  }
  int modes[4];
  int nxn = 0, pm = 4;
  if (!decided || minimal_now) {
    modes[0] = ref_cand_mode(ctu_addr, pu_index(x8, y8, log2), 0);
  } else {
    pm = dec_pm[z8];
    switch (log2) {
    case 6: modes[0] = dec_mode64; break;
    case 5: modes[0] = dec_map32[z8 >> 4]; break;
    case 4: modes[0] = dec_map16[z8 >> 2]; break;
    default:
      nxn = dec_nxn[z8];
      for (int p = 0; p < 4; p++) modes[p] = nxn ? dec_map4[4 * z8 + p] : dec_map8[z8];
      break;
    }
  }
  for (int p = 1; p < 4; p++)
    if (!nxn) modes[p] = modes[0];
  code_cu(x8, y8, log2, nxn, modes, pm);
}

/*--------------------------------------------------------------------------*/
/* Fine decision, following the decision order of the algorithm document     */
/*--------------------------------------------------------------------------*/
long long ref_rate(int comp, int log2, int mode, int ts, const int *lv, const int *ctx, int sdh, int ts_en);
static long long bin_q15(int state, int bin);

int ref_sse2(int addr, int comp, int log2, int x4, int y4, int mode, int qp, int recon) {
  uint64_t h = hash(6, addr, comp * 8 + log2, x4 * 16 + y4, mode, qp, recon, 0);
  return (int)(h % (uint64_t)(64 << (2 * log2)));
}

static long long lambda_of(int qp) {
  long long l = (long long)floor(0.57 * pow(2.0, (qp - 12) / 3.0) * 256.0 + 0.5);
  return l << (2 * (cfg.bit_depth - 8));
}

static long long term(long long lambda, long long rate) { return (lambda * rate) >> 19; }

/* Residual rate and SSE of one decision-pass TB */
static void eval_tb(int comp, int log2, int x4, int y4, int mode, int qp, long long *rate, int *cbf, long long *sse) {
  int n = 1 << log2, m = n / 4;
  static int lv[1024];
  for (int cg = 0; cg < m * m; cg++)
    for (int p = 0; p < 16; p++)
      lv[((cg / m) * 4 + p / 4) * n + (cg % m) * 4 + p % 4] = tb_level(ctu_addr, comp, log2, x4, y4, cg, mode, qp, p);
  *rate = ref_rate(comp, log2, mode, 0, lv, ctx_now, sdh_now, ts_now);
  *cbf = *rate != 0;
  *sse = ref_sse2(ctu_addr, comp, log2, x4, y4, mode, qp, 0);
}

static long long mode_bits(int a, int b, int mode) {
  int c[3];
  if (a == b) {
    if (a < 2) {
      c[0] = 0;
      c[1] = 1;
      c[2] = 26;
    } else {
      c[0] = a;
      c[1] = 2 + ((a + 29) % 32);
      c[2] = 2 + ((a - 2 + 1) % 32);
    }
  } else {
    c[0] = a;
    c[1] = b;
    c[2] = (a != 0 && b != 0) ? 0 : (a != 1 && b != 1) ? 1 : 26;
  }
  for (int i = 0; i < 3; i++)
    if (c[i] == mode) return bin_q15(ctx_now[6], 1) + (i == 0 ? 32768 : 65536);
  return bin_q15(ctx_now[6], 0) + 5 * 32768;
}

/* Best mode of the left or above PU of the same size, or the final mode outside the CTU */
static int nb_mode(int level, int x4, int y4, int left) {
  if (left && x4 == 0) return left_avail ? left_modes[y4] : 1;
  if (!left && y4 == 0) return 1;
  int nx = left ? x4 - 1 : x4, ny = left ? y4 : y4 - 1;
  switch (level) {
  case 0: return dec_map4[z4_of(nx, ny)];
  case 1: return dec_map8[z4_of(nx, ny) >> 2];
  case 2: return dec_map16[z4_of(nx, ny) >> 4];
  default: return dec_map32[z4_of(nx, ny) >> 6];
  }
}

static int split_ctx(int depth, int x8, int y8) {
  int c = 0;
  if (x8 == 0 && left_avail && left_depth[y8] > depth) c++;
  if (y8 == 0 && above_avail && above_line[8 * cur_ctu_x + x8] > depth) c++;
  return c;
}

static void decide(uint32_t *split_out) {
  long long sum4[64], cost8[64], cost16[16], cost32[4], part64[4];
  int c64[4], mode64s[4];
  int inside64 = lim8x == 8 && lim8y == 8;
  uint32_t split = split_flags();
  int qp0 = qg_qps[0];
  long long lam0 = lambda_of(qp0);
  int sc64 = (left_avail && left_depth[0] > 0) + (above_avail && above_line[8 * cur_ctu_x] > 0);
  for (int i = 0; i < 64; i++) dec_nxn[i] = 0;
  for (int k = 0; k < cfg_rdo_cand; k++) c64[k] = ref_cand_mode(ctu_addr, 340, k);
  for (int q = 0; q < 4; q++) {
    /* 4x4 PUs */
    for (int i = 0; i < 64; i++) {
      int z4 = q * 64 + i, x4 = 0, y4 = 0;
      for (int b = 0; b < 4; b++) {
        x4 |= ((z4 >> (2 * b)) & 1) << b;
        y4 |= ((z4 >> (2 * b + 1)) & 1) << b;
      }
      if (x4 / 2 >= lim8x || y4 / 2 >= lim8y) continue;
      long long lam = lambda_of(qp_at(x4 / 2, y4 / 2)), best = 0;
      int bm = 0;
      for (int k = 0; k < cfg_rdo_cand; k++) {
        int mode = ref_cand_mode(ctu_addr, z4, k), cbf;
        long long r, sse;
        eval_tb(0, 2, x4, y4, mode, qp_at(x4 / 2, y4 / 2), &r, &cbf, &sse);
        r += bin_q15(ctx_now[8], cbf) + mode_bits(nb_mode(0, x4, y4, 1), nb_mode(0, x4, y4, 0), mode);
        long long j = (sse << 4) + term(lam, r);
        if (k == 0 || j < best) {
          best = j;
          bm = mode;
        }
      }
      dec_map4[z4] = bm;
      sum4[z4 >> 2] = ((z4 & 3) ? sum4[z4 >> 2] : 0) + best;
    }
    /* 8x8 CUs */
    for (int i = 0; i < 16; i++) {
      int z8 = q * 16 + i, x4 = 0, y4 = 0;
      for (int b = 0; b < 3; b++) {
        x4 |= ((z8 >> (2 * b)) & 1) << (b + 1);
        y4 |= ((z8 >> (2 * b + 1)) & 1) << (b + 1);
      }
      if (x4 / 2 >= lim8x || y4 / 2 >= lim8y) continue;
      int qp = qp_at(x4 / 2, y4 / 2);
      long long lam = lambda_of(qp), best = 0;
      int bm = 0;
      for (int k = 0; k < cfg_rdo_cand; k++) {
        int mode = ref_cand_mode(ctu_addr, 256 + z8, k), cbf;
        long long r, sse;
        eval_tb(0, 3, x4, y4, mode, qp, &r, &cbf, &sse);
        r += bin_q15(ctx_now[9], cbf) + mode_bits(nb_mode(1, x4, y4, 1), nb_mode(1, x4, y4, 0), mode);
        long long j = (sse << 4) + term(lam, r);
        if (k == 0 || j < best) {
          best = j;
          bm = mode;
        }
      }
      dec_map8[z8] = bm;
      long long nxn = sum4[z8] + term(lam, bin_q15(ctx_now[5], 0));
      long long whole = best + term(lam, bin_q15(ctx_now[5], 1));
      if (nxn < whole) {
        dec_nxn[z8] = 1;
        cost8[z8] = nxn;
      } else {
        cost8[z8] = whole;
      }
    }
    /* 16x16 CUs */
    for (int i = 0; i < 4; i++) {
      int z16 = q * 4 + i;
      int x8 = (q & 1) * 4 + (i & 1) * 2, y8 = (q >> 1) * 4 + (i >> 1) * 2;
      if (x8 + 2 > lim8x || y8 + 2 > lim8y) continue;
      int qp = qp_at(x8, y8), sc = split_ctx(2, x8, y8);
      long long lam = lambda_of(qp), best = 0;
      int bm = 0;
      for (int k = 0; k < cfg_rdo_cand; k++) {
        int mode = ref_cand_mode(ctu_addr, 320 + z16, k), cbf;
        long long r, sse;
        eval_tb(0, 4, 2 * x8, 2 * y8, mode, qp, &r, &cbf, &sse);
        r += bin_q15(ctx_now[9], cbf) + mode_bits(nb_mode(2, 2 * x8, 2 * y8, 1), nb_mode(2, 2 * x8, 2 * y8, 0), mode);
        long long j = (sse << 4) + term(lam, r);
        if (k == 0 || j < best) {
          best = j;
          bm = mode;
        }
      }
      dec_map16[z16] = bm;
      long long children = cost8[4 * z16] + cost8[4 * z16 + 1] + cost8[4 * z16 + 2] + cost8[4 * z16 + 3];
      long long t1 = term(lam, bin_q15(ctx_now[2 + sc], 1));
      long long whole = best + term(lam, bin_q15(ctx_now[2 + sc], 0));
      if (children + t1 < whole) {
        cost16[z16] = children + t1;
        split |= 1u << (5 + z16);
      } else {
        cost16[z16] = whole;
        split &= ~(1u << (5 + z16));
      }
    }
    /* 32x32 CU with the 64x64 candidates */
    int qx = (q & 1) * 4, qy = (q >> 1) * 4;
    if (qx + 4 > lim8x || qy + 4 > lim8y) continue;
    int qpq = qp_at(qx, qy), sc = split_ctx(1, qx, qy), same = (qpq == qp0);
    long long lam = lambda_of(qpq), best = 0;
    int bm = 0, c32[4];
    for (int k = 0; k < cfg_rdo_cand; k++) c32[k] = ref_cand_mode(ctu_addr, 336 + q, k);
    for (int s = 0; s < 2 * cfg_rdo_cand; s++) {
      int k = s, is32 = s < cfg_rdo_cand, j64 = -1, mode, qp;
      if (is32) {
        mode = c32[k];
        qp = qpq;
        if (inside64 && same)
          for (int j = 0; j < cfg_rdo_cand && j64 < 0; j++)
            if (c64[j] == mode) j64 = j;
      } else {
        int j = s - cfg_rdo_cand, dup = 0;
        if (!inside64) continue;
        for (int kk = 0; kk < cfg_rdo_cand; kk++)
          if (same && c32[kk] == c64[j]) dup = 1;
        if (dup) continue;
        mode = c64[j];
        qp = qp0;
        j64 = j;
      }
      int cbf;
      long long r, sse;
      eval_tb(0, 5, 2 * qx, 2 * qy, mode, qp, &r, &cbf, &sse);
      if (is32) {
        long long r32 = r + bin_q15(ctx_now[9], cbf) +
                        mode_bits(nb_mode(3, 2 * qx, 2 * qy, 1), nb_mode(3, 2 * qx, 2 * qy, 0), mode);
        long long jj = (sse << 4) + term(lam, r32);
        if (k == 0 || jj < best) {
          best = jj;
          bm = mode;
        }
      }
      if (j64 >= 0) {
        long long r64 = r + bin_q15(ctx_now[8], cbf);
        long long m64 = term(lam0, mode_bits(left_avail ? left_modes[0] : 1, 1, mode));
        part64[j64] = (q == 0 ? m64 : part64[j64]) + (sse << 4) + term(lam0, r64);
        mode64s[j64] = mode;
      }
    }
    dec_map32[q] = bm;
    long long children = cost16[4 * q] + cost16[4 * q + 1] + cost16[4 * q + 2] + cost16[4 * q + 3];
    long long t1 = term(lam, bin_q15(ctx_now[2 + sc], 1));
    long long whole = best + term(lam, bin_q15(ctx_now[2 + sc], 0));
    if (children + t1 < whole) {
      cost32[q] = children + t1;
      split |= 1u << (1 + q);
    } else {
      cost32[q] = whole;
      split &= ~(1u << (1 + q));
      for (int i = 0; i < 4; i++) split &= ~(1u << (5 + 4 * q + i));
    }
  }
  if (inside64) {
    long long best = part64[0];
    int bk = 0;
    for (int k = 1; k < cfg_rdo_cand; k++)
      if (part64[k] < best) {
        best = part64[k];
        bk = k;
      }
    long long t0 = term(lam0, bin_q15(ctx_now[2 + sc64], 0));
    long long t1 = term(lam0, bin_q15(ctx_now[2 + sc64], 1));
    if (best + t0 <= cost32[0] + cost32[1] + cost32[2] + cost32[3] + t1) {
      split = 0;
      dec_mode64 = mode64s[bk];
    } else {
      split |= 1;
      dec_mode64 = mode64s[bk];
    }
  }
  *split_out = split;
}

/* Chroma of every final CU, five modes each */
static void decide_chroma_cu(int x8, int y8, int log2, int nxn, int luma0) {
  static const int fixed[4] = {0, 26, 10, 1};
  int qp = qp_at(x8, y8), z8 = z8_of(x8, y8);
  long long lam = lambda_of(qp), best = 0;
  int bi = 0;
  for (int idx = 0; idx < 5; idx++) {
    int cm = luma0;
    if (idx > 0) {
      cm = fixed[idx - 1];
      if (cm == luma0) cm = 34;
    }
    long long sse_acc = 0, r_acc = 0, rate_cbf = 0;
    int cb[4] = {0, 0, 0, 0}, cr[4] = {0, 0, 0, 0};
    int ntu = (log2 == 6) ? 4 : 1, tl = (log2 == 6) ? 4 : nxn ? 2 : log2 - 1;
    for (int comp = 1; comp <= 2; comp++)
      for (int t = 0; t < ntu; t++) {
        int cx = x8 + ((log2 == 6) ? (t & 1) * 4 : 0), cy = y8 + ((log2 == 6) ? (t >> 1) * 4 : 0), cbf;
        long long r, sse;
        eval_tb(comp, tl, cx, cy, cm, qp, &r, &cbf, &sse);
        sse_acc += sse;
        r_acc += r;
        if (comp == 1) cb[t] = cbf;
        else cr[t] = cbf;
      }
    if (log2 == 6) {
      int acb = cb[0] | cb[1] | cb[2] | cb[3], acr = cr[0] | cr[1] | cr[2] | cr[3];
      rate_cbf = bin_q15(ctx_now[10], acb) + bin_q15(ctx_now[10], acr);
      for (int t = 0; t < 4; t++) {
        if (acb) rate_cbf += bin_q15(ctx_now[11], cb[t]);
        if (acr) rate_cbf += bin_q15(ctx_now[11], cr[t]);
      }
    } else {
      rate_cbf = bin_q15(ctx_now[10], cb[0]) + bin_q15(ctx_now[10], cr[0]);
    }
    long long rm = idx == 0 ? bin_q15(ctx_now[7], 0) : bin_q15(ctx_now[7], 1) + 65536;
    long long j = (sse_acc << 4) + term(lam, r_acc + rate_cbf + rm);
    if (idx == 0 || j < best) {
      best = j;
      bi = idx;
    }
  }
  dec_pm[z8] = bi == 0 ? 4 : bi - 1;
}

static void chroma_tree(int x8, int y8, int log2, uint32_t split) {
  int size8 = 1 << (log2 - 3);
  if (x8 >= lim8x || y8 >= lim8y) return;
  int z8 = z8_of(x8, y8);
  int bit = (log2 == 6) ? 0 : (log2 == 5) ? 1 + (z8 >> 4) : (log2 == 4) ? 5 + (z8 >> 2) : -1;
  if (bit >= 0 && ((split >> bit) & 1)) {
    int h = size8 / 2;
    chroma_tree(x8, y8, log2 - 1, split);
    chroma_tree(x8 + h, y8, log2 - 1, split);
    chroma_tree(x8, y8 + h, log2 - 1, split);
    chroma_tree(x8 + h, y8 + h, log2 - 1, split);
    return;
  }
  int luma0 = (log2 == 6) ? dec_mode64 : (log2 == 5) ? dec_map32[z8 >> 4] : (log2 == 4) ? dec_map16[z8 >> 2]
                                                   : dec_nxn[z8] ? dec_map4[4 * z8] : dec_map8[z8];
  decide_chroma_cu(x8, y8, log2, log2 == 3 && dec_nxn[z8], luma0);
}

static int final_depth(uint32_t split, int x8, int y8) {
  int z8 = z8_of(x8, y8);
  if (!(split & 1)) return 0;
  if (!((split >> (1 + (z8 >> 4))) & 1)) return 1;
  if (!((split >> (5 + (z8 >> 2))) & 1)) return 2;
  return 3;
}

void ref_set_ctx(const int *ctx, int sdh, int ts_en) {
  for (int i = 0; i < 130; i++) ctx_now[i] = ctx[i];
  sdh_now = sdh;
  ts_now = ts_en;
}

int ref_ctu(int tag, int addr, int x, int y, int slice_addr, int first_in_slice, int last_in_slice,
            int last_in_frame, int pass1, int minimal, int ctu_qp, const int *qps) {
  ctu_addr = addr;
  minimal_now = minimal;
  cur_ctu_x = x;
  lim8x = (cfg.pic_w8 - 64 * x) >= 64 ? 8 : (cfg.pic_w8 - 64 * x) / 8;
  lim8y = (cfg.pic_h8 - 64 * y) >= 64 ? 8 : (cfg.pic_h8 - 64 * y) / 8;
  left_avail = (x > 0) && (addr > slice_addr);
  above_avail = (y > 0) && (addr - (cfg.pic_w8 + 63) / 64 >= slice_addr);
  for (int i = 0; i < 16; i++) qg_qps[i] = qps[i];
  first_qg_in_slice = first_in_slice;
  nwords = 1;
  ncus = 0;
  ctu_cycles = 0;
  memset(words[0], 0, sizeof(words[0]));
  uint32_t split = split_flags();
  if (decided && !minimal) {
    decide(&split);
    chroma_tree(0, 0, 6, split);
  }
  cur_split = split;
  bound_ctu_start(first_in_slice);
  quadtree(0, 0, 6, split);
  split_cycles(0, 0, 6, split);
  ctu_cycles += 3 + 1 + (first_in_slice ? 2 : 0) + (last_in_slice ? 1 : 0) + (last_in_frame ? 1 : 0);
  for (int i = 0; i < 16; i++) left_modes[i] = mode_map[i][15];
  for (int i = 0; i < 8; i++) {
    left_depth[i] = final_depth(split, 7, i);
    above_line[8 * x + i] = final_depth(split, i, 7);
  }

  packer_t pk = {words[0], 130};
  put(&pk, 2, tag);
  put(&pk, 12, addr);
  put(&pk, 6, x);
  put(&pk, 6, y);
  put(&pk, 12, slice_addr);
  put(&pk, 1, first_in_slice);
  put(&pk, 1, last_in_slice);
  put(&pk, 1, last_in_frame);
  put(&pk, 1, pass1);
  put(&pk, 1, minimal);
  put(&pk, 21, split);
  put(&pk, 6, ctu_qp);
  put(&pk, 16, ctu_cycles);
  put(&pk, 32, bound_ctu_end());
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
        int sig = sig_ctx_inc(log2, xc, yc, prev, chroma, xs > 0 || ys > 0, scan);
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

/* Hard bit bound: every regular bin at the largest cost its adapted state allows, in
 * 1/256 bit, bypass bins at 256, each CU and TB rounded up on its own (algorithm
 * document, Hard bit allowance). The states start from the slice QP's initial states
 * at every slice and run on from CTU to CTU. */
static const int range_lps[64][4] = {
  {128, 176, 208, 240}, {128, 167, 197, 227}, {128, 158, 187, 216}, {123, 150, 178, 205},
  {116, 142, 169, 195}, {111, 135, 160, 185}, {105, 128, 152, 175}, {100, 122, 144, 166},
  {95, 116, 137, 158},  {90, 110, 130, 150},  {85, 104, 123, 142},  {81, 99, 117, 135},
  {77, 94, 111, 128},   {73, 89, 105, 122},   {69, 85, 100, 116},   {66, 80, 95, 110},
  {62, 76, 90, 104},    {59, 72, 86, 99},     {56, 69, 81, 94},     {53, 65, 77, 89},
  {51, 62, 73, 85},     {48, 59, 69, 80},     {46, 56, 66, 76},     {43, 53, 63, 72},
  {41, 50, 59, 69},     {39, 48, 56, 65},     {37, 45, 54, 62},     {35, 43, 51, 59},
  {33, 41, 48, 56},     {32, 39, 46, 53},     {30, 37, 43, 50},     {29, 35, 41, 48},
  {27, 33, 39, 45},     {26, 31, 37, 43},     {24, 30, 35, 41},     {23, 28, 33, 39},
  {22, 27, 32, 37},     {21, 26, 30, 35},     {20, 24, 29, 33},     {19, 23, 27, 31},
  {18, 22, 26, 30},     {17, 21, 25, 28},     {16, 20, 23, 27},     {15, 19, 22, 25},
  {14, 18, 21, 24},     {14, 17, 20, 23},     {13, 16, 19, 22},     {12, 15, 18, 21},
  {12, 14, 17, 20},     {11, 14, 16, 19},     {11, 13, 15, 18},     {10, 12, 15, 17},
  {10, 12, 14, 16},     {9, 11, 13, 15},      {9, 11, 12, 14},      {8, 10, 12, 14},
  {8, 9, 11, 13},       {7, 9, 11, 12},       {7, 9, 10, 12},       {7, 8, 10, 11},
  {6, 8, 9, 11},        {6, 7, 9, 10},        {6, 7, 8, 9},         {2, 2, 2, 2}};
static const int lps_next[64] = {
  0,  0,  1,  2,  2,  4,  4,  5,  6,  7,  8,  9,  9,  11, 11, 12, 13, 13, 15, 15, 16, 16,
  18, 18, 19, 19, 21, 21, 22, 22, 23, 24, 24, 25, 26, 26, 27, 27, 28, 29, 29, 30, 30, 30,
  31, 32, 32, 33, 33, 33, 34, 34, 35, 35, 35, 36, 36, 36, 37, 37, 37, 38, 38, 63};

static int bin_cost[63][2];
static int bound_init[130], bound_ctx[130], bound_start_ctx[130];
static int allow_sao_luma, allow_sao_chroma, allow_bytes, allow_bd10;
static long long bound_acc;

void ref_allow_config(int sao_luma, int sao_chroma, int byte_limit, int bd10, const int *init) {
  allow_sao_luma = sao_luma;
  allow_sao_chroma = sao_chroma;
  allow_bytes = byte_limit;
  allow_bd10 = bd10;
  for (int i = 0; i < 130; i++) bound_init[i] = init[i];
  for (int state = 0; state < 63; state++)
    for (int lps = 0; lps < 2; lps++) {
      int worst = 0;
      for (int range = 256; range < 511; range++) {
        int r = range_lps[state][(range >> 6) & 3];
        int after = lps ? r : range - r;
        int cost = (int)ceil(256.0 * log2((double)range / after) - 1e-9);
        if (cost > worst) worst = cost;
      }
      bin_cost[state][lps] = worst;
    }
}

static void bound_bin(int ctx, int bin) {
  int p = bound_ctx[ctx] & 63, mps = (bound_ctx[ctx] >> 6) & 1;
  bound_acc += bin_cost[p][bin != mps];
  if (bin != mps) {
    if (p == 0) mps = 1 - mps;
    p = lps_next[p];
  } else if (p < 62) {
    p++;
  }
  bound_ctx[ctx] = (mps << 6) | p;
}

static void bound_close(long long bits) {
  bound_bits += ((bound_acc + 255) >> 8) + bits;
  bound_acc = 0;
}

static void bound_ctu_start(int first_in_slice) {
  int flags = (allow_sao_luma || allow_sao_chroma) ? 2 + allow_sao_luma + allow_sao_chroma : 0;
  int omax = allow_bd10 ? 31 : 7;
  if (first_in_slice) memcpy(bound_ctx, bound_init, sizeof(bound_ctx));
  memcpy(bound_start_ctx, bound_ctx, sizeof(bound_ctx));
  bound_acc = 0;
  bound_bits = 26 + (allow_bytes ? 96 : 0) + 6 * flags;
  if (!minimal_now)
    bound_bits += allow_sao_luma * (4 * omax + 10) + allow_sao_chroma * (8 * omax + 19);
}

static long long bound_ctu_end(void) { return (3 * bound_bits + 1) / 2; }

static void bound_residual(int comp, int log2, int mode, int ts, int lv[32][32]) {
  int n = 1 << log2, m = n / 4, chroma = comp != 0;
  int scan = scan_index(comp, log2, mode);
  int sub[64][2], in[16][2];
  int flat[1024];
  make_scan(scan, m, sub);
  make_scan(scan, 4, in);
  for (int y = 0; y < n; y++)
    for (int x = 0; x < n; x++) flat[y * n + x] = lv[y][x];
  const int *v = flat;
  int bypass = 0;
  int last_sb = -1, last_n = -1;
  for (int s = m * m - 1; s >= 0 && last_sb < 0; s--)
    for (int k = 15; k >= 0; k--)
      if (v[(sub[s][1] * 4 + in[k][1]) * n + sub[s][0] * 4 + in[k][0]]) {
        last_sb = s;
        last_n = k;
        break;
      }
  if (ts_now && log2 == 2) bound_bin(CTX_TS + chroma, ts);
  int lx = sub[last_sb][0] * 4 + in[last_n][0], ly = sub[last_sb][1] * 4 + in[last_n][1];
  if (scan == 2) {
    int t = lx;
    lx = ly;
    ly = t;
  }
  for (int axis = 0; axis < 2; axis++) {
    static const int group[32] = {0, 1, 2, 3, 4, 4, 5, 5, 6, 6, 6, 6, 7, 7, 7, 7,
                                  8, 8, 8, 8, 8, 8, 8, 8, 9, 9, 9, 9, 9, 9, 9, 9};
    int pos = axis ? ly : lx, base = axis ? CTX_LY : CTX_LX;
    int prefix = group[pos], cmax = (log2 << 1) - 1;
    int off = chroma ? 15 : 3 * (log2 - 2) + ((log2 - 1) >> 2);
    int shift = chroma ? log2 - 2 : (log2 + 1) >> 2;
    for (int i = 0; i < prefix; i++) bound_bin(base + off + (i >> shift), 1);
    if (prefix < cmax) bound_bin(base + off + (prefix >> shift), 0);
    if (prefix > 3) bypass += (prefix >> 1) - 1;
  }

  int csbf[8][8];
  memset(csbf, 0, sizeof(csbf));
  int greater1_prev = 1;
  for (int i = last_sb; i >= 0; i--) {
    int xs = sub[i][0], ys = sub[i][1];
    int a[16], any = 0;
    for (int k = 0; k < 16; k++) {
      a[k] = v[(ys * 4 + in[k][1]) * n + xs * 4 + in[k][0]];
      any |= a[k] != 0;
    }
    int infer_dc = 0;
    int right = (xs + 1 < m) ? csbf[xs + 1][ys] : 0, below = (ys + 1 < m) ? csbf[xs][ys + 1] : 0;
    if (i < last_sb && i > 0) {
      bound_bin(CTX_CSBF + ((right | below) ? 1 : 0) + (chroma ? 2 : 0), any);
      csbf[xs][ys] = any;
      infer_dc = 1;
    } else {
      csbf[xs][ys] = 1;
    }
    int prev = right + 2 * below;
    for (int k = (i == last_sb) ? last_n - 1 : 15; k >= 0; k--) {
      int xc = xs * 4 + in[k][0], yc = ys * 4 + in[k][1];
      if (csbf[xs][ys] && (k > 0 || !infer_dc)) {
        int sig = sig_ctx_inc(log2, xc, yc, prev, chroma, xs > 0 || ys > 0, scan);
        bound_bin(CTX_SIG + (chroma ? 27 : 0) + sig, a[k] != 0);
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
        bound_bin(CTX_G1 + (chroma ? 16 : 0) + ctx_set * 4 + g1, mag > 1);
        base[k] = 2;
        if (mag > 1) {
          if (!g2_done) {
            bound_bin(CTX_G2 + (chroma ? 4 : 0) + ctx_set, mag > 2);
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
    if (sdh_now && last - first > 3) bypass--;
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
  bound_acc += 256ll * bypass;
  bound_close(0);
}

enum { CTX_SPLIT = 2, CTX_PART = 5, CTX_PREV = 6, CTX_CHROMA = 7, CTX_CBF_L = 8, CTX_CBF_C = 10,
       CTX_DQP = 14 };

static void bound_cu(int x8, int y8, int log2, int nxn, const int *flag, const int *idx, int pm,
                     int cbf_l, int cbf_cb, int cbf_cr, int delta_here, int delta) {
  int depth = 6 - log2;
  if (minimal_now) {
    bound_close(6 * (log2 == 6 ? 9 : 6) + 5);
    return;
  }

  /* Split flags of the nodes that share the CU's corner */
  int dl = x8 > 0 ? final_depth(cur_split, x8 - 1, y8) : left_depth[y8];
  int du = y8 > 0 ? final_depth(cur_split, x8, y8 - 1) : above_line[8 * cur_ctu_x + x8];
  int al = x8 > 0 || left_avail, au = y8 > 0 || above_avail;
  for (int d = 0; d < 3 && d <= depth; d++) {
    int cells = 8 >> d;
    if ((x8 & (cells - 1)) || (y8 & (cells - 1)) || x8 + cells > lim8x || y8 + cells > lim8y)
      continue;
    bound_bin(CTX_SPLIT + (al && dl > d) + (au && du > d), d != depth);
  }

  if (log2 == 3) bound_bin(CTX_PART, !nxn);
  int pus = nxn ? 4 : 1, bypass = 0;
  for (int p = 0; p < pus; p++) bound_bin(CTX_PREV, flag[p]);
  for (int p = 0; p < pus; p++) bypass += flag[p] ? (idx[p] ? 2 : 1) : 5;
  bound_bin(CTX_CHROMA, pm != 4);
  if (pm != 4) bypass += 2;

  int root_cb = cbf_cb != 0, root_cr = cbf_cr != 0;
  bound_bin(CTX_CBF_C, root_cb);
  bound_bin(CTX_CBF_C, root_cr);
  if (log2 == 6)
    for (int t = 0; t < 4; t++) {
      if (root_cb) bound_bin(CTX_CBF_C + 1, (cbf_cb >> t) & 1);
      if (root_cr) bound_bin(CTX_CBF_C + 1, (cbf_cr >> t) & 1);
    }
  int tus = (log2 == 6 || nxn) ? 4 : 1;
  for (int t = 0; t < tus; t++) bound_bin(CTX_CBF_L + (tus == 1), (cbf_l >> t) & 1);

  if (delta_here) {
    int a = abs(delta);
    for (int b = 0; b < (a < 5 ? a + 1 : 5); b++) bound_bin(CTX_DQP + (b != 0), b < a);
    if (a >= 5) {
      int k = 0;
      while ((a - 5 + 1) >> (k + 1)) k++;
      bypass += 2 * k + 1;
    }
    if (a > 0) bypass++;
  }
  bound_acc += 256ll * bypass;
  bound_close(0);
}

#ifdef __cplusplus
}
#endif
