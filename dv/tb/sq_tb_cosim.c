#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <ucontext.h>

#include "svdpi.h"
#include "sq_tb.h"
#include "sq_tb_tests.h"

enum { OP_END, OP_WRITE, OP_READ, OP_WAIT, OP_WAIT_IRQ, OP_RESET, OP_RESET_WRITE, OP_RESET_READ, OP_WATCHDOG };

#define TEST_STACK_BYTES (64u << 20)

static ucontext_t sim_context, test_context;
static char *test_stack;
static const tb_test_t *current;
static char test_name[160] = "?";
static int finished;
static int reported;
static uint64_t now;
static int irq_level;
int tb_dim = 16;

static struct {
  int op, addr, data, arg;
} request;
static struct {
  int rdata, err, waits;
} reply;

uint64_t tb_cycle(void) { return now; }
int tb_irq(void) { return irq_level; }

void sq_tb_set_cycle(long long cycle, svBit irq) {
  now = (uint64_t)cycle;
  irq_level = irq;
}

static void test_entry(void) {
  current->run();
  request.op = OP_END;
  finished = 1;
  swapcontext(&test_context, &sim_context);
}

/* an assertion in the design ends the simulation without a verdict from the test */
static void verdict_at_exit(void) {
  if (!reported) {
    reported = 1;
    printf("FAIL %s (simulation stopped at cycle %llu before the test ended)\n", test_name,
           (unsigned long long)now);
    fflush(stdout);
  }
}

int sq_tb_start(const char *name, int seed, int dim) {
  atexit(verdict_at_exit);
  snprintf(test_name, sizeof(test_name), "%s", name);
  current = tb_find_test(name);
  if (!current) {
    printf("unknown test %s\n", name);
    tb_list_tests();
    return -1;
  }
  tb_dim = dim;
  printf("test %s seed %d D %d\n", name, seed, dim);
  const char *dir = getenv("SQ_CASE_DIR");
  if (dir) snprintf(tb_case_dir, sizeof(tb_case_dir), "%s", dir);
  tb_srand((uint32_t)seed * 2654435761u + 17u);
  tb_bus_seed((uint32_t)seed);
  test_stack = malloc(TEST_STACK_BYTES);
  if (!test_stack) return -1;
  getcontext(&test_context);
  test_context.uc_stack.ss_sp = test_stack;
  test_context.uc_stack.ss_size = TEST_STACK_BYTES;
  test_context.uc_link = NULL;
  makecontext(&test_context, test_entry, 0);
  return 0;
}

void sq_tb_step(int rdata, int err, int waits, int *op, int *addr, int *data, int *arg) {
  reply.rdata = rdata;
  reply.err = err;
  reply.waits = waits;
  if (finished) {
    *op = OP_END;
    return;
  }
  swapcontext(&sim_context, &test_context);
  *op = request.op;
  *addr = request.addr;
  *data = request.data;
  *arg = request.arg;
}

int sq_tb_finish(const char *reason) {
  if (reported) return tb_errors;
  reported = 1;
  if (reason && reason[0]) tb_fail("%s", reason);
  printf("%s %s (%d errors, %llu cycles)\n", tb_errors ? "FAIL" : "PASS", test_name,
         tb_errors, (unsigned long long)now);
  fflush(stdout);
  return tb_errors;
}

/* operations, each returns to the simulator until it completes */
static void issue(int op, uint32_t addr, uint32_t data, uint32_t arg) {
  request.op = op;
  request.addr = (int)addr;
  request.data = (int)data;
  request.arg = (int)arg;
  swapcontext(&test_context, &sim_context);
}

static void check_waits(uint32_t addr) {
  if (reply.waits != 2)
    tb_fail("apb 0x%03x: pready after %d access cycles, expected one wait state", addr, reply.waits);
}

int tb_apb_write_raw(uint32_t addr, uint32_t data, uint32_t strb) {
  issue(OP_WRITE, addr, data, strb);
  check_waits(addr);
  return reply.err;
}

int tb_apb_read_raw(uint32_t addr, uint32_t *data) {
  issue(OP_READ, addr, 0, 0);
  check_waits(addr);
  *data = (uint32_t)reply.rdata;
  return reply.err;
}

void tb_wait(uint32_t cycles) {
  if (cycles) issue(OP_WAIT, 0, 0, cycles);
}

int tb_wait_irq(uint32_t max_cycles) {
  issue(OP_WAIT_IRQ, 0, 0, max_cycles);
  return reply.rdata;
}

void tb_reset(uint32_t cycles) { issue(OP_RESET, 0, 0, cycles); }

int tb_reset_then_write(uint32_t cycles, uint32_t addr, uint32_t data) {
  issue(OP_RESET_WRITE, addr, data, cycles);
  check_waits(addr);
  return reply.err;
}

int tb_reset_then_read(uint32_t cycles, uint32_t addr, uint32_t *data) {
  issue(OP_RESET_READ, addr, 0, cycles);
  check_waits(addr);
  *data = (uint32_t)reply.rdata;
  return reply.err;
}

void tb_watchdog(uint64_t cycles) { issue(OP_WATCHDOG, 0, 0, (uint32_t)(cycles > 0x7fffffffu ? 0x7fffffffu : cycles)); }
