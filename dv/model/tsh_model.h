#ifndef TSH_MODEL_H
#define TSH_MODEL_H

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

void tsh_model_init(int max_line_width, int cache_kb, int max_outstanding_reads);
void tsh_model_correlation(int built);
void tsh_model_apb_write(int addr, unsigned data, int strb);
void tsh_model_input_beat(const svBitVecVal *tdata, int tuser, int tlast);
void tsh_model_read_error(long long addr_lo, long long addr_hi, int resp);
void tsh_model_write_error(long long addr_lo, long long addr_hi, int resp);
int tsh_model_output_count(void);
int tsh_model_output_pop(svBitVecVal *tdata, int *tuser, int *tlast);
int tsh_model_mem_count(void);
void tsh_model_mem_get(int index, long long *addr, svBitVecVal *data, unsigned *strb);
unsigned tsh_model_reg_read(int addr);
int tsh_model_undefined_reads(void);
void tsh_model_peak_answer(int frame, int window_x, int window_y, int ready);
void tsh_model_peak_reporting(int reported);
int tsh_model_bad_peak_answers(void);
int tsh_model_publications(void);
unsigned tsh_model_published(int index, int addr);
int tsh_model_published_frame(int index);
unsigned tsh_model_status_ever(int addr);
int tsh_model_commit_status(int frame);
int tsh_model_commit_searched(int frame);

#ifdef __cplusplus
}
#endif

#endif
