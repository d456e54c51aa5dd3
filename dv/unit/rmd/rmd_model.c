/* Test pictures and expected values of the jr_rmd unit testbench */
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "jr_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define CTB 64

static int pic_w, pic_h, ctus_w, ctus_h, bit_depth;
static uint16_t *src;
static uint32_t rng_state;

/* Best modes of the CTU to the left, and the last CTU's results */
static int left_best[341];
static int left_valid;
static jr_model_rough_out result;

static uint32_t next_random(void)
{
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
}

static int clip3(int lo, int hi, int v) { return v < lo ? lo : (v > hi ? hi : v); }

static int sample(int x, int y) { return src[y * ctus_w * CTB + x]; }

/* Content kinds: 0 noise, 1 smooth ramps, 2 flat with edges, 3 mixed. The picture is padded
   to whole CTUs with its last column and row, as the fetch pads it. */
void rmd_model_picture(int w, int h, int bd, int seed, int kind)
{
    int max = (1 << bd) - 1;

    pic_w = w;
    pic_h = h;
    ctus_w = (w + CTB - 1) / CTB;
    ctus_h = (h + CTB - 1) / CTB;
    bit_depth = bd;
    rng_state = 0x9E3779B9u ^ (uint32_t)seed;
    free(src);
    src = (uint16_t *)calloc((size_t)ctus_w * CTB * ctus_h * CTB, sizeof(uint16_t));
    for (int y = 0; y < ctus_h * CTB; y++) {
        for (int x = 0; x < ctus_w * CTB; x++) {
            int v;
            int r = (int)(next_random() & 0xFFFF);
            switch (kind) {
            case 0:
                v = r & max;
                break;
            case 1:
                v = (x * 3 + y * 2) * (max + 1) / 1024 + (r & 1);
                break;
            case 2:
                v = ((x / 24 + y / 40) & 1) ? max * 3 / 4 : max / 5;
                break;
            default:
                v = (x < 96) ? (x * 5 + y * 7) % (max + 1) : ((y & 8) ? max : 0) + ((r & 15) - 8);
                break;
            }
            src[y * ctus_w * CTB + x] = (uint16_t)clip3(0, max, v);
        }
    }
    for (int y = 0; y < ctus_h * CTB; y++) {
        for (int x = 0; x < ctus_w * CTB; x++) {
            int sx = x < w ? x : w - 1;
            int sy = y < h ? y : h - 1;
            src[y * ctus_w * CTB + x] = src[sy * ctus_w * CTB + sx];
        }
    }
    left_valid = 0;
}

int rmd_model_sample(int x, int y) { return sample(x, y); }

int rmd_model_ctus_w(void) { return ctus_w; }

int rmd_model_ctus_h(void) { return ctus_h; }

/* Runs the model on one CTU. CTUs must come in raster order, since each one passes its
   best modes on to the next in the row. Returns the model's status. */
int rmd_model_ctu(int cx, int cy, int qp, int keep)
{
    static uint16_t samples[CTB * CTB];
    static uint16_t above[2 * CTB + 1];
    static uint16_t left[CTB];
    int x0 = cx * CTB, y0 = cy * CTB;
    int padded_w = ctus_w * CTB;
    jr_model_rough_ctu ctu;

    for (int y = 0; y < CTB; y++)
        for (int x = 0; x < CTB; x++)
            samples[y * CTB + x] = (uint16_t)sample(x0 + x, y0 + y);
    for (int i = 0; i <= 2 * CTB; i++) {
        int x = x0 - 1 + i;
        above[i] = (y0 > 0 && x >= 0 && x < padded_w) ? (uint16_t)sample(x, y0 - 1) : 0;
    }
    for (int y = 0; y < CTB; y++)
        left[y] = x0 > 0 ? (uint16_t)sample(x0 - 1, y0 + y) : 0;

    memset(&ctu, 0, sizeof(ctu));
    ctu.width = pic_w;
    ctu.height = pic_h;
    ctu.bit_depth = bit_depth;
    ctu.qp = qp;
    ctu.candidates = keep;
    ctu.ctu_x = cx;
    ctu.ctu_y = cy;
    ctu.samples = samples;
    ctu.above = above;
    ctu.left = left;
    ctu.left_best = (cx > 0 && left_valid) ? left_best : NULL;

    int status = jr_model_rough(&ctu, &result);
    memcpy(left_best, result.best, sizeof(left_best));
    left_valid = status == 0;
    return status;
}

int rmd_model_cand(int pu, int k) { return result.modes[pu][k]; }

int rmd_model_satd_ctu(void) { return (int)result.satd_ctu; }

int rmd_model_satd_qg(int i) { return (int)result.satd_qg[i]; }

#ifdef __cplusplus
}
#endif
