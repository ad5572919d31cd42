#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "sq_tb.h"
#include "sq_tb_tests.h"

#define MAX_BURSTS 64
#define MAX_WBEATS 32
#define MAX_EVENTS 4096
#define MAX_BEAT_BYTES 64

tb_bus_cfg_t tb_bus_cfg = {200, 70, 70, 70, 70, 70};
tb_port_stats_t tb_port_stats[TB_PORTS];

typedef struct {
  uint64_t addr;
  uint32_t id, len, beats;
  uint64_t ready_at;
  int resp;
  size_t log;
} burst_t;

typedef struct {
  uint8_t data[MAX_BEAT_BYTES];
  uint8_t strb[MAX_BEAT_BYTES];
  int last;
} wbeat_t;

typedef struct {
  uint64_t addr;
  uint32_t id, len, size, burst, cache, prot;
} addr_beat_t;

typedef struct {
  const char *name;
  int bytes;
  int size_log2;
  int in_reset;
  uint64_t cycle;

  burst_t rd[MAX_BURSTS];
  int rd_n;
  burst_t aw[MAX_BURSTS];
  int aw_n;
  wbeat_t wq[MAX_WBEATS];
  int wq_n;
  burst_t b[MAX_BURSTS];
  int b_n;

  /* driven outputs, valid for the cycle after the tick */
  int awready, wready, arready;
  int bvalid, b_idx;
  int rvalid, r_idx;
  int r_last_id;

  /* awvalid bursts seen, for the wvalid ordering check */
  uint64_t aw_presented, w_bursts_started;
  int w_in_burst;

  /* stalled requests must hold */
  int aw_stalled, ar_stalled, w_stalled;
  addr_beat_t aw_hold, ar_hold;
  wbeat_t w_hold;
} port_t;

static port_t ports[TB_PORTS];
static tb_err_event_t events[MAX_EVENTS];
static size_t events_n;
static uint32_t bus_rand_state = 0x2545f491u;

static tb_wburst_t *wlog;
static size_t wlog_n, wlog_cap;

/* descriptor reads, for the prefetch tests */
#define MAX_DESC_READS 4096
static struct {
  uint64_t addr;
  int done;
} desc_reads[MAX_DESC_READS];
static size_t desc_reads_n;

void tb_desc_reads_clear(void) { desc_reads_n = 0; }

int tb_desc_reads(uint64_t addr, int *done) {
  int count = 0;
  *done = 0;
  for (size_t i = 0; i < desc_reads_n; i++)
    if (desc_reads[i].addr == addr) {
      count++;
      *done += desc_reads[i].done;
    }
  return count;
}

size_t tb_wlog(const tb_wburst_t **list) {
  *list = wlog;
  return wlog_n;
}

void tb_wlog_clear(void) { wlog_n = 0; }

static size_t wlog_add(int port, const burst_t *b, uint64_t cycle) {
  if (wlog_n == wlog_cap) {
    wlog_cap = wlog_cap ? 2 * wlog_cap : 65536;
    wlog = realloc(wlog, wlog_cap * sizeof(*wlog));
    if (!wlog) {
      fprintf(stderr, "tb: out of memory\n");
      exit(2);
    }
  }
  wlog[wlog_n] = (tb_wburst_t){port, b->addr, b->len + 1, b->resp, cycle, 0, UINT64_MAX, 0};
  return wlog_n++;
}

static const char *port_names[TB_PORTS] = {"dm", "m0", "m1"};

static uint32_t bus_rand(void) {
  uint32_t x = bus_rand_state;
  x ^= x << 13;
  x ^= x >> 17;
  x ^= x << 5;
  bus_rand_state = x;
  return x;
}

void tb_bus_seed(uint32_t seed) { bus_rand_state = seed * 747796405u + 2891336453u; if (!bus_rand_state) bus_rand_state = 1; }

static int coin(int pct) { return (int)(bus_rand() % 100) < pct; }

static int latency(void) {
  return tb_bus_cfg.max_latency > 0 ? (int)(bus_rand() % (uint32_t)(tb_bus_cfg.max_latency + 1)) : 0;
}

size_t tb_err_events(const tb_err_event_t **list) {
  *list = events;
  return events_n;
}

void tb_err_events_clear(void) { events_n = 0; }

int tb_axi_idle(void) {
  for (int i = 0; i < TB_PORTS; i++) {
    port_t *p = &ports[i];
    if (p->rd_n || p->aw_n || p->wq_n || p->b_n) return 0;
  }
  return 1;
}

static int error_resp(int port, int kind, uint64_t addr, uint64_t bytes) {
  for (int i = 0; i < TB_ERR_RANGES; i++) {
    tb_err_range_t *e = &tb_err_ranges[i];
    if (!e->enabled || !(e->port_mask & (1 << port)) || !(e->kind & kind)) continue;
    if (addr < e->hi && addr + bytes > e->lo) return e->resp;
  }
  return 0;
}

static void log_error(int port, int is_write, uint64_t addr, int resp, uint64_t cycle) {
  if (events_n < MAX_EVENTS) events[events_n++] = (tb_err_event_t){port, is_write, addr, resp, cycle};
}

static void reset_port(port_t *p) {
  const char *name = p->name;
  int bytes = p->bytes, size_log2 = p->size_log2;
  memset(p, 0, sizeof(*p));
  p->name = name;
  p->bytes = bytes;
  p->size_log2 = size_log2;
  p->in_reset = 1;
}

static void check_request(port_t *p, int port, const addr_beat_t *a, int is_write) {
  const char *ch = is_write ? "aw" : "ar";
  uint64_t bytes = (uint64_t)(a->len + 1) * p->bytes;
  if (a->len > 15) tb_fail("%s %s: burst of %u beats at 0x%llx", p->name, ch, a->len + 1, (unsigned long long)a->addr);
  if ((int)a->size != p->size_log2) tb_fail("%s %s: size %u at 0x%llx", p->name, ch, a->size, (unsigned long long)a->addr);
  if (a->burst != 1) tb_fail("%s %s: burst type %u at 0x%llx", p->name, ch, a->burst, (unsigned long long)a->addr);
  if (a->cache != 3) tb_fail("%s %s: cache 0x%x", p->name, ch, a->cache);
  if (a->prot != 0) tb_fail("%s %s: prot 0x%x", p->name, ch, a->prot);
  if (a->addr & (uint64_t)(p->bytes - 1)) tb_fail("%s %s: unaligned address 0x%llx", p->name, ch, (unsigned long long)a->addr);
  if ((a->addr & 0xfff) + bytes > 4096) tb_fail("%s %s: 4 KB crossing at 0x%llx, %u beats", p->name, ch, (unsigned long long)a->addr, a->len + 1);
  if (port == TB_PORT_DM) {
    if (a->id != 0) tb_fail("dm %s: id %u", ch, a->id);
    if (is_write && a->len != 0) tb_fail("dm aw: status write of %u beats", a->len + 1);
    if (!is_write && a->len != 1) tb_fail("dm ar: descriptor read of %u beats", a->len + 1);
    if (!is_write && (a->addr & 63)) tb_fail("dm ar: descriptor address 0x%llx not 64-byte aligned", (unsigned long long)a->addr);
  } else {
    burst_t *list = is_write ? p->aw : p->rd;
    int n = is_write ? p->aw_n : p->rd_n;
    for (int i = 0; i < n; i++)
      if (list[i].id == a->id) tb_fail("%s %s: id %u reused while outstanding", p->name, ch, a->id);
    if (is_write) {
      for (int i = 0; i < p->b_n; i++)
        if (p->b[i].id == a->id) tb_fail("%s aw: id %u reused before its response", p->name, a->id);
    }
    if (!is_write && p->rd_n >= 32) tb_fail("%s ar: more than 32 reads outstanding", p->name);
    if (is_write && p->aw_n + p->b_n >= 16) tb_fail("%s aw: more than 16 writes outstanding", p->name);
  }
}

/* apply buffered write beats to accepted bursts in order */
static void drain_writes(port_t *p, int port) {
  while (p->wq_n > 0) {
    int target = -1;
    for (int i = 0; i < p->aw_n; i++)
      if (p->aw[i].beats <= p->aw[i].len) {
        target = i;
        break;
      }
    if (target < 0) return;
    burst_t *aw = &p->aw[target];
    wbeat_t *w = &p->wq[0];
    uint64_t beat_addr = aw->addr + (uint64_t)aw->beats * p->bytes;
    int last = aw->beats == aw->len;
    if (w->last != last)
      tb_fail("%s w: wlast %d on beat %u of a %u-beat burst at 0x%llx", p->name, w->last, aw->beats + 1,
              aw->len + 1, (unsigned long long)aw->addr);
    int strobes = 0;
    for (int i = 0; i < p->bytes; i++) {
      if (!w->strb[i]) continue;
      strobes++;
      tb_page_t *pg = tb_map_page(&tb_mem, beat_addr + i, 1);
      unsigned off = (unsigned)((beat_addr + i) & (TB_PAGE_BYTES - 1));
      if (pg->count[off] < 255) pg->count[off]++;
      if (!aw->resp) pg->data[off] = w->data[i];
      if (aw->log < wlog_n) {
        tb_wburst_t *entry = &wlog[aw->log];
        if (beat_addr + i < entry->strobed_lo) entry->strobed_lo = beat_addr + i;
        if (beat_addr + i > entry->strobed_hi) entry->strobed_hi = beat_addr + i;
      }
    }
    if (port == TB_PORT_DM) {
      int first = -1;
      for (int i = 0; i < p->bytes; i++)
        if (w->strb[i]) {
          first = i;
          break;
        }
      int ok = strobes == 4 && first >= 0 && (first & 3) == 0 && w->strb[first + 3];
      if (!ok) tb_fail("dm w: status strobe is not one aligned 4-byte word (%d bytes)", strobes);
    }
    tb_port_stats[port].w_beats++;
    aw->beats++;
    memmove(&p->wq[0], &p->wq[1], sizeof(wbeat_t) * (size_t)(p->wq_n - 1));
    p->wq_n--;
    if (aw->beats > aw->len) {
      burst_t done = *aw;
      done.ready_at = p->cycle + (uint64_t)latency();
      memmove(&p->aw[target], &p->aw[target + 1], sizeof(burst_t) * (size_t)(p->aw_n - target - 1));
      p->aw_n--;
      p->b[p->b_n++] = done;
    }
  }
}

/* oldest outstanding entry with this id wins, so order within an id holds */
static int first_of_id(const burst_t *list, int n, int idx) {
  for (int i = 0; i < idx; i++)
    if (list[i].id == list[idx].id) return 0;
  return 1;
}

static void unpack(const svBitVecVal *v, uint8_t *out, int bytes) {
  for (int i = 0; i < bytes; i++) out[i] = (uint8_t)(v[i / 4] >> (8 * (i % 4)));
}

void sq_tb_axi_tick(int port, svBit rst_n,
                    svBit awvalid, long long awaddr, int awid, int awlen, int awsize, int awburst, int awcache,
                    int awprot, svBit wvalid, const svBitVecVal *wdata, const svBitVecVal *wstrb, svBit wlast,
                    svBit bready, svBit arvalid, long long araddr, int arid, int arlen, int arsize, int arburst,
                    int arcache, int arprot, svBit rready, svBit *o_awready, svBit *o_wready, svBit *o_bvalid,
                    int *o_bid, int *o_bresp, svBit *o_arready, svBit *o_rvalid, int *o_rid,
                    svBitVecVal *o_rdata, int *o_rresp, svBit *o_rlast) {
  port_t *p = &ports[port];
  tb_port_stats_t *st = &tb_port_stats[port];
  if (!p->name) {
    p->name = port_names[port];
    p->bytes = port == TB_PORT_DM ? 32 : 64;
    p->size_log2 = port == TB_PORT_DM ? 5 : 6;
  }
  int words = p->bytes / 4;

  if (!rst_n) {
    /* outputs of the block are checked from the second reset edge on */
    if (p->in_reset && (awvalid || wvalid || arvalid || bready || rready))
      tb_fail("%s: valid or ready asserted by the block during reset", p->name);
    reset_port(p);
    *o_awready = *o_wready = *o_bvalid = *o_arready = *o_rvalid = *o_rlast = 0;
    *o_bid = *o_bresp = *o_rid = *o_rresp = 0;
    for (int i = 0; i < 16; i++) o_rdata[i] = 0;
    return;
  }
  p->in_reset = 0;
  p->cycle++;

  addr_beat_t aw = {(uint64_t)awaddr, (uint32_t)awid, (uint32_t)awlen, (uint32_t)awsize, (uint32_t)awburst, (uint32_t)awcache, (uint32_t)awprot};
  addr_beat_t ar = {(uint64_t)araddr, (uint32_t)arid, (uint32_t)arlen, (uint32_t)arsize, (uint32_t)arburst, (uint32_t)arcache, (uint32_t)arprot};
  wbeat_t w;
  memset(&w, 0, sizeof(w));
  if (wvalid) {
    unpack(wdata, w.data, p->bytes);
    unpack(wstrb, w.strb, p->bytes / 8);
    uint8_t bits[MAX_BEAT_BYTES / 8];
    memcpy(bits, w.strb, sizeof(bits));
    for (int i = 0; i < p->bytes; i++) w.strb[i] = (bits[i / 8] >> (i % 8)) & 1;
    w.last = wlast;
  }

  /* held requests */
  if (p->aw_stalled && (!awvalid || memcmp(&aw, &p->aw_hold, sizeof(aw))))
    tb_fail("%s aw: request changed or dropped before awready", p->name);
  if (p->ar_stalled && (!arvalid || memcmp(&ar, &p->ar_hold, sizeof(ar))))
    tb_fail("%s ar: request changed or dropped before arready", p->name);
  if (p->w_stalled && (!wvalid || memcmp(&w, &p->w_hold, sizeof(w))))
    tb_fail("%s w: beat changed or dropped before wready", p->name);

  /* wvalid only for a burst whose awvalid was seen */
  if (awvalid && !p->aw_stalled) p->aw_presented++;
  if (wvalid && !p->w_in_burst) {
    p->w_bursts_started++;
    p->w_in_burst = 1;
  }
  if (wvalid && p->w_bursts_started > p->aw_presented)
    tb_fail("%s w: wvalid before the burst's awvalid", p->name);

  int aw_fire = awvalid && p->awready;
  int w_fire = wvalid && p->wready;
  int ar_fire = arvalid && p->arready;
  int b_fire = p->bvalid && bready;
  int r_fire = p->rvalid && rready;

  p->aw_stalled = awvalid && !p->awready;
  p->aw_hold = aw;
  p->ar_stalled = arvalid && !p->arready;
  p->ar_hold = ar;
  p->w_stalled = wvalid && !p->wready;
  p->w_hold = w;
  if (w_fire && wlast) p->w_in_burst = 0;

  /* address channels */
  if (aw_fire) {
    check_request(p, port, &aw, 1);
    if (p->aw_n < MAX_BURSTS) {
      uint64_t bytes = (uint64_t)(aw.len + 1) * p->bytes;
      burst_t *nb = &p->aw[p->aw_n++];
      *nb = (burst_t){aw.addr, aw.id, aw.len & 0xff, 0, 0, error_resp(port, TB_ERR_WRITE, aw.addr, bytes), 0};
      nb->log = wlog_add(port, nb, p->cycle);
    } else {
      tb_fail("%s aw: model queue overflow", p->name);
    }
    st->aw++;
    if ((uint64_t)(p->aw_n + p->b_n) > st->max_wr_outstanding) st->max_wr_outstanding = (uint64_t)(p->aw_n + p->b_n);
  }
  if (ar_fire) {
    check_request(p, port, &ar, 0);
    if (p->rd_n < MAX_BURSTS) {
      uint64_t bytes = (uint64_t)(ar.len + 1) * p->bytes;
      p->rd[p->rd_n++] = (burst_t){ar.addr, ar.id, ar.len & 0xff, 0, p->cycle + (uint64_t)latency(),
                                   error_resp(port, TB_ERR_READ, ar.addr, bytes), SIZE_MAX};
      if (port == TB_PORT_DM && desc_reads_n < MAX_DESC_READS) {
        desc_reads[desc_reads_n].addr = ar.addr;
        desc_reads[desc_reads_n].done = 0;
        p->rd[p->rd_n - 1].log = desc_reads_n++;
      }
    } else {
      tb_fail("%s ar: model queue overflow", p->name);
    }
    st->ar++;
    if ((uint64_t)p->rd_n > st->max_rd_outstanding) st->max_rd_outstanding = (uint64_t)p->rd_n;
  }

  /* write data */
  if (w_fire) {
    if (p->wq_n < MAX_WBEATS)
      p->wq[p->wq_n++] = w;
    else
      tb_fail("%s w: model queue overflow", p->name);
  }
  drain_writes(p, port);

  /* write response */
  if (b_fire) {
    burst_t *b = &p->b[p->b_idx];
    if (b->resp) log_error(port, 1, b->addr, b->resp, p->cycle);
    if (b->log < wlog_n) wlog[b->log].b_cycle = p->cycle;
    st->b++;
    memmove(&p->b[p->b_idx], &p->b[p->b_idx + 1], sizeof(burst_t) * (size_t)(p->b_n - p->b_idx - 1));
    p->b_n--;
    p->bvalid = 0;
  }
  if (!p->bvalid && coin(tb_bus_cfg.bvalid_pct)) {
    int eligible[MAX_BURSTS], n = 0;
    for (int i = 0; i < p->b_n; i++)
      if (p->b[i].ready_at <= p->cycle && first_of_id(p->b, p->b_n, i)) eligible[n++] = i;
    if (n) {
      p->b_idx = eligible[bus_rand() % (uint32_t)n];
      p->bvalid = 1;
    }
  }

  /* read data */
  if (r_fire) {
    burst_t *r = &p->rd[p->r_idx];
    if (r->resp && r->beats == 0) log_error(port, 0, r->addr, r->resp, p->cycle);
    st->r_beats++;
    r->beats++;
    if (r->beats > r->len) {
      if (port == TB_PORT_DM && r->log < desc_reads_n) desc_reads[r->log].done = 1;
      memmove(&p->rd[p->r_idx], &p->rd[p->r_idx + 1], sizeof(burst_t) * (size_t)(p->rd_n - p->r_idx - 1));
      p->rd_n--;
    }
    p->rvalid = 0;
  }
  if (!p->rvalid && coin(tb_bus_cfg.rvalid_pct)) {
    int eligible[MAX_BURSTS], n = 0;
    for (int i = 0; i < p->rd_n; i++)
      if (p->rd[i].ready_at <= p->cycle && first_of_id(p->rd, p->rd_n, i)) eligible[n++] = i;
    if (n) {
      p->r_idx = eligible[bus_rand() % (uint32_t)n];
      p->rvalid = 1;
      if ((int)p->rd[p->r_idx].id != p->r_last_id && p->rd[p->r_idx].beats > 0) st->interleaved++;
      p->r_last_id = (int)p->rd[p->r_idx].id;
    }
  }

  /* ready for the next cycle */
  p->awready = coin(tb_bus_cfg.awready_pct) && p->aw_n < MAX_BURSTS - 1;
  p->arready = coin(tb_bus_cfg.arready_pct) && p->rd_n < MAX_BURSTS - 1;
  p->wready = coin(tb_bus_cfg.wready_pct) && p->wq_n < MAX_WBEATS - 1;

  *o_awready = (svBit)p->awready;
  *o_wready = (svBit)p->wready;
  *o_arready = (svBit)p->arready;
  *o_bvalid = (svBit)p->bvalid;
  *o_bid = p->bvalid ? (int)p->b[p->b_idx].id : 0;
  *o_bresp = p->bvalid ? p->b[p->b_idx].resp : 0;
  *o_rvalid = (svBit)p->rvalid;
  for (int i = 0; i < 16; i++) o_rdata[i] = 0;
  if (p->rvalid) {
    burst_t *r = &p->rd[p->r_idx];
    uint64_t beat_addr = r->addr + (uint64_t)r->beats * p->bytes;
    *o_rid = (int)r->id;
    *o_rresp = r->resp;
    *o_rlast = r->beats == r->len;
    for (int i = 0; i < words; i++) {
      uint32_t v = 0;
      if (!r->resp)
        for (int k = 0; k < 4; k++) v |= (uint32_t)tb_map_read8(&tb_mem, beat_addr + 4 * i + k) << (8 * k);
      o_rdata[i] = v;
    }
  } else {
    *o_rid = 0;
    *o_rresp = 0;
    *o_rlast = 0;
  }
}
