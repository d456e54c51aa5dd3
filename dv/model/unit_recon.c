/* Reconstruction of given TUs, for the unit testbench of jr_recon */
#include <string.h>
#include "unit_recon.h"

void unit_recon_start(unit_recon *recon, const jr_model_job *job)
{
    memset(recon, 0, sizeof(*recon));
    recon->enc.job = *job;
    recon->enc.bit_depth = job->p010 ? 10 : 8;
}

uint64_t unit_recon_block(const unit_recon *recon, int component, int log2_size, int qpy,
                          int transform_skip, const int16_t *levels, const int32_t *prediction,
                          const uint16_t *source, uint16_t *reconstruction)
{
    const encoder *enc = &recon->enc;
    int count = 1 << (2 * log2_size);
    int qp = component_qp(enc, qpy, component);
    int maximum = (1 << enc->bit_depth) - 1;
    int32_t scaled[1024], residual[1024];
    uint64_t sse = 0;

    dequantize(levels, log2_size, qp, enc->bit_depth, scaled);
    if (transform_skip)
        inverse_transform_skip(scaled, log2_size, enc->bit_depth, residual);
    else
        inverse_transform(scaled, log2_size, component == 0 && log2_size == 2, enc->bit_depth,
                          residual);

    for (int i = 0; i < count; i++) {
        int value = prediction[i] + residual[i];
        value = value < 0 ? 0 : value > maximum ? maximum : value;
        int difference = value - source[i];
        sse += (uint64_t)((int64_t)difference * difference);
        reconstruction[i] = (uint16_t)value;
    }
    return sse;
}
