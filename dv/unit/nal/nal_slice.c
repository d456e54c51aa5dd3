// Minimal slice data for the NAL testbench: one 64x64 CU per CTU, no residual, coded by the
// reference model's arithmetic coder
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#include "model.h"

static uint8_t contexts[NUM_CTX];
static cabac_coder coder;
static bit_writer writer;

static void nal_start(int qp, int load)
{
  if (load) contexts_init(contexts, qp);
  cabac_start(&coder);
  writer.bytes.size = 0;
  writer.accumulator = 0;
  writer.count = 0;
}

static void nal_code_ctu(int merge_candidate, int sao_luma, int sao_chroma, int last)
{
  if (merge_candidate && (sao_luma || sao_chroma)) cabac_encode(&coder, &contexts[CTX_SAO_MERGE], 0);
  if (sao_luma) cabac_encode(&coder, &contexts[CTX_SAO_TYPE], 0);
  if (sao_chroma) cabac_encode(&coder, &contexts[CTX_SAO_TYPE], 0);
  cabac_encode(&coder, &contexts[CTX_SPLIT_CU + 0], 0);
  cabac_encode(&coder, &contexts[CTX_PREV_INTRA], 1);
  cabac_bypass(&coder, 0);
  cabac_encode(&coder, &contexts[CTX_CHROMA_MODE], 0);
  cabac_encode(&coder, &contexts[CTX_CBF_CHROMA + 0], 0);
  cabac_encode(&coder, &contexts[CTX_CBF_CHROMA + 0], 0);
  for (int t = 0; t < 4; t++) cabac_encode(&coder, &contexts[CTX_CBF_LUMA + 0], 0);
  cabac_terminate(&coder, last);
  if (last) cabac_flush(&coder, &writer);
}

// Codes the CTUs of one slice and returns the slice-data byte count
int nal_min_slice(int qp, int ctus, int sao_luma, int sao_chroma)
{
  nal_start(qp, 1);
  for (int c = 0; c < ctus; c++) nal_code_ctu(c > 0, sao_luma, sao_chroma, c == ctus - 1);
  return (int)writer.bytes.size;
}

// Codes one segment of a slice in a single CTU row. A segment that starts
// the slice loads the contexts, and a dependent one goes on with them.
int nal_min_segment(int qp, int slice_start, int first, int count, int sao_luma, int sao_chroma)
{
  nal_start(qp, first == slice_start);
  for (int c = first; c < first + count; c++)
    nal_code_ctu(c > slice_start, sao_luma, sao_chroma, c == first + count - 1);
  return (int)writer.bytes.size;
}

int ref_byte(int i) { return writer.bytes.data[i]; }

#ifdef __cplusplus
}
#endif
