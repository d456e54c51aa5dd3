// Pictures for tb_pred, predicted by the reference model
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "unit_pred.h"

#ifdef __cplusplus
#define DPI_EXPORT extern "C"
#else
#define DPI_EXPORT
#endif

#define BENCHES 2

static unit_pred benches[BENCHES];
static int live[BENCHES];
static uint32_t rng_state[BENCHES];
static int strong_by_depth[BENCHES][2];

static uint32_t next_random(int bench) {
  uint32_t x = rng_state[bench];
  x ^= x << 13;
  x ^= x >> 17;
  x ^= x << 5;
  rng_state[bench] = x;
  return x;
}

static int clip(int v, int lo, int hi) { return v < lo ? lo : (v > hi ? hi : v); }

// Noise, smooth ramps with a little noise, or near flat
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

DPI_EXPORT void pred_gen(int bench, int seed, int pic_w, int pic_h, int bd, int kind) {
  unit_pred *pred = &benches[bench];
  int strong = pred->strong_count;
  int substitute = pred->substitute_count;
  jr_model_job job;

  // Coverage counts run over every picture of the bench
  if (live[bench]) unit_pred_free(pred);
  memset(&job, 0, sizeof(job));
  job.width = pic_w;
  job.height = pic_h;
  job.p010 = bd > 8;
  unit_pred_start(pred, &job);
  pred->strong_count = strong;
  pred->substitute_count = substitute;
  live[bench] = 1;

  rng_state[bench] = (uint32_t)seed * 2654435761u + 1u;
  for (int c = 0; c < 3; c++) {
    plane *src = &pred->enc.source[c];
    plane *rec = &pred->enc.recon[c];
    for (int y = 0; y < src->height; y++) {
      for (int x = 0; x < src->width; x++) {
        src->samples[y * src->stride + x] = (uint16_t)texture(bench, kind, c, x, y, bd);
        rec->samples[y * rec->stride + x] = (uint16_t)texture(bench, kind, c, x + 7, y + 3, bd);
      }
    }
  }
}

static int sample(const plane *from, int x, int y) {
  if (x < 0 || y < 0 || x >= from->width || y >= from->height) return 0;
  return from->samples[y * from->stride + x];
}

DPI_EXPORT int pred_src(int bench, int comp, int x, int y) {
  return sample(&benches[bench].enc.source[comp], x, y);
}

DPI_EXPORT int pred_rec(int bench, int comp, int x, int y) {
  return sample(&benches[bench].enc.recon[comp], x, y);
}

DPI_EXPORT void pred_ctu(int bench, int address, int slice_address) {
  unit_pred_ctu(&benches[bench], address, slice_address);
}

DPI_EXPORT void pred_expected(int bench, int comp, int x0, int y0, int log2n, int mode, int recon,
                              int *out) {
  unit_pred *pred = &benches[bench];
  int32_t prediction[1024];
  int n = 1 << log2n;
  int strong = pred->strong_count;
  unit_pred_block(pred, comp, x0, y0, log2n, mode, recon, prediction);
  strong_by_depth[bench][pred->enc.bit_depth > 8] += pred->strong_count - strong;
  for (int i = 0; i < n * n; i++) out[i] = prediction[i];
}

DPI_EXPORT int pred_strong_count(int bench, int bd) { return strong_by_depth[bench][bd > 8]; }

DPI_EXPORT int pred_substitute_count(int bench) { return benches[bench].substitute_count; }
