#ifndef SQ_MODEL_H
#define SQ_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

typedef struct {
  uint32_t slot_len, pivot_thresh, retry_load, mmse_floor, ref_floor;
} sq_model_regs_t;

typedef struct {
  uint8_t (*read8)(void *ctx, uint64_t addr);
  void (*write8)(void *ctx, uint64_t addr, uint8_t value);
  void *ctx;
} sq_model_mem_t;

typedef struct {
  uint32_t status_word;
  uint32_t groups;
  uint32_t record_flags_or;
  uint64_t array_cycles, inv_cycles;
} sq_model_result_t;

/* status codes */
#define SQ_STATUS_DONE 1u
#define SQ_STATUS_INVALID 2u
#define SQ_STATUS_REFUSED 3u
#define SQ_STATUS_BUS_ERROR 4u
#define SQ_STATUS_ABORTED 5u

/* record flags, bit 0 is record bit 24 */
#define SQ_FLAG_RETRIED 0x01u
#define SQ_FLAG_SINGULAR 0x02u
#define SQ_FLAG_REF_FLOOR 0x04u
#define SQ_FLAG_LAYER_FLOOR 0x08u
#define SQ_FLAG_SINR_SAT 0x10u
#define SQ_FLAG_RETRY_DENIED 0x20u

/* register reset values */
#define SQ_SLOT_LEN_RESET 184320u
#define SQ_PIVOT_THRESH_RESET 0x33800000u
#define SQ_RETRY_LOAD_RESET 0x3c000000u
#define SQ_MMSE_FLOOR_RESET 0x35800000u
#define SQ_REF_FLOOR_RESET 0x2f800000u
#define SQ_MODEL_RETRY_MAX_RESET 511u
#define SQ_MODEL_RETRY_MAX_MASK 0x1ffu

#define SQ_SINR_MAX 0x49800000u
#define SQ_QNAN 0x7fc00000u

/* block reset: clears the admission slot sums and sets RETRY_MAX to its reset value */
void sq_model_reset(void);

/* RETRY_MAX as the block reads it when it costs the next jobs (bits 8:0 kept) */
void sq_model_set_retry_max(uint32_t retry_max);

/* Runs the descriptor at desc_addr as the block would. Inputs are read through mem->read8 and every
   byte the block writes (outputs with padding layers, records, the status word at desc_addr + 0x3c)
   goes through mem->write8. Returns 0, or -1 on a model error. */
int sq_model_run_job(const sq_model_regs_t *regs, const sq_model_mem_t *mem, uint64_t desc_addr,
                     sq_model_result_t *res);

/* binary32 operators on bit patterns */
uint32_t sq_fadd(uint32_t a, uint32_t b);
uint32_t sq_fsub(uint32_t a, uint32_t b);
uint32_t sq_fmul(uint32_t a, uint32_t b);
uint32_t sq_recip(uint32_t x);
uint32_t sq_rsqrt(uint32_t x);
uint32_t sq_fix2f(int64_t value, int frac_bits);
int16_t sq_f2fix(uint32_t x, int shift);
uint8_t sq_recip_seed(unsigned index);
uint8_t sq_rsqrt_seed(unsigned index);

/* round half up by shift bits (negative shifts left), saturated to 16 bits */
int16_t sq_round_sat16(int64_t value, int shift);

/* Gauss-Jordan on row-major n x n complex (re, im) patterns; returns 0, or 1 on a pivot failure */
int sq_model_gj(int n, const uint32_t *a, uint32_t thresh, uint32_t *b);

/* one uplink group, from channel to filter */
typedef struct {
  uint32_t flags;
  uint32_t lambda;
  uint32_t floor_mask;
  int8_t out_shift[16];
  uint32_t sinr[16];
  int8_t filter_shift[16];
} sq_model_group_t;

/* h is N x L row-major (h[a * L + l]) and w is L x N row-major (w[k * N + a]), both as 32-bit
   words with the real part in bits 15:0 and the imaginary part in bits 31:16. mode is 0 for MMSE,
   1 for ZF. Returns 0, or -1 on bad arguments. */
int sq_model_ul_filter(const sq_model_regs_t *regs, int mode, int antennas, int layers,
                       uint32_t sigma2, const uint32_t *h, uint32_t *w, sq_model_group_t *group);

/* uplink detection of one element: y has N words, x gets L words (Q4.12) */
void sq_model_ul_detect(int antennas, int layers, const uint32_t *w, const sq_model_group_t *group,
                        const uint32_t *y, uint32_t *x);

/* 128-byte record image of a group that ran */
void sq_model_ul_record(const sq_model_group_t *group, int layers, uint32_t group_index,
                        uint32_t tag, uint8_t *record);

/* 128-byte record image of a group that did not run (status BUS_ERROR or ABORTED) */
void sq_model_stub_record(uint32_t group_index, uint32_t status, uint32_t tag, uint8_t *record);

/* one downlink group, from channel to precoder */
typedef struct {
  uint32_t flags;
  uint32_t lambda;
  uint32_t floor_mask;
  int8_t filter_shift[16];
  uint32_t scale[16];
  int8_t norm_exp[16];
  uint8_t word_exp[4][16];
  uint32_t energy[16];
} sq_model_dl_group_t;

/* h is N x L row-major as for the uplink, and w gets the N x L precoder Wq (w[a * L + j], Q1.15).
   mode is 1 for ZF, 2 for RZF. Returns 0, or -1 on bad arguments. */
int sq_model_dl_filter(const sq_model_regs_t *regs, int mode, int antennas, int layers, uint32_t rho,
                       const uint32_t *h, uint32_t *w, sq_model_dl_group_t *group);

/* the chain of sq_model_dl_filter from a given inverse (2 * L * L words, row-major, taken as zero
   when singular) and the dmax of its loading. Only the layer floor flag of group->flags changes. */
int sq_model_dl_chain(int antennas, int layers, const uint32_t *h, const uint32_t *inverse, int singular,
                      uint32_t dmax, uint32_t *w, sq_model_dl_group_t *group);

/* precoding of one element: s has L words, z gets N words (Q1.15) */
void sq_model_dl_precode(int antennas, int layers, const uint32_t *w, const uint32_t *s, uint32_t *z);

/* 128-byte record image of a downlink group that ran */
void sq_model_dl_record(const sq_model_dl_group_t *group, int layers, uint32_t group_index,
                        uint32_t tag, uint8_t *record);

/* array cycles of one downlink group of the given resource elements at D = 16 */
uint64_t sq_model_dl_group_cycles(int antennas, int layers, uint64_t elements);

/* admitted array cycles of one downlink group at the array size set; at D = 16 the last group of a
   job also carries the job's last window. The int types match a SystemVerilog DPI import. */
int sq_model_dl_group_cost(int antennas, int layers, int elements, int last_group);

/* inversion cycles charged for one group (the batch interval or the read-out, whichever is longer)
   at the array size set, with int types for a SystemVerilog DPI import */
int sq_model_group_inversion_cycles(int dir, int antennas, int layers);

/* array cycles charged for one retry, with int types for a SystemVerilog DPI import */
int sq_model_retry_array_cycles(int dir, int antennas, int layers);

/* admission cost of one job from its descriptor fields, with the retries that RETRY_MAX allows
   it, without touching the slot sums */
void sq_model_cost(int dir, int antennas, int layers, int first, int last, int group_size,
                   int symbols, uint64_t *array_cycles, uint64_t *inv_cycles);

/* what admission charges for one retry of a group of this shape */
void sq_model_retry_cost(int dir, int antennas, int layers, uint64_t *array_cycles,
                         uint64_t *inv_cycles);

/* array dimension D of the build that admission costs for, 16 (the default) or 4 */
void sq_model_set_array_dim(int dim);

#ifdef __cplusplus
}
#endif

#endif
