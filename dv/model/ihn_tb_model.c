/* Reference model of the home node at its caching ports, called from the testbench over DPI. */
#include <stdarg.h>
#include <limits.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

/* CANONICAL ENCODINGS */
enum { ST_I = 0, ST_S = 1, ST_UC = 2, ST_UD = 3 };
enum {
  OP_READ_SHARED = 0,
  OP_READ_UNIQUE = 1,
  OP_READ_ONCE = 2,
  OP_CLEAN_UNIQUE = 3,
  OP_WRITE_BACK = 4,
  OP_EVICT = 5,
  OP_WRITE_FULL = 6,
  OP_WRITE_PARTIAL = 7,
  OP_ATOMIC = 8,
  OP_CLEAN_SHARED = 9,
  OP_CLEAN_INVALID = 10,
  OP_MAKE_INVALID = 11,
  OP_UNMAPPED = 15
};
enum { SNP_SHARED = 0, SNP_CLEAN = 1, SNP_UNIQUE = 2, SNP_INVALID = 3 };
enum { RSPO_GRANT = 0, RSPO_GO = 1, RSPO_COMP = 2, RSPO_RETRY = 3, RSPO_CREDIT = 4, RSPO_ERR = 5 };
enum { COH_OUT = 0, COH_ENTERING = 1, COH_IN = 2, COH_EXITING = 3 };

/* What the home sends the requester when it serializes a request */
enum { ANS_DATA = 0, ANS_DATALESS = 1, ANS_GO = 2, ANS_COMP = 3 };

#define MAX_PORTS 8
#define NUM_TXN 256
#define MAX_EXPECT 8

static const char *state_name[4] = {"I", "S", "UC", "UD"};
static const char *snoop_name[4] = {"SNP_SHARED", "SNP_CLEAN", "SNP_UNIQUE", "SNP_INVALID"};
static const char *op_name[16] = {"READ_SHARED", "READ_UNIQUE", "READ_ONCE", "CLEAN_UNIQUE",
                                  "WRITE_BACK", "EVICT", "WRITE_FULL", "WRITE_PARTIAL",
                                  "ATOMIC", "CLEAN_SHARED", "CLEAN_INVALID", "MAKE_INVALID",
                                  "op12", "op13", "op14", "UNMAPPED"};

/* TRANSLATION TABLES */
typedef struct {
  unsigned policy, grant, snoop, reqmap[4];
} table_t;

static table_t tables[MAX_PORTS];
static int coh[MAX_PORTS];

static int can_hold_s(int p) { return (tables[p].policy >> 0) & 1; }
static int read_nonalloc(int p) { return (tables[p].policy >> 1) & 1; }
static int silent_evict(int p) { return (tables[p].policy >> 2) & 1; }
static int unshared_uc(int p) { return (tables[p].policy >> 3) & 1; }
static int grant_holdable(int p, int c) { return (tables[p].grant >> (4 * c + 2)) & 1; }
static int grant_native(int p, int c) { return (tables[p].grant >> (4 * c)) & 3; }
static int snoop_native(int p, int c) { return (tables[p].snoop >> (4 * c)) & 3; }

static int request_op(int p, int native) {
  unsigned byte = (tables[p].reqmap[native / 4] >> (8 * (native % 4))) & 0xFF;
  if (!((byte >> 4) & 1) || (byte & 0xF) > 11) return OP_UNMAPPED;
  return (int)(byte & 0xF);
}

/* OPERATION LOG OF THE WRITE-ORDER CHECKER */
typedef struct {
  int agent;
  int write;
  unsigned id;
} access_t;

/* LINES */
typedef struct {
  uint64_t line;
  int state;
  unsigned presence;
  unsigned *history; /* values in the order they were written, first the epoch's initial one */
  int history_len, history_cap;
  unsigned expect[MAX_EXPECT]; /* dirty values that must reach memory */
  int expect_len;
  unsigned evict_pending; /* ports whose EVICT is not yet placed in the line's order */
  int error_allowed;      /* memory answers this line with an error */
  int dropped;            /* a dirty copy was lost with its port's link: any written value */
  unsigned dirty_ports;   /* ports whose dirty snoop data is among the values still expected */
  unsigned late_exit;     /* ports that left after answering a snoop of a transaction not yet
                             placed, which was looked up while they were in the domain */
  access_t *log;
  int log_len, log_cap;
  unsigned mem_id;                /* value last written to memory */
  unsigned merged[MAX_EXPECT];    /* dirty snoop data that only a merged write may carry */
  int merged_len;
  unsigned *image_ids;            /* line images that are no data pattern */
  unsigned char (*images)[64];
  int images_len, images_cap;
} line_t;

static line_t *lines;
static int num_lines;

/* REQUESTS */
typedef struct {
  int valid;
  int op;
  int index;
  int qos;
  int history_at_issue;
  int serialized;
  int lost_race;
  long long issue;
  unsigned write_id;       /* pattern of a non-caching write */
  uint64_t write_mask;     /* its byte enables, bit i for byte i of the line */
  int amo, amo_size, amo_offset;
  uint64_t operand;
  int snoop_data;          /* an own snoop returned data */
  int snoop_dirty;
  unsigned snoop_id;
  int got_data, got_go;
  int got_comp;            /* COMP seen, which keeps a faulty early COMP open */
  unsigned amo_before;     /* line value the atomic must return */
  int amo_deferred;        /* on an I/O line, its result waits for the old line */
  int data_err;            /* the old line came with the error flag */
  int amo_err_wait;        /* on a line memory may fail, its result waits for the old line */
  unsigned memory_expect;  /* memory value at the COMP of a maintenance request */
  int memory_mark;         /* history from which a later write may already be in memory */
  long long last_send;     /* last send at the port, -1 before the first */
  int retry_wait;          /* retried and not yet sent again */
  int native;              /* native opcode on the wire */
  int refused;             /* the port adapter refuses its last send (OPCODE, DOMAIN, ATOMIC) */
} req_t;

static req_t reqs[MAX_PORTS][NUM_TXN];

/* SNOOPS NOT YET TIED TO A TRANSACTION */
typedef struct {
  int port, native, index, htag;
  int had, data, dirty, keep;
  unsigned id;
  long long cycle;
  int line_before; /* line of the transaction last serialized on this home tag */
  int line_after;  /* line of the next one, once seen */
  int epoch;       /* requests serialized on this home tag before the snoop was answered */
  int taken;       /* token of the request that took it, while it is being serialized */
  int drops;       /* forced link drops before the snoop was answered */
  int held;        /* left to a newer request of its home tag and line, not yet answered */
} snoop_t;

static snoop_t *snoops;
static int snoops_len, snoops_cap;
static int htag_line[256];
static int htag_epoch[256];

/* Victims finished before the request of their tracker was answered, waiting for its set */
#define MAX_DEFERRED 64
static int deferred_htag[MAX_DEFERRED], deferred_index[MAX_DEFERRED], deferred_drops[MAX_DEFERRED];
static int deferred_epoch[MAX_DEFERRED]; /* epoch of its own home tag when deferred, or -1 */
static int deferred_len;

/* LINK LOSS: ports whose link fell with work outstanding and is not up again. A lookup that
   still saw such a port in the domain snoops it, and the home answers that snoop itself
   without data, so it never reaches the port. A request of the port that was dropped with the
   link is never answered, so its home tag can serve a back-invalidation that no serialized
   request explains. */
static unsigned link_lost;
static int forced_drops;
static int htag_drops[256];

/* Requests that a port had sent when its link fell. One that was looked up may have had its
   snoops answered, before or after the drop, and those snoops are its own and no
   back-invalidation. They are all answered before the port's link is up again, because the
   home holds the link down while a tracker still owes the port an answer. */
#define MAX_DROPPED 256
typedef struct {
  int port, op, index;
  long long last_send;
  long long link_up; /* cycle the port's link came up again, or -1 */
  int open;          /* no group of snoops has been tied to it yet */
} dropped_t;

static dropped_t dropped[MAX_DROPPED];
static int dropped_len;
static long long count_dropped_placed;

/* SETS WHOSE LOST FLAG IS SET */
#define MAX_LOST 256
static int lost_slice[MAX_LOST], lost_set[MAX_LOST];
static int lost_len;

/* BUILD AND COUNTS */
static int num_cports, num_slices, slice_bits, set_bits;
static int errors;
static int verbose;
static long long now;
static long long count_checked, count_snoops, count_victims, count_mem_writes, count_evict_orders;
static long long count_atomics, count_atomic_go_first;
static long long count_before_send; /* own-line snoops from before a re-send */

static void report(const char *fmt, ...) __attribute__((format(printf, 1, 2)));
static void io_reset(void);

/* I/O ACCESSES, kept byte by byte in their own file */
extern void ihn_io_hook_init(int pool_size);
extern void ihn_io_hook_clear(int index, unsigned initial);
extern void ihn_io_hook_access(int index, int agent, int write, unsigned id);
extern int ihn_io_hook_touched(int index);
extern int ihn_io_hook_value_has(int index, unsigned value, unsigned id);
extern int ihn_io_hook_order_check(int index, int final_valid, unsigned final_id);
extern void ihn_io_figures(void);
extern void ihn_io_value_beat(unsigned id, int beat, uint32_t *data);
extern void ihn_io_hook_write_bytes(int index, int agent, unsigned id, uint64_t mask,
                                    const unsigned char *bytes);

static void report(const char *fmt, ...) {
  va_list args;
  errors++;
  if (errors <= 60) {
    printf("MODEL ERROR cycle %lld: ", now);
    va_start(args, fmt);
    vprintf(fmt, args);
    va_end(args);
    printf("\n");
    fflush(stdout);
  }
}

static int slice_of(uint64_t line) {
  uint64_t low = line & ((1u << slice_bits) - 1);
  uint64_t high = (line >> (slice_bits + set_bits)) & ((1u << slice_bits) - 1);
  return (int)(low ^ high);
}

static int set_of(uint64_t line) { return (int)((line >> slice_bits) & ((1u << set_bits) - 1)); }

static int set_lost(uint64_t line) {
  int i;
  for (i = 0; i < lost_len; i++)
    if (lost_slice[i] == slice_of(line) && lost_set[i] == set_of(line)) return 1;
  return 0;
}

static void history_push(line_t *l, unsigned id) {
  if (l->history_len == l->history_cap) {
    l->history_cap = l->history_cap ? 2 * l->history_cap : 8;
    l->history = (unsigned *)realloc(l->history, sizeof(unsigned) * l->history_cap);
  }
  l->history[l->history_len++] = id;
}

static void log_push(line_t *l, int agent, int write, unsigned id) {
  if (l->log_len == l->log_cap) {
    l->log_cap = l->log_cap ? 2 * l->log_cap : 8;
    l->log = (access_t *)realloc(l->log, sizeof(access_t) * l->log_cap);
  }
  l->log[l->log_len].agent = agent;
  l->log[l->log_len].write = write;
  l->log[l->log_len].id = id;
  l->log_len++;
  ihn_io_hook_access((int)(l - lines), agent, write, id);
}

static unsigned latest(const line_t *l) { return l->history[l->history_len - 1]; }

static void describe_presence(unsigned presence, char *out) {
  int p, n = 0;
  out[0] = 0;
  for (p = 0; p < num_cports; p++)
    if ((presence >> p) & 1) n += sprintf(out + n, "%s%d", n ? "," : "", p);
  if (!n) strcpy(out, "-");
}

/* RESET TABLES, as the register map gives them */
static void reset_table(int p) {
  int large = num_cports == 6;
  int mei = large ? (p >= 2) : (p >= 1);
  int nonalloc = large ? (p >= 4) : (p == 2);
  if (!mei) {
    tables[p].policy = 0x9;
    tables[p].grant = 0x7654;
    tables[p].snoop = 0x3210;
    tables[p].reqmap[0] = 0x13121110;
    tables[p].reqmap[1] = 0x17161514;
    tables[p].reqmap[2] = 0x1B1A1918;
  } else {
    tables[p].policy = nonalloc ? 0xA : 0x8;
    tables[p].grant = 0x6504;
    tables[p].snoop = 0x2010;
    tables[p].reqmap[0] = 0x14121110;
    tables[p].reqmap[1] = 0x18171615;
    tables[p].reqmap[2] = 0x001B1A19;
  }
  tables[p].reqmap[3] = 0;
}

static void clear_line(line_t *l, unsigned initial) {
  l->state = ST_I;
  l->presence = 0;
  l->history_len = 0;
  history_push(l, initial);
  l->expect_len = 0;
  l->dirty_ports = 0;
  l->evict_pending = 0;
  l->log_len = 0;
  l->dropped = 0;
  l->late_exit = 0;
  log_push(l, -1, 1, initial);
  l->mem_id = initial;
  l->merged_len = 0;
  ihn_io_hook_clear((int)(l - lines), initial);
}

static int in_history(const line_t *l, unsigned id) {
  int i;
  for (i = 0; i < l->history_len; i++)
    if (l->history[i] == id) return 1;
  return 0;
}

void ihn_model_init(int cports, int slices, int slice_w, int set_w, int pool_size) {
  int p, i;
  for (i = 0; i < num_lines; i++) {
    free(lines[i].history);
    free(lines[i].log);
    free(lines[i].image_ids);
    free(lines[i].images);
  }
  free(lines);
  num_cports = cports;
  num_slices = slices;
  slice_bits = slice_w;
  set_bits = set_w;
  num_lines = pool_size;
  lines = (line_t *)calloc((size_t)pool_size, sizeof(line_t));
  ihn_io_hook_init(pool_size);
  for (i = 0; i < pool_size; i++) clear_line(&lines[i], 0);
  for (p = 0; p < MAX_PORTS; p++) {
    reset_table(p);
    coh[p] = COH_OUT;
    memset(reqs[p], 0, sizeof(reqs[p]));
  }
  snoops_len = 0;
  deferred_len = 0;
  dropped_len = 0;
  lost_len = 0;
  io_reset();
  for (i = 0; i < 256; i++) {
    htag_line[i] = -1;
    htag_epoch[i] = 0;
    htag_drops[i] = forced_drops;
  }
  link_lost = 0;
}

void ihn_model_add_line(int index, unsigned long long line) {
  lines[index].line = line;
  ihn_io_hook_clear(index, latest(&lines[index]));
}

uint64_t ihn_model_line_addr(int index) { return lines[index].line; }

void ihn_model_fail(const char *message) { report("%s", message); }

void ihn_model_verbose(int level) { verbose = level; }

void ihn_model_error_line(int index, int allowed) { lines[index].error_allowed = allowed; }

/* LINK LOSS: a port dropped its link holding this line dirty. Until the line's next epoch its
   readers and memory may see any value written so far. */
void ihn_model_drop_line(int index) { lines[index].dropped = 1; }

int ihn_model_line_dropped(int index) { return lines[index].dropped; }

/* The line's set has its lost flag set, so its entry may be gone */
int ihn_model_line_lost(int index) { return set_lost(lines[index].line); }

/* A new epoch of a dropped line from the value it now holds, keeping its filter entry */
void ihn_model_restart_line(int index, unsigned id) {
  line_t *l = &lines[index];
  l->history_len = 0;
  history_push(l, id);
  l->expect_len = 0;
  l->dirty_ports = 0;
  l->log_len = 0;
  l->dropped = 0;
  log_push(l, -1, 1, id);
  ihn_io_hook_clear(index, id);
}

/* LOST FLAGS: set by an uncorrectable filter error, cleared by software */
void ihn_model_set_lost(int slice, int set, int lost) {
  int i;
  for (i = 0; i < lost_len; i++)
    if (lost_slice[i] == slice && lost_set[i] == set) break;
  if (lost && i == lost_len) {
    if (lost_len == MAX_LOST) {
      report("more than %d lost sets", MAX_LOST);
      return;
    }
    lost_slice[lost_len] = slice;
    lost_set[lost_len++] = set;
  } else if (!lost && i < lost_len) {
    lost_slice[i] = lost_slice[--lost_len];
    lost_set[i] = lost_set[lost_len];
  }
}

/* The filter way of a line was invalidated by an uncorrectable error */
void ihn_model_lose_line(int index) {
  lines[index].state = ST_I;
  lines[index].presence = 0;
}

/* REGISTERS */
int ihn_model_reg_write(int port, int offset, unsigned value) {
  table_t *t = &tables[port];
  if (coh[port] != COH_OUT) {
    report("table write to port %d while it is in the domain", port);
    return 1;
  }
  switch (offset) {
    case 0x10: t->policy = value & 0xF; break;
    case 0x14: t->grant = value & 0x7777; break;
    case 0x18: t->snoop = value & 0x3333; break;
    case 0x20: case 0x24: case 0x28: case 0x2C:
      t->reqmap[(offset - 0x20) / 4] = value & 0x1F1F1F1F;
      break;
    default: break;
  }
  return 0;
}

int ihn_model_reg_expect(int port, int offset, unsigned *value) {
  int large = num_cports == 6;
  int mei = large ? (port >= 2) : (port >= 1);
  if (port >= num_cports) {
    if (offset == 0x04) {
      *value = 3;
      return 1;
    }
    return 0;
  }
  switch (offset) {
    case 0x04: *value = mei ? 2 : 1; return 1;
    case 0x10: *value = tables[port].policy; return 1;
    case 0x14: *value = tables[port].grant; return 1;
    case 0x18: *value = tables[port].snoop; return 1;
    case 0x20: case 0x24: case 0x28: case 0x2C:
      *value = tables[port].reqmap[(offset - 0x20) / 4];
      return 1;
    default: return 0;
  }
}

static void io_domain_change(int port, int state);

void ihn_model_coh(int port, int state, long long cycle) {
  int i;
  now = cycle;
  coh[port] = state;
  if (state != COH_EXITING)
    for (i = 0; i < dropped_len; i++)
      if (dropped[i].port == port && dropped[i].link_up < 0) dropped[i].link_up = cycle;
  if (state != COH_EXITING) link_lost &= ~(1u << port);
  /* The exit sweep has cleared the port from every entry once the acknowledge falls. A line
     whose snoop answer from the port is not yet tied to its transaction keeps the bit until
     that transaction is placed, because its lookup saw the port in the domain. */
  if (state == COH_OUT) {
    for (i = 0; i < num_lines; i++) lines[i].presence &= ~(1u << port);
    for (i = 0; i < snoops_len; i++)
      if (snoops[i].port == port && lines[snoops[i].index].state != ST_I) {
        lines[snoops[i].index].presence |= 1u << port;
        lines[snoops[i].index].late_exit |= 1u << port;
      }
  }
  io_domain_change(port, state);
}

/* A transaction of the line is placed: ports that left after its snoops are swept from it */
static void sweep_late_exit(line_t *l) {
  if (!l->late_exit) return;
  l->presence &= ~l->late_exit;
  l->late_exit = 0;
  if (l->presence == 0) l->state = ST_I;
}

/* DOMAIN: ports in it for sure, and ports entering or leaving, which may or may not be snooped */
static unsigned domain_sure(void) {
  unsigned d = 0;
  int p;
  for (p = 0; p < num_cports; p++)
    if (coh[p] == COH_IN) d |= 1u << p;
  return d;
}

static unsigned domain_maybe(void) {
  unsigned d = 0;
  int p;
  for (p = 0; p < num_cports; p++)
    if (coh[p] == COH_ENTERING || coh[p] == COH_EXITING) d |= 1u << p;
  return d;
}

/* PREDICTION OF ONE SERIALIZED REQUEST */
typedef struct {
  int canon[MAX_PORTS]; /* snoop expected at each port, or -1 */
  unsigned optional;    /* ports whose snoop may be missing */
  int answer;
  int grant;            /* canonical grant state */
  int state;
  unsigned presence;
  int lost_race;
} prediction_t;

static void clear_snoops(prediction_t *pr) {
  int p;
  for (p = 0; p < MAX_PORTS; p++) pr->canon[p] = -1;
  pr->optional = 0;
}

static void add_snoops(prediction_t *pr, unsigned targets, int canon) {
  int p;
  for (p = 0; p < num_cports; p++)
    if ((targets >> p) & 1) pr->canon[p] = canon;
}

static void remove_holder(int *state, unsigned *presence, int port, int *lost) {
  if (*state == ST_I || !((*presence >> port) & 1)) {
    *lost = 1;
    return;
  }
  *presence &= ~(1u << port);
  if (*state == ST_UC || *state == ST_UD || *presence == 0) {
    *state = ST_I;
    *presence = 0;
  }
}

static int predict_noncaching(int op, int none, int shared, int owned, int lost, unsigned h,
                              prediction_t *pr);

/* The flow tables of the specification, for domain d; lost_set is the set's lost flag */
static void predict(int op, int r, int state, unsigned presence, unsigned d, int lost_set,
                    prediction_t *pr) {
  unsigned self = 1u << r;
  int miss_lost = lost_set && state == ST_I;
  unsigned h = state == ST_I ? (miss_lost ? d & ~self : 0) : presence & d & ~self;
  int none = h == 0;
  int lost = miss_lost && !none;
  int shared = !none && !lost && state == ST_S;
  int owned = !none && !lost && (state == ST_UC || state == ST_UD);
  int p;
  clear_snoops(pr);
  pr->answer = ANS_DATA;
  pr->grant = ST_I;
  pr->state = state;
  pr->presence = presence;
  pr->lost_race = 0;
  switch (op) {
    case OP_READ_SHARED:
      if (none) {
        pr->grant = (unshared_uc(r) || !can_hold_s(r)) ? ST_UC : ST_S;
        pr->state = pr->grant;
        pr->presence = self;
      } else if (shared) {
        if (can_hold_s(r)) {
          pr->grant = ST_S;
          pr->presence = presence | self;
        } else if (!read_nonalloc(r)) {
          add_snoops(pr, h, SNP_INVALID);
          pr->grant = ST_UC;
          pr->state = ST_UC;
          pr->presence = self;
        } else {
          pr->grant = ST_I;
        }
      } else if (owned) {
        if (can_hold_s(r)) {
          add_snoops(pr, h, SNP_SHARED);
          pr->grant = ST_S;
          pr->state = ST_S;
          pr->presence = self;
          for (p = 0; p < num_cports; p++)
            if (((h >> p) & 1) && can_hold_s(p)) pr->presence |= 1u << p;
        } else if (!read_nonalloc(r)) {
          add_snoops(pr, h, SNP_UNIQUE);
          pr->grant = ST_UC;
          pr->state = ST_UD;
          pr->presence = self;
        } else {
          add_snoops(pr, h, SNP_CLEAN);
          pr->grant = ST_I;
        }
      } else if (lost) {
        if (can_hold_s(r)) {
          add_snoops(pr, h, SNP_SHARED);
          pr->grant = ST_S;
          pr->state = ST_S;
          pr->presence = d | self;
        } else if (!read_nonalloc(r)) {
          add_snoops(pr, h, SNP_UNIQUE);
          pr->grant = ST_UC;
          pr->state = ST_UD;
          pr->presence = self;
        } else {
          add_snoops(pr, h, SNP_CLEAN);
          pr->grant = ST_I;
        }
      }
      break;
    case OP_CLEAN_UNIQUE:
      /* in a lost set every upgrade is a read unique that snoops the whole domain */
      if (lost_set) {
        add_snoops(pr, d & ~self, SNP_UNIQUE);
        pr->grant = ST_UC;
        pr->state = ST_UD;
        pr->presence = self;
        break;
      }
      if (state == ST_S && (presence & self)) {
        add_snoops(pr, h, SNP_INVALID);
        pr->answer = ANS_DATALESS;
        pr->grant = ST_UC;
        pr->state = ST_UD;
        pr->presence = self;
        break;
      }
      /* fall through - an upgrade that lost its copy runs as a read unique */
    case OP_READ_UNIQUE:
      if (shared) add_snoops(pr, h, SNP_INVALID);
      if (owned || lost) add_snoops(pr, h, SNP_UNIQUE);
      pr->grant = ST_UC;
      pr->state = ST_UD;
      pr->presence = self;
      break;
    case OP_READ_ONCE:
      if (owned || lost) add_snoops(pr, h, SNP_CLEAN);
      /* an owner reading its own line is snooped itself, so its dirty copy is never bypassed */
      if ((state == ST_UC || state == ST_UD) && presence == self && (d & self))
        add_snoops(pr, self, SNP_CLEAN);
      pr->grant = ST_I;
      break;
    case OP_WRITE_BACK:
      pr->answer = ANS_GO;
      remove_holder(&pr->state, &pr->presence, r, &pr->lost_race);
      /* a miss in a lost set may be the only dirty copy: cancel alone decides */
      if (miss_lost) pr->lost_race = 0;
      break;
    case OP_EVICT:
      pr->answer = ANS_COMP;
      if (!silent_evict(r)) remove_holder(&pr->state, &pr->presence, r, &pr->lost_race);
      break;
    default:
      if (!predict_noncaching(op, none, shared, owned, lost, h, pr))
        report("no flow for %s from port %d", op_name[op & 15], r);
      break;
  }
}

/* Observed snoops of one transaction against the prediction; 0 when they match */
static int compare_snoops(const prediction_t *pr, const int *seen, char *why) {
  int p, bad = 0, n = 0;
  why[0] = 0;
  for (p = 0; p < num_cports; p++) {
    int expected = pr->canon[p] < 0 ? -1 : snoop_native(p, pr->canon[p]);
    if (seen[p] == expected) continue;
    if (seen[p] < 0 && ((pr->optional >> p) & 1)) continue;
    bad = 1;
    n += sprintf(why + n, " port %d expected %s seen %s;", p,
                 expected < 0 ? "none" : snoop_name[pr->canon[p]],
                 seen[p] < 0 ? "none" : "native snoop");
    if (seen[p] >= 0) n += sprintf(why + n, "(native %d)", seen[p]);
  }
  return bad;
}

static const char *answer_name(int answer) {
  return answer == ANS_DATA ? "data" : answer == ANS_DATALESS ? "dataless grant"
                                     : answer == ANS_GO ? "go-ahead" : "completion";
}

static void expect_memory(line_t *l, unsigned id) {
  if (l->expect_len == MAX_EXPECT) {
    report("line 0x%llx: more than %d dirty values waiting for memory",
           (unsigned long long)l->line, MAX_EXPECT);
    return;
  }
  l->expect[l->expect_len++] = id;
  if (verbose)
    printf("model %lld: line 0x%llx: dirty value %u must reach memory\n", now,
           (unsigned long long)l->line, id);
}

static void io_note_line(int index);

/* BACK-INVALIDATION: snoops of one home tag to a line that is not its request's line */

/* A deferred victim of the tracker against the line of its next request, or none */
static void check_deferred(int htag, int index) {
  int i, p;
  for (i = 0, p = 0; i < deferred_len; i++) {
    /* one deferred while this request is placed waits for the tracker's next request */
    if (deferred_htag[i] != htag || deferred_epoch[i] == htag_epoch[htag]) {
      deferred_htag[p] = deferred_htag[i];
      deferred_index[p] = deferred_index[i];
      deferred_epoch[p] = deferred_epoch[i];
      deferred_drops[p++] = deferred_drops[i];
      continue;
    }
    /* a request dropped with a link since the snoop is never answered, as in finish_victim */
    if (deferred_drops[i] != forced_drops) continue;
    if (index < 0 || index == deferred_index[i] ||
        set_of(lines[index].line) != set_of(lines[deferred_index[i]].line))
      report("victim line 0x%llx is not in the set of a request served by htag 0x%x",
             (unsigned long long)lines[deferred_index[i]].line, htag);
  }
  deferred_len = p;
}
/* set_check is 0 where the snoops may also be a maintenance request's own, which has the same
   effect, so that the set of the tracker's request says nothing, and 2 where that request may
   not be answered yet */
static void finish_victim(int index, int htag, int set_check) {
  line_t *l = &lines[index];
  int seen[MAX_PORTS], i, p, n = 0, first = -1;
  prediction_t pr;
  char why[512], pres[64];
  for (p = 0; p < MAX_PORTS; p++) seen[p] = -1;
  for (i = 0; i < snoops_len; i++) {
    snoop_t *s = &snoops[i];
    if (s->taken || s->index != index || s->htag != htag) continue;
    if (first < 0) first = i;
    if (seen[s->port] >= 0)
      report("line 0x%llx: port %d snooped twice by back-invalidation from htag 0x%x",
             (unsigned long long)l->line, s->port, htag);
    seen[s->port] = s->native;
    n++;
  }
  if (!n) return;
  count_victims++;
  if (verbose) {
    describe_presence(l->presence, pres);
    printf("model %lld: back-invalidation of line 0x%llx by htag 0x%x, entry %s {%s}\n", now,
           (unsigned long long)l->line, htag, state_name[l->state], pres);
  }
  clear_snoops(&pr);
  if (l->state == ST_I) {
    describe_presence(0, pres);
    report("line 0x%llx snooped by htag 0x%x as a victim, but the filter has no entry for it",
           (unsigned long long)l->line, htag);
  } else {
    add_snoops(&pr, l->presence & (domain_sure() | domain_maybe() | l->late_exit),
               l->state == ST_S ? SNP_INVALID : SNP_UNIQUE);
    pr.optional = (l->presence & domain_maybe()) | l->evict_pending;
    if (compare_snoops(&pr, seen, why)) {
      describe_presence(l->presence, pres);
      report("back-invalidation of line 0x%llx (entry %s {%s}) from htag 0x%x:%s",
             (unsigned long long)l->line, state_name[l->state], pres, htag, why);
    }
  }
  if ((htag >> 6) != slice_of(l->line))
    report("victim line 0x%llx belongs to slice %d, snooped by slice %d", (unsigned long long)l->line,
           slice_of(l->line), htag >> 6);
  if (set_check) {
    snoop_t *s = &snoops[first];
    int ok = 0;
    /* a victim is never its requester's own line */
    if (s->line_before >= 0 && s->line_before != index &&
        set_of(lines[s->line_before].line) == set_of(l->line))
      ok = 1;
    if (s->line_after >= 0 && s->line_after != index &&
        set_of(lines[s->line_after].line) == set_of(l->line))
      ok = 1;
    if (s->line_after < 0 && s->line_before < 0 && set_check == 1) ok = 1;
    if (s->drops != forced_drops) ok = 1;
    /* The tracker's request is not answered yet, or, since a tracker frees once its last
       message has left the slice, a later request of the tracker was answered first (a GO
       or COMP can pass the data of the request before it): its next request decides */
    /* the next answer of the tag may also be an older request's, whose answer came after a
       newer request under the reused tag had snooped, so the request after it decides */
    if (!ok && set_check != 0 && deferred_len < MAX_DEFERRED) {
      deferred_htag[deferred_len] = htag;
      deferred_index[deferred_len] = index;
      deferred_epoch[deferred_len] = set_check == 1 ? htag_epoch[htag] : -1;
      deferred_drops[deferred_len++] = s->drops;
      ok = 1;
    }
    if (!ok)
      report("victim line 0x%llx is not in the set of a request served by htag 0x%x",
             (unsigned long long)l->line, htag);
  }
  l->state = ST_I;
  l->presence = 0;
  l->evict_pending = 0;
  l->late_exit = 0;
  /* drop the finished snoops */
  for (i = 0, p = 0; i < snoops_len; i++)
    if (snoops[i].taken || snoops[i].index != index || snoops[i].htag != htag) snoops[p++] = snoops[i];
  snoops_len = p;
  io_note_line(index);
}

/* NON-CACHING WRITES, ATOMICS AND MAINTENANCE */
static int order_check(line_t *l, int final_valid, unsigned final_id);
static int serialize(int port, int txn, int htag, int answer, int native_state, unsigned data_id,
                     int data_ok);
static void place_maintenance(int port, int txn, int htag, int token);
static void claim_group(int index, int htag, int set_check);
static int group_seen(int index, int htag, int *seen);
static int group_fits(const req_t *m, int index, int htag);
static int looks_like_victim(const line_t *l, const int *seen);
static int next_token = 1;

/* Values that are no data pattern (merged and atomic results) get ids from here up */
#define DERIVED_ID_BASE 0x40000000u
#define IO_VALUE_BIT 0x80000000u
#define NONE_ID 0xFFFFFFFFu
static unsigned next_derived = DERIVED_ID_BASE;

static void pattern_image(uint64_t line, unsigned id, unsigned char *image) {
  int word, byte;
  for (word = 0; word < 8; word++) {
    uint64_t value = ((uint64_t)id << 32) | ((uint64_t)word << 29) | (line & 0x1FFFFFFFu);
    for (byte = 0; byte < 8; byte++) image[8 * word + byte] = (unsigned char)(value >> (8 * byte));
  }
}

static int pattern_id(uint64_t line, const unsigned char *image, unsigned *id) {
  unsigned char expected[64];
  unsigned value = 0;
  int byte;
  for (byte = 0; byte < 4; byte++) value |= (unsigned)image[4 + byte] << (8 * byte);
  pattern_image(line, value, expected);
  if (memcmp(expected, image, 64)) return 0;
  *id = value;
  return 1;
}

static int image_of(const line_t *l, unsigned id, unsigned char *image) {
  uint32_t beat[8];
  int i, b;
  if (id < DERIVED_ID_BASE) {
    pattern_image(l->line, id, image);
    return 1;
  }
  if (id & IO_VALUE_BIT) {
    for (b = 0; b < 64; b++) {
      if (b % 32 == 0) ihn_io_value_beat(id, b / 32, beat);
      image[b] = (unsigned char)(beat[(b % 32) / 4] >> (8 * (b % 4)));
    }
    return 1;
  }
  for (i = 0; i < l->images_len; i++)
    if (l->image_ids[i] == id) {
      memcpy(image, l->images[i], 64);
      return 1;
    }
  return 0;
}

/* Newest value with this image, so that an image written twice names its latest write.
   The line's own history is searched first, because a line started again from memory can
   take a pattern id whose image an older merged value already holds. */
static unsigned image_lookup(const line_t *l, const unsigned char *image) {
  unsigned char known[64];
  unsigned id;
  int i;
  for (i = l->history_len - 1; i >= 0; i--)
    if (image_of(l, l->history[i], known) && !memcmp(known, image, 64)) return l->history[i];
  for (i = l->images_len - 1; i >= 0; i--)
    if (!memcmp(l->images[i], image, 64)) return l->image_ids[i];
  if (pattern_id(l->line, image, &id)) return id;
  return NONE_ID;
}

/* Two values with one image cannot be told apart on the wires */
static int same_value(const line_t *l, unsigned a, unsigned b) {
  unsigned char image_a[64], image_b[64];
  if (a == b) return 1;
  return image_of(l, a, image_a) && image_of(l, b, image_b) && !memcmp(image_a, image_b, 64);
}

/* Finds id, or else the newest value with its image, in the history from entry from on, and
   names that value in id so that the order check sees the write the model made */
static int history_match(const line_t *l, int from, unsigned *id) {
  int i;
  for (i = l->history_len - 1; i >= from; i--)
    if (l->history[i] == *id) return 1;
  for (i = l->history_len - 1; i >= from; i--)
    if (same_value(l, l->history[i], *id)) {
      *id = l->history[i];
      return 1;
    }
  return 0;
}

/* A value that comes back (an atomic that restores the old bytes) gets an id of its own,
   because the write-order check needs one id per write */
static unsigned image_register(line_t *l, const unsigned char *image) {
  unsigned id;
  if (pattern_id(l->line, image, &id) && !in_history(l, id)) return id;
  if (l->images_len == l->images_cap) {
    l->images_cap = l->images_cap ? 2 * l->images_cap : 8;
    l->image_ids = (unsigned *)realloc(l->image_ids, sizeof(unsigned) * l->images_cap);
    l->images = (unsigned char(*)[64])realloc(l->images, 64 * (size_t)l->images_cap);
  }
  id = next_derived++;
  l->image_ids[l->images_len] = id;
  memcpy(l->images[l->images_len++], image, 64);
  return id;
}

/* ALU of the atomic table: signed compares at the operand width */
static uint64_t amo_result(int amo, int size, uint64_t old, uint64_t operand) {
  uint64_t mask = size == 3 ? ~0ull : 0xFFFFFFFFull;
  int64_t old_signed, operand_signed;
  old &= mask;
  operand &= mask;
  if (size == 3) {
    old_signed = (int64_t)old;
    operand_signed = (int64_t)operand;
  } else {
    old_signed = (int32_t)(uint32_t)old;
    operand_signed = (int32_t)(uint32_t)operand;
  }
  switch (amo) {
    case 0: return operand;
    case 1: return (old + operand) & mask;
    case 2: return old & operand;
    case 3: return old | operand;
    case 4: return old ^ operand;
    case 5: return old_signed < operand_signed ? old : operand;
    case 6: return old_signed > operand_signed ? old : operand;
    case 7: return old < operand ? old : operand;
    case 8: return old > operand ? old : operand;
    default:
      report("atomic operation %d is not in the table", amo);
      return old;
  }
}

/* The written value becomes the line's latest and must reach memory */
static void write_value(line_t *l, int port, unsigned id) {
  history_push(l, id);
  log_push(l, port, 1, id);
  expect_memory(l, id);
}

/* Dirty snoop data of a partial write or an atomic reaches memory only inside the merged
   line, so it is no longer expected alone, and a write of it alone is an error */
static void cover_snoop_data(int port, int txn, line_t *l, const req_t *q) {
  int i;
  if (!q->snoop_data || !q->snoop_dirty) return;
  for (i = 0; i < l->expect_len; i++)
    if (l->expect[i] == q->snoop_id) {
      l->expect[i] = l->expect[--l->expect_len];
      if (l->merged_len == MAX_EXPECT) {
        memmove(l->merged, l->merged + 1, sizeof(unsigned) * (MAX_EXPECT - 1));
        l->merged_len--;
      }
      l->merged[l->merged_len++] = q->snoop_id;
      return;
    }
  report("port %d txn %d %s line 0x%llx: its dirty snoop data (value %u) was written to memory "
         "on its own, not inside the merged line",
         port, txn, op_name[q->op], (unsigned long long)l->line, q->snoop_id);
}

static int predict_noncaching(int op, int none, int shared, int owned, int lost, unsigned h,
                              prediction_t *pr) {
  switch (op) {
    case OP_WRITE_FULL:
      if (!none) add_snoops(pr, h, SNP_INVALID);
      pr->answer = ANS_GO;
      break;
    case OP_WRITE_PARTIAL:
      add_snoops(pr, h, owned || lost ? SNP_UNIQUE : SNP_INVALID);
      pr->answer = ANS_GO;
      break;
    case OP_ATOMIC:
      add_snoops(pr, h, owned || lost ? SNP_UNIQUE : SNP_INVALID);
      pr->answer = ANS_DATA;
      pr->grant = ST_I;
      break;
    case OP_CLEAN_SHARED:
      if (owned || lost) add_snoops(pr, h, SNP_CLEAN);
      pr->answer = ANS_COMP;
      return 1;
    case OP_CLEAN_INVALID:
      if (shared || owned || lost) add_snoops(pr, h, SNP_UNIQUE);
      pr->answer = ANS_COMP;
      break;
    case OP_MAKE_INVALID:
      if (shared || owned || lost) add_snoops(pr, h, SNP_INVALID);
      pr->answer = ANS_COMP;
      break;
    default:
      return 0;
  }
  /* every other row writes I where an entry matched, and nothing in a lost set */
  pr->state = ST_I;
  pr->presence = 0;
  return 1;
}

/* Atomic result over the old line image; returns the operand bytes as a mask */
static uint64_t amo_apply(int port, int txn, const req_t *q, unsigned char *image) {
  uint64_t old = 0, result, mask = 0;
  int width = q->amo_size == 3 ? 8 : 4, byte;
  for (byte = 0; byte < width; byte++) old |= (uint64_t)image[q->amo_offset + byte] << (8 * byte);
  result = amo_result(q->amo, q->amo_size, old, q->operand);
  for (byte = 0; byte < width; byte++) {
    image[q->amo_offset + byte] = (unsigned char)(result >> (8 * byte));
    mask |= 1ull << (q->amo_offset + byte);
  }
  if (verbose)
    printf("model %lld: port %d txn %d atomic %d size %d offset %d: old 0x%llx operand 0x%llx new "
           "0x%llx\n",
           now, port, txn, q->amo, q->amo_size, q->amo_offset, (unsigned long long)old,
           (unsigned long long)q->operand, (unsigned long long)result);
  return mask;
}

/* On a line that an I/O port read or wrote, the line's value is not kept whole, so a write
   unique or an atomic goes to the byte-level check as the bytes it writes */
static void noncaching_io_line(int port, req_t *q, line_t *l, int answer, unsigned data_id,
                               int data_ok) {
  unsigned char image[64];
  uint64_t mask;
  if (q->op == OP_WRITE_FULL || q->op == OP_WRITE_PARTIAL) {
    if (answer != ANS_GO) return;
    pattern_image(l->line, q->write_id, image);
    cover_snoop_data(port, (int)(q - reqs[port]), l, q);
    ihn_io_hook_write_bytes((int)(l - lines), port, next_derived++, q->write_mask, image);
  } else if (q->op == OP_ATOMIC && answer == ANS_DATA) {
    /* the result needs the old line, which may come after the GO */
    if (!data_ok) {
      q->amo_deferred = 1;
      return;
    }
    if (!image_of(l, data_id, image)) {
      report("line 0x%llx: no image of value %u", (unsigned long long)l->line, data_id);
      return;
    }
    mask = amo_apply(port, (int)(q - reqs[port]), q, image);
    cover_snoop_data(port, (int)(q - reqs[port]), l, q);
    ihn_io_hook_write_bytes((int)(l - lines), port, next_derived++, mask, image);
  }
}

/* New value of a write unique or an atomic, once the request is serialized */
static void noncaching_serialized(int port, int txn, req_t *q, line_t *l, int answer,
                                  unsigned data_id, int data_ok) {
  unsigned char image[64], written[64];
  int byte;
  if (ihn_io_hook_touched((int)(l - lines))) {
    noncaching_io_line(port, q, l, answer, data_id, data_ok);
    return;
  }
  if (q->op == OP_WRITE_FULL || q->op == OP_WRITE_PARTIAL) {
    if (answer != ANS_GO) return;
    if (!image_of(l, latest(l), image)) {
      report("line 0x%llx: no image of value %u", (unsigned long long)l->line, latest(l));
      return;
    }
    pattern_image(l->line, q->write_id, written);
    for (byte = 0; byte < 64; byte++)
      if ((q->write_mask >> byte) & 1) image[byte] = written[byte];
    if (q->op == OP_WRITE_PARTIAL && q->write_mask != ~0ull) log_push(l, port, 0, latest(l));
    cover_snoop_data(port, txn, l, q);
    write_value(l, port, image_register(l, image));
  } else if (q->op == OP_ATOMIC) {
    if (answer != ANS_DATA) return;
    /* serialized at its GO when that came first: the old line is checked when it arrives */
    if (!data_ok) log_push(l, port, 0, latest(l));
    else if (!same_value(l, data_id, latest(l))) {
      report("port %d txn %d ATOMIC line 0x%llx: old line holds value %u, the line's value before "
             "the atomic is %u",
             port, txn, (unsigned long long)l->line, data_id, latest(l));
      return;
    }
    /* an old line with a memory error leaves the line unwritten */
    if (data_ok && q->data_err) return;
    if (!data_ok && l->error_allowed) {
      q->amo_before = latest(l);
      q->amo_err_wait = 1;
      return;
    }
    if (!image_of(l, latest(l), image)) {
      report("line 0x%llx: no image of value %u", (unsigned long long)l->line, latest(l));
      return;
    }
    amo_apply(port, txn, q, image);
    cover_snoop_data(port, txn, l, q);
    q->amo_before = latest(l);
    write_value(l, port, image_register(l, image));
  }
}

/* Old line of an atomic that was serialized at its GO */
static void atomic_late_data(int port, int txn, req_t *q, int state, unsigned data_id) {
  if (state != grant_native(port, ST_I))
    report("port %d txn %d ATOMIC: old line with native state %d, expected %d (I)", port, txn, state,
           grant_native(port, ST_I));
  if (q->amo_deferred) {
    q->amo_deferred = 0;
    log_push(&lines[q->index], port, 0, data_id);
    noncaching_io_line(port, q, &lines[q->index], ANS_DATA, data_id, 1);
  } else if (!ihn_io_hook_touched(q->index) && !same_value(&lines[q->index], data_id, q->amo_before))
    report("port %d txn %d ATOMIC line 0x%llx: old line holds value %u, the line's value before "
           "the atomic is %u",
           port, txn, (unsigned long long)lines[q->index].line, data_id, q->amo_before);
  if (q->amo_err_wait) {
    line_t *l = &lines[q->index];
    unsigned char image[64];
    q->amo_err_wait = 0;
    if (q->data_err) return;
    if (!image_of(l, q->amo_before, image)) {
      report("line 0x%llx: no image of value %u", (unsigned long long)l->line, q->amo_before);
      return;
    }
    amo_apply(port, txn, q, image);
    cover_snoop_data(port, txn, l, q);
    write_value(l, port, image_register(l, image));
  }
}

static int match_request(int port, req_t *q, line_t *l, const int *seen, int answer,
                         int native_state, prediction_t *chosen, unsigned *evicts_first);

/* COMP of a maintenance request. It carries no home tag, so a request not yet placed takes the
   group of snoops to its line that matches it, or none. */
/* A snoop of the group was answered before its tracker's last answer */
static int group_moved_on(int index, int htag) {
  int i;
  for (i = 0; i < snoops_len; i++)
    if (!snoops[i].taken && snoops[i].index == index && snoops[i].htag == htag &&
        snoops[i].epoch < htag_epoch[htag])
      return 1;
  return 0;
}

static void maintenance_comp(int port, int txn, req_t *q, int memory_known, unsigned memory_id) {
  line_t *l = &lines[q->index];
  int groups[64], ngroups = 0, g, i, seen[MAX_PORTS], placed = 0, later = 0, pass;
  unsigned evicts;
  prediction_t pr;
  if (!q->serialized) {
    for (i = 0; i < snoops_len && ngroups < 64; i++) {
      int k, known = 0;
      if (snoops[i].taken || snoops[i].index != q->index) continue;
      for (k = 0; k < ngroups; k++)
        if (groups[k] == snoops[i].htag) known = 1;
      if (!known) groups[ngroups++] = snoops[i].htag;
    }
    /* A group whose tracker has answered another request since is no caching request's own,
       because a tracker serves one request at a time and sends its snoops before its answer,
       so such groups are tried first */
    for (pass = 0; pass < 2; pass++)
      for (g = 0; g < ngroups && !placed; g++) {
        if (group_moved_on(q->index, groups[g]) != !pass) continue;
        group_seen(q->index, groups[g], seen);
        if (group_fits(q, q->index, groups[g]) &&
            match_request(port, q, l, seen, ANS_COMP, 0, &pr, &evicts)) {
          place_maintenance(port, txn, groups[g], next_token++);
          placed = 1;
        }
      }
    /* none of its own: another maintenance request or a back-invalidation came first */
    for (g = 0; g < ngroups && !placed; g++) {
      for (i = 0; i < MAX_PORTS; i++) seen[i] = -1;
      if (!match_request(port, q, l, seen, ANS_COMP, 0, &pr, &evicts) &&
          group_seen(q->index, groups[g], seen))
        claim_group(q->index, groups[g], 2);
    }
    if (!placed) place_maintenance(port, txn, -1, next_token++);
  }
  if (memory_known && memory_id != q->memory_expect) {
    for (i = q->memory_mark; i < l->history_len; i++)
      if (l->history[i] == memory_id) later = 1;
    if (!later)
      report("port %d txn %d %s line 0x%llx: memory holds value %u at COMP, expected %u%s", port,
             txn, op_name[q->op], (unsigned long long)l->line, memory_id, q->memory_expect,
             q->snoop_data && q->snoop_dirty ? " (the dirty snoop data)" : "");
  }
  q->valid = 0;
}

/* GO and COMP of the non-caching flows; returns 1 when the request is one of them */
static int noncaching_rsp(int port, int txn, req_t *q, int kind, int htag) {
  switch (q->op) {
    case OP_WRITE_FULL:
    case OP_WRITE_PARTIAL:
      if (kind == RSPO_GO) {
        if (q->got_go) report("port %d txn %d: second go-ahead", port, txn);
        q->got_go = 1;
        serialize(port, txn, htag, ANS_GO, 0, 0, 0);
      } else {
        if (!q->got_go) report("port %d txn %d %s: completion before its go-ahead", port, txn, op_name[q->op]);
        q->valid = 0;
      }
      return 1;
    case OP_ATOMIC:
      if (kind == RSPO_GO) {
        if (q->got_go) report("port %d txn %d: second go-ahead", port, txn);
        q->got_go = 1;
        if (!q->serialized) serialize(port, txn, htag, ANS_DATA, grant_native(port, ST_I), 0, 0);
      } else {
        /* GO may pass the old line, but COMP waits for the old line's COMP_ACK */
        if (!q->got_go) report("port %d txn %d ATOMIC: completion before its go-ahead", port, txn);
        if (!q->got_data) report("port %d txn %d ATOMIC: completion before its old line", port, txn);
        if (q->got_comp) report("port %d txn %d ATOMIC: second completion", port, txn);
        q->got_comp = 1;
        if (q->got_data) q->valid = 0;
      }
      return 1;
    case OP_CLEAN_SHARED:
    case OP_CLEAN_INVALID:
    case OP_MAKE_INVALID:
      if (kind == RSPO_GO) report("port %d txn %d: go-ahead for %s", port, txn, op_name[q->op]);
      else maintenance_comp(port, txn, q, 0, 0);
      return 1;
    default:
      return 0;
  }
}

static void noncaching_reset(req_t *q) {
  q->write_id = 0;
  q->write_mask = 0;
  q->amo = q->amo_size = q->amo_offset = 0;
  q->operand = 0;
  q->snoop_data = q->snoop_dirty = 0;
  q->snoop_id = 0;
  q->got_data = q->got_go = 0;
  q->got_comp = 0;
  q->amo_deferred = 0;
  q->data_err = 0;
  q->amo_err_wait = 0;
}

void ihn_model_write_args(int port, int txn, unsigned id, unsigned long long mask) {
  reqs[port][txn].write_id = id;
  reqs[port][txn].write_mask = mask;
}

void ihn_model_amo_args(int port, int txn, int amo, int size, int offset, unsigned long long operand) {
  req_t *q = &reqs[port][txn];
  q->amo = amo;
  q->amo_size = size;
  q->amo_offset = offset;
  q->operand = operand;
  if ((size != 2 && size != 3) || offset < 0 || offset > 63 || offset % (1 << size))
    report("port %d txn %d: atomic of size %d at offset %d", port, txn, size, offset);
}

/* COMP of a maintenance request, with the memory value seen at that moment */
int ihn_model_comp(int port, int txn, unsigned memory_id, long long cycle) {
  req_t *q = &reqs[port][txn];
  int before = errors;
  now = cycle;
  if (!q->valid) {
    report("port %d: completion for txn %d, which is not outstanding", port, txn);
    return errors - before;
  }
  if (q->op != OP_CLEAN_SHARED && q->op != OP_CLEAN_INVALID && q->op != OP_MAKE_INVALID) {
    report("port %d txn %d: memory check of a %s", port, txn, op_name[q->op]);
    return errors - before;
  }
  maintenance_comp(port, txn, q, 1, memory_id);
  return errors - before;
}

/* Value id of a line image: its data pattern or a merged value the model computed. The
   image comes in as eight 64-bit words, because wide vectors do not pass over DPI alike in
   every simulator. */
static unsigned char staged_image[64];

void ihn_model_image_word(int word, unsigned long long value) {
  int byte;
  for (byte = 0; byte < 8; byte++) staged_image[8 * (word & 7) + byte] = (unsigned char)(value >> (8 * byte));
}

unsigned ihn_model_line_id(int index) { return image_lookup(&lines[index], staged_image); }

/* Image of a merged or atomic value of the caching ports, for the byte-level check */
int ihn_model_value_image(int index, unsigned id, unsigned char *out) {
  if (id < DERIVED_ID_BASE || (id & IO_VALUE_BIT)) return 0;
  return image_of(&lines[index], id, out);
}

/* One 64-bit word of a line value, for a cluster model that holds a merged or atomic result */
unsigned long long ihn_model_value_word(int index, unsigned id, int word) {
  unsigned char image[64];
  uint64_t value = 0;
  int byte;
  if (!image_of(&lines[index], id, image)) {
    report("line 0x%llx: a cluster holds value %u, whose image the model does not know",
           (unsigned long long)lines[index].line, id);
    return 0;
  }
  for (byte = 0; byte < 8; byte++) value |= (uint64_t)image[8 * (word & 7) + byte] << (8 * byte);
  return value;
}

/* Operand bytes of a line value, for tests that print or check one */
unsigned long long ihn_model_operand(int index, unsigned id, int size, int offset) {
  unsigned char image[64];
  uint64_t value = 0;
  int byte;
  if (!image_of(&lines[index], id, image)) return 0;
  for (byte = 0; byte < (size == 3 ? 8 : 4); byte++) value |= (uint64_t)image[offset + byte] << (8 * byte);
  return value;
}

/* SERIALIZATION OF ONE REQUEST, at the first message that answers it */

/* Tries every placement of uncertain EVICTs and domain changes; returns 1 on a match */
static int match_request(int port, req_t *q, line_t *l, const int *seen, int answer,
                         int native_state, prediction_t *chosen, unsigned *evicts_first) {
  int lost_set = set_lost(l->line);
  unsigned pending = l->evict_pending & ~(1u << port);
  unsigned maybe = domain_maybe() & (lost_set ? ~0u : l->presence) & ~(1u << port);
  int bits[MAX_PORTS], nbits = 0, i, p;
  char why[512];
  for (p = 0; p < num_cports; p++)
    if (((pending | maybe) >> p) & 1) bits[nbits++] = p;
  for (i = 0; i < (1 << nbits); i++) {
    int st = l->state, b, lost = 0, ok;
    unsigned pr_presence = l->presence, d = domain_sure() | l->late_exit, first = 0;
    prediction_t pr;
    if ((l->evict_pending >> port) & 1) {
      /* the requester's own earlier EVICT completed before it sent this request */
      remove_holder(&st, &pr_presence, port, &lost);
      first |= 1u << port;
    }
    for (b = 0; b < nbits; b++) {
      if (!((i >> b) & 1)) continue;
      if ((pending >> bits[b]) & 1) {
        remove_holder(&st, &pr_presence, bits[b], &lost);
        first |= 1u << bits[b];
      } else {
        d |= 1u << bits[b];
      }
    }
    predict(q->op, port, st, pr_presence, d, lost_set, &pr);
    pr.optional |= link_lost & d;
    ok = (answer < 0 || pr.answer == answer) && !compare_snoops(&pr, seen, why);
    if (ok && (answer == ANS_DATA || answer == ANS_DATALESS))
      ok = native_state == grant_native(port, pr.grant);
    if (ok) {
      *chosen = pr;
      *evicts_first = first;
      if (nbits) count_evict_orders++;
      return 1;
    }
  }
  return 0;
}

/* The snoops seen would be a back-invalidation of the line with this entry */
static int looks_like_victim(const line_t *l, const int *seen) {
  prediction_t pr;
  char why[512];
  if (l->state == ST_I) return 0;
  clear_snoops(&pr);
  add_snoops(&pr, l->presence & (domain_sure() | domain_maybe() | l->late_exit),
             l->state == ST_S ? SNP_INVALID : SNP_UNIQUE);
  pr.optional = (l->presence & domain_maybe()) | l->evict_pending;
  return !compare_snoops(&pr, seen, why);
}

/* Snoops of one home tag to one line that no request has taken, the first at each port */
static int group_seen(int index, int htag, int *seen) {
  int i, p, n = 0;
  for (p = 0; p < MAX_PORTS; p++) seen[p] = -1;
  for (i = 0; i < snoops_len; i++) {
    snoop_t *s = &snoops[i];
    if (s->taken || s->index != index || s->htag != htag || seen[s->port] >= 0) continue;
    seen[s->port] = s->native;
    n++;
  }
  return n;
}

/* Marks that group as taken by the request under the token, and notes its snoop data. A
   request that is answered takes the last snoop at each port: every snoop of its line that
   was answered before it belongs to it or to an earlier request of the line, because a line
   is pending until its request has its comp-ack and every snoop answered. A request placed
   later (a maintenance request at its COMP) takes the first. */
static void take_group(req_t *q, int index, int htag, int token, int *seen, int last) {
  int i, p, pick[MAX_PORTS];
  for (p = 0; p < MAX_PORTS; p++) seen[p] = pick[p] = -1;
  q->snoop_data = q->snoop_dirty = 0;
  q->snoop_id = 0;
  if (htag < 0) return;
  for (i = 0; i < snoops_len; i++) {
    snoop_t *s = &snoops[i];
    if (s->taken || s->index != index || s->htag != htag) continue;
    if (pick[s->port] < 0 || (last && s->cycle >= snoops[pick[s->port]].cycle)) pick[s->port] = i;
  }
  for (p = 0; p < MAX_PORTS; p++) {
    snoop_t *s;
    if (pick[p] < 0) continue;
    s = &snoops[pick[p]];
    seen[s->port] = s->native;
    s->taken = token;
    if (s->data) {
      q->snoop_data = 1;
      q->snoop_dirty |= s->dirty;
      q->snoop_id = s->id;
    }
  }
}

static void untake(int token) {
  int i;
  for (i = 0; i < snoops_len; i++)
    if (snoops[i].taken == token) snoops[i].taken = 0;
}

static void drop_taken(void) {
  int i, p;
  for (i = 0, p = 0; i < snoops_len; i++)
    if (!snoops[i].taken) snoops[p++] = snoops[i];
  snoops_len = p;
}

/* Snoops that a request can own: answered after it was last sent, with no retry pending */
static int group_fits(const req_t *m, int index, int htag) {
  int i;
  if (m->last_send < 0 || m->retry_wait) return 0;
  for (i = 0; i < snoops_len; i++)
    if (!snoops[i].taken && snoops[i].index == index && snoops[i].htag == htag &&
        snoops[i].cycle < m->last_send)
      return 0;
  return 1;
}

/* DROPPED REQUESTS
   Ties the snoops of one home tag to a line (only those answered before the cycle before) to a
   request of the line that was dropped with its port's link. They must have been answered
   after the request was last sent and before its port's link came up again, by the tracker of
   the line's slice, and be exactly the snoops of the request's row on the present entry. The
   entry then takes the row's write, less the dropped port, which the exit sweep of the loss
   removed after the lookup. Returns 1 when a request took the snoops. */
static int dropped_place(int index, int htag, long long before) {
  line_t *l = &lines[index];
  int seen[MAX_PORTS], i, d, p, lost;
  unsigned evicts;
  prediction_t pr;
  req_t fake;
  char pres[64];
  if (htag < 0 || (htag >> 6) != slice_of(l->line)) return 0;
  for (d = 0; d < dropped_len; d++) {
    dropped_t *x = &dropped[d];
    int fits = 1, any = 0;
    if (!x->open || x->index != index) continue;
    for (p = 0; p < MAX_PORTS; p++) seen[p] = -1;
    for (i = 0; i < snoops_len; i++) {
      snoop_t *s = &snoops[i];
      if (s->taken || s->index != index || s->htag != htag || s->cycle >= before) continue;
      if (s->cycle < x->last_send || (x->link_up >= 0 && s->cycle >= x->link_up)) fits = 0;
      if (seen[s->port] < 0) seen[s->port] = s->native;
      any = 1;
    }
    if (!fits || !any) continue;
    memset(&fake, 0, sizeof(fake));
    fake.op = x->op;
    fake.index = index;
    if (!match_request(x->port, &fake, l, seen, -1, 0, &pr, &evicts)) continue;

    for (i = 0, p = 0; i < snoops_len; i++)
      if (snoops[i].taken || snoops[i].index != index || snoops[i].htag != htag ||
          snoops[i].cycle >= before)
        snoops[p++] = snoops[i];
    snoops_len = p;
    for (p = 0; p < num_cports; p++)
      if ((evicts >> p) & 1) {
        lost = 0;
        remove_holder(&l->state, &l->presence, p, &lost);
        l->evict_pending &= ~(1u << p);
      }
    l->state = pr.state;
    l->presence = pr.presence;
    if ((l->presence >> x->port) & 1) {
      lost = 0;
      remove_holder(&l->state, &l->presence, x->port, &lost);
    }
    sweep_late_exit(l);
    x->open = 0;
    count_dropped_placed++;
    if (verbose) {
      describe_presence(l->presence, pres);
      printf("model %lld: dropped port %d %s line 0x%llx takes the snoops of htag 0x%x -> "
             "entry %s {%s}\n",
             now, x->port, op_name[x->op & 15], (unsigned long long)l->line, htag,
             state_name[l->state], pres);
    }
    io_note_line(index);
    return 1;
  }
  return 0;
}

/* A request of the group's tracker, just before or after it, lies in the set of its line */
static int victim_set_seen(int index, int htag) {
  int i;
  for (i = 0; i < snoops_len; i++) {
    snoop_t *s = &snoops[i];
    if (s->taken || s->index != index || s->htag != htag) continue;
    if (s->line_before >= 0 && s->line_before != index &&
        set_of(lines[s->line_before].line) == set_of(lines[index].line))
      return 1;
    if (s->line_after >= 0 && s->line_after != index &&
        set_of(lines[s->line_after].line) == set_of(lines[index].line))
      return 1;
    return 0;
  }
  return 0;
}

/* Snoops that no later request owns: a back-invalidation, or the snoops of a dropped request.
   Snoops that would also make a back-invalidation (those of a read of a line an MEI port owns,
   or of a read unique) go to a dropped request that fits them unless a request of their
   tracker lies in the line's set. */
static void finish_group(int index, int htag, int set_check) {
  int seen[MAX_PORTS];
  group_seen(index, htag, seen);
  if ((!looks_like_victim(&lines[index], seen) || !victim_set_seen(index, htag)) &&
      dropped_place(index, htag, LLONG_MAX))
    return;
  finish_victim(index, htag, set_check);
}

static int is_maintenance(int op) {
  return op == OP_CLEAN_SHARED || op == OP_CLEAN_INVALID || op == OP_MAKE_INVALID;
}

/* Oldest maintenance request to the line that is outstanding and not yet placed, after skip */
static req_t *open_maintenance(int index, const req_t *skip, int *port, int *txn) {
  req_t *best = NULL;
  int p, t;
  for (p = 0; p < MAX_PORTS; p++)
    for (t = 0; t < NUM_TXN; t++) {
      req_t *m = &reqs[p][t];
      if (!m->valid || m->serialized || !is_maintenance(m->op) || m->index != index) continue;
      if (skip && m == skip) continue;
      if (skip && (m->issue < skip->issue || (m->issue == skip->issue && m < skip))) continue;
      if (!best || m->issue < best->issue || (m->issue == best->issue && m < best)) {
        best = m;
        *port = p;
        *txn = t;
      }
    }
  return best;
}

/* Places a maintenance request in its line's order, with the snoops of home tag htag (or none).
   Its COMP carries no home tag, so the snoops are tied to it by home tag and line when a later
   request to the line is answered or when the COMP arrives, whichever comes first. */
static void place_maintenance(int port, int txn, int htag, int token);

/* Snoops of an earlier request of the line: a maintenance request that they match is placed
   with them. Snoops that a back-invalidation would also explain are taken as one, because the
   two leave the same entry and memory, and the maintenance request then finds no entry. */
static void claim_group(int index, int htag, int set_check) {
  int seen[MAX_PORTS], port = 0, txn = 0, victim;
  unsigned evicts;
  prediction_t pr;
  req_t *m = NULL;
  group_seen(index, htag, seen);
  victim = looks_like_victim(&lines[index], seen);
  while ((m = open_maintenance(index, m, &port, &txn)) != NULL) {
    if (!group_fits(m, index, htag) ||
        !match_request(port, m, &lines[index], seen, ANS_COMP, 0, &pr, &evicts))
      continue;
    if (!victim) {
      place_maintenance(port, txn, htag, next_token++);
      return;
    }
    finish_victim(index, htag, 0);
    return;
  }
  finish_group(index, htag, set_check);
}

static int serialize_core(int port, int txn, int htag, int answer, int native_state,
                          unsigned data_id, int data_ok, int placing, int token);

/* I/O LINE REQUESTS
   The line requests of the I/O bridges are not seen at any port, so the testbench names each one
   when its burst is accepted and again when the burst is answered. Their snoops carry the home
   tag of a tracker that no answer ever names, so a snoop is tied to an I/O request by its line and
   kind, and the request is placed in its line's order once its snoops are in. Placing one
   leaves the home tag's line and count of requests alone: an I/O request takes no victim, and
   it is often placed after the next request of its tracker has had snoops answered. */
#define MAX_IO_REQS 1024
enum { IO_WRITE_FULL = 6, IO_WRITE_PARTIAL = 7 };

typedef struct {
  int valid;
  int ioport, index, op;
  long long order;
  long long accepted;   /* cycle its burst was accepted */
  long long answered;   /* cycle its burst was answered */
  int htag;             /* tracker of its snoops, or -1 before the first */
  int placed;
  int open;             /* placed, and a late snoop of an entering or leaving port may follow */
  int done;             /* the burst was answered, the request is judged at the next entry change */
  int nosnoop;          /* the line's entry allowed a lookup without snoops while it was out */
  int went_first;       /* its snoops also fit a caching request that took them, after it */
  unsigned optional;
  int seen[MAX_PORTS];
  snoop_t snoop[MAX_PORTS];
  int snoops_held;
} io_req_t;

static io_req_t io_reqs[MAX_IO_REQS];
static int io_after_answer; /* a caching request of the line has had its answer */
static int io_claim_off;    /* the list holds a caching request's own snoops of the line */
static long long io_order, count_io_placed;

/* Snoops and filter write of an I/O line request, from the flow tables */
static void io_predict(int op, const line_t *l, prediction_t *pr) {
  unsigned sure = domain_sure() | l->late_exit, maybe = domain_maybe();
  int miss_lost = l->state == ST_I && set_lost(l->line);
  unsigned targets = miss_lost ? sure | maybe : l->state == ST_I ? 0 : l->presence & (sure | maybe);
  int owned = miss_lost || l->state == ST_UC || l->state == ST_UD;
  int canon = -1;
  clear_snoops(pr);
  pr->answer = ANS_DATA;
  pr->grant = ST_I;
  pr->state = l->state;
  pr->presence = l->presence;
  pr->lost_race = 0;
  switch (op) {
    case OP_READ_ONCE: canon = owned ? SNP_CLEAN : -1; break;
    case IO_WRITE_FULL: canon = SNP_INVALID; break;
    case IO_WRITE_PARTIAL: canon = owned ? SNP_UNIQUE : SNP_INVALID; break;
    default: break;
  }
  if (canon >= 0) add_snoops(pr, targets, canon);
  pr->optional = targets & (maybe | l->evict_pending);
  if (op != OP_READ_ONCE) {
    pr->state = ST_I;
    pr->presence = 0;
  }
}

static int io_expects_snoops(const io_req_t *k) {
  prediction_t pr;
  int p;
  io_predict(k->op, &lines[k->index], &pr);
  for (p = 0; p < num_cports; p++)
    if (pr.canon[p] >= 0 && !((pr.optional >> p) & 1)) return 1;
  return 0;
}

/* A caching request of the line has not had its answer yet, so a snoop may be its own */
static int caching_pending(int index) {
  int p, t;
  for (p = 0; p < num_cports; p++)
    for (t = 0; t < NUM_TXN; t++)
      if (reqs[p][t].valid && !reqs[p][t].serialized && reqs[p][t].index == index &&
          reqs[p][t].op != OP_EVICT)
        return 1;
  return 0;
}

/* A caching request of the line, last sent before cycle and not answered yet, may own a snoop
   answered in that cycle */
static int caching_sent_before(int index, long long cycle) {
  int p, t;
  for (p = 0; p < num_cports; p++)
    for (t = 0; t < NUM_TXN; t++)
      if (reqs[p][t].valid && !reqs[p][t].serialized && !reqs[p][t].retry_wait &&
          reqs[p][t].index == index && reqs[p][t].op != OP_EVICT && reqs[p][t].last_send >= 0 &&
          reqs[p][t].last_send < cycle)
        return 1;
  return 0;
}

static void io_note_line(int index);

/* Places request k in its line's order with the snoops tied to it */
static void io_claim_held(io_req_t *k);

static int io_take_snoop(const snoop_t *s);
static void io_place(io_req_t *k);

static long long io_first_snoop(const io_req_t *k) {
  long long first = -1;
  int i;
  for (i = 0; i < k->snoops_held; i++)
    if (first < 0 || k->snoop[i].cycle < first) first = k->snoop[i].cycle;
  return first;
}

/* Snoops of the line that were answered before the request's first own snoop belong to earlier
   requests of the line, because a line is pending until every snoop of its request is
   answered. Another I/O request of the line that already holds such a snoop is placed first,
   oldest snoop first, as are those that snoops waiting in the list bind to. */
static void io_place_earlier(io_req_t *k) {
  long long first = io_first_snoop(k);
  int i, j, moved;
  if (first < 0) return;
  do {
    io_req_t *earliest = NULL;
    long long when = first;
    for (j = 0; j < MAX_IO_REQS; j++) {
      io_req_t *c = &io_reqs[j];
      long long start;
      if (c == k || !c->valid || c->placed || c->htag < 0 || c->index != k->index) continue;
      start = io_first_snoop(c);
      if (start >= 0 && start < when) {
        earliest = c;
        when = start;
      }
    }
    if (!earliest) break;
    io_place(earliest);
  } while (1);
  do {
    moved = 0;
    for (i = 0; i < snoops_len && !moved; i++) {
      snoop_t s = snoops[i];
      int saved = io_after_answer;
      if (s.taken || s.index != k->index || s.cycle >= first) continue;
      for (j = i; j + 1 < snoops_len; j++) snoops[j] = snoops[j + 1];
      snoops_len--;
      io_after_answer = 1;
      if (io_take_snoop(&s)) {
        moved = 1;
        for (j = 0; j < MAX_IO_REQS; j++)
          if (&io_reqs[j] != k && io_reqs[j].valid && !io_reqs[j].placed &&
              io_reqs[j].htag == s.htag && io_reqs[j].index == k->index)
            io_place(&io_reqs[j]);
      } else {
        /* back where it was, for a maintenance request or a back-invalidation */
        snoops_len++;
        for (j = snoops_len - 1; j > i; j--) snoops[j] = snoops[j - 1];
        snoops[i] = s;
      }
      io_after_answer = saved;
    }
  } while (moved);
}

/* Snoops of the line answered before the request's own, or of its tracker when it has none,
   that a request dropped with its link can own are placed with it on the entry as it is now,
   before this request's write changes the entry. Left in the list, the next request of their
   tracker would take them for a back-invalidation. */
static void io_place_dropped(io_req_t *k) {
  long long first = io_first_snoop(k);
  int i, d, again;
  do {
    again = 0;
    for (d = 0; d < dropped_len; d++)
      if (dropped[d].open && dropped[d].index == k->index) break;
    if (d == dropped_len) return;
    for (i = 0; i < snoops_len && !again; i++) {
      const snoop_t *s = &snoops[i];
      if (s->taken || s->index != k->index) continue;
      if (first >= 0 ? s->cycle >= first : (k->htag < 0 || s->htag != k->htag)) continue;
      again = dropped_place(k->index, s->htag, first >= 0 ? first : LLONG_MAX);
    }
  } while (again);
}

static void io_place(io_req_t *k) {
  line_t *l = &lines[k->index];
  prediction_t pr;
  char why[512], pres[64];
  if (k->htag >= 0 && !io_claim_off) io_claim_held(k);
  io_place_earlier(k);
  io_place_dropped(k);
  io_predict(k->op, l, &pr);
  count_io_placed++;
  if (compare_snoops(&pr, k->seen, why)) {
    describe_presence(l->presence, pres);
    report("I/O port %d %s line 0x%llx htag 0x%x, entry %s {%s}:%s", k->ioport, op_name[k->op],
           (unsigned long long)l->line, k->htag, state_name[l->state], pres, why);
  }
  if (verbose) {
    describe_presence(pr.presence, pres);
    printf("model %lld: I/O port %d %s line 0x%llx htag 0x%x -> entry %s {%s}\n", now, k->ioport,
           op_name[k->op], (unsigned long long)l->line, k->htag, state_name[pr.state], pres);
  }
  if (k->op != OP_READ_ONCE) {
    l->state = ST_I;
    l->presence = 0;
    l->evict_pending = 0;
    l->late_exit = 0;
  }
  k->placed = 1;
  k->open = pr.optional != 0;
  k->optional = pr.optional;
  io_note_line(k->index);
}

static void io_release(io_req_t *k) {
  if (verbose)
    printf("model %lld: I/O request %d released (placed %d, no snoop needed %d)\n", now,
           (int)(k - io_reqs), k->placed, k->nosnoop);
  memset(k, 0, sizeof(*k));
}

/* Snoops taken out of the list by io_take_held and not yet handed on */
static const snoop_t *io_held;
static int io_held_len;

/* A snoop of the line waits in the list for the answer of a caching request, or among the
   snoops taken out of it that are not yet handed on, and its kind is one that the I/O request
   sends to that port on some entry */
static int io_snoop_fits(const io_req_t *k, const snoop_t *s) {
  if (s->taken || s->index != k->index || s->htag < 0) return 0;
  if (k->op == OP_READ_ONCE && snoop_native(s->port, SNP_CLEAN) == s->native) return 1;
  if (k->op != OP_READ_ONCE && snoop_native(s->port, SNP_INVALID) == s->native) return 1;
  if (k->op == IO_WRITE_PARTIAL && snoop_native(s->port, SNP_UNIQUE) == s->native) return 1;
  return 0;
}

static int io_snoop_waits(const io_req_t *k) {
  int i;
  for (i = 0; i < snoops_len; i++)
    if (io_snoop_fits(k, &snoops[i])) return 1;
  for (i = 0; i < io_held_len; i++)
    if (io_snoop_fits(k, &io_held[i])) return 1;
  return 0;
}

/* An unbound request whose burst was answered passes once the entry allowed no snoops, unless
   a snoop that may be its own still waits for a caching answer */
static void io_note_line(int index) {
  int i;
  for (i = 0; i < MAX_IO_REQS; i++) {
    io_req_t *k = &io_reqs[i];
    if (!k->valid || k->index != index || k->htag >= 0 || k->placed) continue;
    if (!io_expects_snoops(k)) k->nosnoop = 1;
    if (k->done && (k->nosnoop || k->went_first) && !io_snoop_waits(k)) io_release(k);
  }
}

static io_req_t *io_bound(int htag) {
  int i;
  for (i = 0; i < MAX_IO_REQS; i++)
    if (io_reqs[i].valid && io_reqs[i].htag == htag && (!io_reqs[i].placed || io_reqs[i].open))
      return &io_reqs[i];
  return NULL;
}

/* Closes the binding of a tracker that has moved on to another request */
static void io_tracker_moves(io_req_t *k) {
  if (!k->placed) io_place(k);
  k->open = 0;
  if (k->done) io_release(k);
}

static void io_add_snoop(io_req_t *k, const snoop_t *s) {
  k->seen[s->port] = s->native;
  k->snoop[k->snoops_held++] = *s;
}

static int io_all_in(const io_req_t *k) {
  prediction_t pr;
  int p;
  io_predict(k->op, &lines[k->index], &pr);
  for (p = 0; p < num_cports; p++)
    if (pr.canon[p] >= 0 && !((pr.optional >> p) & 1) && k->seen[p] < 0) return 0;
  return 1;
}

/* Order of two unbound requests for a snoop of their line and kind. Two bridges serve their
   requests of one line in any order, so the oldest request need not be the one snooped. A
   request whose burst was answered can take no snoop answered later, so it goes first,
   earliest answer first. */
static int io_bind_before(const io_req_t *a, const io_req_t *b) {
  if (a->done != b->done) return a->done;
  if (a->done && a->answered != b->answered) return a->answered < b->answered;
  return a->order < b->order;
}

/* A snoop answer: 1 when it belongs to an I/O line request */
static int io_take_snoop(const snoop_t *s) {
  io_req_t *k = io_bound(s->htag), *pick = NULL;
  prediction_t pr;
  int i;

  /* while a caching request of the line waits for its answer the snoop may be its own, so it
     is judged at that answer */
  if (!io_after_answer && caching_pending(s->index)) return 0;
  /* a snoop answered before the request's burst was accepted belongs to an earlier request */
  if (k && k->index == s->index && s->cycle < k->accepted) return 0;
  if (k && k->index == s->index && k->seen[s->port] < 0) {
    if (k->placed && !((k->optional >> s->port) & 1)) {
      io_tracker_moves(k);
    } else {
      io_add_snoop(k, s);
      if (!k->placed && io_all_in(k) && !caching_pending(k->index)) io_place(k);
      return 1;
    }
  } else if (k && s->cycle > io_first_snoop(k)) {
    /* a snoop answered before the request's first one is an older request's of the tracker,
       and says nothing of the tracker moving on */
    io_tracker_moves(k);
  }

  /* the request of the line that would send this snoop and has the least time left for it */
  for (i = 0; i < MAX_IO_REQS; i++) {
    io_req_t *c = &io_reqs[i];
    if (!c->valid || c->placed || c->htag >= 0 || c->index != s->index) continue;
    if (s->cycle < c->accepted || (c->done && s->cycle > c->answered)) continue;
    io_predict(c->op, &lines[c->index], &pr);
    if (pr.canon[s->port] < 0 || snoop_native(s->port, pr.canon[s->port]) != s->native) continue;
    if (!pick || io_bind_before(c, pick)) pick = c;
  }
  if (!pick) return 0;
  if (verbose)
    printf("model %lld: I/O request %d bound to htag 0x%x\n", now, (int)(pick - io_reqs), s->htag);
  pick->htag = s->htag;
  io_add_snoop(pick, s);
  if (io_all_in(pick) && !caching_pending(pick->index)) io_place(pick);
  return 1;
}

static void io_unbind(io_req_t *k) {
  int i;
  for (i = 0; i < k->snoops_held; i++) {
    if (snoops_len == snoops_cap) {
      snoops_cap = snoops_cap ? 2 * snoops_cap : 64;
      snoops = (snoop_t *)realloc(snoops, sizeof(snoop_t) * snoops_cap);
    }
    snoops[snoops_len++] = k->snoop[i];
  }
  k->htag = -1;
  k->snoops_held = 0;
  for (i = 0; i < MAX_PORTS; i++) k->seen[i] = -1;
}

/* Snoops of a bound request's home tag and line that waited in the list for a caching answer */
static void io_claim_held(io_req_t *k) {
  int i, p;
  for (i = 0, p = 0; i < snoops_len; i++) {
    if (!snoops[i].taken && snoops[i].htag == k->htag && snoops[i].index == k->index &&
        k->seen[snoops[i].port] < 0 && snoops[i].cycle >= k->accepted) {
      io_add_snoop(k, &snoops[i]);
      continue;
    }
    snoops[p++] = snoops[i];
  }
  snoops_len = p;
}

static void snoop_append(const snoop_t *s) {
  if (snoops_len == snoops_cap) {
    snoops_cap = snoops_cap ? 2 * snoops_cap : 64;
    snoops = (snoop_t *)realloc(snoops, sizeof(snoop_t) * snoops_cap);
  }
  snoops[snoops_len++] = *s;
}

/* Snoops that waited for a caching answer and are not the own snoops of that request (tracker
   htag, line index, last sent in cycle sent): those of the line from other trackers, those of
   the tracker to other lines, those of the tracker and line that an answer of the same port
   follows, and those of the tracker and line answered before the request was last sent. They
   are taken out of the list first, because placing a request pulls its own snoops from it. */
static void io_take_held(int htag, int index, long long sent) {
  snoop_t *held, s;
  int i, j, p, n = 0;
  held = (snoop_t *)malloc(sizeof(snoop_t) * (size_t)(snoops_len + 1));
  for (i = 0, p = 0; i < snoops_len; i++) {
    int later = 0;
    if (snoops[i].htag == htag && snoops[i].index == index)
      for (j = i + 1; j < snoops_len; j++)
        if (!snoops[j].taken && snoops[j].htag == htag && snoops[j].index == index &&
            snoops[j].port == snoops[i].port)
          later = 1;
    if (!snoops[i].taken && snoops[i].htag == htag && snoops[i].index == index &&
        snoops[i].cycle < sent) {
      later = 1;
      count_before_send++;
    }
    if (!snoops[i].taken && snoops[i].htag >= 0 &&
        ((snoops[i].index == index) != (snoops[i].htag == htag) || later))
      held[n++] = snoops[i];
    else
      snoops[p++] = snoops[i];
  }
  snoops_len = p;

  /* Hand them on in the order they were answered. Placing a request first places the requests
     of its line whose snoops came earlier, and it finds those only among snoops already handed
     on, while the list itself is not kept in answer order. */
  for (i = 1; i < n; i++) {
    s = held[i];
    for (j = i; j > 0 && held[j - 1].cycle > s.cycle; j--) held[j] = held[j - 1];
    held[j] = s;
  }
  io_after_answer = 1;
  /* a request released while the snoops behind this one are out of the list would lose them */
  for (i = 0; i < n; i++) {
    io_held = &held[i + 1];
    io_held_len = n - i - 1;
    /* The tag may have been reused before this answer arrived, so a snoop of the tracker to
       another line stays with a caching request of that line that was waiting for it */
    if (held[i].htag == htag && held[i].index != index &&
        caching_sent_before(held[i].index, held[i].cycle))
      snoop_append(&held[i]);
    else if (!io_take_snoop(&held[i]))
      snoop_append(&held[i]);
  }
  io_held = NULL;
  io_held_len = 0;
  io_after_answer = 0;
  free(held);
}

/* Before a caching request of tracker htag on line index, last sent in cycle sent, is served:
   I/O requests that ran ahead of it on the line or on the tracker are placed first */
static void io_before_victims(int htag, int index, long long sent) {
  int i, j, newer;
  long long last_own = -1;
  io_take_held(htag, index, sent);
  for (i = 0; i < snoops_len; i++)
    if (!snoops[i].taken && snoops[i].htag == htag && snoops[i].index == index &&
        snoops[i].cycle > last_own)
      last_own = snoops[i].cycle;
  for (i = 0; i < MAX_IO_REQS; i++) {
    io_req_t *k = &io_reqs[i];
    if (!k->valid || k->htag < 0 || (k->placed && !k->open)) continue;
    /* An I/O request with a snoop after this request's own snoops came to the tracker after
       it, since the tag is reused before the old answer arrives, and may still snoop */
    newer = 0;
    for (j = 0; j < k->snoops_held; j++)
      if (last_own >= 0 && k->snoop[j].cycle > last_own) newer = 1;
    /* So is one that still lacks a snoop of its row. Had the tracker served it first, every
       snoop of it would have been answered before this request's lookup. */
    if (!k->placed && !io_all_in(k)) newer = 1;
    if (k->htag == htag && k->index != index && newer) continue;
    if (k->htag == htag && k->index != index) io_tracker_moves(k);
    else if (k->htag != htag && k->index == index && !k->placed) io_place(k);
  }
}

/* The snoops that a caching request and an I/O request of one line and tracker share belong to
   the caching request when its row matches them. The I/O request then stays open for snoops of
   its own, and passes at its answer without them, because it may have gone first. Only when the
   caching request's row needs the I/O request placed ahead of it is the I/O request placed. */
static void io_before_own(int port, req_t *q, int htag, int answer, int native_state) {
  io_req_t *k = io_bound(htag);
  line_t *l = &lines[q->index];
  prediction_t pr, chosen;
  char why[512];
  int seen_own[MAX_PORTS], seen_all[MAX_PORTS], p, i, ok_first = 0, ok_own, forced = 0;
  int state = l->state;
  unsigned presence = l->presence, evicts_first;
  if (!k || k->index != q->index) return;
  if (k->placed) {
    k->open = 0;
    if (k->done) io_release(k);
    return;
  }
  for (p = 0; p < MAX_PORTS; p++) seen_own[p] = -1;
  for (i = 0; i < snoops_len; i++)
    if (!snoops[i].taken && snoops[i].htag == htag && snoops[i].index == q->index &&
        seen_own[snoops[i].port] < 0)
      seen_own[snoops[i].port] = snoops[i].native;
  for (p = 0; p < MAX_PORTS; p++) seen_all[p] = seen_own[p] >= 0 ? seen_own[p] : k->seen[p];
  ok_own = match_request(port, q, l, seen_all, answer, native_state, &chosen, &evicts_first);
  io_predict(k->op, l, &pr);
  if (!compare_snoops(&pr, k->seen, why)) {
    l->state = pr.state;
    l->presence = pr.presence;
    ok_first = match_request(port, q, l, seen_own, answer, native_state, &chosen, &evicts_first);
    l->state = state;
    l->presence = presence;
  }
  /* a snoop of the I/O request at a port that a later snoop of the tracker and line also
     reached was answered before that one was sent, so the I/O request went first, as it did
     when its snoop came before the caching request was last sent */
  for (i = 0; i < k->snoops_held; i++) {
    if (q->last_send >= 0 && k->snoop[i].cycle < q->last_send) forced = 1;
    for (p = 0; p < snoops_len; p++)
      if (!snoops[p].taken && snoops[p].htag == htag && snoops[p].index == q->index &&
          snoops[p].port == k->snoop[i].port && snoops[p].cycle > k->snoop[i].cycle)
        forced = 1;
  }
  if (forced || (ok_first && !ok_own)) {
    io_claim_off = 1;
    io_place(k);
    io_claim_off = 0;
    k->open = 0;
    if (k->done) io_release(k);
    return;
  }
  io_unbind(k);
  if (ok_first) k->went_first = 1;
  io_note_line(k->index);
}

/* EVENTS FROM THE I/O MASTER MODELS */
int ihn_model_io_req(int ioport, int op, int index, long long cycle) {
  int i, p;
  now = cycle;
  for (i = 0; i < MAX_IO_REQS; i++)
    if (!io_reqs[i].valid) break;
  if (i == MAX_IO_REQS) {
    report("more than %d I/O line requests outstanding", MAX_IO_REQS);
    return -1;
  }
  io_reqs[i].valid = 1;
  io_reqs[i].ioport = ioport;
  io_reqs[i].op = op;
  io_reqs[i].index = index;
  io_reqs[i].order = io_order++;
  io_reqs[i].accepted = cycle;
  io_reqs[i].htag = -1;
  for (p = 0; p < MAX_PORTS; p++) io_reqs[i].seen[p] = -1;
  io_reqs[i].nosnoop = !io_expects_snoops(&io_reqs[i]);
  if (verbose)
    printf("model %lld: I/O request %d port %d %s line 0x%llx%s\n", cycle, i, ioport, op_name[op],
           (unsigned long long)lines[index].line, io_reqs[i].nosnoop ? ", no snoop needed" : "");
  return i;
}

/* Requests of one line and kind are told apart by nothing the model sees, and two bridges
   serve theirs in any order. A request answered without snoops takes over the placed snoops
   of another that is still outstanding and was outstanding when they were answered, so that
   a later snoop of the line still finds a request. It does so unless it could have needed
   none itself while the other could not, and the other must then find snoops of its own. */
static int io_swap(io_req_t *k) {
  int i, j, ok;
  for (i = 0; i < MAX_IO_REQS; i++) {
    io_req_t *other = &io_reqs[i], keep;
    if (other == k || !other->valid || other->index != k->index || other->op != k->op ||
        !other->placed || other->open || other->done || !other->snoops_held ||
        (k->nosnoop && !other->nosnoop))
      continue;
    for (j = 0, ok = 1; j < other->snoops_held; j++)
      if (other->snoop[j].cycle < k->accepted) ok = 0;
    if (!ok) continue;
    if (verbose)
      printf("model %lld: I/O request %d takes the snoops of I/O request %d\n", now,
             (int)(k - io_reqs), i);
    keep = *k;
    *k = *other;
    k->ioport = keep.ioport;
    k->order = keep.order;
    k->accepted = keep.accepted;
    k->nosnoop = keep.nosnoop;
    k->went_first = keep.went_first;
    other->htag = -1;
    other->placed = 0;
    other->open = 0;
    other->optional = 0;
    other->snoops_held = 0;
    for (j = 0; j < MAX_PORTS; j++) other->seen[j] = -1;
    return 1;
  }
  return 0;
}

/* The burst of the request was answered, so its snoops are all in */
int ihn_model_io_done(int handle, long long cycle) {
  io_req_t *k;
  int before = errors;
  now = cycle;
  if (handle < 0 || handle >= MAX_IO_REQS || !io_reqs[handle].valid) return 0;
  k = &io_reqs[handle];
  if (verbose)
    printf("model %lld: I/O request %d answered, line 0x%llx htag 0x%x placed %d\n", cycle, handle,
           (unsigned long long)lines[k->index].line, k->htag, k->placed);
  k->answered = cycle;
  if (k->placed) {
    if (!k->open) io_release(k);
    else k->done = 1;
  } else if (k->htag >= 0) {
    io_place(k);
    if (!k->open) io_release(k);
    else k->done = 1;
  } else if (io_swap(k)) {
    io_release(k);
  } else {
    k->done = 1;
    io_note_line(k->index);
  }
  return errors - before;
}

/* Quiet point: every I/O request is placed, and one that saw no snoops must have needed none */
static void io_settle(int victims_finished) {
  int i;
  char pres[64];
  if (!victims_finished)
    for (i = 0; i < MAX_IO_REQS; i++)
      if (io_reqs[i].valid && !io_reqs[i].placed) io_take_held(-1, io_reqs[i].index, -1);
  for (i = 0; i < MAX_IO_REQS; i++) {
    io_req_t *k = &io_reqs[i];
    line_t *l;
    if (!k->valid) continue;
    l = &lines[k->index];
    if (!victims_finished) {
      if (k->htag >= 0 && !k->placed) io_place(k);
      continue;
    }
    if (!k->done) continue;
    if (k->placed || k->nosnoop || k->went_first || !io_expects_snoops(k)) {
      io_release(k);
      continue;
    }
    describe_presence(l->presence, pres);
    report("I/O port %d %s line 0x%llx, entry %s {%s}: no snoop seen where the entry needs them",
           k->ioport, op_name[k->op], (unsigned long long)l->line, state_name[l->state], pres);
    io_release(k);
  }
}

static void io_reset(void) {
  memset(io_reqs, 0, sizeof(io_reqs));
}

/* A port that leaves after answering the snoop of an I/O request not yet placed keeps its bit
   until the request is placed, as for the snoops of caching requests */
static void io_domain_change(int port, int state) {
  int i;
  for (i = 0; i < MAX_IO_REQS; i++) {
    io_req_t *k = &io_reqs[i];
    if (!k->valid) continue;
    if (state == COH_OUT && !k->placed && k->seen[port] >= 0 && lines[k->index].state != ST_I) {
      lines[k->index].presence |= 1u << port;
      lines[k->index].late_exit |= 1u << port;
    }
    io_note_line(k->index);
  }
}

static int serialize(int port, int txn, int htag, int answer, int native_state, unsigned data_id,
                     int data_ok) {
  return serialize_core(port, txn, htag, answer, native_state, data_id, data_ok, 0, next_token++);
}

static void place_maintenance(int port, int txn, int htag, int token) {
  req_t *q = &reqs[port][txn];
  line_t *l = &lines[q->index];
  int t, i;

  /* snoops to the line answered before it was sent belong to requests served before it */
  for (;;) {
    int earlier = -1;
    for (i = 0; i < snoops_len && earlier < 0; i++)
      if (!snoops[i].taken && snoops[i].index == q->index && snoops[i].htag != htag &&
          snoops[i].cycle < q->last_send)
        earlier = i;
    if (earlier < 0) break;
    claim_group(q->index, snoops[earlier].htag, 2);
  }
  serialize_core(port, txn, htag, ANS_COMP, 0, 0, 0, 1, token);

  /* dirty data that its own snoops discarded: the line starts again from the memory value */
  if (q->op == OP_MAKE_INVALID && htag >= 0 && latest(l) != l->mem_id) {
    unsigned evicts = l->evict_pending;
    order_check(l, 0, 0);
    clear_line(l, l->mem_id);
    l->evict_pending = evicts;
    for (t = 0; t < MAX_PORTS * NUM_TXN; t++) {
      req_t *other = &reqs[t / NUM_TXN][t % NUM_TXN];
      if (other->valid && other->index == q->index) other->history_at_issue = 0;
    }
  }

  /* Memory at COMP holds the snoop data after a clean, else the latest value. A request
     placed only at its COMP may come after writes of later requests, which memory may
     already hold, so any value written since then is taken too. */
  q->memory_mark = q->history_at_issue < l->history_len ? q->history_at_issue : 0;
  if (q->op == OP_MAKE_INVALID) {
    q->memory_expect = l->mem_id;
  } else if (q->snoop_data) {
    q->memory_expect = q->snoop_id;
    for (i = l->history_len - 1; i >= 0; i--)
      if (l->history[i] == q->snoop_id) break;
    if (i >= 0) q->memory_mark = i;
  } else {
    q->memory_expect = latest(l);
  }
}

/* Tries a maintenance request of the line ahead of request q, which did not match alone:
   with each group of snoops to the line or with none. Commits the first order that lets q
   match, and returns 1 then. */
static int maintenance_first(int port, req_t *q, int htag, int answer, int native_state,
                             int token, int *seen, prediction_t *chosen, unsigned *evicts_first) {
  line_t *l = &lines[q->index];
  int mport = 0, mtxn = 0, groups[64], ngroups, g, i, mseen[MAX_PORTS];
  req_t *m = NULL;
  untake(token);
  while ((m = open_maintenance(q->index, m, &mport, &mtxn)) != NULL) {
    ngroups = 0;
    for (i = 0; i < snoops_len && ngroups < 63; i++) {
      int k, known = 0;
      if (snoops[i].taken || snoops[i].index != q->index) continue;
      for (k = 0; k < ngroups; k++)
        if (groups[k] == snoops[i].htag) known = 1;
      if (!known) groups[ngroups++] = snoops[i].htag;
    }
    groups[ngroups++] = -1;
    for (g = 0; g < ngroups; g++) {
      int st = l->state, ok, mtoken = next_token++;
      unsigned presence = l->presence, pending = l->evict_pending, mevicts;
      prediction_t mpr;
      if (groups[g] >= 0 && !group_fits(m, q->index, groups[g])) continue;
      if (groups[g] >= 0) group_seen(q->index, groups[g], mseen);
      else for (i = 0; i < MAX_PORTS; i++) mseen[i] = -1;
      if (!match_request(mport, m, l, mseen, ANS_COMP, 0, &mpr, &mevicts)) continue;

      /* trial: the maintenance request's entry, then q with what is left of its own group */
      for (i = 0; i < snoops_len; i++)
        if (!snoops[i].taken && snoops[i].index == q->index && snoops[i].htag == groups[g] &&
            groups[g] >= 0 && mseen[snoops[i].port] >= 0) {
          snoops[i].taken = mtoken;
          mseen[snoops[i].port] = -1;
        }
      l->state = mpr.state;
      l->presence = mpr.presence;
      l->evict_pending &= ~mevicts;
      take_group(q, q->index, htag, token, seen, 1);
      ok = match_request(port, q, l, seen, answer, native_state, chosen, evicts_first);
      l->state = st;
      l->presence = presence;
      l->evict_pending = pending;
      untake(token);
      untake(mtoken);
      if (!ok) continue;

      place_maintenance(mport, mtxn, groups[g], next_token++);
      take_group(q, q->index, htag, token, seen, 1);
      return match_request(port, q, l, seen, answer, native_state, chosen, evicts_first);
    }
  }
  take_group(q, q->index, htag, token, seen, 1);
  return 0;
}

/* A home tag can name a new request before the previous request under it has its COMP_ACK,
   and the new request's snoops can reach the ports before the old request's answer. A snoop
   of the tag to the line of a request that was sent before the snoop and is not answered yet
   is left to that request, which is the one open for snoops under the tag. */
static int snoop_held(snoop_t *s) {
  int p, t;
  if (s->held) return 1;
  for (p = 0; p < num_cports; p++)
    for (t = 0; t < NUM_TXN; t++) {
      const req_t *r = &reqs[p][t];
      if (r->valid && !r->serialized && !r->retry_wait && r->index == s->index &&
          r->last_send >= 0 && r->last_send < s->cycle) {
        s->held = 1;
        return 1;
      }
    }
  return 0;
}

static int serialize_core(int port, int txn, int htag, int answer, int native_state,
                          unsigned data_id, int data_ok, int placing, int token) {
  req_t *q = &reqs[port][txn];
  line_t *l = &lines[q->index];
  int seen[MAX_PORTS], p, i, matched;
  unsigned evicts_first = 0;
  prediction_t chosen;
  char why[512], pres[64];
  int before = errors;

  count_checked++;
  q->serialized = 1;
  for (p = 0; p < MAX_PORTS; p++) seen[p] = -1;
  if (htag >= 0 && (htag >> 6) != slice_of(l->line))
    report("port %d txn %d line 0x%llx: home tag 0x%x names slice %d, the line hashes to slice %d",
           port, txn, (unsigned long long)l->line, htag, htag >> 6, slice_of(l->line));
  if (htag >= 0 && !placing) {
    io_before_victims(htag, q->index, q->last_send);

    /* A back-invalidation of this tag answered after this request was sent, in the set of
       its line, may be this request's own even where an older request of the tag was
       answered in between, because the tag was reused before the old answer arrived */
    for (i = 0; i < snoops_len; i++)
      if (!snoops[i].taken && snoops[i].htag == htag && snoops[i].index != q->index &&
          q->last_send >= 0 && q->last_send < snoops[i].cycle &&
          set_of(lines[snoops[i].index].line) == set_of(l->line))
        snoops[i].line_after = q->index;

    /* Snoops of this tracker answered before its previous grant belong to earlier requests,
       and so does any snoop of this line by another tracker: each is a maintenance request
       not yet placed, or else a back-invalidation. A tracker frees once its last message has
       left the slice, so its next request may snoop before the previous request's answer
       reaches the port. A snoop of this request's own line from that window is its own: the
       previous request's snoops were all answered before the tracker freed, and a victim
       line is never the line of the tracker's next request. A snoop of this tracker and line
       answered before the request was last sent is never its own either, because the lookup
       of a retried request follows its last send. */
    for (;;) {
      int victim = -1, early = 0, kept;
      snoop_t own[MAX_PORTS * 4];
      for (i = 0; i < snoops_len; i++) {
        if (snoops[i].taken) continue;
        early = snoops[i].htag == htag && snoops[i].index == q->index && q->last_send >= 0 &&
                snoops[i].cycle < q->last_send;
        if (early ||
            (snoops[i].htag == htag && snoops[i].epoch < htag_epoch[htag] &&
             !(snoops[i].index == q->index && snoops[i].epoch == htag_epoch[htag] - 1 &&
               htag_line[htag] != q->index) &&
             !(snoops[i].index == q->index && snoops[i].held) &&
             !(snoops[i].index != q->index && snoop_held(&snoops[i]))) ||
            (snoops[i].index == q->index && snoops[i].htag != htag)) {
          victim = i;
          break;
        }
      }
      if (victim < 0) break;

      /* keep this request's own snoops out of the earlier request's group */
      kept = 0;
      if (early) {
        for (i = 0, p = 0; i < snoops_len; i++) {
          if (!snoops[i].taken && snoops[i].htag == htag && snoops[i].index == q->index &&
              snoops[i].cycle >= q->last_send && kept < MAX_PORTS * 4)
            own[kept++] = snoops[i];
          else
            snoops[p++] = snoops[i];
        }
        snoops_len = p;
        victim = -1;
        for (i = 0; i < snoops_len && victim < 0; i++)
          if (!snoops[i].taken && snoops[i].htag == htag && snoops[i].index == q->index)
            victim = i;
      }

      /* Another tracker's back-invalidation may come ahead of its own request's answer (a
         write unique to the victim line needs no memory read and can get its GO first), so
         the set of that tracker's request is checked when it is answered */
      claim_group(snoops[victim].index, snoops[victim].htag, snoops[victim].htag == htag ? 1 : 2);
      for (i = 0; i < kept; i++) snoop_append(&own[i]);
    }
    for (i = 0; i < snoops_len; i++)
      if (!snoops[i].taken && snoops[i].htag == htag && snoops[i].line_after < 0 &&
          snoops[i].index != q->index)
        snoops[i].line_after = q->index;

    io_before_own(port, q, htag, answer, native_state);
  }

  /* own snoops: the first of this tracker at each port; a later one is left for the next
     request of the tracker, which a home that frees trackers early may already have sent */
  take_group(q, q->index, htag, token, seen, !placing);
  matched = match_request(port, q, l, seen, answer, native_state, &chosen, &evicts_first);
  if (!matched && !placing)
    matched = maintenance_first(port, q, htag, answer, native_state, token, seen, &chosen,
                                &evicts_first);
  if (!matched && !placing && htag >= 0 && dropped_len) {
    /* snoops of the tracker and line answered before the request was last sent are not its
       own, and may be those of a request dropped with its link */
    untake(token);
    if (dropped_place(q->index, htag, q->last_send)) {
      take_group(q, q->index, htag, token, seen, 1);
      matched = match_request(port, q, l, seen, answer, native_state, &chosen, &evicts_first);
    } else {
      take_group(q, q->index, htag, token, seen, 1);
    }
  }
  if (!matched && !placing && htag >= 0 && looks_like_victim(l, seen)) {
    /* the previous request of this tracker back-invalidated this very line, after its grant */
    untake(token);
    finish_victim(q->index, htag, 1);
    take_group(q, q->index, -1, token, seen, 0);
    matched = match_request(port, q, l, seen, answer, native_state, &chosen, &evicts_first);
  }
  drop_taken();
  if (htag >= 0 && !placing) {
    check_deferred(htag, q->index);
    htag_line[htag] = q->index;
    htag_epoch[htag]++;
    htag_drops[htag] = forced_drops;
  }
  if (!matched) {
    predict(q->op, port, l->state, l->presence, domain_sure(), set_lost(l->line), &chosen);
    compare_snoops(&chosen, seen, why);
    describe_presence(l->presence, pres);
    report("port %d txn %d %s line 0x%llx htag 0x%x, entry %s {%s}: expected %s grant %s "
           "(native %d), seen %s native %d;%s",
           port, txn, op_name[q->op], (unsigned long long)l->line, htag, state_name[l->state], pres,
           answer_name(chosen.answer), state_name[chosen.grant], grant_native(port, chosen.grant),
           answer_name(answer), native_state, why);
  }

  /* place the EVICTs found ahead of it */
  for (p = 0; p < num_cports; p++)
    if ((evicts_first >> p) & 1) {
      int lost = 0;
      remove_holder(&l->state, &l->presence, p, &lost);
      l->evict_pending &= ~(1u << p);
    }
  if (evicts_first) io_note_line(q->index);

  if ((answer == ANS_DATA || answer == ANS_DATALESS) && !grant_holdable(port, chosen.grant))
    report("port %d txn %d: grant of %s, which the port cannot hold", port, txn,
           state_name[chosen.grant]);

  /* data */
  if (answer == ANS_DATA && data_ok && ihn_io_hook_touched(q->index)) {
    /* merged I/O values have no place in the history, so the order check judges them */
    log_push(l, port, 0, data_id);
  } else if (answer == ANS_DATA && data_ok) {
    if (l->dropped) {
      if (!history_match(l, 0, &data_id))
        report("port %d txn %d %s line 0x%llx: data holds value %u, never written to the line",
               port, txn, op_name[q->op], (unsigned long long)l->line, data_id);
    } else if (chosen.grant != ST_I) {
      if (same_value(l, data_id, latest(l)))
        data_id = latest(l);
      else
        report("port %d txn %d %s line 0x%llx: data holds value %u, the latest is %u", port, txn,
               op_name[q->op], (unsigned long long)l->line, data_id, latest(l));
    } else {
      if (!history_match(l, q->history_at_issue, &data_id))
        report("port %d txn %d %s line 0x%llx: data holds value %u, not one written between the "
               "request and its data (latest %u)",
               port, txn, op_name[q->op], (unsigned long long)l->line, data_id, latest(l));
    }
    log_push(l, port, 0, data_id);
  }

  l->state = chosen.state;
  l->presence = chosen.presence;
  sweep_late_exit(l);
  io_note_line(q->index);
  q->lost_race = chosen.lost_race;
  noncaching_serialized(port, txn, q, l, answer, data_id, data_ok);
  if (verbose) {
    describe_presence(l->presence, pres);
    printf("model %lld: port %d txn %d %s line 0x%llx htag 0x%x -> grant %s, entry %s {%s}\n", now,
           port, txn, op_name[q->op], (unsigned long long)l->line, htag, state_name[chosen.grant],
           state_name[l->state], pres);
  }
  return errors - before;
}

/* EVENTS FROM THE CLUSTER MODELS */
int ihn_model_req(int port, int txn, int native_op, int index, int qos, int granted,
                  long long cycle) {
  req_t *q = &reqs[port][txn];
  int before = errors;
  now = cycle;
  (void)granted;
  if (q->valid) report("port %d reuses txn %d while it is outstanding", port, txn);
  q->valid = 1;
  q->op = request_op(port, native_op);
  q->index = index;
  q->qos = qos;
  q->issue = cycle;
  q->serialized = 0;
  q->lost_race = 0;
  q->history_at_issue = lines[index].history_len - 1;
  q->last_send = -1;
  q->retry_wait = 0;
  q->native = native_op;
  q->refused = 0;
  noncaching_reset(q);
  if (q->op == OP_UNMAPPED) report("port %d native opcode %d is unmapped", port, native_op);
  if (q->op == OP_EVICT && !silent_evict(port)) {
    /* from now on the entry may be without this holder */
    lines[index].evict_pending |= 1u << port;
    io_note_line(index);
  }
  return errors - before;
}

/* A request leaves the port, first or again after a retry. Software may have rewritten the
   port's request map since the request was made (a port outside the domain), so the adapter's
   refusal is judged on the map as it is now. A request that a cluster model made as no atomic
   carries a size of 6, which an atomic may not have. */
void ihn_model_send(int port, int txn, long long cycle) {
  req_t *q = &reqs[port][txn];
  int now_op = request_op(port, q->native);
  if (verbose)
    printf("model %lld: port %d txn %d %s line 0x%llx sent\n", cycle, port, txn,
           op_name[q->op], (unsigned long long)lines[q->index].line);
  q->last_send = cycle;
  q->retry_wait = 0;
  q->refused = now_op == OP_UNMAPPED || (now_op <= OP_EVICT && coh[port] == COH_OUT) ||
               (now_op == OP_ATOMIC && q->op != OP_ATOMIC);
}

int ihn_model_rsp(int port, int txn, int kind, int htag, int state, int slice, int qos,
                  long long cycle) {
  req_t *q = &reqs[port][txn];
  int before = errors;
  now = cycle;
  (void)slice;
  (void)qos;
  if (!q->valid) {
    report("port %d: response kind %d for txn %d, which is not outstanding", port, kind, txn);
    return errors - before;
  }
  if ((kind == RSPO_GO || kind == RSPO_COMP) && noncaching_rsp(port, txn, q, kind, htag))
    return errors - before;
  switch (kind) {
    case RSPO_GRANT:
      if (q->serialized) report("port %d txn %d: second answer", port, txn);
      serialize(port, txn, htag, ANS_DATALESS, state, 0, 0);
      q->valid = 0;
      break;
    case RSPO_GO:
      if (q->op != OP_WRITE_BACK) report("port %d txn %d: go-ahead for %s", port, txn, op_name[q->op]);
      if (q->serialized) report("port %d txn %d: second go-ahead", port, txn);
      serialize(port, txn, htag, ANS_GO, 0, 0, 0);
      break;
    case RSPO_COMP:
      if (q->op == OP_EVICT) {
        if (silent_evict(port)) {
          serialize(port, txn, -1, ANS_COMP, 0, 0, 0);
        } else {
          /* Its place among the line's other requests is still open: the next request to the
             line, a back-invalidation or the next quiet point decides it */
          count_checked++;
        }
      } else if (q->op != OP_WRITE_BACK || !q->serialized) {
        report("port %d txn %d: completion for %s%s", port, txn, op_name[q->op],
               q->serialized ? "" : " before its go-ahead");
      }
      q->valid = 0;
      break;
    case RSPO_RETRY:
      if (q->serialized) report("port %d txn %d: retry after the request was served", port, txn);
      q->retry_wait = 1;
      break;
    case RSPO_ERR:
      if (!q->refused) report("port %d txn %d %s: refused with ERR", port, txn, op_name[q->op]);
      if ((lines[q->index].evict_pending >> port) & 1) lines[q->index].evict_pending &= ~(1u << port);
      q->valid = 0;
      break;
    default:
      break;
  }
  return errors - before;
}

int ihn_model_data(int port, int txn, int htag, int state, int err, unsigned id, long long cycle) {
  req_t *q = &reqs[port][txn];
  int before = errors;
  now = cycle;
  if (!q->valid) {
    report("port %d: data for txn %d, which is not outstanding", port, txn);
    return errors - before;
  }
  if (err && !lines[q->index].error_allowed)
    report("port %d txn %d: data with the error flag set", port, txn);
  q->data_err = err;
  if (id == 0xFFFFFFFFu) report("port %d txn %d: data does not hold a line value", port, txn);
  if (q->op == OP_ATOMIC && q->serialized) atomic_late_data(port, txn, q, state, id);
  else serialize(port, txn, htag, ANS_DATA, state, id, id != 0xFFFFFFFFu);
  if (q->op == OP_ATOMIC && q->got_data) report("port %d txn %d ATOMIC: second old line", port, txn);
  if (q->op == OP_ATOMIC) {
    count_atomics++;
    if (q->got_go) count_atomic_go_first++;
    q->got_data = 1;
  }
  if (q->op != OP_ATOMIC || q->got_comp) q->valid = 0;
  return errors - before;
}

int ihn_model_snoop(int port, int native_op, int index, int htag, int had, int data, int dirty,
                    int keep, unsigned id, long long cycle) {
  snoop_t arrived, *s;
  int before = errors;
  now = cycle;
  count_snoops++;
  if (coh[port] == COH_OUT)
    report("port %d snooped (native %d, line 0x%llx) while outside the domain", port, native_op,
           (unsigned long long)lines[index].line);
  s = &arrived;
  if (verbose)
    printf("model %lld: port %d answers native snoop %d line 0x%llx htag 0x%x had %d data %d "
           "dirty %d value %u\n",
           cycle, port, native_op, (unsigned long long)lines[index].line, htag, had, data, dirty, id);
  s->port = port;
  s->native = native_op;
  s->index = index;
  s->htag = htag & 0xFF;
  s->had = had;
  s->data = data;
  s->dirty = dirty;
  s->keep = keep;
  s->id = id;
  s->cycle = cycle;
  s->line_before = htag_line[htag & 0xFF];
  s->line_after = -1;
  s->epoch = htag_epoch[htag & 0xFF];
  s->taken = 0;
  s->drops = htag_drops[htag & 0xFF];
  s->held = 0;
  /* dirty snoop data always goes to memory, possibly before the requester sees its grant */
  if (data && dirty) {
    expect_memory(&lines[index], id);
    lines[index].dirty_ports |= 1u << port;
  }
  if (!io_take_snoop(s)) snoop_append(s);
  return errors - before;
}

int ihn_model_wb_data(int port, int txn, int cancel, unsigned id, long long cycle) {
  req_t *q = &reqs[port][txn];
  line_t *l;
  int before = errors;
  now = cycle;
  if (!q->valid || q->op != OP_WRITE_BACK) {
    report("port %d txn %d: write-back data without a write-back", port, txn);
    return errors - before;
  }
  l = &lines[q->index];
  if (!cancel) {
    /* written whatever the lookup found; a lost race without cancel is the cluster's fault */
    if (q->lost_race)
      report("port %d txn %d line 0x%llx: testbench sent an uncancelled write-back that lost its "
             "race",
             port, txn, (unsigned long long)l->line);
    expect_memory(l, id);
  }
  return errors - before;
}

int ihn_model_store(int port, int index, unsigned id, long long cycle) {
  line_t *l = &lines[index];
  int before = errors;
  now = cycle;
  /* a line whose entry was lost has no entry to check against */
  if (!((l->state == ST_UC || l->state == ST_UD) && l->presence == (1u << port)) &&
      !(l->state == ST_I && set_lost(l->line))) {
    char pres[64];
    describe_presence(l->presence, pres);
    report("port %d writes line 0x%llx, whose entry is %s {%s}", port, (unsigned long long)l->line,
           state_name[l->state], pres);
  }
  history_push(l, id);
  log_push(l, port, 1, id);
  return errors - before;
}

void ihn_model_load(int port, int index, unsigned id, long long cycle) {
  now = cycle;
  log_push(&lines[index], port, 0, id);
}

int ihn_model_mem_write(int slice, int index, int valid_pattern, unsigned id, long long cycle) {
  line_t *l = &lines[index];
  int before = errors, i;
  now = cycle;
  count_mem_writes++;
  if (verbose)
    printf("model %lld: slice %d writes value %u to line 0x%llx\n", cycle, slice, id,
           (unsigned long long)l->line);
  if (!valid_pattern) {
    report("slice %d: memory write to line 0x%llx leaves a mixed or corrupt line", slice,
           (unsigned long long)l->line);
    return errors - before;
  }
  for (i = 0; i < l->expect_len; i++)
    if (l->expect[i] == id) {
      l->expect[i] = l->expect[--l->expect_len];
      l->mem_id = id;
      return errors - before;
    }
  for (i = 0; i < l->merged_len; i++)
    if (l->merged[i] == id) {
      report("slice %d: memory write of value %u to line 0x%llx, the dirty snoop data of a "
             "partial write or atomic, written on its own and not inside the merged line",
             slice, id, (unsigned long long)l->line);
      return errors - before;
    }
  for (i = l->expect_len - 1; i >= 0; i--)
    if (same_value(l, l->expect[i], id)) {
      l->mem_id = l->expect[i];
      l->expect[i] = l->expect[--l->expect_len];
      return errors - before;
    }
  if (l->dropped && history_match(l, 0, &id)) return errors - before;
  if (ihn_io_hook_touched(index)) {
    /* an I/O write merged over memory or over a dirty value, which it carries */
    l->mem_id = id;
    for (i = 0; i < l->expect_len; i++)
      if (ihn_io_hook_value_has(index, id, l->expect[i])) l->expect[i--] = l->expect[--l->expect_len];
    return errors - before;
  }
  report("slice %d: memory write of value %u to line 0x%llx, which no dirty data or write-back "
         "asked for (%d pending)",
         slice, id, (unsigned long long)l->line, l->expect_len);
  return errors - before;
}

/* Requests dropped with a link that the model has placed by their snoops */
int ihn_model_dropped_placed(void) { return (int)count_dropped_placed; }

int ihn_model_link_down(int port, long long cycle) {
  int t, i;
  now = cycle;
  if (coh[port] == COH_EXITING) link_lost |= 1u << port;
  /* Dirty snoop data of the port that has not reached memory may have been given up by the
     home, which then reads memory for the requester, so the line may keep any value written
     so far */
  for (i = 0; i < num_lines; i++)
    if (lines[i].expect_len && ((lines[i].dirty_ports >> port) & 1)) lines[i].dropped = 1;
  for (t = 0; t < NUM_TXN; t++)
    if (reqs[port][t].valid) {
      forced_drops++;
      break;
    }
  for (t = 0; t < NUM_TXN; t++) {
    req_t *q = &reqs[port][t];
    if (!q->valid || q->serialized || q->last_send < 0 || q->retry_wait || q->op == OP_EVICT ||
        q->op == OP_WRITE_BACK)
      continue;
    if (dropped_len == MAX_DROPPED) {
      report("more than %d requests dropped with links", MAX_DROPPED);
      break;
    }
    dropped[dropped_len].port = port;
    dropped[dropped_len].op = q->op;
    dropped[dropped_len].index = q->index;
    dropped[dropped_len].last_send = q->last_send;
    dropped[dropped_len].link_up = -1;
    dropped[dropped_len++].open = 1;
  }
  for (t = 0; t < NUM_TXN; t++) {
    if (reqs[port][t].valid && reqs[port][t].op == OP_EVICT)
      lines[reqs[port][t].index].evict_pending &= ~(1u << port);
    reqs[port][t].valid = 0;
  }
  return 0;
}

/* WRITE-ORDER CHECK: one order of the writes to a line that explains every read */
static int order_check(line_t *l, int final_valid, unsigned final_id) {
  int nwrites = 0, i, a, *node_of_log, *indegree, *queue, head = 0, tail = 0, done = 0;
  int *edge_from, *edge_to, nedges = 0, edges_cap;
  unsigned *write_ids;
  int last[MAX_PORTS + 1];
  int bad = 0;

  for (i = 0; i < l->log_len; i++)
    if (l->log[i].write) nwrites++;
  write_ids = (unsigned *)malloc(sizeof(unsigned) * (size_t)nwrites);
  node_of_log = (int *)malloc(sizeof(int) * (size_t)l->log_len);
  nwrites = 0;
  for (i = 0; i < l->log_len; i++)
    if (l->log[i].write) write_ids[nwrites++] = l->log[i].id;

  /* each read names the write it saw; values are unique per write */
  for (i = 0; i < l->log_len; i++) {
    int w, found = -1;
    for (w = 0; w < nwrites; w++)
      if (write_ids[w] == l->log[i].id) {
        found = w;
        break;
      }
    node_of_log[i] = found;
    if (found < 0 && !bad) {
      report("line 0x%llx: port %d read value %u, which no write to this line produced",
             (unsigned long long)l->line, l->log[i].agent, l->log[i].id);
      bad = 1;
    }
  }
  if (final_valid) {
    int w, found = -1;
    for (w = 0; w < nwrites; w++)
      if (write_ids[w] == final_id) found = w;
    if (found < 0 && !bad) {
      report("line 0x%llx: memory ends with value %u, which no write to this line produced",
             (unsigned long long)l->line, final_id);
      bad = 1;
    }
  }
  if (bad) {
    free(write_ids);
    free(node_of_log);
    return 1;
  }

  edges_cap = 2 * l->log_len + nwrites + 4;
  edge_from = (int *)malloc(sizeof(int) * (size_t)edges_cap);
  edge_to = (int *)malloc(sizeof(int) * (size_t)edges_cap);
  for (a = 0; a <= MAX_PORTS; a++) last[a] = -1;
  for (i = 1; i < nwrites; i++) {
    edge_from[nedges] = 0;
    edge_to[nedges++] = i;
  }
  for (i = 0; i < l->log_len; i++) {
    int agent = l->log[i].agent, node = node_of_log[i];
    if (agent < 0) continue;
    if (last[agent] >= 0 && last[agent] != node) {
      edge_from[nedges] = last[agent];
      edge_to[nedges++] = node;
    }
    last[agent] = node;
  }
  if (final_valid) {
    int w, fnode = -1;
    for (w = 0; w < nwrites; w++)
      if (write_ids[w] == final_id) fnode = w;
    for (w = 0; w < nwrites; w++)
      if (w != fnode) {
        if (nedges == edges_cap) {
          edges_cap *= 2;
          edge_from = (int *)realloc(edge_from, sizeof(int) * (size_t)edges_cap);
          edge_to = (int *)realloc(edge_to, sizeof(int) * (size_t)edges_cap);
        }
        edge_from[nedges] = w;
        edge_to[nedges++] = fnode;
      }
  }

  /* Kahn: a cycle means no order explains the reads */
  indegree = (int *)calloc((size_t)nwrites, sizeof(int));
  queue = (int *)malloc(sizeof(int) * (size_t)nwrites);
  for (i = 0; i < nedges; i++) indegree[edge_to[i]]++;
  for (i = 0; i < nwrites; i++)
    if (!indegree[i]) queue[tail++] = i;
  while (head < tail) {
    int n = queue[head++];
    done++;
    for (i = 0; i < nedges; i++)
      if (edge_from[i] == n && --indegree[edge_to[i]] == 0) queue[tail++] = edge_to[i];
  }
  if (done != nwrites) {
    int shown = 0;
    report("line 0x%llx: no write order explains the reads (%d of %d writes ordered)%s",
           (unsigned long long)l->line, done, nwrites, final_valid ? ", memory value included" : "");
    for (i = 0; i < l->log_len && shown < 24; i++, shown++)
      printf("  %s by %d value %u\n", l->log[i].write ? "write" : "read", l->log[i].agent,
             l->log[i].id);
    bad = 1;
  }
  free(indegree);
  free(queue);
  free(edge_from);
  free(edge_to);
  free(write_ids);
  free(node_of_log);
  return bad;
}

/* Quiet point: every victim is finished and every dirty value has reached memory */
int ihn_model_settle(long long cycle) {
  int before = errors, i, p, t;
  now = cycle;
  io_settle(0);
  while (snoops_len) finish_group(snoops[0].index, snoops[0].htag, 1);
  dropped_len = 0;
  while (deferred_len) check_deferred(deferred_htag[0], -1);
  for (i = 0; i < num_lines; i++)
    for (p = 0; p < num_cports; p++)
      if ((lines[i].evict_pending >> p) & 1) {
        int lost = 0;
        remove_holder(&lines[i].state, &lines[i].presence, p, &lost);
        lines[i].evict_pending &= ~(1u << p);
      }
  for (i = 0; i < num_lines; i++) {
    if (lines[i].expect_len && !lines[i].dropped)
      report("line 0x%llx: dirty value %u never reached memory", (unsigned long long)lines[i].line,
             lines[i].expect[0]);
    lines[i].expect_len = 0;
    lines[i].dirty_ports = 0;
    lines[i].merged_len = 0;
  }
  io_settle(1);
  for (p = 0; p < num_cports; p++)
    for (t = 0; t < NUM_TXN; t++)
      if (reqs[p][t].valid)
        report("port %d txn %d %s line 0x%llx still outstanding at a quiet point", p, t,
               op_name[reqs[p][t].op], (unsigned long long)lines[reqs[p][t].index].line);
  return errors - before;
}

int ihn_model_dir(int index, int *state, int *presence) {
  *state = lines[index].state;
  *presence = (int)lines[index].presence;
  return 0;
}

/* Reset of the home: check the epoch so far, then forget everything but memory */
int ihn_model_home_reset(long long cycle) {
  int before = errors, i, p;
  now = cycle;
  for (i = 0; i < num_lines; i++) {
    if (ihn_io_hook_touched(i)) ihn_io_hook_order_check(i, 0, 0);
    else order_check(&lines[i], 0, 0);
  }
  for (p = 0; p < MAX_PORTS; p++) {
    memset(reqs[p], 0, sizeof(reqs[p]));
    coh[p] = COH_OUT;
  }
  snoops_len = 0;
  deferred_len = 0;
  dropped_len = 0;
  lost_len = 0;
  io_reset();
  for (i = 0; i < 256; i++) {
    htag_line[i] = -1;
    htag_epoch[i] = 0;
    htag_drops[i] = forced_drops;
  }
  link_lost = 0;
  return errors - before;
}

void ihn_model_epoch_line(int index, unsigned id) { clear_line(&lines[index], id); }

int ihn_model_final_line(int index, unsigned memory_id) {
  line_t *l = &lines[index];
  int before = errors;
  if (ihn_io_hook_touched(index)) {
    ihn_io_hook_order_check(index, 1, memory_id);
    return errors - before;
  }
  if (memory_id != latest(l))
    report("line 0x%llx: memory ends with value %u, the last write was %u",
           (unsigned long long)l->line, memory_id, latest(l));
  order_check(l, 1, memory_id);
  return errors - before;
}

int ihn_model_finish(void) {
  printf("model: %lld requests serialized, %lld snoops, %lld back-invalidations, %lld memory writes, "
         "%lld evict orders resolved, %d errors\n",
         count_checked, count_snoops, count_victims, count_mem_writes, count_evict_orders, errors);
  printf("model: %lld atomics, %lld with GO ahead of the old line\n", count_atomics,
         count_atomic_go_first);
  fflush(stdout);
  printf("model: %lld I/O line requests placed by their snoops\n", count_io_placed);
  printf("model: %lld requests dropped with a link placed by their snoops\n",
         count_dropped_placed);
  printf("model: %lld snoops of a request's home tag and line answered before it was last sent\n",
         count_before_send);
  ihn_io_figures();
  return errors;
}

int ihn_model_errors(void) { return errors; }

#ifdef __cplusplus
}
#endif
