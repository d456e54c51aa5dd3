/* Reconstruction of given TUs, for the unit testbench of jr_recon */
#ifndef UNIT_RECON_H
#define UNIT_RECON_H

#ifdef __cplusplus
extern "C" {
#endif

#include "model.h"

typedef struct unit_recon {
    encoder enc;
} unit_recon;

/* The job's p010 and chroma QP offsets are used */
void unit_recon_start(unit_recon *recon, const jr_model_job *job);

/* Scaling, inverse transform (or transform skip), addition to the prediction and clipping
   of one TU at luma QP qpy. Gives the reconstructed samples and returns their squared
   error against the source. */
uint64_t unit_recon_block(const unit_recon *recon, int component, int log2_size, int qpy,
                          int transform_skip, const int16_t *levels, const int32_t *prediction,
                          const uint16_t *source, uint16_t *reconstruction);

#ifdef __cplusplus
}
#endif

#endif
