#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define WAYS 16
#define TREE_NODES 16
#define ENTRY_DATA_W 32
#define ENTRY_CODE_W 39
#define STATE_DATA_W 16
#define STATE_CODE_W 22
#define LOST_BIT 15
#define STATE_I 0
#define UNKNOWN (-1)
#define MESSAGE_SIZE 4096
#define MAX_RAMS 64
#define PATH_SIZE 256

/* MODEL STATE */
/* The stored code words are not modelled bit for bit, because the check-bit
   layout is the design's choice. Each word is kept as its data and the mask of
   bits flipped since the design last wrote it, so one flipped bit is a
   correctable error and two are uncorrectable. */
typedef struct {
  uint32_t data[WAYS];
  uint64_t flips[WAYS];
  int lost;
  uint64_t state_flips;
  int plru[TREE_NODES]; /* node 1 is the root, leaves are nodes 16 to 31 */
  unsigned ce_ways;
  unsigned ue_ways;
  int state_ce;
  int state_ue;
} set_model_t;

static set_model_t *sets;
static int num_sets;
static int num_cports;
static int tag_bits;
static char message[MESSAGE_SIZE];
static size_t message_len;
static long layout_canonical;
static long layout_other;
static long victims_by_tier[4];
static long victims_locked_target;

/* RAM BACKDOOR */
typedef struct {
  svScope scope;
  int depth;
  int width;
  char path[PATH_SIZE];
} ram_t;

static ram_t rams[MAX_RAMS];
static int ram_count;

extern long long tb_sf_ram_peek(int address);
extern void tb_sf_ram_poke(int address, long long value);

static void note(const char *format, ...) {
  va_list args;
  int written;
  if (message_len >= MESSAGE_SIZE - 1) {
    return;
  }
  va_start(args, format);
  written = vsnprintf(message + message_len, MESSAGE_SIZE - message_len, format, args);
  va_end(args);
  if (written > 0) {
    message_len += (size_t)written;
    if (message_len > MESSAGE_SIZE - 1) {
      message_len = MESSAGE_SIZE - 1;
    }
  }
}

static void clear_message(void) {
  message[0] = '\0';
  message_len = 0;
}

static int weight(uint64_t value) {
  int count = 0;
  while (value != 0) {
    value &= value - 1;
    count++;
  }
  return count;
}

static int lowest(unsigned mask) {
  int way;
  for (way = 0; way < WAYS; way++) {
    if ((mask >> way) & 1u) {
      return way;
    }
  }
  return 0;
}

/* ENTRY FIELDS */
static uint32_t presence_of(uint32_t data) { return data & ((1u << num_cports) - 1u); }

static uint32_t state_of(uint32_t data) { return (data >> num_cports) & 3u; }

static uint32_t tag_of(uint32_t data) {
  return (data >> (num_cports + 2)) & (uint32_t)((1ull << tag_bits) - 1ull);
}

static const char *state_name(uint32_t state) {
  static const char *names[4] = {"I", "S", "UC", "UD"};
  return names[state & 3u];
}

static void describe(char *text, size_t size, uint32_t data) {
  snprintf(text, size, "{tag 0x%x, %s, presence 0x%x}", tag_of(data), state_name(state_of(data)),
           presence_of(data));
}

/* REFERENCE SECDED ENCODER */
/* Extended Hamming with the data in the positions that are not powers of two,
   the Hamming bits above the data and the overall parity on top. It is used only
   to report whether the design stores this layout; every check that decides the
   test is independent of the layout. */
static uint64_t canonical_check(uint64_t data, int data_w, int check_w) {
  int hamming_w = check_w - 1;
  int position;
  int next = 0;
  int bit;
  uint64_t hamming = 0;
  int overall = 0;
  int placed[64];
  memset(placed, 0, sizeof placed);
  for (position = 1; position < 64 && next < data_w; position++) {
    if ((position & (position - 1)) != 0) {
      placed[position] = (int)((data >> next) & 1u);
      next++;
    }
  }
  for (bit = 0; bit < hamming_w; bit++) {
    int parity = 0;
    for (position = 1; position < 64; position++) {
      if ((position >> bit) & 1) {
        parity ^= placed[position];
      }
    }
    hamming |= (uint64_t)parity << bit;
  }
  overall = weight(data & ((1ull << data_w) - 1ull)) & 1;
  overall ^= weight(hamming) & 1;
  return hamming | ((uint64_t)overall << hamming_w);
}

/* PSEUDO-LRU TREE */
/* A node holds the side of the next victim: 0 the lower ways, 1 the upper ways,
   or UNKNOWN after init or a reset of the bits, whose encoding the design picks. */
static void plru_forget(set_model_t *set) {
  int node;
  for (node = 0; node < TREE_NODES; node++) {
    set->plru[node] = UNKNOWN;
  }
}

static void plru_touch(set_model_t *set, int way) {
  int node = 1;
  int level;
  for (level = 3; level >= 0; level--) {
    int side = (way >> level) & 1;
    set->plru[node] = !side;
    node = 2 * node + side;
  }
}

static unsigned plru_targets_below(const set_model_t *set, int node) {
  if (node >= TREE_NODES) {
    return 1u << (node - TREE_NODES);
  }
  if (set->plru[node] == UNKNOWN) {
    return plru_targets_below(set, 2 * node) | plru_targets_below(set, 2 * node + 1);
  }
  return plru_targets_below(set, 2 * node + set->plru[node]);
}

static void plru_learn(set_model_t *set, int way) {
  int node = 1;
  int level;
  for (level = 3; level >= 0; level--) {
    int side = (way >> level) & 1;
    if (set->plru[node] == UNKNOWN) {
      set->plru[node] = side;
    }
    node = 2 * node + side;
  }
}

/* DPI INTERFACE */
const char *sfm_message(void) { return message; }

void sfm_ram_register(int depth, int width, const char *path) {
  if (ram_count < MAX_RAMS) {
    rams[ram_count].scope = svGetScope();
    rams[ram_count].depth = depth;
    rams[ram_count].width = width;
    snprintf(rams[ram_count].path, PATH_SIZE, "%s", path);
    ram_count++;
  }
}

int sfm_ram_count(void) { return ram_count; }

int sfm_ram_depth(int ram) { return rams[ram].depth; }

int sfm_ram_width(int ram) { return rams[ram].width; }

const char *sfm_ram_path(int ram) { return rams[ram].path; }

long long sfm_ram_peek(int ram, int address) {
  svSetScope(rams[ram].scope);
  return tb_sf_ram_peek(address);
}

void sfm_ram_poke(int ram, int address, long long value) {
  svSetScope(rams[ram].scope);
  tb_sf_ram_poke(address, value);
}

void sfm_config(int sets_in_build, int cports, int tag_w) {
  free(sets);
  num_sets = sets_in_build;
  num_cports = cports;
  tag_bits = tag_w;
  sets = (set_model_t *)calloc((size_t)num_sets, sizeof(set_model_t));
  layout_canonical = 0;
  layout_other = 0;
  memset(victims_by_tier, 0, sizeof victims_by_tier);
  victims_locked_target = 0;
}

/* Every set as the init engine leaves it */
void sfm_reset(void) {
  int index;
  for (index = 0; index < num_sets; index++) {
    set_model_t *set = &sets[index];
    memset(set, 0, sizeof *set);
    plru_forget(set);
  }
  clear_message();
}

/* way -1 names the set-state word */
int sfm_weight(int set_index, int way) {
  set_model_t *set = &sets[set_index];
  return weight(way < 0 ? set->state_flips : set->flips[way]);
}

void sfm_inject(int set_index, int way, long long mask) {
  set_model_t *set = &sets[set_index];
  if (way < 0) {
    set->state_flips ^= (uint64_t)mask;
  } else {
    set->flips[way] ^= (uint64_t)mask;
  }
}

int sfm_entry(int set_index, int way) { return (int)sets[set_index].data[way]; }

int sfm_lost(int set_index) { return sets[set_index].lost; }

/* Mask of ways that are valid after correction */
int sfm_valid_ways(int set_index) {
  set_model_t *set = &sets[set_index];
  unsigned valid = 0;
  int way;
  for (way = 0; way < WAYS; way++) {
    if (weight(set->flips[way]) < 2 && state_of(set->data[way]) != STATE_I) {
      valid |= 1u << way;
    }
  }
  return (int)valid;
}

/* Check one lookup against the model and record what the s5 write must repair.
   Returns the number of mismatches, which sfm_message() describes. */
int sfm_lookup(int set_index, int tag, int locked, int domain, int dut_hit, int dut_way,
               int dut_entry, int dut_lost, int dut_victim_ok, int dut_victim_way,
               int dut_victim_entry, int *exp_hit, int *exp_way, int *exp_lost,
               int *exp_victim_ok, int *exp_victim_way, int *ce_count, int *ue_ways,
               int *state_ue) {
  set_model_t *set = &sets[set_index];
  unsigned valid = 0;
  unsigned hits = 0;
  unsigned candidates = ~(unsigned)locked & 0xffffu;
  unsigned legal = 0;
  unsigned no_holder = 0;
  unsigned targets = 0;
  int tier = 0;
  int mismatches = 0;
  int lost;
  int way;
  char expected_text[96];
  char seen_text[96];

  clear_message();
  set->ce_ways = 0;
  set->ue_ways = 0;
  set->state_ce = 0;
  set->state_ue = 0;

  /* ERRORS AND VALID WAYS */
  for (way = 0; way < WAYS; way++) {
    int bad = weight(set->flips[way]);
    if (bad == 1) {
      set->ce_ways |= 1u << way;
    } else if (bad == 2) {
      set->ue_ways |= 1u << way;
    }
    if (bad < 2 && state_of(set->data[way]) != STATE_I) {
      valid |= 1u << way;
      if (tag_of(set->data[way]) == (uint32_t)tag) {
        hits |= 1u << way;
      }
      if ((presence_of(set->data[way]) & (uint32_t)domain) == 0) {
        no_holder |= 1u << way;
      }
    }
  }
  set->state_ce = weight(set->state_flips) == 1;
  set->state_ue = weight(set->state_flips) == 2;
  lost = set->lost || set->state_ue || set->ue_ways != 0;

  *ce_count = weight(set->ce_ways) + set->state_ce;
  *ue_ways = (int)set->ue_ways;
  *state_ue = set->state_ue;

  if (weight(hits) > 1) {
    note("model: tag 0x%x is valid in ways 0x%04x of set %d; ", tag, hits, set_index);
    mismatches++;
  }

  /* HIT, ENTRY AND LOST FLAG */
  *exp_hit = hits != 0;
  *exp_way = lowest(hits);
  *exp_lost = lost;
  if (dut_hit != *exp_hit) {
    note("hit: expected %d, seen %d; ", *exp_hit, dut_hit);
    mismatches++;
  } else if (*exp_hit) {
    if (dut_way != *exp_way) {
      note("hit way: expected %d, seen %d; ", *exp_way, dut_way);
      mismatches++;
    } else if ((uint32_t)dut_entry != set->data[*exp_way]) {
      describe(expected_text, sizeof expected_text, set->data[*exp_way]);
      describe(seen_text, sizeof seen_text, (uint32_t)dut_entry);
      note("hit entry: expected %s, seen %s; ", expected_text, seen_text);
      mismatches++;
    }
  }
  if (dut_lost != lost) {
    note("lost: expected %d (flag %d, set-state UE %d, way UE 0x%04x), seen %d; ", lost,
         set->lost, set->state_ue, set->ue_ways, dut_lost);
    mismatches++;
  }

  /* VICTIM */
  /* The order of preference is fixed, the choice inside a class is free. The
     pseudo-LRU way is checked exactly when every way it can name is unlocked. */
  *exp_victim_ok = candidates != 0;
  *exp_victim_way = 0;
  if (candidates != 0) {
    if ((candidates & ~valid) != 0) {
      legal = candidates & ~valid;
      tier = 1;
    } else if ((candidates & no_holder) != 0) {
      legal = candidates & no_holder;
      tier = 2;
    } else {
      /* An uncorrectable set-state word leaves the pseudo-LRU bits of this lookup open */
      targets = set->state_ue ? 0xffffu : plru_targets_below(set, 1);
      tier = 3;
      if ((targets & ~candidates) == 0) {
        legal = targets;
      } else {
        legal = candidates;
        victims_locked_target++;
      }
    }
    *exp_victim_way = lowest(legal);
  }
  if (dut_victim_ok != *exp_victim_ok) {
    note("victim_ok: expected %d (locked 0x%04x), seen %d; ", *exp_victim_ok, locked,
         dut_victim_ok);
    mismatches++;
  } else if (candidates != 0) {
    if (((legal >> (dut_victim_way & 15)) & 1u) == 0) {
      note("victim way: expected one of 0x%04x (class %d: %s; locked 0x%04x, valid 0x%04x, "
           "no holder in domain 0x%04x, pseudo-LRU targets 0x%04x), seen %d; ",
           legal, tier,
           tier == 1 ? "invalid" : tier == 2 ? "no holder in domain" : "pseudo-LRU", locked,
           valid, no_holder, targets, dut_victim_way);
      mismatches++;
    } else {
      way = dut_victim_way & 15;
      *exp_victim_way = way;
      victims_by_tier[tier]++;
      if ((valid >> way) & 1u) {
        if ((uint32_t)dut_victim_entry != set->data[way]) {
          describe(expected_text, sizeof expected_text, set->data[way]);
          describe(seen_text, sizeof seen_text, (uint32_t)dut_victim_entry);
          note("victim entry of way %d: expected %s, seen %s; ", way, expected_text, seen_text);
          mismatches++;
        }
      } else if (state_of((uint32_t)dut_victim_entry) != STATE_I) {
        describe(seen_text, sizeof seen_text, (uint32_t)dut_victim_entry);
        note("victim entry of invalid way %d: expected state I, seen %s; ", way, seen_text);
        mismatches++;
      }
      if (tier == 3 && legal == targets) {
        plru_learn(set, way);
      }
    }
  }
  return mismatches;
}

/* The s5 write of a lookup: repairs found by the lookup, then the entry write */
void sfm_commit(int set_index, int write_valid, int write_way, int write_entry, int touch) {
  set_model_t *set = &sets[set_index];
  int way;
  for (way = 0; way < WAYS; way++) {
    if ((set->ce_ways >> way) & 1u) {
      set->flips[way] = 0;
    }
    if ((set->ue_ways >> way) & 1u) {
      set->flips[way] = 0;
      set->data[way] = 0;
    }
  }
  if (set->ue_ways != 0) {
    set->lost = 1;
  }
  if (set->state_ue) {
    set->lost = 1;
    plru_forget(set);
  }
  if (set->state_ce || set->state_ue) {
    set->state_flips = 0;
  }
  if (write_valid) {
    set->data[write_way & 15] = (uint32_t)write_entry;
    set->flips[write_way & 15] = 0;
    /* Whether the touch lands before or after the reset of the bits is open */
    if (touch && !set->state_ue) {
      plru_touch(set, write_way & 15);
    }
  }
  set->ce_ways = 0;
  set->ue_ways = 0;
  set->state_ce = 0;
  set->state_ue = 0;
}

/* Errors the design finds when it reads the set, before the lookup is checked */
void sfm_errors(int set_index, int *ce_ways, int *state_ce, int *ue_ways, int *state_ue) {
  set_model_t *set = &sets[set_index];
  unsigned ce = 0;
  unsigned ue = 0;
  int way;
  for (way = 0; way < WAYS; way++) {
    int bad = weight(set->flips[way]);
    if (bad == 1) {
      ce |= 1u << way;
    } else if (bad == 2) {
      ue |= 1u << way;
    }
  }
  *ce_ways = (int)ce;
  *state_ce = weight(set->state_flips) == 1;
  *ue_ways = (int)ue;
  *state_ue = weight(set->state_flips) == 2;
}

/* The lost-flag clear rewrites the set-state word only. With repairs allowed it also
   corrects ways and invalidates uncorrectable ones, which then leave the flag set. */
void sfm_clear_lost(int set_index, int repairs) {
  set_model_t *set = &sets[set_index];
  int way;
  if (weight(set->state_flips) == 2) {
    plru_forget(set);
  }
  set->state_flips = 0;
  set->lost = 0;
  if (repairs) {
    for (way = 0; way < WAYS; way++) {
      int bad = weight(set->flips[way]);
      if (bad == 2) {
        set->data[way] = 0;
        set->lost = 1;
      }
      set->flips[way] = 0;
    }
  }
}

/* The exit sweep of one set, after the same repairs as a lookup. Every valid way
   drops the bits of the swept ports, and a way left without presence becomes I.
   An entry that named a swept port whose clean evictions reach the filter is an
   exit error, except in a set whose flag was already set, where presence is a
   superset by design. Returns the errors per port, five bits each from bit 0,
   and the lowest way with an error (-1 for none). */
int sfm_sweep(int set_index, int mask, int silent, int *first_way) {
  set_model_t *set = &sets[set_index];
  int lost_before = set->lost || weight(set->state_flips) == 2;
  unsigned report = lost_before ? 0u : ((unsigned)mask & ~(unsigned)silent);
  int counts = 0;
  int way;
  int port;
  *first_way = -1;
  for (way = 0; way < WAYS; way++) {
    uint32_t data = set->data[way];
    uint32_t presence = presence_of(data);
    int bad = weight(set->flips[way]);
    if (bad >= 2 || state_of(data) == STATE_I || (presence & (unsigned)mask) == 0) {
      continue;
    }
    if (presence & report) {
      if (*first_way < 0) {
        *first_way = way;
      }
      for (port = 0; port < num_cports; port++) {
        if ((presence & report) >> port & 1u) {
          counts += 1 << (5 * port);
        }
      }
    }
    presence &= ~(unsigned)mask;
    data = (data & ~((1u << num_cports) - 1u)) | presence;
    if (presence == 0) {
      data &= ~(3u << num_cports);
    }
    set->data[way] = data;
  }
  {
    int ce, state_ce, ue, state_ue;
    sfm_errors(set_index, &ce, &state_ce, &ue, &state_ue);
    set->ce_ways = (unsigned)ce;
    set->ue_ways = (unsigned)ue;
    set->state_ce = state_ce;
    set->state_ue = state_ue;
  }
  sfm_commit(set_index, 0, 0, 0, 0);
  return counts;
}

/* Check the raw codes of a debug read. The data lies below the check bits. */
int sfm_debug(int set_index, int way, long long entry_code, int state_code) {
  set_model_t *set = &sets[set_index];
  uint64_t entry_clean = (uint64_t)entry_code ^ set->flips[way];
  uint64_t state_clean = (uint64_t)(uint32_t)state_code ^ set->state_flips;
  uint32_t entry_data = (uint32_t)(entry_clean & 0xffffffffull);
  uint32_t expected = set->data[way];
  int mismatches = 0;
  char expected_text[96];
  char seen_text[96];

  clear_message();
  if (state_of(expected) != STATE_I) {
    if (entry_data != expected) {
      describe(expected_text, sizeof expected_text, expected);
      describe(seen_text, sizeof seen_text, entry_data);
      note("debug entry data of way %d: expected %s (0x%08x), seen 0x%08x %s; ", way,
           expected_text, expected, entry_data, seen_text);
      mismatches++;
    }
  } else if (state_of(entry_data) != STATE_I) {
    note("debug entry data of way %d: expected state I, seen 0x%08x; ", way, entry_data);
    mismatches++;
  }
  if ((int)((state_clean >> LOST_BIT) & 1u) != set->lost) {
    note("debug lost flag: expected %d, seen %d; ", set->lost,
         (int)((state_clean >> LOST_BIT) & 1u));
    mismatches++;
  }

  /* LAYOUT REPORT */
  if (set->flips[way] == 0 && state_of(expected) != STATE_I) {
    uint64_t check = entry_clean >> ENTRY_DATA_W;
    if (check == canonical_check(entry_data, ENTRY_DATA_W, ENTRY_CODE_W - ENTRY_DATA_W)) {
      layout_canonical++;
    } else {
      layout_other++;
    }
  }
  if (set->state_flips == 0) {
    uint64_t check = state_clean >> STATE_DATA_W;
    if (check == canonical_check(state_clean & 0xffffu, STATE_DATA_W,
                                 STATE_CODE_W - STATE_DATA_W)) {
      layout_canonical++;
    } else {
      layout_other++;
    }
  }
  return mismatches;
}

/* One line on the victim classes seen and the stored code layout */
const char *sfm_summary(void) {
  clear_message();
  note("victims: %ld invalid, %ld without a holder in the domain, %ld pseudo-LRU "
       "(%ld with a locked target); stored codes in the reference layout: %ld of %ld",
       victims_by_tier[1], victims_by_tier[2], victims_by_tier[3], victims_locked_target,
       layout_canonical, layout_canonical + layout_other);
  return message;
}

#ifdef __cplusplus
}
#endif
