#ifndef SQ_TB_TESTS_H
#define SQ_TB_TESTS_H

#include "sq_driver.h"
#include "sq_model.h"
#include "sq_tb.h"

typedef struct {
  const char *name;
  void (*run)(void);
  int long_run;
} tb_test_t;

const tb_test_t *tb_find_test(const char *name);
void tb_list_tests(void);

/* one job with its memory and expected results */
typedef struct {
  sq_drv_job_t d;
  uint64_t desc;
  int groups, planes, per_plane, layers_pad;
  int predicted, model_rc;
  sq_model_result_t res;
  uint64_t cost_array, cost_inv;
  int use_raw;
  uint8_t raw[64];
  uint32_t file_status;
} tb_job_t;

typedef struct {
  uint32_t h_amp, y_amp;
  int sym_gap, plane_gap;
} tb_fill_t;

void tb_job_ul(tb_job_t *job, int mode, int antennas, int layers, int first, int last, int group, int symbols);
void tb_job_layout(tb_job_t *job, const tb_fill_t *fill);
void tb_job_decode(tb_job_t *job, const uint8_t *desc);
extern char tb_case_name[128];
extern char tb_case_dir[512];
uint64_t tb_alloc(uint64_t bytes);
void tb_alloc_reset(void);
int tb_job_groups(const sq_drv_job_t *d);
uint64_t tb_job_expected_cost(const tb_job_t *job, uint64_t *inv);

/* scoreboard */
extern sq_model_regs_t tb_regs;
void sb_reset(void);
void sb_clear(void);
void sb_predict(tb_job_t *job);
int sb_check_done(tb_job_t *jobs, int count);
int sb_check_terminated(tb_job_t *job, int code, int strict_outputs);
void sb_check_writes_inside(tb_job_t *jobs, int count);
uint64_t sb_check_group_outputs(const tb_job_t *job, int group, int report, uint64_t *unwritten);
uint32_t sb_record_word(const tb_job_t *job, int group, int offset);

/* record write log */
typedef struct {
  int port;
  uint64_t addr;
  uint32_t beats;
  int resp;
  uint64_t aw_cycle, b_cycle;
  uint64_t strobed_lo, strobed_hi;
} tb_wburst_t;

size_t tb_wlog(const tb_wburst_t **list);
void tb_wlog_clear(void);

#endif
