#ifndef TSH_MODEL_INTERNAL_H
#define TSH_MODEL_INTERNAL_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* fixed-point types */
typedef uint16_t tsh_sample_t;
typedef uint16_t tsh_dec_sample_t;
typedef int8_t tsh_mv_t;
typedef uint32_t tsh_vec_record_t;
typedef uint64_t tsh_addr_t;

typedef struct {
  tsh_sample_t y;
  tsh_sample_t c;
} tsh_pixel_t;

/* video format */
#define TSH_SAMPLE_BITS 12
#define TSH_SAMPLE_MASK 0xFFFu
#define TSH_PIXEL_BITS 24
#define TSH_BEAT_PIXELS 4
#define TSH_BEAT_WORDS 3
#define TSH_MIN_WIDTH 128
#define TSH_MIN_HEIGHT 128
#define TSH_MAX_HEIGHT 4096
#define TSH_DIM_MASK 0x1FFFu

/* blocks, tiles and windows */
#define TSH_BLOCK_WIDTH 16
#define TSH_BLOCK_HEIGHT 8
#define TSH_HELD_LINES (2 * TSH_BLOCK_HEIGHT)
#define TSH_DECIMATION 4
#define TSH_WINDOW_SIZE 32
#define TSH_WINDOW_PIXELS (TSH_DECIMATION * TSH_WINDOW_SIZE)

/* memory layout */
#define TSH_ADDR_MASK 0xFFFFFFFFFFull
#define TSH_BEAT_BYTES 32
#define TSH_BEAT_DATA_WORDS 8
#define TSH_BASE_LO_MASK 0xFFFFF000u
#define TSH_BASE_HI_MASK 0xFFu
#define TSH_TILE_BYTES 512
#define TSH_TILE_USED_BYTES 192
#define TSH_TILE_PAGE_BYTES 4096
#define TSH_TILE_PAGE_TILES 8
#define TSH_TILE_CHROMA_OFFSET 2048

/* plane 0 is luma and plane 1 chroma; a 4 KiB page of a tile row holds eight tiles */
static inline tsh_addr_t tsh_tile_plane_addr(tsh_addr_t row_addr, int tx, int plane)
{
  return row_addr + (tsh_addr_t)(tx / TSH_TILE_PAGE_TILES) * TSH_TILE_PAGE_BYTES +
         (tsh_addr_t)plane * TSH_TILE_CHROMA_OFFSET +
         (tsh_addr_t)(tx % TSH_TILE_PAGE_TILES) * TSH_TILE_USED_BYTES;
}
#define TSH_DEC_WINDOW_BYTES 2048
#define TSH_DEC_ROW_BYTES 64
#define TSH_DEC_WINDOW_ROW_PITCH 65536
#define TSH_VEC_ROW_BYTES 1024
#define TSH_VEC_RECORD_BYTES 4
#define TSH_DEC_SLOT_BYTES 0x200000ull
#define TSH_SPEC_SLOT_BYTES 0x400000ull
#define TSH_VEC_SLOT_BYTES 0x80000ull

/* register map */
#define TSH_REG_ID 0x000
#define TSH_REG_CTRL 0x004
#define TSH_REG_FMT 0x008
#define TSH_REG_STRENGTH 0x00C
#define TSH_REG_MOTION 0x010
#define TSH_REG_SCENE 0x014
#define TSH_REG_STATUS 0x020
#define TSH_REG_ERROR 0x024
#define TSH_REG_IRQ_STATUS 0x028
#define TSH_REG_IRQ_ENABLE 0x02C
#define TSH_REG_FRAME_IN 0x030
#define TSH_REG_FRAME_OUT 0x034
#define TSH_REG_SCENE_CUTS 0x038
#define TSH_REG_CONFIDENCE 0x03C
#define TSH_REG_PEAK_LATE 0x040
#define TSH_REG_BASE 0x080
#define TSH_REG_BASE_END 0x0B0
#define TSH_REG_NOISE_LUT 0x100
#define TSH_REG_NOISE_LUT_END 0x200
#define TSH_REG_HIST 0x200
#define TSH_REG_HIST_END 0x600

#define TSH_ID_VALUE 0x74530100u
#define TSH_STRENGTH_RESET 0x00408010u
#define TSH_MOTION_RESET 0x00200440u
#define TSH_SCENE_RESET 0x00000080u
#define TSH_NOISE_SIGMA_RESET 0x200u
#define TSH_NOISE_LUT_ENTRIES 64

#define TSH_CTRL_EN 0x1u
#define TSH_CTRL_BYPASS 0x2u
#define TSH_CTRL_RESTART 0x4u

#define TSH_STATUS_IN_FRAME 0x1u
#define TSH_STATUS_OUT_FRAME 0x2u
#define TSH_STATUS_RESTARTED 0x4u
#define TSH_STATUS_EN_ACTIVE 0x8u
#define TSH_STATUS_BYPASS_ACTIVE 0x10u
#define TSH_STATUS_FRAMES_SHIFT 8

#define TSH_ERROR_SHORT_LINE 0x001u
#define TSH_ERROR_LONG_LINE 0x002u
#define TSH_ERROR_SHORT_FRAME 0x004u
#define TSH_ERROR_LONG_FRAME 0x008u
#define TSH_ERROR_REF_READ 0x010u
#define TSH_ERROR_AUX_READ 0x020u
#define TSH_ERROR_WRITE 0x040u
#define TSH_ERROR_PEAK_LATE 0x080u
#define TSH_ERROR_TABLE_FULL 0x100u
#define TSH_ERROR_INPUT_BITS 0x00Fu
#define TSH_ERROR_MEMORY_BITS 0x1F0u

#define TSH_IRQ_FRAME_DONE 0x1u
#define TSH_IRQ_INPUT_ERROR 0x2u
#define TSH_IRQ_MEMORY_ERROR 0x4u
#define TSH_IRQ_SCENE_CUT 0x8u
#define TSH_IRQ_BITS 0xFu

#define TSH_COUNTER_MASK 0xFFFFu

/* bases in register order */
enum {
  TSH_BASE_REF0,
  TSH_BASE_REF1,
  TSH_BASE_REF2,
  TSH_BASE_DEC,
  TSH_BASE_SPEC,
  TSH_BASE_VEC,
  TSH_BASES
};

#define TSH_REF_BUFFERS 3
#define TSH_COMMIT_HISTORY 4096
#define TSH_SLOTS 2

enum { TSH_STORE_DEC, TSH_STORE_SPEC, TSH_STORE_VEC, TSH_STORES };

typedef enum {
  TSH_PROCESS_UNCHANGED,
  TSH_PROCESS_RESTART,
  TSH_PROCESS_SEARCH
} tsh_process_t;

typedef struct {
  uint16_t number;
  int commit;
  int en;
  int bypass;
  int restart;
  tsh_process_t process;
  int cut_restart;
  int previous_searched;
  int temporal;
  int width;
  int height;
  int tile_pitch_log2;
  uint8_t k_min;
  uint8_t k_max;
  uint8_t chroma_gain;
  uint8_t peak_frac;
  uint8_t lambda;
  uint8_t conf_gain;
  uint8_t cut_frac;
  uint16_t noise_lut[TSH_NOISE_LUT_ENTRIES];
  int ref_wr_index;
  int ref_rd_index;
  tsh_addr_t ref_wr_base;
  tsh_addr_t ref_rd_base;
  tsh_addr_t dec_wr_base;
  tsh_addr_t dec_rd_base;
  tsh_addr_t spec_wr_base;
  tsh_addr_t spec_rd_base;
  tsh_addr_t vec_wr_base;
  tsh_addr_t vec_rd_base;
} tsh_context_t;

typedef struct {
  uint32_t ctrl;
  int restart_pending;
  int width;
  int height;
  uint32_t strength;
  uint32_t motion;
  uint32_t scene;
  uint32_t base_staged[TSH_BASES];
  tsh_addr_t base[TSH_BASES];
  uint16_t noise_lut[TSH_NOISE_LUT_ENTRIES];
  uint32_t error;
  uint32_t irq_status;
  uint32_t irq_enable;
  uint32_t frame_in;
  uint32_t frame_out;
  uint32_t scene_cuts;
  uint32_t error_ever;
  uint32_t irq_ever;
} tsh_registers_t;

typedef enum {
  TSH_INPUT_DROP,
  TSH_INPUT_LINE,
  TSH_INPUT_TAIL,
  TSH_INPUT_AFTER
} tsh_input_state_t;

typedef struct {
  int open;
  int ended;
  int lines;
  unsigned errors;
  int scene_cut;
  tsh_context_t ctx;
} tsh_frame_t;

typedef struct {
  uint32_t data[TSH_BEAT_WORDS];
  int user;
  int last;
} tsh_beat_t;

typedef struct {
  int max_line_width;
  int cache_kb;
  int max_outstanding_reads;

  tsh_registers_t regs;

  /* commits since reset, with the committed STATUS bits of the first ones */
  int committed_any;
  int commits;
  int searched_run;
  uint8_t commit_status[TSH_COMMIT_HISTORY];
  uint8_t commit_searched[TSH_COMMIT_HISTORY];

  /* rotation */
  int rotation;
  int parity;
  tsh_addr_t ref_written[TSH_REF_BUFFERS];
  tsh_addr_t slot_written[TSH_STORES][TSH_SLOTS];

  /* ingress */
  tsh_input_state_t input_state;
  int line_beats;
  uint32_t (*line)[TSH_BEAT_WORDS];
  tsh_frame_t frame;

  /* frame stages */
  tsh_pixel_t *held_lines;
  tsh_pixel_t *filtered_row;
  uint32_t *dec_sum;
  tsh_vec_record_t *records;

  /* expected m_axis beats */
  tsh_beat_t *output;
  size_t output_head;
  size_t output_count;
  size_t output_capacity;
} tsh_model_t;

extern tsh_model_t tsh_model;

/* registers */
void tsh_regs_reset(void);
void tsh_regs_write(unsigned addr, uint32_t data);
uint32_t tsh_regs_read(unsigned addr);
void tsh_regs_commit(tsh_context_t *ctx, int previous_errored, int previous_scene_cut);
void tsh_regs_write_strobed(unsigned addr, uint32_t data, unsigned strb);
void tsh_regs_error(uint32_t bits);
void tsh_regs_irq(uint32_t bits);
void tsh_regs_scene_cut(void);
void tsh_regs_frame_done(void);

/* frame path */
void tsh_frame_reset(void);
void tsh_frame_beat(const uint32_t data[TSH_BEAT_WORDS], int user, int last);
void tsh_output_push(const uint32_t data[TSH_BEAT_WORDS], int user, int last);

/* memory image */
void tsh_mem_clear(void);
void tsh_mem_write(tsh_addr_t addr, const uint8_t *bytes, size_t length);
size_t tsh_mem_read(tsh_addr_t addr, uint8_t *bytes, size_t length);
size_t tsh_mem_count(void);
void tsh_mem_get(size_t index, tsh_addr_t *addr, uint8_t data[TSH_BEAT_BYTES], uint32_t *strb);
void tsh_mem_read_error(tsh_addr_t lo, tsh_addr_t hi, int resp);
int tsh_mem_read_response(tsh_addr_t addr, size_t length);
void tsh_mem_write_error(tsh_addr_t lo, tsh_addr_t hi, int resp);
int tsh_mem_write_response(tsh_addr_t addr, size_t length);

/* newest committed frame context */
const tsh_context_t *tsh_model_context(void);

#ifdef __cplusplus
}
#endif

#endif
