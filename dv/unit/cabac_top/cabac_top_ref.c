// Record generator and CTU syntax reference coder for the coder top testbench
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

// ---------------------------------------------------------------------------
// Context index map, the same offsets as the shared package
// ---------------------------------------------------------------------------
enum {
  C_SAO_MERGE = 0,
  C_SAO_TYPE = 1,
  C_SPLIT = 2,
  C_PART = 5,
  C_PREV = 6,
  C_CHROMA = 7,
  C_CBF_LUMA = 8,
  C_CBF_CHROMA = 10,
  C_QP_DELTA = 14,
  C_TS = 16,
  C_LAST_X = 18,
  C_LAST_Y = 36,
  C_CSBF = 54,
  C_SIG = 58,
  C_GT1 = 100,
  C_GT2 = 124,
  N_CTX = 130
};

// H.265 tables 9-5 to 9-37, initType 0, in the order of the map above
static const uint8_t init_value[N_CTX] = {
    153, 200,                                                   // sao
    139, 141, 157,                                              // split_cu_flag
    184,                                                        // part_mode
    184,                                                        // prev_intra_luma_pred_flag
    63,                                                         // intra_chroma_pred_mode
    111, 141,                                                   // cbf_luma
    94,  138, 182, 154,                                         // cbf_cb, cbf_cr
    154, 154,                                                   // cu_qp_delta_abs
    139, 139,                                                   // transform_skip_flag
    110, 110, 124, 125, 140, 153, 125, 127, 140, 109, 111, 143, 127, 111, 79, 108, 123, 63,
    110, 110, 124, 125, 140, 153, 125, 127, 140, 109, 111, 143, 127, 111, 79, 108, 123, 63,
    91,  171, 134, 141,                                         // coded_sub_block_flag
    111, 111, 125, 110, 110, 94,  124, 108, 124, 107, 125, 141, 179, 153,
    125, 107, 125, 141, 179, 153, 125, 107, 125, 141, 179, 153, 125, 140,
    139, 182, 182, 152, 136, 152, 136, 153, 136, 139, 111, 136, 139, 111,
    140, 92,  137, 138, 140, 152, 138, 139, 153, 74,  149, 92,  139, 107, 122, 152,
    140, 179, 166, 182, 140, 227, 122, 197,                     // greater1
    138, 153, 136, 167, 152, 152                                // greater2
};

static const uint8_t lps_table[64][4] = {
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

static const uint8_t next_lps[64] = {0,  0,  1,  2,  2,  4,  4,  5,  6,  7,  8,  9,  9,
                                     11, 11, 12, 13, 13, 15, 15, 16, 16, 18, 18, 19, 19,
                                     21, 21, 22, 22, 23, 24, 24, 25, 26, 26, 27, 27, 28,
                                     29, 29, 30, 30, 30, 31, 32, 32, 33, 33, 33, 34, 34,
                                     35, 35, 35, 36, 36, 36, 37, 37, 37, 38, 38, 63};

// ---------------------------------------------------------------------------
// Arithmetic coder (H.265 clause 9.3.4.3)
// ---------------------------------------------------------------------------
#define MAX_BYTES (4 << 20)
#define MAX_TOKENS (4 << 20)

static uint8_t ctx_state[N_CTX];
static uint8_t ctx_mps[N_CTX];
static uint32_t low, range_, outstanding;
static int first_bit;
static uint8_t cur_byte;
static int cur_bits;
static uint32_t ctu_bits, ctu_bins;

static int tokens[MAX_TOKENS];
static int token_count;

// Bin trace for locating the first difference: kind << 16 | ctx << 1 | bin
#define MAX_TRACE (8 << 20)
static int *trace;
static int trace_count;

static void trace_bin(int kind, int ctx, int bin) {
  if (trace && trace_count < MAX_TRACE) trace[trace_count++] = (kind << 16) | (ctx << 1) | bin;
}

static void push_token(int kind, int addr, int data) {
  if (token_count < MAX_TOKENS) tokens[token_count++] = (kind << 20) | ((addr & 0xfff) << 8) | (data & 0xff);
}

static void write_bit(int b) {
  cur_byte = (uint8_t)((cur_byte << 1) | (b & 1));
  if (++cur_bits == 8) {
    push_token(0, 0, cur_byte);
    cur_bits = 0;
    cur_byte = 0;
  }
}

static void put_bit(int b) {
  if (first_bit) {
    first_bit = 0;
  } else {
    write_bit(b);
  }
  while (outstanding > 0) {
    write_bit(!b);
    outstanding--;
  }
}

static void renorm(void) {
  while (range_ < 256) {
    if (low < 256) {
      put_bit(0);
    } else if (low >= 512) {
      low -= 512;
      put_bit(1);
    } else {
      low -= 256;
      outstanding++;
    }
    range_ <<= 1;
    low <<= 1;
    ctu_bits++;
  }
}

static void init_contexts(int qp) {
  if (qp > 51) qp = 51;
  for (int k = 0; k < N_CTX; k++) {
    int m = (init_value[k] >> 4) * 5 - 45;
    int n = ((init_value[k] & 15) << 3) - 16;
    int pre = ((m * qp) >> 4) + n;
    if (pre < 1) pre = 1;
    if (pre > 126) pre = 126;
    ctx_mps[k] = pre > 63;
    ctx_state[k] = (uint8_t)(pre > 63 ? pre - 64 : 63 - pre);
  }
}

static void seg_start(int addr) {
  push_token(1, addr, 0);
  low = 0;
  range_ = 510;
  outstanding = 0;
  first_bit = 1;
}

// Coder cycles by the cost table of the algorithm document. A regular bin takes a
// cycle and lets up to four bypass bins of the string right behind it ride along.
static uint32_t ctu_cycles;
static uint32_t bypass_count;
static int ride;

static void cost_string(uint32_t from) {
  int n = (int)(bypass_count - from);
  int riding = n < ride ? n : ride;
  if (n == 0) return;
  ctu_cycles += (uint32_t)(n - riding + 3) / 4;
  ride = 0;
}

static void encode_bin(int ctx, int bin) {
  int s = ctx_state[ctx];
  ctu_cycles++;
  ride = 4;
  uint32_t lps = lps_table[s][(range_ >> 6) & 3];
  range_ -= lps;
  if (bin != ctx_mps[ctx]) {
    low += range_;
    range_ = lps;
    if (s == 0) ctx_mps[ctx] = !ctx_mps[ctx];
    ctx_state[ctx] = next_lps[s];
  } else if (s < 62) {
    ctx_state[ctx] = (uint8_t)(s + 1);
  }
  renorm();
  ctu_bins++;
  trace_bin(0, ctx, bin);
}

static void encode_bypass(int bin) {
  low <<= 1;
  if (bin) low += range_;
  if (low >= 1024) {
    put_bit(1);
    low -= 1024;
  } else if (low < 512) {
    put_bit(0);
  } else {
    low -= 512;
    outstanding++;
  }
  ctu_bits++;
  ctu_bins++;
  bypass_count++;
  trace_bin(1, 0, bin);
}

static void encode_bypass_bits(uint32_t value, int len) {
  for (int i = len - 1; i >= 0; i--) encode_bypass((value >> i) & 1);
}

static void encode_terminate(int bin) {
  ctu_cycles++;
  ride = 0;
  range_ -= 2;
  ctu_bins++;
  trace_bin(2, 0, bin);
  if (bin) {
    low += range_;
    range_ = 2;
    renorm();
    put_bit((low >> 9) & 1);
    write_bit((low >> 8) & 1);
    write_bit(1);
    ctu_bits += 3;
  } else {
    renorm();
  }
}

static void seg_end(void) {
  while (cur_bits != 0) write_bit(0);
  push_token(2, 0, 0);
}

// ---------------------------------------------------------------------------
// Records
// ---------------------------------------------------------------------------
typedef struct {
  int comp, log2, x4, y4, ts, scan, last_x, last_y, num_cg;
  int16_t lv[32][32];  // [row][column]
} tb_t;

typedef struct {
  int x8, y8, log2m3, nxn;
  int prev[4], mpm[4], rem[4], lmode[4];
  int cpm, cmode;
  int cbf_l[4], cbf_cb[4], cbf_cr[4];
  int qpdc, qpd, qpy;
  int tb_first, tb_count;  // into the TB pool, coding order
} cu_t;

typedef struct {
  int merge_left, merge_up, type_luma, type_chroma, eo_luma, eo_chroma;
  int band_pos[3];
  int offset[3][4];
} sao_t;

typedef struct {
  int addr, x, y, slice_addr, first, last_slice, last_frame, split;
  int cu_first, cu_count;
  int words;
  sao_t sao;
} ctu_t;

typedef struct {
  int kind;  // 0 CG, 1 CTU, 2 CU, 3 TU
  int f[32];
  int16_t lv[16];
} word_t;

#define MAX_CTUS 160
#define MAX_CUS (MAX_CTUS * 64)
#define MAX_TBS (64 * 400)
#define MAX_WORDS (MAX_CTUS * 460)

static ctu_t ctus[MAX_CTUS];
static cu_t cus[MAX_CUS];
static tb_t *tbs;
static word_t *words;
static int n_ctus, n_cus, n_tbs, n_words;

static uint32_t fb_bits[MAX_CTUS], fb_bins[MAX_CTUS], fb_cycles[MAX_CTUS];
static uint8_t fb_ctx[MAX_CTUS][N_CTX];

// Job
static int pic_w, pic_h, p010, sao_luma, sao_chroma, sdh_en, ts_en, slice_qp, slice_ctus, frame_tag,
    gen_mode;
static int cells_w, cells_h, ctus_w, ctus_h;
static int qg_depth, qg_coded;

// Luma modes by 4x4 block, for the MPM lists of later blocks
static uint8_t *mode_map, *mode_seen;
static int mode_w, mode_h;

// Random numbers
static uint64_t rng_state;
static uint32_t rnd(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return (uint32_t)(rng_state >> 11);
}
static int rnd_range(int lo, int hi) { return lo + (int)(rnd() % (uint32_t)(hi - lo + 1)); }
static int chance(int percent) { return (int)(rnd() % 100) < percent; }

// Scans (H.265 clause 6.5.3 to 6.5.5): scan[kind][size_log2][i] = {x, y}
static int scan_x[3][4][64], scan_y[3][4][64];

static void build_scans(void) {
  for (int l = 0; l < 4; l++) {
    int size = 1 << l;
    int i = 0, x = 0, y = 0;
    while (i < size * size) {
      while (y >= 0) {
        if (x < size && y < size) {
          scan_x[0][l][i] = x;
          scan_y[0][l][i] = y;
          i++;
        }
        y--;
        x++;
      }
      y = x;
      x = 0;
    }
    for (i = 0; i < size * size; i++) {
      scan_x[1][l][i] = i % size;
      scan_y[1][l][i] = i / size;
      scan_x[2][l][i] = i / size;
      scan_y[2][l][i] = i % size;
    }
  }
}

// Level of a coefficient, by distribution
static int16_t random_level(void) {
  int r = rnd_range(0, 999);
  int mag;
  if (gen_mode == 3 && r < 80) {
    mag = rnd_range(1, 32768);
  } else if (r < 10) {
    mag = rnd_range(100, 32768);
  } else if (r < 60) {
    mag = rnd_range(4, 99);
  } else if (r < 300) {
    mag = rnd_range(2, 3);
  } else {
    mag = 1;
  }
  if (mag == 32768) return -32768;
  return (int16_t)(chance(50) ? -mag : mag);
}

static int add_tb(int comp, int log2, int x4, int y4, int mode) {
  tb_t *t = &tbs[n_tbs < MAX_TBS ? n_tbs : MAX_TBS - 1];
  int size = 1 << log2;
  int density;
  memset(t, 0, sizeof(*t));
  t->comp = comp;
  t->log2 = log2;
  t->x4 = x4 & 15;
  t->y4 = y4 & 15;
  t->ts = (log2 == 2 && ts_en) ? chance(40) : 0;
  // Scan from the intra mode (H.265 clause 7.4.9.11)
  t->scan = 0;
  if (log2 == 2 || (log2 == 3 && comp == 0)) {
    if (mode >= 6 && mode <= 14) t->scan = 2;
    if (mode >= 22 && mode <= 30) t->scan = 1;
  }
  t->num_cg = (size / 4) * (size / 4);
  {
    static const int densities[4] = {2, 10, 40, 90};
    density = densities[rnd_range(0, 3)];
  }
  if (gen_mode == 3) density = 60;
  for (int y = 0; y < size; y++)
    for (int x = 0; x < size; x++)
      if (chance(density)) t->lv[y][x] = random_level();
  // Sometimes leave only a short run near DC, or a single level
  if (chance(15)) {
    int keep = rnd_range(1, 20);
    int cg_log2 = log2 - 2;
    int n = 0;
    for (int i = 0; i < t->num_cg; i++)
      for (int p = 0; p < 16; p++) {
        int x = scan_x[t->scan][cg_log2][i] * 4 + scan_x[t->scan][2][p];
        int y = scan_y[t->scan][cg_log2][i] * 4 + scan_y[t->scan][2][p];
        if (n++ >= keep) t->lv[y][x] = 0;
      }
  }
  // At least one level, then the last position in scan order
  {
    int any = 0;
    for (int y = 0; y < size; y++)
      for (int x = 0; x < size; x++) any |= t->lv[y][x] != 0;
    if (!any) t->lv[rnd_range(0, size - 1)][rnd_range(0, size - 1)] = random_level();
    for (int i = 0; i < t->num_cg; i++)
      for (int p = 0; p < 16; p++) {
        int cg_log2 = log2 - 2;
        int x = scan_x[t->scan][cg_log2][i] * 4 + scan_x[t->scan][2][p];
        int y = scan_y[t->scan][cg_log2][i] * 4 + scan_y[t->scan][2][p];
        if (t->lv[y][x] != 0) {
          t->last_x = x;
          t->last_y = y;
        }
      }
  }
  return n_tbs++;
}

static int qp_delta_limit(void) { return p010 ? 31 : 25; }

static void add_cu(int ctu_index, int x8, int y8, int log2) {
  cu_t *c = &cus[n_cus++];
  int npu, ntu;
  memset(c, 0, sizeof(*c));
  c->x8 = x8;
  c->y8 = y8;
  c->log2m3 = log2 - 3;
  c->nxn = (log2 == 3) && (gen_mode == 2 ? chance(90) : chance(50));
  npu = c->nxn ? 4 : 1;

  // Luma modes with the MPM syntax a decoder derives them from (H.265 clause 8.4.2)
  for (int p = 0; p < 4; p++) {
    int size4 = c->nxn ? 1 : 2 << (log2 - 3);
    int px = ctus[ctu_index].x * 16 + x8 * 2 + (c->nxn ? (p & 1) : 0);
    int py = ctus[ctu_index].y * 16 + y8 * 2 + (c->nxn ? (p >> 1) : 0);
    int cand_a, cand_b, list[3], mode, rem;
    if (p >= npu) break;
    int left_slice = (px % 16) != 0 || ctus[ctu_index].addr > ctus[ctu_index].slice_addr;
    cand_a = (px > 0 && left_slice && mode_seen[py * mode_w + px - 1]) ? mode_map[py * mode_w + px - 1]
                                                                      : 1;
    cand_b = (py > 0 && (py % 16) != 0 && mode_seen[(py - 1) * mode_w + px])
                 ? mode_map[(py - 1) * mode_w + px]
                 : 1;
    if (cand_a == cand_b) {
      if (cand_a < 2) {
        list[0] = 0;
        list[1] = 1;
        list[2] = 26;
      } else {
        list[0] = cand_a;
        list[1] = 2 + ((cand_a + 29) % 32);
        list[2] = 2 + ((cand_a - 2 + 1) % 32);
      }
    } else {
      list[0] = cand_a;
      list[1] = cand_b;
      list[2] = (cand_a != 0 && cand_b != 0) ? 0 : (cand_a != 1 && cand_b != 1) ? 1 : 26;
    }
    mode = chance(40) ? list[rnd_range(0, 2)] : rnd_range(0, 34);
    c->lmode[p] = mode;
    c->prev[p] = 0;
    for (int i = 0; i < 3; i++)
      if (list[i] == mode && !c->prev[p]) {
        c->prev[p] = 1;
        c->mpm[p] = i;
      }
    if (!c->prev[p]) {
      rem = mode;
      for (int i = 0; i < 3; i++)
        if (list[i] < mode) rem--;
      c->rem[p] = rem;
    }
    for (int y = 0; y < size4; y++)
      for (int x = 0; x < size4; x++)
        if (py + y < mode_h && px + x < mode_w) {
          mode_map[(py + y) * mode_w + px + x] = (uint8_t)mode;
          mode_seen[(py + y) * mode_w + px + x] = 1;
        }
  }
  c->cpm = rnd_range(0, 4);
  if (c->cpm == 4) {
    c->cmode = c->lmode[0];
  } else {
    static const int fixed[4] = {0, 26, 10, 1};
    c->cmode = fixed[c->cpm] == c->lmode[0] ? 34 : fixed[c->cpm];
  }
  ntu = (log2 == 6 || c->nxn) ? 4 : 1;
  {
    int pct = (gen_mode == 4) ? 0 : (gen_mode == 3 ? 80 : 35);
    for (int t = 0; t < 4; t++) {
      c->cbf_l[t] = t < ntu ? chance(pct) : 0;
      c->cbf_cb[t] = (t < ntu && (log2 == 6 || t == 0)) ? chance(pct) : 0;
      c->cbf_cr[t] = (t < ntu && (log2 == 6 || t == 0)) ? chance(pct) : 0;
    }
  }
  // cu_qp_delta goes with the first CU of its quantization group that has a cbf
  {
    int qg_cells = 8 >> qg_depth;
    int any = 0;
    if (log2 - 3 >= 3 - qg_depth || ((x8 % qg_cells) == 0 && (y8 % qg_cells) == 0)) qg_coded = 0;
    for (int t = 0; t < 4; t++) any |= c->cbf_l[t] | c->cbf_cb[t] | c->cbf_cr[t];
    c->qpdc = any && !qg_coded;
    if (c->qpdc) qg_coded = 1;
  }
  c->qpd = c->qpdc ? (chance(50) ? rnd_range(-2, 2) : rnd_range(-qp_delta_limit() - 1, qp_delta_limit()))
                   : 0;
  c->qpy = rnd_range(0, 51);

  // TBs in coding order
  c->tb_first = n_tbs;
  {
    int x4 = x8 * 2, y4 = y8 * 2;
    if (log2 == 6) {
      for (int t = 0; t < 4; t++) {
        int ox = (t & 1) * 8, oy = (t >> 1) * 8;
        if (c->cbf_l[t]) add_tb(0, 5, x4 + ox, y4 + oy, c->lmode[0]);
        if (c->cbf_cb[t]) add_tb(1, 4, (x4 + ox) / 2, (y4 + oy) / 2, c->cmode);
        if (c->cbf_cr[t]) add_tb(2, 4, (x4 + ox) / 2, (y4 + oy) / 2, c->cmode);
      }
    } else if (c->nxn) {
      for (int t = 0; t < 4; t++)
        if (c->cbf_l[t]) add_tb(0, 2, x4 + (t & 1), y4 + (t >> 1), c->lmode[t]);
      if (c->cbf_cb[0]) add_tb(1, 2, x4 / 2, y4 / 2, c->cmode);
      if (c->cbf_cr[0]) add_tb(2, 2, x4 / 2, y4 / 2, c->cmode);
    } else {
      if (c->cbf_l[0]) add_tb(0, log2, x4, y4, c->lmode[0]);
      if (c->cbf_cb[0]) add_tb(1, log2 - 1, x4 / 2, y4 / 2, c->cmode);
      if (c->cbf_cr[0]) add_tb(2, log2 - 1, x4 / 2, y4 / 2, c->cmode);
    }
  }
  c->tb_count = n_tbs - c->tb_first;
  (void)ctu_index;
}

// Quadtree of one CTU: split bit 0 the 64x64 node, 1..4 the 32x32, 5..20 the 16x16
static void gen_tree(int ci, int x8, int y8, int log2, int index) {
  ctu_t *u = &ctus[ci];
  int cells = 1 << (log2 - 3);
  int ax = u->x * 8 + x8, ay = u->y * 8 + y8;
  int inside = ax + cells <= cells_w && ay + cells <= cells_h;
  int split;
  if (ax >= cells_w || ay >= cells_h) return;
  if (log2 == 3) {
    split = 0;
  } else if (!inside) {
    split = 1;
  } else {
    int pct = (gen_mode == 1) ? 5 : (gen_mode == 2) ? 95 : (log2 == 6 ? 70 : 55);
    split = chance(pct);
  }
  if (split) {
    if (log2 == 6) u->split |= 1;
    if (log2 == 5) u->split |= 1 << (1 + index);
    if (log2 == 4) u->split |= 1 << (5 + index);
    for (int q = 0; q < 4; q++) {
      int half = cells / 2;
      int child = (log2 == 6) ? q : index * 4 + q;
      gen_tree(ci, x8 + (q & 1) * half, y8 + (q >> 1) * half, log2 - 1, child);
    }
  } else {
    add_cu(ci, x8, y8, log2);
  }
}

static void gen_sao(sao_t *s) {
  int cmax = p010 ? 31 : 7;
  memset(s, 0, sizeof(*s));
  s->merge_left = chance(20);
  s->merge_up = chance(20);
  s->type_luma = rnd_range(0, 2);
  s->type_chroma = rnd_range(0, 2);
  s->eo_luma = rnd_range(0, 3);
  s->eo_chroma = rnd_range(0, 3);
  for (int c = 0; c < 3; c++) {
    int type = c ? s->type_chroma : s->type_luma;
    s->band_pos[c] = rnd_range(0, 31);
    for (int i = 0; i < 4; i++) {
      int mag = chance(30) ? cmax : rnd_range(0, cmax);
      if (chance(15)) mag = 0;
      if (type == 2) {
        s->offset[c][i] = i < 2 ? mag : -mag;
      } else {
        s->offset[c][i] = chance(50) ? -mag : mag;
      }
    }
  }
}

// ---------------------------------------------------------------------------
// Syntax (H.265 clause 7.3.8)
// ---------------------------------------------------------------------------
static uint8_t *depth_map;  // CtDepth per 8x8 cell of the picture
static int cur_slice_addr;

static int ctb_addr_of(int ax8, int ay8) { return (ay8 / 8) * ctus_w + ax8 / 8; }

// Availability of a neighbouring cell for the cell (cx, cy), H.265 clause 6.4.1
static int cell_available(int cx, int cy, int nx, int ny) {
  if (nx < 0 || ny < 0 || nx >= cells_w || ny >= cells_h) return 0;
  if (ctb_addr_of(nx, ny) < cur_slice_addr) return 0;
  if (ctb_addr_of(nx, ny) > ctb_addr_of(cx, cy)) return 0;
  return 1;
}

static void code_sao(ctu_t *u) {
  sao_t *s = &u->sao;
  int merge_left = 0, merge_up = 0;
  int cmax = p010 ? 31 : 7;
  if (u->x > 0 && u->addr > u->slice_addr) {
    merge_left = s->merge_left;
    encode_bin(C_SAO_MERGE, merge_left);
  }
  if (u->y > 0 && !merge_left && u->addr - ctus_w >= u->slice_addr) {
    merge_up = s->merge_up;
    encode_bin(C_SAO_MERGE, merge_up);
  }
  if (merge_left || merge_up) return;
  for (int c = 0; c < 3; c++) {
    int type;
    if (!((sao_luma && c == 0) || (sao_chroma && c > 0))) continue;
    type = c ? s->type_chroma : s->type_luma;
    if (c < 2) {
      uint32_t from;
      encode_bin(C_SAO_TYPE, type != 0);
      from = bypass_count;
      if (type != 0) encode_bypass(type == 2);
      cost_string(from);
    }
    if (type == 0) continue;
    for (int i = 0; i < 4; i++) {
      int a = abs(s->offset[c][i]);
      uint32_t from = bypass_count;
      for (int k = 0; k < a; k++) encode_bypass(1);
      if (a < cmax) encode_bypass(0);
      cost_string(from);
    }
    {
      uint32_t from = bypass_count;
      if (type == 1) {
        for (int i = 0; i < 4; i++)
          if (s->offset[c][i] != 0) encode_bypass(s->offset[c][i] < 0);
        encode_bypass_bits((uint32_t)s->band_pos[c], 5);
      } else {
        if (c == 0) encode_bypass_bits((uint32_t)s->eo_luma, 2);
        if (c == 1) encode_bypass_bits((uint32_t)s->eo_chroma, 2);
      }
      cost_string(from);
    }
  }
}

static void code_last_prefix(int base, int value, int log2, int comp) {
  static const int group[32] = {0, 1, 2, 3, 4, 4, 5, 5, 6, 6, 6, 6, 7, 7, 7, 7,
                                8, 8, 8, 8, 8, 8, 8, 8, 9, 9, 9, 9, 9, 9, 9, 9};
  int prefix = group[value];
  int cmax = (log2 << 1) - 1;
  int offset = comp ? 15 : 3 * (log2 - 2) + ((log2 - 1) >> 2);
  int shift = comp ? log2 - 2 : (log2 + 1) >> 2;
  for (int b = 0; b < prefix; b++) encode_bin(base + offset + (b >> shift), 1);
  if (prefix < cmax) encode_bin(base + offset + (prefix >> shift), 0);
}

static void code_last_suffix(int value) {
  static const int group[32] = {0, 1, 2, 3, 4, 4, 5, 5, 6, 6, 6, 6, 7, 7, 7, 7,
                                8, 8, 8, 8, 8, 8, 8, 8, 9, 9, 9, 9, 9, 9, 9, 9};
  int prefix = group[value];
  if (prefix > 3) {
    int len = (prefix >> 1) - 1;
    int min = (2 + (prefix & 1)) << len;
    encode_bypass_bits((uint32_t)(value - min), len);
  }
}

static void code_remaining(int value, int rice) {
  // Prefix of up to four ones in TR form, then EG(k+1) of the rest (H.265 clause 9.3.3.11)
  int cmax = 4 << rice;
  int prefix_val = value < cmax ? value : cmax;
  int q = prefix_val >> rice;
  for (int i = 0; i < q; i++) encode_bypass(1);
  if (q < 4) {
    encode_bypass(0);
    encode_bypass_bits((uint32_t)(prefix_val & ((1 << rice) - 1)), rice);
  } else {
    int suffix = value - cmax;
    int k = rice + 1;
    while (suffix >= (1 << k)) {
      encode_bypass(1);
      suffix -= 1 << k;
      k++;
    }
    encode_bypass(0);
    encode_bypass_bits((uint32_t)suffix, k);
  }
}

static void code_residual(tb_t *t) {
  static const int ctx_idx_map[16] = {0, 1, 4, 5, 2, 3, 4, 5, 6, 6, 8, 8, 7, 7, 8, 8};
  int log2 = t->log2, comp = t->comp, scan = t->scan;
  int cg_log2 = log2 - 2, ncg_side = 1 << cg_log2;
  int last_x = t->last_x, last_y = t->last_y;
  int last_sub = -1, last_pos = -1;
  int csbf[8][8];
  int greater1_ctx_prev = -1;  // greater1Ctx state carried from the previous coded CG
  memset(csbf, 0, sizeof(csbf));

  if (ts_en && log2 == 2) encode_bin(C_TS + (comp ? 1 : 0), t->ts);

  if (scan == 2) {
    uint32_t from;
    code_last_prefix(C_LAST_X, last_y, log2, comp);
    code_last_prefix(C_LAST_Y, last_x, log2, comp);
    from = bypass_count;
    code_last_suffix(last_y);
    code_last_suffix(last_x);
    cost_string(from);
  } else {
    uint32_t from;
    code_last_prefix(C_LAST_X, last_x, log2, comp);
    code_last_prefix(C_LAST_Y, last_y, log2, comp);
    from = bypass_count;
    code_last_suffix(last_x);
    code_last_suffix(last_y);
    cost_string(from);
  }

  for (int i = 0; i < (1 << (2 * cg_log2)); i++)
    for (int n = 0; n < 16; n++) {
      int x = scan_x[scan][cg_log2][i] * 4 + scan_x[scan][2][n];
      int y = scan_y[scan][cg_log2][i] * 4 + scan_y[scan][2][n];
      if (x == last_x && y == last_y) {
        last_sub = i;
        last_pos = n;
      }
    }

  for (int i = last_sub; i >= 0; i--) {
    int xs = scan_x[scan][cg_log2][i], ys = scan_y[scan][cg_log2][i];
    int infer_dc = 0;
    int sig[16], absv[16], neg[16];
    int any = 0;
    for (int n = 0; n < 16; n++) {
      int x = xs * 4 + scan_x[scan][2][n], y = ys * 4 + scan_y[scan][2][n];
      int v = t->lv[y][x];
      sig[n] = v != 0;
      absv[n] = abs(v);
      neg[n] = v < 0;
      any |= sig[n];
    }
    {
      int right = (xs + 1 < ncg_side) ? csbf[xs + 1][ys] : 0;
      int below = (ys + 1 < ncg_side) ? csbf[xs][ys + 1] : 0;
      if (i < last_sub && i > 0) {
        encode_bin(C_CSBF + (right || below) + (comp ? 2 : 0), any);
        csbf[xs][ys] = any;
        infer_dc = 1;
      } else {
        csbf[xs][ys] = 1;
      }
      if (!csbf[xs][ys]) continue;
      for (int n = (i == last_sub) ? last_pos - 1 : 15; n >= 0; n--) {
        int xp = scan_x[scan][2][n], yp = scan_y[scan][2][n];
        int xc = xs * 4 + xp, yc = ys * 4 + yp;
        int sig_ctx;
        if (n == 0 && infer_dc) break;
        if (log2 == 2) {
          sig_ctx = ctx_idx_map[(yc << 2) + xc];
        } else if (xc + yc == 0) {
          sig_ctx = 0;
        } else {
          int prev = right + 2 * below;
          if (prev == 0)
            sig_ctx = (xp + yp == 0) ? 2 : (xp + yp < 3) ? 1 : 0;
          else if (prev == 1)
            sig_ctx = (yp == 0) ? 2 : (yp == 1) ? 1 : 0;
          else if (prev == 2)
            sig_ctx = (xp == 0) ? 2 : (xp == 1) ? 1 : 0;
          else
            sig_ctx = 2;
          if (comp == 0) {
            if (xs + ys > 0) sig_ctx += 3;
            sig_ctx += (log2 == 3) ? (scan == 0 ? 9 : 15) : 21;
          } else {
            sig_ctx += (log2 == 3) ? 9 : 12;
          }
        }
        encode_bin(C_SIG + (comp ? 27 : 0) + sig_ctx, sig[n]);
        if (sig[n]) infer_dc = 0;
      }
    }

    // Greater-1 and greater-2 flags
    if (any) {
      int ctx_set = (i == 0 || comp > 0) ? 0 : 2;
      int greater1_ctx = 1;
      int num_g1 = 0, last_g1_pos = -1;
      int first_sig = 16, last_sig = -1;
      int g1[16] = {0}, g2[16] = {0};
      if (greater1_ctx_prev == 0) ctx_set++;
      for (int n = 15; n >= 0; n--) {
        if (!sig[n]) continue;
        if (num_g1 < 8) {
          g1[n] = absv[n] > 1;
          encode_bin(C_GT1 + (comp ? 16 : 0) + ctx_set * 4 + greater1_ctx, g1[n]);
          if (g1[n]) {
            greater1_ctx = 0;
            if (last_g1_pos == -1) last_g1_pos = n;
          } else if (greater1_ctx > 0 && greater1_ctx < 3) {
            greater1_ctx++;
          }
          num_g1++;
        }
        if (last_sig == -1) last_sig = n;
        first_sig = n;
      }
      greater1_ctx_prev = greater1_ctx;
      if (last_g1_pos != -1) {
        g2[last_g1_pos] = absv[last_g1_pos] > 2;
        encode_bin(C_GT2 + ctx_set + (comp ? 4 : 0), g2[last_g1_pos]);
      }
      {
        int hidden = sdh_en && (last_sig - first_sig > 3);
        uint32_t from = bypass_count;
        for (int n = 15; n >= 0; n--)
          if (sig[n] && !(hidden && n == first_sig)) encode_bypass(neg[n]);
        cost_string(from);
      }
      {
        int num_sig = 0, rice = 0;
        for (int n = 15; n >= 0; n--) {
          int base;
          if (!sig[n]) continue;
          base = 1 + g1[n] + g2[n];
          if (base == ((num_sig < 8) ? ((n == last_g1_pos) ? 3 : 2) : 1)) {
            uint32_t from = bypass_count;
            code_remaining(absv[n] - base, rice);
            cost_string(from);
            if (absv[n] > 3 * (1 << rice) && rice < 4) rice++;
          }
          num_sig++;
        }
      }
    }
  }
}

static void code_tb(int index) { code_residual(&tbs[index]); }

static void code_qp_delta(cu_t *c) {
  int a = abs(c->qpd);
  int prefix = a < 5 ? a : 5;
  uint32_t from;
  for (int b = 0; b < prefix; b++) encode_bin(C_QP_DELTA + (b > 0), 1);
  if (prefix < 5) encode_bin(C_QP_DELTA + (prefix > 0), 0);
  from = bypass_count;
  if (a >= 5) {
    int v = a - 5, k = 0;
    while (v >= (1 << k)) {
      encode_bypass(1);
      v -= 1 << k;
      k++;
    }
    encode_bypass(0);
    encode_bypass_bits((uint32_t)v, k);
  }
  if (a > 0) encode_bypass(c->qpd < 0);
  cost_string(from);
}

// transform_tree of a CU as H.265 clause 7.3.8.8 walks it, with the CU's fixed shape
static void code_transform_tree(cu_t *c) {
  int log2 = c->log2m3 + 3;
  int tb = c->tb_first;
  int qp_coded = 0;
  int root_cb = 0, root_cr = 0;
  for (int t = 0; t < 4; t++) {
    root_cb |= c->cbf_cb[t];
    root_cr |= c->cbf_cr[t];
  }
  // Depth 0: chroma flags (log2TrafoSize > 2)
  encode_bin(C_CBF_CHROMA + 0, root_cb);
  encode_bin(C_CBF_CHROMA + 0, root_cr);
  if (log2 == 6 || c->nxn) {
    // Split inferred: four children at depth 1
    for (int t = 0; t < 4; t++) {
      int child_log2 = log2 - 1;
      int cb = 0, cr = 0, cbf_chroma;
      if (child_log2 > 2) {
        if (root_cb) encode_bin(C_CBF_CHROMA + 1, c->cbf_cb[t]);
        if (root_cr) encode_bin(C_CBF_CHROMA + 1, c->cbf_cr[t]);
        cb = c->cbf_cb[t];
        cr = c->cbf_cr[t];
        cbf_chroma = cb || cr;
      } else {
        // 4x4 luma: chroma flags of the parent
        cbf_chroma = root_cb || root_cr;
      }
      encode_bin(C_CBF_LUMA + 0, c->cbf_l[t]);
      if (c->cbf_l[t] || cbf_chroma) {
        if (c->qpdc && !qp_coded) {
          code_qp_delta(c);
          qp_coded = 1;
        }
        if (c->cbf_l[t]) code_tb(tb++);
        if (child_log2 > 2) {
          if (cb) code_tb(tb++);
          if (cr) code_tb(tb++);
        } else if (t == 3) {
          if (root_cb) code_tb(tb++);
          if (root_cr) code_tb(tb++);
        }
      }
    }
  } else {
    encode_bin(C_CBF_LUMA + 1, c->cbf_l[0]);
    if (c->cbf_l[0] || root_cb || root_cr) {
      if (c->qpdc) code_qp_delta(c);
      if (c->cbf_l[0]) code_tb(tb++);
      if (root_cb) code_tb(tb++);
      if (root_cr) code_tb(tb++);
    }
  }
}

static void code_cu(cu_t *c) {
  int npu = c->nxn ? 4 : 1;
  uint32_t from;
  if (c->log2m3 == 0) encode_bin(C_PART, !c->nxn);
  for (int p = 0; p < npu; p++) encode_bin(C_PREV, c->prev[p]);
  from = bypass_count;
  for (int p = 0; p < npu; p++) {
    if (c->prev[p]) {
      encode_bypass(c->mpm[p] > 0);
      if (c->mpm[p] > 0) encode_bypass(c->mpm[p] > 1);
    } else {
      encode_bypass_bits((uint32_t)c->rem[p], 5);
    }
  }
  cost_string(from);
  encode_bin(C_CHROMA, c->cpm != 4);
  from = bypass_count;
  if (c->cpm != 4) encode_bypass_bits((uint32_t)c->cpm, 2);
  cost_string(from);
  code_transform_tree(c);
}

// coding_quadtree: split flags where the node lies inside the picture, CUs at leaves
static int next_cu;

static void code_quadtree(ctu_t *u, int ax8, int ay8, int log2, int depth) {
  int cells = 1 << (log2 - 3);
  int split;
  if (ax8 + cells <= cells_w && ay8 + cells <= cells_h && log2 > 3) {
    int inc = 0;
    if (cell_available(ax8, ay8, ax8 - 1, ay8) && depth_map[ay8 * cells_w + ax8 - 1] > depth) inc++;
    if (cell_available(ax8, ay8, ax8, ay8 - 1) && depth_map[(ay8 - 1) * cells_w + ax8] > depth) inc++;
    split = cus[next_cu].log2m3 + 3 < log2;
    encode_bin(C_SPLIT + inc, split);
  } else {
    split = log2 > 3;
  }
  if (split) {
    int half = cells / 2;
    for (int q = 0; q < 4; q++) {
      int cx = ax8 + (q & 1) * half, cy = ay8 + (q >> 1) * half;
      if (cx < cells_w && cy < cells_h) code_quadtree(u, cx, cy, log2 - 1, depth + 1);
    }
  } else {
    cu_t *c = &cus[next_cu++];
    for (int y = 0; y < cells; y++)
      for (int x = 0; x < cells; x++) depth_map[(ay8 + y) * cells_w + ax8 + x] = (uint8_t)depth;
    code_cu(c);
  }
}

// ---------------------------------------------------------------------------
// Words of the ring
// ---------------------------------------------------------------------------
static void emit_words(int ci) {
  ctu_t *u = &ctus[ci];
  int start = n_words;
  word_t *w = &words[n_words++];
  memset(w, 0, sizeof(*w));
  w->kind = 1;
  for (int k = 0; k < u->cu_count; k++) {
    cu_t *c = &cus[u->cu_first + k];
    word_t *cw = &words[n_words++];
    memset(cw, 0, sizeof(*cw));
    cw->kind = 2;
    cw->f[0] = c->x8;
    cw->f[1] = c->y8;
    cw->f[2] = c->log2m3;
    cw->f[3] = c->nxn;
    for (int p = 0; p < 4; p++) {
      cw->f[4] |= c->prev[p] << p;
      cw->f[5 + p] = c->mpm[p];
      cw->f[9 + p] = c->rem[p];
      cw->f[13 + p] = c->lmode[p];
      cw->f[19] |= c->cbf_l[p] << p;
      cw->f[20] |= c->cbf_cb[p] << p;
      cw->f[21] |= c->cbf_cr[p] << p;
    }
    cw->f[17] = c->cpm;
    cw->f[18] = c->cmode;
    cw->f[22] = c->qpdc;
    cw->f[23] = c->qpd;
    cw->f[24] = c->qpy;
    for (int b = 0; b < c->tb_count; b++) {
      tb_t *t = &tbs[c->tb_first + b];
      int side = 1 << (t->log2 - 2);
      for (int g = 0; g < t->num_cg; g++) {
        word_t *gw = &words[n_words++];
        int gx = g % side, gy = g / side;
        memset(gw, 0, sizeof(*gw));
        gw->kind = g == 0 ? 3 : 0;
        if (g == 0) {
          gw->f[0] = t->comp;
          gw->f[1] = t->log2;
          gw->f[2] = t->x4;
          gw->f[3] = t->y4;
          gw->f[4] = t->ts;
          gw->f[5] = t->scan;
          gw->f[6] = t->last_x;
          gw->f[7] = t->last_y;
          gw->f[8] = t->num_cg;
        }
        for (int r = 0; r < 4; r++)
          for (int col = 0; col < 4; col++) gw->lv[r * 4 + col] = t->lv[gy * 4 + r][gx * 4 + col];
      }
    }
  }
  u->words = n_words - start;
  w->f[0] = frame_tag;
  w->f[1] = u->addr;
  w->f[2] = u->x;
  w->f[3] = u->y;
  w->f[4] = u->slice_addr;
  w->f[5] = u->first;
  w->f[6] = u->last_slice;
  w->f[7] = u->last_frame;
  w->f[8] = 0;
  w->f[9] = gen_mode == 4;
  w->f[10] = u->split;
  w->f[11] = slice_qp;
  w->f[12] = rnd_range(0, 100000);
  w->f[13] = u->words;
}

// ---------------------------------------------------------------------------
// DPI entry points
// ---------------------------------------------------------------------------
int ref_frame_new(int seed, int w, int h, int p010_job, int sao_l, int sao_c, int sdh, int ts, int qp,
                  int slice_limit, int tag, int mode, int qg) {
  if (!tbs) tbs = (tb_t *)malloc(sizeof(tb_t) * MAX_TBS);
  if (!words) words = (word_t *)malloc(sizeof(word_t) * MAX_WORDS);
  build_scans();
  rng_state = 0x9e3779b97f4a7c15ull ^ ((uint64_t)(uint32_t)seed * 0x100000001b3ull);
  for (int i = 0; i < 4; i++) rnd();
  pic_w = w;
  pic_h = h;
  p010 = p010_job;
  sao_luma = sao_l;
  sao_chroma = sao_c;
  sdh_en = sdh;
  ts_en = ts;
  slice_qp = qp;
  slice_ctus = slice_limit;
  frame_tag = tag;
  gen_mode = mode;
  qg_depth = qg;
  cells_w = (w + 7) / 8;
  cells_h = (h + 7) / 8;
  ctus_w = (w + 63) / 64;
  ctus_h = (h + 63) / 64;
  n_ctus = ctus_w * ctus_h;
  if (n_ctus > MAX_CTUS) return -1;
  n_cus = n_tbs = n_words = 0;
  if (!trace) trace = (int *)malloc(sizeof(int) * MAX_TRACE);
  trace_count = 0;
  token_count = 0;
  free(mode_map);
  free(mode_seen);
  mode_w = cells_w * 2;
  mode_h = cells_h * 2;
  mode_map = (uint8_t *)calloc((size_t)(mode_w * mode_h), 1);
  mode_seen = (uint8_t *)calloc((size_t)(mode_w * mode_h), 1);
  free(depth_map);
  depth_map = (uint8_t *)calloc((size_t)(cells_w * cells_h), 1);

  // Records
  for (int a = 0; a < n_ctus; a++) {
    ctu_t *u = &ctus[a];
    int slice_len = slice_ctus ? slice_ctus : n_ctus;
    memset(u, 0, sizeof(*u));
    u->addr = a;
    u->x = a % ctus_w;
    u->y = a / ctus_w;
    u->slice_addr = (a / slice_len) * slice_len;
    u->first = a == u->slice_addr;
    u->last_slice = (a + 1) % slice_len == 0 || a == n_ctus - 1;
    u->last_frame = a == n_ctus - 1;
    u->cu_first = n_cus;
    gen_tree(a, 0, 0, 6, 0);
    u->cu_count = n_cus - u->cu_first;
    gen_sao(&u->sao);
    emit_words(a);
  }
  if (n_tbs >= MAX_TBS) return -1;

  // Reference coding
  for (int a = 0; a < n_ctus; a++) {
    ctu_t *u = &ctus[a];
    cur_slice_addr = u->slice_addr;
    ctu_cycles = 3;
    if (u->first) {
      seg_start(a);
      init_contexts(slice_qp);
      ctu_cycles += 2;
    }
    ctu_bits = 0;
    ctu_bins = 0;
    if (sao_luma || sao_chroma) code_sao(u);
    next_cu = u->cu_first;
    code_quadtree(u, u->x * 8, u->y * 8, 6, 0);
    encode_terminate(u->last_slice || u->last_frame);
    fb_bits[a] = ctu_bits;
    fb_bins[a] = ctu_bins;
    memcpy(fb_ctx[a], ctx_state, N_CTX);
    for (int k = 0; k < N_CTX; k++) fb_ctx[a][k] = (uint8_t)((ctx_mps[k] << 6) | ctx_state[k]);
    if (u->last_slice || u->last_frame) {
      seg_end();
      ctu_cycles += u->last_frame ? 2 : 1;
    }
    fb_cycles[a] = ctu_cycles;
  }
  push_token(3, 0, 0);
  return n_ctus;
}

int ref_word_count(void) { return n_words; }
int ref_word_kind(int i) { return words[i].kind; }
int ref_word_field(int i, int f) { return words[i].f[f]; }
int ref_word_level(int i, int k) { return words[i].lv[k]; }
int ref_ctu_words(int c) { return ctus[c].words; }

int ref_sao_field(int c, int f) {
  sao_t *s = &ctus[c].sao;
  switch (f) {
    case 0: return s->merge_left;
    case 1: return s->merge_up;
    case 2: return s->type_luma;
    case 3: return s->type_chroma;
    case 4: return s->eo_luma;
    case 5: return s->eo_chroma;
    default: break;
  }
  if (f < 9) return s->band_pos[f - 6];
  return s->offset[(f - 9) / 4][(f - 9) % 4];
}

int ref_trace_count(void) { return trace_count; }
int ref_trace(int i) { return trace[i]; }
int ref_token_count(void) { return token_count; }
int ref_token(int i) { return tokens[i]; }
int ref_fb_bits(int c) { return (int)fb_bits[c]; }
int ref_fb_bins(int c) { return (int)fb_bins[c]; }
int ref_fb_cycles(int c) { return (int)fb_cycles[c]; }
int ref_fb_ctx(int c, int k) { return fb_ctx[c][k]; }
int ref_init_value(int k) { return init_value[k]; }
int ref_lps(int s, int q) { return lps_table[s][q]; }
int ref_tb_count(void) { return n_tbs; }
int ref_cu_count(void) { return n_cus; }

#ifdef __cplusplus
}
#endif
