// Minimal slice data for the NAL testbench: one 64x64 CU per CTU, no residual
#ifdef __cplusplus
extern "C" {
#endif

void ref_clear(void);
void ref_load_ctx(int qp);
void ref_decision(int ctx, int bin);
void ref_bypass(int bin);
void ref_terminate(int bin);
int ref_byte_count(void);

#define CTX_SAO_MERGE 0
#define CTX_SAO_TYPE 1
#define CTX_SPLIT_CU 2
#define CTX_PREV_INTRA 6
#define CTX_CHROMA_MODE 7
#define CTX_CBF_LUMA 8
#define CTX_CBF_CHROMA 10

// Codes the CTUs of one slice and returns the slice-data byte count
int nal_min_slice(int qp, int ctus, int sao_luma, int sao_chroma) {
  ref_clear();
  ref_load_ctx(qp);
  for (int c = 0; c < ctus; c++) {
    if (c > 0 && (sao_luma || sao_chroma)) ref_decision(CTX_SAO_MERGE, 0);
    if (sao_luma) ref_decision(CTX_SAO_TYPE, 0);
    if (sao_chroma) ref_decision(CTX_SAO_TYPE, 0);
    ref_decision(CTX_SPLIT_CU + 0, 0);
    ref_decision(CTX_PREV_INTRA, 1);
    ref_bypass(0);
    ref_decision(CTX_CHROMA_MODE, 0);
    ref_decision(CTX_CBF_CHROMA + 0, 0);
    ref_decision(CTX_CBF_CHROMA + 0, 0);
    for (int t = 0; t < 4; t++) ref_decision(CTX_CBF_LUMA + 0, 0);
    ref_terminate(c == ctus - 1);
  }
  return ref_byte_count();
}

// Codes one segment of a slice in a single CTU row. A segment that starts
// the slice loads the contexts, and a dependent one goes on with them.
int nal_min_segment(int qp, int slice_start, int first, int count, int sao_luma, int sao_chroma) {
  ref_clear();
  if (first == slice_start) ref_load_ctx(qp);
  for (int c = first; c < first + count; c++) {
    if (c > slice_start && (sao_luma || sao_chroma)) ref_decision(CTX_SAO_MERGE, 0);
    if (sao_luma) ref_decision(CTX_SAO_TYPE, 0);
    if (sao_chroma) ref_decision(CTX_SAO_TYPE, 0);
    ref_decision(CTX_SPLIT_CU + 0, 0);
    ref_decision(CTX_PREV_INTRA, 1);
    ref_bypass(0);
    ref_decision(CTX_CHROMA_MODE, 0);
    ref_decision(CTX_CBF_CHROMA + 0, 0);
    ref_decision(CTX_CBF_CHROMA + 0, 0);
    for (int t = 0; t < 4; t++) ref_decision(CTX_CBF_LUMA + 0, 0);
    ref_terminate(c == first + count - 1);
  }
  return ref_byte_count();
}

#ifdef __cplusplus
}
#endif
