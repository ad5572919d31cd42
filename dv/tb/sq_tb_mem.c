#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "sq_tb.h"

tb_map_t tb_mem;
tb_err_range_t tb_err_ranges[TB_ERR_RANGES];
int tb_errors;
int tb_quiet;

static uint32_t rand_state = 1;

static unsigned bucket_of(uint64_t page) {
  return (unsigned)((page * 0x9e3779b97f4a7c15ull) >> 48) & (TB_BUCKETS - 1);
}

tb_page_t *tb_map_page(tb_map_t *map, uint64_t addr, int create) {
  uint64_t page = addr >> TB_PAGE_BITS;
  unsigned b = bucket_of(page);
  for (tb_page_t *p = map->bucket[b]; p; p = p->next)
    if (p->page == page) return p;
  if (!create) return NULL;
  tb_page_t *p = calloc(1, sizeof(*p));
  if (!p) {
    fprintf(stderr, "tb: out of memory\n");
    exit(2);
  }
  p->page = page;
  p->next = map->bucket[b];
  map->bucket[b] = p;
  p->all_next = map->all;
  map->all = p;
  map->pages++;
  return p;
}

void tb_map_clear(tb_map_t *map) {
  tb_page_t *p = map->all;
  while (p) {
    tb_page_t *n = p->all_next;
    free(p);
    p = n;
  }
  memset(map, 0, sizeof(*map));
}

void tb_map_clear_counts(tb_map_t *map) {
  for (tb_page_t *p = map->all; p; p = p->all_next) memset(p->count, 0, sizeof(p->count));
}

uint8_t tb_map_read8(tb_map_t *map, uint64_t addr) {
  tb_page_t *p = tb_map_page(map, addr, 0);
  return p ? p->data[addr & (TB_PAGE_BYTES - 1)] : 0;
}

void tb_map_write8(tb_map_t *map, uint64_t addr, uint8_t value) {
  tb_map_page(map, addr, 1)->data[addr & (TB_PAGE_BYTES - 1)] = value;
}

uint8_t tb_map_count(tb_map_t *map, uint64_t addr) {
  tb_page_t *p = tb_map_page(map, addr, 0);
  return p ? p->count[addr & (TB_PAGE_BYTES - 1)] : 0;
}

uint32_t tb_mem_read32(uint64_t addr) {
  uint32_t v = 0;
  for (int i = 0; i < 4; i++) v |= (uint32_t)tb_map_read8(&tb_mem, addr + i) << (8 * i);
  return v;
}

void tb_mem_write32(uint64_t addr, uint32_t value) {
  for (int i = 0; i < 4; i++) tb_map_write8(&tb_mem, addr + i, (uint8_t)(value >> (8 * i)));
}

void tb_mem_fill(uint64_t addr, size_t bytes, uint8_t value) {
  for (size_t i = 0; i < bytes; i++) tb_map_write8(&tb_mem, addr + i, value);
}

/* error injection */
void tb_err_clear(void) { memset(tb_err_ranges, 0, sizeof(tb_err_ranges)); }

int tb_err_add(int port_mask, int kind, int resp, uint64_t lo, uint64_t hi) {
  for (int i = 0; i < TB_ERR_RANGES; i++) {
    if (tb_err_ranges[i].enabled) continue;
    tb_err_ranges[i] = (tb_err_range_t){1, port_mask, kind, resp, lo, hi};
    return i;
  }
  tb_fail("tb: no free error range");
  return -1;
}

/* verdict and random numbers */
void tb_fail(const char *fmt, ...) {
  va_list ap;
  tb_errors++;
  if (tb_errors > 40) return;
  va_start(ap, fmt);
  printf("ERROR @%llu: ", (unsigned long long)tb_cycle());
  vprintf(fmt, ap);
  printf("\n");
  va_end(ap);
  if (tb_errors == 40) printf("ERROR: further errors not printed\n");
  fflush(stdout);
}

void tb_info(const char *fmt, ...) {
  va_list ap;
  if (tb_quiet) return;
  va_start(ap, fmt);
  printf("info @%llu: ", (unsigned long long)tb_cycle());
  vprintf(fmt, ap);
  printf("\n");
  va_end(ap);
  fflush(stdout);
}

void tb_srand(uint32_t seed) { rand_state = seed ? seed : 1; }

uint32_t tb_rand(void) {
  /* xorshift32, independent of the simulator's own generator */
  uint32_t x = rand_state;
  x ^= x << 13;
  x ^= x >> 17;
  x ^= x << 5;
  rand_state = x;
  return x;
}
