/* Reference model of the home node at its caching ports, called from the testbench over DPI. */
#include <stdarg.h>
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
  unsigned late_exit;     /* ports that left after answering a snoop of a transaction not yet
                             placed, which was looked up while they were in the domain */
  access_t *log;
  int log_len, log_cap;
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
} snoop_t;

static snoop_t *snoops;
static int snoops_len, snoops_cap;
static int htag_line[256];
static int htag_epoch[256];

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
  l->evict_pending = 0;
  l->log_len = 0;
  l->dropped = 0;
  l->late_exit = 0;
  log_push(l, -1, 1, initial);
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
  lost_len = 0;
  io_reset();
  for (i = 0; i < 256; i++) {
    htag_line[i] = -1;
    htag_epoch[i] = 0;
  }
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

/* The line's set has its lost flag set, so its entry may be gone */
int ihn_model_line_lost(int index) { return set_lost(lines[index].line); }

/* A new epoch of a dropped line from the value it now holds, keeping its filter entry */
void ihn_model_restart_line(int index, unsigned id) {
  line_t *l = &lines[index];
  l->history_len = 0;
  history_push(l, id);
  l->expect_len = 0;
  l->log_len = 0;
  l->dropped = 0;
  log_push(l, -1, 1, id);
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
}

static void io_note_line(int index);

/* BACK-INVALIDATION: snoops of one home tag to a line that is not its request's line */
static void finish_victim(int index, int htag) {
  line_t *l = &lines[index];
  int seen[MAX_PORTS], i, p, n = 0, first = -1;
  prediction_t pr;
  char why[512], pres[64];
  for (p = 0; p < MAX_PORTS; p++) seen[p] = -1;
  for (i = 0; i < snoops_len; i++) {
    snoop_t *s = &snoops[i];
    if (s->index != index || s->htag != htag) continue;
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
  {
    snoop_t *s = &snoops[first];
    int ok = 0;
    if (s->line_before >= 0 && set_of(lines[s->line_before].line) == set_of(l->line)) ok = 1;
    if (s->line_after >= 0 && set_of(lines[s->line_after].line) == set_of(l->line)) ok = 1;
    if (s->line_after < 0 && s->line_before < 0) ok = 1;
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
    if (!(snoops[i].index == index && snoops[i].htag == htag)) snoops[p++] = snoops[i];
  snoops_len = p;
  io_note_line(index);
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
    ok = pr.answer == answer && !compare_snoops(&pr, seen, why);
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

static void io_note_line(int index);

/* Places request k in its line's order with the snoops tied to it */
static void io_claim_held(io_req_t *k);

static void io_place(io_req_t *k) {
  line_t *l = &lines[k->index];
  prediction_t pr;
  char why[512], pres[64];
  if (k->htag >= 0 && !io_claim_off) io_claim_held(k);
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

static void io_release(io_req_t *k) { memset(k, 0, sizeof(*k)); }

/* An unbound request whose burst was answered passes once the entry allowed no snoops */
static void io_note_line(int index) {
  int i;
  for (i = 0; i < MAX_IO_REQS; i++) {
    io_req_t *k = &io_reqs[i];
    if (!k->valid || k->index != index || k->htag >= 0 || k->placed) continue;
    if (!io_expects_snoops(k)) k->nosnoop = 1;
    if (k->done && (k->nosnoop || k->went_first)) io_release(k);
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

/* A snoop answer: 1 when it belongs to an I/O line request */
static int io_take_snoop(const snoop_t *s) {
  io_req_t *k = io_bound(s->htag), *pick = NULL;
  prediction_t pr;
  int i;

  /* while a caching request of the line waits for its answer the snoop may be its own, so it
     is judged at that answer */
  if (!io_after_answer && caching_pending(s->index)) return 0;
  if (k && k->index == s->index && k->seen[s->port] < 0) {
    if (k->placed && !((k->optional >> s->port) & 1)) {
      io_tracker_moves(k);
    } else {
      io_add_snoop(k, s);
      if (!k->placed && io_all_in(k) && !caching_pending(k->index)) io_place(k);
      return 1;
    }
  } else if (k) {
    io_tracker_moves(k);
  }

  /* the oldest request of the line that would send this snoop */
  for (i = 0; i < MAX_IO_REQS; i++) {
    io_req_t *c = &io_reqs[i];
    if (!c->valid || c->placed || c->htag >= 0 || c->index != s->index) continue;
    io_predict(c->op, &lines[c->index], &pr);
    if (pr.canon[s->port] < 0 || snoop_native(s->port, pr.canon[s->port]) != s->native) continue;
    if (!pick || c->order < pick->order) pick = c;
  }
  if (!pick) return 0;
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
    if (snoops[i].htag == k->htag && snoops[i].index == k->index && k->seen[snoops[i].port] < 0) {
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
   htag, line index): those of the line from other trackers, those of the tracker to other
   lines, and those of the tracker and line that an answer of the same port follows. They are
   taken out of the list first, because placing a request pulls its own snoops from it. */
static void io_take_held(int htag, int index) {
  snoop_t *held;
  int i, p, n = 0;
  held = (snoop_t *)malloc(sizeof(snoop_t) * (size_t)(snoops_len + 1));
  for (i = 0, p = 0; i < snoops_len; i++) {
    int later = 0, j;
    if (snoops[i].htag == htag && snoops[i].index == index)
      for (j = i + 1; j < snoops_len; j++)
        if (snoops[j].htag == htag && snoops[j].index == index && snoops[j].port == snoops[i].port)
          later = 1;
    if (snoops[i].htag >= 0 && ((snoops[i].index == index) != (snoops[i].htag == htag) || later))
      held[n++] = snoops[i];
    else
      snoops[p++] = snoops[i];
  }
  snoops_len = p;
  io_after_answer = 1;
  for (i = 0; i < n; i++)
    if (!io_take_snoop(&held[i])) snoop_append(&held[i]);
  io_after_answer = 0;
  free(held);
}

/* Before a caching request of tracker htag on line index is served: I/O requests that ran ahead
   of it on the line or on the tracker are placed first */
static void io_before_victims(int htag, int index) {
  int i;
  io_take_held(htag, index);
  for (i = 0; i < MAX_IO_REQS; i++) {
    io_req_t *k = &io_reqs[i];
    if (!k->valid || k->htag < 0 || (k->placed && !k->open)) continue;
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
  int seen_own[MAX_PORTS], seen_all[MAX_PORTS], p, i, ok_first = 0, ok_own;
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
    if (snoops[i].htag == htag && snoops[i].index == q->index && seen_own[snoops[i].port] < 0)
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
  if (ok_first && !ok_own) {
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
  io_reqs[i].htag = -1;
  for (p = 0; p < MAX_PORTS; p++) io_reqs[i].seen[p] = -1;
  io_reqs[i].nosnoop = !io_expects_snoops(&io_reqs[i]);
  return i;
}

/* The burst of the request was answered, so its snoops are all in */
int ihn_model_io_done(int handle, long long cycle) {
  io_req_t *k;
  int before = errors;
  now = cycle;
  if (handle < 0 || handle >= MAX_IO_REQS || !io_reqs[handle].valid) return 0;
  k = &io_reqs[handle];
  if (k->placed) {
    if (!k->open) io_release(k);
    else k->done = 1;
  } else if (k->htag >= 0) {
    io_place(k);
    if (!k->open) io_release(k);
    else k->done = 1;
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
      if (io_reqs[i].valid && !io_reqs[i].placed) io_take_held(-1, io_reqs[i].index);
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
  if (htag >= 0) {
    if ((htag >> 6) != slice_of(l->line))
      report("port %d txn %d line 0x%llx: home tag 0x%x names slice %d, the line hashes to slice %d",
             port, txn, (unsigned long long)l->line, htag, htag >> 6, slice_of(l->line));

    io_before_victims(htag, q->index);

    /* Snoops of this tracker answered before its previous grant belong to earlier requests:
       they are back-invalidations, and so is any snoop of this line by another tracker */
    for (;;) {
      int victim = -1;
      for (i = 0; i < snoops_len; i++)
        if ((snoops[i].htag == htag && snoops[i].epoch < htag_epoch[htag]) ||
            (snoops[i].index == q->index && snoops[i].htag != htag)) {
          victim = i;
          break;
        }
      if (victim < 0) break;
      finish_victim(snoops[victim].index, snoops[victim].htag);
    }
    for (i = 0; i < snoops_len; i++)
      if (snoops[i].htag == htag && snoops[i].line_after < 0 && snoops[i].index != q->index)
        snoops[i].line_after = q->index;

    io_before_own(port, q, htag, answer, native_state);

    /* own snoops: the first of this tracker at each port; a later one is left for the next
       request of the tracker, which a home that frees trackers early may already have sent */
    for (i = 0; i < snoops_len; i++) {
      snoop_t *s = &snoops[i];
      if (s->htag != htag || s->index != q->index || seen[s->port] >= 0) continue;
      seen[s->port] = s->native;
      s->htag = -1 - s->htag; /* marked as taken */
    }
  }

  matched = match_request(port, q, l, seen, answer, native_state, &chosen, &evicts_first);
  if (!matched && htag >= 0 && looks_like_victim(l, seen)) {
    /* the previous request of this tracker back-invalidated this very line, after its grant */
    int none[MAX_PORTS];
    for (p = 0; p < MAX_PORTS; p++) none[p] = -1;
    for (i = 0; i < snoops_len; i++)
      if (snoops[i].htag == -1 - htag && snoops[i].index == q->index) snoops[i].htag = htag;
    finish_victim(q->index, htag);
    for (p = 0; p < MAX_PORTS; p++) seen[p] = -1;
    matched = match_request(port, q, l, none, answer, native_state, &chosen, &evicts_first);
  }
  if (htag >= 0) {
    for (i = 0, p = 0; i < snoops_len; i++)
      if (snoops[i].htag >= 0) snoops[p++] = snoops[i];
    snoops_len = p;
    htag_line[htag] = q->index;
    htag_epoch[htag]++;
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

  if ((answer == ANS_DATA || answer == ANS_DATALESS) && !grant_holdable(port, chosen.grant))
    report("port %d txn %d: grant of %s, which the port cannot hold", port, txn,
           state_name[chosen.grant]);

  /* data */
  if (answer == ANS_DATA && data_ok && ihn_io_hook_touched(q->index)) {
    /* merged I/O values have no place in the history, so the order check judges them */
    log_push(l, port, 0, data_id);
  } else if (answer == ANS_DATA && data_ok) {
    if (l->dropped) {
      if (!in_history(l, data_id))
        report("port %d txn %d %s line 0x%llx: data holds value %u, never written to the line",
               port, txn, op_name[q->op], (unsigned long long)l->line, data_id);
    } else if (chosen.grant != ST_I) {
      if (data_id != latest(l))
        report("port %d txn %d %s line 0x%llx: data holds value %u, the latest is %u", port, txn,
               op_name[q->op], (unsigned long long)l->line, data_id, latest(l));
    } else {
      int found = 0;
      for (i = q->history_at_issue; i < l->history_len; i++)
        if (l->history[i] == data_id) found = 1;
      if (!found)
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
  if (q->op == OP_UNMAPPED) report("port %d native opcode %d is unmapped", port, native_op);
  if (q->op == OP_EVICT && !silent_evict(port)) lines[index].evict_pending |= 1u << port;
  return errors - before;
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
      break;
    case RSPO_ERR:
      report("port %d txn %d %s: refused with ERR", port, txn, op_name[q->op]);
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
  if (id == 0xFFFFFFFFu) report("port %d txn %d: data does not hold a line value", port, txn);
  serialize(port, txn, htag, ANS_DATA, state, id, id != 0xFFFFFFFFu);
  q->valid = 0;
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
    printf("model %lld: port %d answers native snoop %d line 0x%llx htag 0x%x had %d data %d\n",
           cycle, port, native_op, (unsigned long long)lines[index].line, htag, had, data);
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
  /* dirty snoop data always goes to memory, possibly before the requester sees its grant */
  if (data && dirty) expect_memory(&lines[index], id);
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
  if (!valid_pattern) {
    report("slice %d: memory write to line 0x%llx leaves a mixed or corrupt line", slice,
           (unsigned long long)l->line);
    return errors - before;
  }
  for (i = 0; i < l->expect_len; i++)
    if (l->expect[i] == id) {
      l->expect[i] = l->expect[--l->expect_len];
      return errors - before;
    }
  if (l->dropped && in_history(l, id)) return errors - before;
  if (ihn_io_hook_touched(index)) {
    /* an I/O write merged over memory or over a dirty value, which it carries */
    for (i = 0; i < l->expect_len; i++)
      if (ihn_io_hook_value_has(index, id, l->expect[i])) l->expect[i--] = l->expect[--l->expect_len];
    return errors - before;
  }
  report("slice %d: memory write of value %u to line 0x%llx, which no dirty data or write-back "
         "asked for (%d pending)",
         slice, id, (unsigned long long)l->line, l->expect_len);
  return errors - before;
}

int ihn_model_link_down(int port, long long cycle) {
  int t;
  now = cycle;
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
  while (snoops_len) finish_victim(snoops[0].index, snoops[0].htag);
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
  lost_len = 0;
  io_reset();
  for (i = 0; i < 256; i++) {
    htag_line[i] = -1;
    htag_epoch[i] = 0;
  }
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
  fflush(stdout);
  printf("model: %lld I/O line requests placed by their snoops\n", count_io_placed);
  ihn_io_figures();
  return errors;
}

int ihn_model_errors(void) { return errors; }

#ifdef __cplusplus
}
#endif
