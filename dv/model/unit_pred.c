/* Intra prediction of given pictures, for the unit testbench of jr_pred */
#include <stdlib.h>
#include <string.h>
#include "unit_pred.h"

void unit_pred_start(unit_pred *pred, const jr_model_job *job)
{
    encoder *enc = &pred->enc;

    memset(pred, 0, sizeof(*pred));
    unit_encoder_start(enc, job);
    enc->slice_start = calloc((size_t)enc->ctb_count, sizeof(int));
}

void unit_pred_free(unit_pred *pred)
{
    encoder *enc = &pred->enc;

    for (int c = 0; c < 3; c++) {
        free(enc->source[c].samples);
        free(enc->recon[c].samples);
    }
    free(enc->slice_start);
    memset(pred, 0, sizeof(*pred));
}

void unit_pred_ctu(unit_pred *pred, int address, int slice_address)
{
    encoder *enc = &pred->enc;
    const plane *luma = &enc->recon[0];

    enc->ctu_address = address;
    enc->ctu_x = address % enc->ctb_columns;
    enc->ctu_y = address / enc->ctb_columns;
    enc->slice_start[address] = slice_address;
    for (int y = 0; y < CTB_SIZE; y++)
        memcpy(&pred->level[y * CTB_SIZE],
               &luma->samples[(enc->ctu_y * CTB_SIZE + y) * luma->stride + enc->ctu_x * CTB_SIZE],
               CTB_SIZE * sizeof(uint16_t));
}

void unit_pred_block(unit_pred *pred, int component, int x, int y, int log2_size, int mode,
                     int recon, int32_t *prediction)
{
    encoder *enc = &pred->enc;
    int size = CTB_SIZE >> (component ? 1 : 0);
    int x_picture = enc->ctu_x * size + x;
    int y_picture = enc->ctu_y * size + y;
    int scale = component ? 2 : 1;
    enum reference_source source = recon ? REFS_RECON : REFS_DECISION;

    /* Chroma of the decision pass reads the CTU's own source, so only luma has a level */
    enc->level_plane[0] = recon ? NULL : pred->level;
    enc->level_plane[1] = NULL;
    enc->level_plane[2] = NULL;
    enc->level_log2 = log2_size;

    predict_block(enc, component, x_picture, y_picture, log2_size, mode, source,
                  x_picture * scale, y_picture * scale, prediction);

    /* Coverage of the two rarer paths */
    uint8_t available[4 * 32 + 1];
    int count = 4 * (1 << log2_size) + 1;
    int total = reference_availability(enc, component, x_picture, y_picture, log2_size, source,
                                       x_picture * scale, y_picture * scale, available);
    if (total > 0)
        pred->substitute_count += count - total;
    if (component == 0 && mode_uses_filter(mode, log2_size)) {
        int32_t references[4 * 32 + 1], filtered[4 * 32 + 1];
        int strong;
        build_references(enc, component, x_picture, y_picture, log2_size, source,
                         x_picture * scale, y_picture * scale, references);
        filter_references(references, log2_size, enc->bit_depth, filtered, &strong);
        pred->strong_count += strong;
    }
}
