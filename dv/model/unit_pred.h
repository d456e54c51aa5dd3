/* Intra prediction of given pictures, for the unit testbench of jr_pred */
#ifndef UNIT_PRED_H
#define UNIT_PRED_H

#ifdef __cplusplus
extern "C" {
#endif

#include "model.h"

typedef struct unit_pred {
    encoder enc;
    uint16_t level[CTB_SIZE * CTB_SIZE];
    int strong_count;
    int substitute_count;
} unit_pred;

/* Source and reconstruction planes of a picture, padded to the CTU grid; the job's width,
   height and p010 are used. The caller fills enc.source and enc.recon. */
void unit_pred_start(unit_pred *pred, const jr_model_job *job);
void unit_pred_free(unit_pred *pred);

/* Current CTU and the address of its slice's first CTU. The decision pass reads the
   reconstruction of this CTU's luma as the edges of the level being decided, so the planes
   must be filled before the call. */
void unit_pred_ctu(unit_pred *pred, int address, int slice_address);

/* Prediction of one TU at component position (x, y) inside the current CTU, from the
   reconstruction (recon 1) or as the decision pass predicts (recon 0). Counts the TUs that
   take the strong filter and the samples that substitution fills. */
void unit_pred_block(unit_pred *pred, int component, int x, int y, int log2_size, int mode,
                     int recon, int32_t *prediction);

#ifdef __cplusplus
}
#endif

#endif
