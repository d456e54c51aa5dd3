/* Expected levels and residuals of one TU, from the reference model's functions */
#include <string.h>

/* The simulator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

#include "model.h"

static encoder model_encoder(int bd, int cb_off, int cr_off)
{
    encoder enc;

    memset(&enc, 0, sizeof(enc));
    enc.bit_depth = bd;
    enc.job.cb_qp_offset = cb_off;
    enc.job.cr_qp_offset = cr_off;
    return enc;
}

/* Returns the number of levels that sign hiding changed */
int xfm_model_fwd(int log2n, int comp, int mode, int qpy, int ts, int bd, int cb_off,
                  int cr_off, int sdh, int qoff, const int *res, int *lvl)
{
    encoder enc = model_encoder(bd, cb_off, cr_off);
    int count = 1 << (2 * log2n);
    int qp = component_qp(&enc, qpy, comp);
    int scan = scan_index_for(log2n, comp, mode);
    int32_t residual[1024];
    int64_t coefficients[1024];
    int16_t levels[1024];
    int16_t plain[1024];
    int changed = 0;

    for (int i = 0; i < count; i++)
        residual[i] = res[i];
    if (ts)
        forward_transform_skip(residual, log2n, bd, coefficients);
    else
        forward_transform(residual, log2n, comp == 0 && log2n == 2, bd, coefficients);
    quantize(coefficients, log2n, qp, bd, qoff, sdh, scan, levels);
    quantize(coefficients, log2n, qp, bd, qoff, 0, scan, plain);
    for (int i = 0; i < count; i++) {
        lvl[i] = levels[i];
        changed += levels[i] != plain[i];
    }
    return changed;
}

void xfm_model_inv(int log2n, int comp, int qpy, int ts, int bd, int cb_off, int cr_off,
                   const int *lvl, int *resid)
{
    encoder enc = model_encoder(bd, cb_off, cr_off);
    int count = 1 << (2 * log2n);
    int qp = component_qp(&enc, qpy, comp);
    int16_t levels[1024];
    int32_t scaled[1024];
    int32_t residual[1024];

    for (int i = 0; i < count; i++)
        levels[i] = (int16_t)lvl[i];
    dequantize(levels, log2n, qp, bd, scaled);
    if (ts)
        inverse_transform_skip(scaled, log2n, bd, residual);
    else
        inverse_transform(scaled, log2n, comp == 0 && log2n == 2, bd, residual);
    for (int i = 0; i < count; i++)
        resid[i] = residual[i];
}

#ifdef __cplusplus
}
#endif
