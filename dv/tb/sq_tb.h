#ifndef SQ_TB_H
#define SQ_TB_H

#include <stdint.h>
#include <stddef.h>

#define TB_PAGE_BITS 12
#define TB_PAGE_BYTES (1u << TB_PAGE_BITS)
#define TB_BUCKETS 65536u

#define TB_PORT_DM 0
#define TB_PORT_M0 1
#define TB_PORT_M1 2
#define TB_PORTS 3

/* sparse byte memory */
typedef struct tb_page {
  uint64_t page;
  struct tb_page *next;
  struct tb_page *all_next;
  uint8_t data[TB_PAGE_BYTES];
  uint8_t count[TB_PAGE_BYTES];
} tb_page_t;

typedef struct {
  tb_page_t *bucket[TB_BUCKETS];
  tb_page_t *all;
  size_t pages;
} tb_map_t;

tb_page_t *tb_map_page(tb_map_t *map, uint64_t addr, int create);
void tb_map_clear(tb_map_t *map);
void tb_map_clear_counts(tb_map_t *map);
uint8_t tb_map_read8(tb_map_t *map, uint64_t addr);
void tb_map_write8(tb_map_t *map, uint64_t addr, uint8_t value);
uint8_t tb_map_count(tb_map_t *map, uint64_t addr);

/* system memory seen by the block, counts are block writes since the last clear */
extern tb_map_t tb_mem;

uint32_t tb_mem_read32(uint64_t addr);
void tb_mem_write32(uint64_t addr, uint32_t value);
void tb_mem_fill(uint64_t addr, size_t bytes, uint8_t value);

/* error injection */
#define TB_ERR_READ 1
#define TB_ERR_WRITE 2
#define TB_ERR_RANGES 4

typedef struct {
  int enabled;
  int port_mask;
  int kind;
  int resp;
  uint64_t lo, hi;
} tb_err_range_t;

typedef struct {
  int port;
  int is_write;
  uint64_t addr;
  int resp;
  uint64_t cycle;
} tb_err_event_t;

/* bus model knobs, percentages are per cycle */
typedef struct {
  int max_latency;
  int awready_pct, wready_pct, arready_pct;
  int rvalid_pct, bvalid_pct;
} tb_bus_cfg_t;

typedef struct {
  uint64_t ar, aw, r_beats, w_beats, b;
  uint64_t max_rd_outstanding, max_wr_outstanding;
  uint64_t interleaved;
} tb_port_stats_t;

extern tb_bus_cfg_t tb_bus_cfg;
extern tb_err_range_t tb_err_ranges[TB_ERR_RANGES];
extern tb_port_stats_t tb_port_stats[TB_PORTS];

void tb_err_clear(void);
int tb_err_add(int port_mask, int kind, int resp, uint64_t lo, uint64_t hi);
size_t tb_err_events(const tb_err_event_t **events);
void tb_err_events_clear(void);
int tb_axi_idle(void);

/* descriptor reads of one address since the last clear, done counts those fully returned */
int tb_desc_reads(uint64_t addr, int *done);
void tb_desc_reads_clear(void);
void tb_bus_seed(uint32_t seed);

/* verdict */
extern int tb_errors;
extern int tb_quiet;
void tb_fail(const char *fmt, ...) __attribute__((format(printf, 1, 2)));
void tb_info(const char *fmt, ...) __attribute__((format(printf, 1, 2)));
uint32_t tb_rand(void);
void tb_srand(uint32_t seed);

/* simulator operations, run from the test coroutine */
uint64_t tb_cycle(void);
int tb_apb_write_raw(uint32_t addr, uint32_t data, uint32_t strb);
int tb_apb_read_raw(uint32_t addr, uint32_t *data);
void tb_wait(uint32_t cycles);
int tb_wait_irq(uint32_t max_cycles);
void tb_reset(uint32_t cycles);
int tb_reset_then_write(uint32_t cycles, uint32_t addr, uint32_t data);
int tb_reset_then_read(uint32_t cycles, uint32_t addr, uint32_t *data);
int tb_irq(void);
void tb_watchdog(uint64_t cycles);

/* array dimension of the simulated block */
extern int tb_dim;

#endif
