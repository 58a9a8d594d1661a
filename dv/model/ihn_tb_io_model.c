/* Byte-level values of the reference model, for lines that I/O ports read or write. */
#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define LINE_BYTES 64
#define COMPOSITE_BIT 0x80000000u
#define UNKNOWN (-1)
#define UNSEEN (-2)

/* Provided by the reference model */
extern uint64_t ihn_model_line_addr(int index);
extern void ihn_model_fail(const char *message);
extern int ihn_model_value_image(int index, unsigned id, unsigned char *out);

/* WRITES, READS AND VALUES OF ONE LINE */
typedef struct {
  unsigned id;
  int agent;
  uint64_t mask;
  int byte_write;          /* an I/O write, write unique or atomic, whose bytes can be merged */
  unsigned char bytes[LINE_BYTES];
} io_node_t;

typedef struct {
  int agent;
  int node;                /* a write: its node */
  uint64_t mask;           /* a read: the bytes it saw */
  signed short src[LINE_BYTES];
} io_access_t;

typedef struct {
  int touched;             /* an I/O port read or wrote the line in this epoch */
  int written;             /* an I/O port wrote it, so values can be merged from several writes */
  io_node_t *nodes;
  int nodes_len, nodes_cap;
  io_access_t *log;
  int log_len, log_cap;
} io_line_t;

typedef struct {
  int index;
  unsigned char bytes[LINE_BYTES];
} io_composite_t;

static io_line_t *io_lines;
static int io_num_lines;
static io_composite_t *composites;
static int composites_len, composites_cap;
static long long io_reads_checked, io_writes_seen, io_bytes_unresolved;

static void fail(const char *fmt, ...) __attribute__((format(printf, 1, 2)));

static void fail(const char *fmt, ...) {
  char message[600];
  va_list args;
  va_start(args, fmt);
  vsnprintf(message, sizeof(message), fmt, args);
  va_end(args);
  ihn_model_fail(message);
}

/* BYTE VALUES */
/* Byte of the testbench's whole-line pattern: each 64-bit word is {id, word index, line[28:0]} */
static unsigned char pattern_byte(uint64_t line, unsigned id, int offset) {
  int word = offset / 8, k = offset % 8;
  uint64_t value = ((uint64_t)id << 32) | ((uint64_t)(word & 7) << 29) | (line & 0x1FFFFFFFull);
  return (unsigned char)(value >> (8 * k));
}

/* Byte written by an I/O write, a hash of its id, line and offset */
static unsigned char io_byte(uint64_t line, unsigned id, int offset) {
  uint32_t h = id * 0x9E3779B1u ^ (uint32_t)line * 0x85EBCA6Bu ^ (uint32_t)(offset + 1) * 0xC2B2AE35u;
  h ^= h >> 15;
  h *= 0x2C1B3C6Du;
  h ^= h >> 12;
  return (unsigned char)(h ^ (h >> 8) ^ (h >> 16) ^ 0x5A);
}

static void value_bytes(int index, unsigned id, unsigned char *out) {
  int b;
  if (id & COMPOSITE_BIT) {
    unsigned k = id & ~COMPOSITE_BIT;
    if ((int)k < composites_len) {
      memcpy(out, composites[k].bytes, LINE_BYTES);
      return;
    }
    memset(out, 0, LINE_BYTES);
    return;
  }
  if (ihn_model_value_image(index, id, out)) return;
  for (b = 0; b < LINE_BYTES; b++) out[b] = pattern_byte(ihn_model_line_addr(index), id, b);
}

static void words_to_bytes(const uint32_t *beat0, const uint32_t *beat1, unsigned char *out) {
  int b;
  for (b = 0; b < 32; b++) {
    out[b] = (unsigned char)(beat0[b / 4] >> (8 * (b % 4)));
    out[32 + b] = (unsigned char)(beat1[b / 4] >> (8 * (b % 4)));
  }
}

/* LOG */
static int node_push(io_line_t *l, unsigned id, int agent, uint64_t mask, const unsigned char *bytes) {
  io_node_t *n;
  if (l->nodes_len == l->nodes_cap) {
    l->nodes_cap = l->nodes_cap ? 2 * l->nodes_cap : 8;
    l->nodes = (io_node_t *)realloc(l->nodes, sizeof(io_node_t) * (size_t)l->nodes_cap);
  }
  n = &l->nodes[l->nodes_len];
  n->id = id;
  n->agent = agent;
  n->mask = mask;
  n->byte_write = 0;
  memcpy(n->bytes, bytes, LINE_BYTES);
  return l->nodes_len++;
}

static io_access_t *access_push(io_line_t *l, int agent) {
  io_access_t *a;
  int b;
  if (l->log_len == l->log_cap) {
    l->log_cap = l->log_cap ? 2 * l->log_cap : 16;
    l->log = (io_access_t *)realloc(l->log, sizeof(io_access_t) * (size_t)l->log_cap);
  }
  a = &l->log[l->log_len++];
  a->agent = agent;
  a->node = -1;
  a->mask = 0;
  for (b = 0; b < LINE_BYTES; b++) a->src[b] = UNSEEN;
  return a;
}

/* Source write of every seen byte: the one write whose byte matches, else UNKNOWN. A byte that
   several writes match takes the source of the high half of its 64-bit word when that matches
   too, because the low halves of whole-line patterns are alike for every value. Returns the
   number of bytes that no write of the line explains. */
static int resolve(io_line_t *l, uint64_t mask, const unsigned char *bytes, signed short *src) {
  int b, n, missing = 0;
  int count[LINE_BYTES], only[LINE_BYTES];
  for (b = 0; b < LINE_BYTES; b++) {
    src[b] = UNSEEN;
    count[b] = 0;
    only[b] = -1;
    if (!((mask >> b) & 1)) continue;
    for (n = 0; n < l->nodes_len; n++)
      if (((l->nodes[n].mask >> b) & 1) && l->nodes[n].bytes[b] == bytes[b]) {
        count[b]++;
        only[b] = n;
      }
    if (count[b] == 0) missing++;
  }
  for (b = 0; b < LINE_BYTES; b++) {
    if (!((mask >> b) & 1)) continue;
    if (count[b] == 1) {
      src[b] = (signed short)only[b];
    } else {
      src[b] = UNKNOWN;
    }
  }
  for (b = 0; b < LINE_BYTES; b++) {
    int high, k, pick = -1, agree = 1;
    if (src[b] != UNKNOWN || count[b] == 0) continue;
    /* only whole-line values share their low halves; an I/O byte that matches is a true tie */
    for (n = 0; n < l->nodes_len; n++)
      if (l->nodes[n].mask != ~0ull && ((l->nodes[n].mask >> b) & 1) && l->nodes[n].bytes[b] == bytes[b])
        agree = 0;
    for (k = 4; k < 8; k++) {
      high = (b & ~7) + k;
      if (!((mask >> high) & 1) || src[high] < 0) {
        agree = 0;
        break;
      }
      if (pick < 0) pick = src[high];
      else if (pick != src[high]) agree = 0;
    }
    if (agree && pick >= 0 && ((l->nodes[pick].mask >> b) & 1) && l->nodes[pick].bytes[b] == bytes[b])
      src[b] = (signed short)pick;
    else
      io_bytes_unresolved++;
  }
  return missing;
}

/* HOOKS OF THE REFERENCE MODEL */
void ihn_io_hook_init(int pool_size) {
  int i;
  for (i = 0; i < io_num_lines; i++) {
    free(io_lines[i].nodes);
    free(io_lines[i].log);
  }
  free(io_lines);
  io_num_lines = pool_size;
  io_lines = (io_line_t *)calloc((size_t)pool_size, sizeof(io_line_t));
  composites_len = 0;
}

int ihn_io_hook_touched(int index) { return io_lines && io_lines[index].touched; }

/* A new epoch starts with one whole-line value */
void ihn_io_hook_clear(int index, unsigned initial) {
  io_line_t *l = &io_lines[index];
  unsigned char bytes[LINE_BYTES];
  io_access_t *a;
  l->touched = 0;
  l->written = 0;
  l->nodes_len = 0;
  l->log_len = 0;
  value_bytes(index, initial, bytes);
  a = access_push(l, -1);
  a->node = node_push(l, initial, -1, ~0ull, bytes);
}

/* Whole-line writes and reads of the caching ports */
void ihn_io_hook_access(int index, int agent, int write, unsigned id) {
  io_line_t *l;
  unsigned char bytes[LINE_BYTES];
  io_access_t *a;
  if (!io_lines || (agent < 0 && write)) return;
  l = &io_lines[index];
  value_bytes(index, id, bytes);
  a = access_push(l, agent);
  if (write) {
    a->node = node_push(l, id, agent, ~0ull, bytes);
  } else {
    a->mask = ~0ull;
    if (resolve(l, ~0ull, bytes, a->src))
      fail("line 0x%llx: port %d read value 0x%x, which no write to this line explains",
           (unsigned long long)ihn_model_line_addr(index), agent, id);
  }
}

/* A memory write of a merged value carries the dirty value it was merged over */
int ihn_io_hook_value_has(int index, unsigned value, unsigned id) {
  unsigned char have[LINE_BYTES], want[LINE_BYTES];
  int b, n, same = 0, other = 0;
  io_line_t *l = &io_lines[index];
  value_bytes(index, value, have);
  value_bytes(index, id, want);
  for (b = 0; b < LINE_BYTES; b++) {
    int merged = 0;
    if (have[b] == want[b]) {
      if ((b % 8) >= 4) same++;
      continue;
    }
    for (n = 0; n < l->nodes_len && !merged; n++)
      if (l->nodes[n].byte_write && ((l->nodes[n].mask >> b) & 1) && l->nodes[n].bytes[b] == have[b])
        merged = 1;
    if (!merged) other++;
  }
  /* a write that enables nearly every byte leaves few of the value's own; then every other
     byte must be one that a byte write of the line wrote */
  return same >= 4 || other == 0;
}

/* WRITE-ORDER CHECK WITH BYTE MASKS */
typedef struct {
  int from, to;
} io_edge_t;

static io_edge_t *edges;
static int edges_len, edges_cap;

static void edge_add(int from, int to) {
  if (from < 0 || to < 0 || from == to) return;
  if (edges_len == edges_cap) {
    edges_cap = edges_cap ? 2 * edges_cap : 256;
    edges = (io_edge_t *)realloc(edges, sizeof(io_edge_t) * (size_t)edges_cap);
  }
  edges[edges_len].from = from;
  edges[edges_len++].to = to;
}

static int edge_cmp(const void *a, const void *b) {
  const io_edge_t *x = (const io_edge_t *)a, *y = (const io_edge_t *)b;
  if (x->from != y->from) return x->from < y->from ? -1 : 1;
  return x->to < y->to ? -1 : x->to > y->to;
}

/* A write seen at one byte of a snapshot was overwritten, at every other byte it covers, by the
   write seen there */
static void snapshot_edges(io_line_t *l, const signed short *src) {
  int b, c, seen[LINE_BYTES], nseen = 0;
  for (b = 0; b < LINE_BYTES; b++) {
    int dup = 0;
    if (src[b] < 0) continue;
    for (c = 0; c < nseen; c++)
      if (seen[c] == src[b]) dup = 1;
    if (!dup) seen[nseen++] = src[b];
  }
  for (c = 0; c < nseen; c++)
    for (b = 0; b < LINE_BYTES; b++)
      if (src[b] >= 0 && src[b] != seen[c] && ((l->nodes[seen[c]].mask >> b) & 1))
        edge_add(seen[c], src[b]);
}

typedef struct {
  int agent;
  int last[LINE_BYTES];
} agent_view_t;

int ihn_io_hook_order_check(int index, int final_valid, unsigned final_id) {
  io_line_t *l = &io_lines[index];
  int i, b, n, nagents = 0, done = 0, head = 0, tail = 0, bad = 0;
  agent_view_t *views;
  int *indegree, *queue, *first;
  signed short final_src[LINE_BYTES];

  edges_len = 0;
  views = (agent_view_t *)calloc((size_t)l->log_len + 1, sizeof(agent_view_t));
  for (n = 1; n < l->nodes_len; n++) edge_add(0, n);
  for (i = 0; i < l->log_len; i++) {
    io_access_t *a = &l->log[i];
    agent_view_t *v = NULL;
    if (a->agent < 0) continue;
    for (n = 0; n < nagents; n++)
      if (views[n].agent == a->agent) v = &views[n];
    if (!v) {
      v = &views[nagents++];
      v->agent = a->agent;
      for (b = 0; b < LINE_BYTES; b++) v->last[b] = -1;
    }
    if (a->node >= 0) {
      for (b = 0; b < LINE_BYTES; b++)
        if ((l->nodes[a->node].mask >> b) & 1) {
          edge_add(v->last[b], a->node);
          v->last[b] = a->node;
        }
    } else {
      for (b = 0; b < LINE_BYTES; b++)
        if (a->src[b] >= 0) {
          edge_add(v->last[b], a->src[b]);
          v->last[b] = a->src[b];
        }
      snapshot_edges(l, a->src);
    }
  }
  if (final_valid) {
    unsigned char bytes[LINE_BYTES];
    value_bytes(index, final_id, bytes);
    if (resolve(l, ~0ull, bytes, final_src)) {
      fail("line 0x%llx: memory ends with a value that no write to this line explains",
           (unsigned long long)ihn_model_line_addr(index));
      bad = 1;
    } else {
      snapshot_edges(l, final_src);
      for (n = 0; n < l->nodes_len; n++)
        for (b = 0; b < LINE_BYTES; b++)
          if (final_src[b] >= 0 && ((l->nodes[n].mask >> b) & 1)) edge_add(n, final_src[b]);
    }
  }
  free(views);

  /* Kahn over the deduplicated edges: a cycle means no order explains the trace */
  qsort(edges, (size_t)edges_len, sizeof(io_edge_t), edge_cmp);
  indegree = (int *)calloc((size_t)l->nodes_len + 1, sizeof(int));
  queue = (int *)malloc(sizeof(int) * ((size_t)l->nodes_len + 1));
  first = (int *)malloc(sizeof(int) * ((size_t)l->nodes_len + 2));
  for (i = 0, n = 0; i < edges_len; i++)
    if (i == 0 || edge_cmp(&edges[i], &edges[n - 1])) edges[n++] = edges[i];
  edges_len = n;
  for (n = 0; n <= l->nodes_len; n++) first[n] = edges_len;
  for (i = edges_len - 1; i >= 0; i--) first[edges[i].from] = i;
  for (n = l->nodes_len - 1; n >= 0; n--)
    if (first[n] > first[n + 1]) first[n] = first[n + 1];
  for (i = 0; i < edges_len; i++) indegree[edges[i].to]++;
  for (n = 0; n < l->nodes_len; n++)
    if (!indegree[n]) queue[tail++] = n;
  while (head < tail) {
    int node = queue[head++];
    done++;
    for (i = first[node]; i < edges_len && edges[i].from == node; i++)
      if (--indegree[edges[i].to] == 0) queue[tail++] = edges[i].to;
  }
  if (done != l->nodes_len) {
    int shown = 0;
    fail("line 0x%llx: no write order explains the reads with I/O accesses (%d of %d writes "
         "ordered)%s",
         (unsigned long long)ihn_model_line_addr(index), done, l->nodes_len,
         final_valid ? ", memory value included" : "");
    for (i = 0; i < l->log_len && shown < 24; i++, shown++) {
      io_access_t *a = &l->log[i];
      if (a->node >= 0) {
        printf("  write by agent %d value 0x%x mask 0x%016llx\n", a->agent, l->nodes[a->node].id,
               (unsigned long long)l->nodes[a->node].mask);
      } else {
        printf("  read by agent %d, source of each byte:", a->agent);
        for (b = 0; b < LINE_BYTES; b++) {
          if (a->src[b] == UNSEEN) printf("%s.", b % 8 ? "" : " ");
          else if (a->src[b] == UNKNOWN) printf("%s?", b % 8 ? "" : " ");
          else printf("%s%d", b % 8 ? "" : " ", a->src[b]);
        }
        printf("\n");
      }
    }
    if (final_valid) {
      printf("  memory, source of each byte:");
      for (b = 0; b < LINE_BYTES; b++) {
        if (final_src[b] == UNKNOWN) printf("%s?", b % 8 ? "" : " ");
        else printf("%s%d", b % 8 ? "" : " ", final_src[b]);
      }
      printf("\n");
    }
    for (i = 0; i < edges_len; i++)
      if (indegree[edges[i].to] > 0 && indegree[edges[i].from] > 0)
        printf("  unordered: write %d before write %d\n", edges[i].from, edges[i].to);
    bad = 1;
  }
  free(indegree);
  free(queue);
  free(first);
  return bad;
}

/* CALLS FROM THE I/O MASTER MODELS */
int ihn_io_write_byte(int index, unsigned id, int offset) {
  return io_byte(ihn_model_line_addr(index), id, offset);
}

/* One line request of an I/O write burst, with the bytes it writes */
void ihn_io_write(int agent, int index, unsigned id, unsigned long long mask) {
  io_line_t *l = &io_lines[index];
  unsigned char bytes[LINE_BYTES];
  io_access_t *a;
  int b;
  io_writes_seen++;
  for (b = 0; b < LINE_BYTES; b++) bytes[b] = io_byte(ihn_model_line_addr(index), id, b);
  l->touched = 1;
  l->written = 1;
  a = access_push(l, agent);
  a->node = node_push(l, id, agent, mask, bytes);
  l->nodes[a->node].byte_write = 1;
}

/* A write unique or an atomic of a caching port, with the bytes it writes */
void ihn_io_hook_write_bytes(int index, int agent, unsigned id, uint64_t mask,
                             const unsigned char *bytes) {
  io_line_t *l = &io_lines[index];
  io_access_t *a;
  l->written = 1;
  a = access_push(l, agent);
  a->node = node_push(l, id, agent, mask, bytes);
  l->nodes[a->node].byte_write = 1;
}

/* One line request of an I/O read: every seen byte must come from a write to the line */
int ihn_io_read(int agent, int index, unsigned long long mask, const uint32_t *beat0,
                const uint32_t *beat1) {
  io_line_t *l = &io_lines[index];
  unsigned char bytes[LINE_BYTES];
  io_access_t *a;
  int missing;
  io_reads_checked++;
  l->touched = 1;
  words_to_bytes(beat0, beat1, bytes);
  a = access_push(l, agent);
  a->mask = mask;
  missing = resolve(l, mask, bytes, a->src);
  if (missing) {
    int b;
    for (b = 0; b < LINE_BYTES; b++)
      if (((mask >> b) & 1) && a->src[b] == UNKNOWN) {
        int n, any = 0;
        for (n = 0; n < l->nodes_len; n++)
          if (((l->nodes[n].mask >> b) & 1) && l->nodes[n].bytes[b] == bytes[b]) any = 1;
        if (!any) break;
      }
    fail("I/O agent 0x%x read of line 0x%llx: %d bytes hold values that no write to the line "
         "made (first at byte %d, 0x%02x)",
         agent, (unsigned long long)ihn_model_line_addr(index), missing, b, b < 64 ? bytes[b] : 0);
    return 1;
  }
  return 0;
}

/* A line value that is not one whole-line pattern: accepted, and given an id, only on a line
   that an I/O port wrote and only when every byte comes from a write to it */
int ihn_io_value_id(int index, const uint32_t *beat0, const uint32_t *beat1, unsigned *id) {
  io_line_t *l;
  unsigned char bytes[LINE_BYTES];
  signed short src[LINE_BYTES];
  int k;
  *id = 0xFFFFFFFFu;
  if (!io_lines || index < 0 || index >= io_num_lines) return 0;
  l = &io_lines[index];
  if (!l->written) return 0;
  words_to_bytes(beat0, beat1, bytes);
  if (resolve(l, ~0ull, bytes, src)) return 0;
  for (k = 0; k < composites_len; k++)
    if (composites[k].index == index && !memcmp(composites[k].bytes, bytes, LINE_BYTES)) {
      *id = COMPOSITE_BIT | (unsigned)k;
      return 1;
    }
  if (composites_len == composites_cap) {
    composites_cap = composites_cap ? 2 * composites_cap : 64;
    composites = (io_composite_t *)realloc(composites, sizeof(io_composite_t) * (size_t)composites_cap);
  }
  composites[composites_len].index = index;
  memcpy(composites[composites_len].bytes, bytes, LINE_BYTES);
  *id = COMPOSITE_BIT | (unsigned)composites_len++;
  return 1;
}

/* Beat of a merged value, for a cluster or memory that sends it on */
void ihn_io_value_beat(unsigned id, int beat, uint32_t *data) {
  unsigned k = id & ~COMPOSITE_BIT;
  int w;
  for (w = 0; w < 8; w++) data[w] = 0;
  if (!(id & COMPOSITE_BIT) || (int)k >= composites_len) return;
  for (w = 0; w < 32; w++)
    data[w / 4] |= (uint32_t)composites[k].bytes[beat * 32 + w] << (8 * (w % 4));
}

void ihn_io_figures(void) {
  printf("model: %lld I/O line writes, %lld I/O line reads checked, %lld bytes of unresolved "
         "source, %d merged values\n",
         io_writes_seen, io_reads_checked, io_bytes_unresolved, composites_len);
  fflush(stdout);
}

#ifdef __cplusplus
}
#endif
