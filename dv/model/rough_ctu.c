/* Rough decision of one CTU from its own samples and neighbours */
#include <stdlib.h>
#include <string.h>
#include "model.h"

int jr_model_rough(const jr_model_rough_ctu *ctu, jr_model_rough_out *out)
{
    if (ctu->width <= 0 || ctu->height <= 0 || (ctu->bit_depth != 8 && ctu->bit_depth != 10) ||
        ctu->qp < 0 || ctu->qp > 51 || ctu->candidates < 1 || ctu->candidates > MAX_CANDIDATES ||
        ctu->ctu_x < 0 || ctu->ctu_y < 0 || !ctu->samples)
        return -1;

    encoder *enc = calloc(1, sizeof(*enc));
    if (!enc)
        return -1;
    enc->bit_depth = ctu->bit_depth;
    enc->job.qp = ctu->qp;
    enc->job.rdo_candidates = ctu->candidates;
    enc->width8 = (ctu->width + 7) & ~7;
    enc->height8 = (ctu->height + 7) & ~7;
    enc->ctb_columns = (ctu->width + 63) >> 6;
    enc->ctb_rows = (ctu->height + 63) >> 6;
    enc->ctu_x = ctu->ctu_x;
    enc->ctu_y = ctu->ctu_y;
    if (ctu->ctu_x >= enc->ctb_columns || ctu->ctu_y >= enc->ctb_rows) {
        free(enc);
        return -1;
    }

    /* A plane that reaches from the picture origin to the above-right CTU. Only the CTU,
       its left column and the row above it are filled, which is all the rough decision
       reads. */
    int x0 = ctu->ctu_x * CTB_SIZE, y0 = ctu->ctu_y * CTB_SIZE;
    plane *source = &enc->source[0];
    source->width = x0 + 2 * CTB_SIZE;
    source->height = y0 + CTB_SIZE;
    source->stride = source->width;
    source->samples = calloc((size_t)source->width * (size_t)source->height, sizeof(uint16_t));
    if (!source->samples) {
        free(enc);
        return -1;
    }
    for (int y = 0; y < CTB_SIZE; y++)
        memcpy(&source->samples[(y0 + y) * source->stride + x0], &ctu->samples[y * CTB_SIZE],
               CTB_SIZE * sizeof(uint16_t));
    if (x0 > 0 && ctu->left)
        for (int y = 0; y < CTB_SIZE; y++)
            source->samples[(y0 + y) * source->stride + x0 - 1] = ctu->left[y];
    if (y0 > 0 && ctu->above) {
        for (int i = 0; i <= 2 * CTB_SIZE; i++) {
            int x = x0 - 1 + i;
            if (x >= 0 && x < source->width)
                source->samples[(y0 - 1) * source->stride + x] = ctu->above[i];
        }
    }

    if (ctu->left_best && x0 > 0) {
        enc->rough_left.valid = 1;
        for (int pu = 0; pu < PU_COUNT; pu++)
            enc->rough_left.best[pu] = ctu->left_best[pu];
    }

    rough_decide(enc);

    memset(out, 0, sizeof(*out));
    for (int pu = 0; pu < PU_COUNT; pu++) {
        for (int k = 0; k < ctu->candidates; k++)
            out->modes[pu][k] = enc->rough.mode[pu][k];
        out->best[pu] = enc->rough.best[pu];
    }
    out->satd_ctu = enc->rough.satd_ctu;
    memcpy(out->satd_qg, enc->rough.satd_qg, sizeof(out->satd_qg));

    free(source->samples);
    free(enc);
    return 0;
}
