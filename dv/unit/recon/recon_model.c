// Expected reconstruction of a TU for tb_recon, from the reference model
#include <stdint.h>
#include <string.h>

#include "unit_recon.h"

#ifdef __cplusplus
#define DPI_EXPORT extern "C"
#else
#define DPI_EXPORT
#endif

DPI_EXPORT long long recon_expected(int bd, int cb_offset, int cr_offset, int comp, int log2n,
                                    int qpy, int ts, const int *levels, const int *pred,
                                    const int *src, int *rec) {
  unit_recon recon;
  jr_model_job job;
  int16_t model_levels[1024];
  int32_t prediction[1024];
  uint16_t source[1024];
  uint16_t reconstruction[1024];
  int count = 1 << (2 * log2n);
  uint64_t sse;

  memset(&job, 0, sizeof(job));
  job.p010 = bd > 8;
  job.cb_qp_offset = cb_offset;
  job.cr_qp_offset = cr_offset;
  unit_recon_start(&recon, &job);
  for (int i = 0; i < count; i++) {
    model_levels[i] = (int16_t)levels[i];
    prediction[i] = pred[i];
    source[i] = (uint16_t)src[i];
  }
  sse = unit_recon_block(&recon, comp, log2n, qpy, ts, model_levels, prediction, source,
                         reconstruction);
  for (int i = 0; i < count; i++) rec[i] = reconstruction[i];
  return (long long)sse;
}
