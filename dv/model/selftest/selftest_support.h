#ifndef SELFTEST_SUPPORT_H
#define SELFTEST_SUPPORT_H

#include <stdint.h>

#include "tsh_model.h"
#include "tsh_model_internal.h"

/* results */
extern int case_errors;
void expect_equal(const char *what, uint64_t got, uint64_t want, int line);
#define EXPECT(what, got, want) expect_equal((what), (uint64_t)(got), (uint64_t)(want), __LINE__)

/* pictures, each returning a pixel as C << 12 | Y */
typedef unsigned (*picture_t)(int x, int y, int seed);
extern picture_t picture;
unsigned picture_ramp(int x, int y, int seed);
unsigned picture_slope(int x, int y, int seed);
unsigned picture_hash(int x, int y, int seed);
unsigned luma_of(int x, int y, int seed);
unsigned chroma_of(int x, int y, int seed);

/* input stream */
void send_beat(int seed, int x0, int y, int user, int last);
void send_line(int seed, int y, int beats, int last_on_final, int user_first);
void send_line_rest(int seed, int y, int first, int beats);
void send_lines(int seed, int first, int count, int width, int user_first);
void send_frame(int seed, int width, int lines);

/* expected output */
void expect_line(int seed, int y, int width, int received);
void expect_lines(int seed, int first, int count, int width);
void check_output(const char *what);

/* registers */
void reg_write(unsigned addr, uint32_t data);
uint32_t reg_read(unsigned addr);
void set_base(unsigned lo_addr, uint64_t base);
void set_format(int width, int height);

/* memory image */
void image_load(void);
int image_byte(uint64_t addr, unsigned *value);
unsigned image_sample(uint64_t slot, int n, int *defined);
unsigned image_u16(uint64_t addr, int *defined);
int image_beats_in(uint64_t lo, uint64_t hi);
int image_defined_in(uint64_t lo, uint64_t hi);
uint32_t image_strb(uint64_t beat_addr);

/* motion estimation and filter cases */
void case_prediction(void);
void case_edge_clamp(void);
void case_search_order(void);
void case_half_steps(void);
void case_merge(void);
void case_predictor(void);
void case_candidates(void);
void case_confidence(void);
void case_half_pel_confidence(void);
void case_half_pel_detail(void);
void case_seams(void);
void case_error_edges(void);
void case_filter_arithmetic(void);
void case_fallback(void);
void case_fallback_gate(void);
void case_half_pel_arithmetic(void);
void case_rounding(void);
void case_convex(void);
void case_read_error_blocks(void);
void case_error_table_full(void);
void case_integer_pan(void);
void case_half_pel_pan(void);
void case_half_pel_pan_confidence(void);

/* correlation, statistics and scene cut cases */
void case_window_spectra(void);
void case_aux_read_errors(void);
void case_spec_write_error(void);
void case_late_peaks(void);
void case_zero_candidate(void);
void case_record_beats(void);
void case_statistics(void);
void case_scene_cut(void);
void case_late_after_cut(void);
void case_cut_restart(void);
void case_still_rule(void);
void case_strobes(void);

#endif
