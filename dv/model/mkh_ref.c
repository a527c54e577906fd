#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mkh_ref.h"

#define LINE_BYTES 64
#define HISTORY 32
#define MAX_SUBSET_WRITES 12
#define AGENT_WORDS 4 /* up to 256 caching agents */
#define MAX_CANDIDATES 256
#define MAX_FLOATING 64
#define MAX_BRANCH 10 /* Evicts that may fall on either side of one lookup */
#define MAX_MODE_WRITES 64
#define NOT_TAKEN 0x7fffffffffffffffll

/* TYPES */
/* One directory entry that the ports allow. applied marks the floating Evicts of the line
   that this entry has already taken. */
typedef struct {
  int kind;
  int either; /* overflowed while the mode was free: counted or coarse */
  int count;
  int owner;
  uint64_t groups;
  uint64_t listed[AGENT_WORDS];
  uint64_t applied;
} dir_entry;

/* An Evict acts on the entry somewhere between its request and its Comp. */
typedef struct {
  int agent;
  long long sent;
  long long comp; /* -1 until the Comp is on the port */
} floating_evict;

typedef struct {
  int agent;
  int txn;
  uint8_t mask[LINE_BYTES];
  uint8_t data[LINE_BYTES];
  int done; /* its Comp has arrived */
  long long done_cycle;
  long long taken; /* cycle of its last request flit at the home, NOT_TAKEN before */
} pending_write;

typedef struct {
  long long line;
  int used;
  uint8_t base[LINE_BYTES];
  long long base_taken[LINE_BYTES]; /* taken cycle of the partial write each base byte holds */
  long long seq; /* versions committed so far, the newest is seq */
  uint8_t history[HISTORY][LINE_BYTES];
  uint8_t *state;
  uint8_t *evicting; /* Evict sent, Comp not yet back: the copy is kept only to answer a snoop */
  int writers;
  int readers;
  int counted;
  pending_write *pending;
  int pending_count;
  int pending_capacity;
  int lost;
  int errors;
  int home_owned; /* the last atomic left the line in the home buffer, as far as the ports show */
  int stash_state; /* REF_STASH_NONE, OFFERED, ACCEPTED or DECLINED, the last offer's */
  int stash_target;
  dir_entry *entries; /* directory entries the ports still allow */
  int entry_count;
  floating_evict evicts[MAX_FLOATING];
  int evict_count;
  long long last_lookup; /* first answer of the last transaction that looked the line up */
} line_record;

/* MODEL STATE */
static int num_ca = 64;
static int num_ptrs = 4;
static int verbose = 0;
static line_record *table = NULL;
static long long table_capacity = 0;
static long long table_used = 0;
static long long *line_list = NULL;
static long long line_list_capacity = 0;

static const char *state_name[4] = {"I", "S", "E", "M"};

/* BYTE PACKING */
static void unpack_line(const svBitVecVal *words, uint8_t *bytes) {
  for (int i = 0; i < LINE_BYTES; i++) bytes[i] = (uint8_t)(words[i / 4] >> (8 * (i % 4)));
}

static void pack_line(const uint8_t *bytes, svBitVecVal *words) {
  for (int w = 0; w < LINE_BYTES / 4; w++) {
    words[w] = (svBitVecVal)bytes[4 * w] | ((svBitVecVal)bytes[4 * w + 1] << 8) |
               ((svBitVecVal)bytes[4 * w + 2] << 16) | ((svBitVecVal)bytes[4 * w + 3] << 24);
  }
}

static void unpack_mask(const svBitVecVal *words, uint8_t *mask) {
  for (int i = 0; i < LINE_BYTES; i++) mask[i] = (words[i / 32] >> (i % 32)) & 1u;
}

static void print_line(const char *label, const uint8_t *bytes) {
  printf("REF   %-9s ", label);
  for (int i = LINE_BYTES - 1; i >= 0; i--) printf("%02x", bytes[i]);
  printf("\n");
}

/* INITIAL MEMORY */
static uint64_t mix64(uint64_t x) {
  x += 0x9e3779b97f4a7c15ull;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
  return x ^ (x >> 31);
}

static void initial_bytes(long long line, uint8_t *bytes) {
  for (int w = 0; w < LINE_BYTES / 8; w++) {
    uint64_t v = mix64(((uint64_t)line << 3) | (uint64_t)w);
    for (int b = 0; b < 8; b++) bytes[8 * w + b] = (uint8_t)(v >> (8 * b));
  }
}

/* LINE TABLE */
static uint64_t hash_line(long long line) { return mix64((uint64_t)line); }

static void table_grow(void);

static line_record *find_line(long long line, int create) {
  if (table_capacity == 0) {
    if (!create) return NULL;
    table_grow();
  }
  uint64_t slot = hash_line(line) & (uint64_t)(table_capacity - 1);
  while (table[slot].used) {
    if (table[slot].line == line) return &table[slot];
    slot = (slot + 1) & (uint64_t)(table_capacity - 1);
  }
  if (!create) return NULL;
  if (2 * (table_used + 1) > table_capacity) {
    table_grow();
    return find_line(line, create);
  }
  line_record *rec = &table[slot];
  memset(rec, 0, sizeof(*rec));
  rec->used = 1;
  rec->line = line;
  initial_bytes(line, rec->base);
  memcpy(rec->history[0], rec->base, LINE_BYTES);
  rec->state = (uint8_t *)calloc((size_t)num_ca, 1);
  rec->evicting = (uint8_t *)calloc((size_t)num_ca, 1);
  rec->entries = (dir_entry *)calloc(MAX_CANDIDATES, sizeof(dir_entry));
  rec->entry_count = 1;
  if (table_used == line_list_capacity) {
    line_list_capacity = line_list_capacity ? 2 * line_list_capacity : 1024;
    line_list = (long long *)realloc(line_list, (size_t)line_list_capacity * sizeof(long long));
  }
  line_list[table_used] = line;
  table_used++;
  return rec;
}

static void table_grow(void) {
  line_record *old = table;
  long long old_capacity = table_capacity;
  table_capacity = table_capacity ? 2 * table_capacity : 4096;
  table = (line_record *)calloc((size_t)table_capacity, sizeof(line_record));
  for (long long i = 0; i < old_capacity; i++) {
    if (!old[i].used) continue;
    uint64_t slot = hash_line(old[i].line) & (uint64_t)(table_capacity - 1);
    while (table[slot].used) slot = (slot + 1) & (uint64_t)(table_capacity - 1);
    table[slot] = old[i];
  }
  free(old);
}

static void table_free(void) {
  for (long long i = 0; i < table_capacity; i++) {
    if (!table[i].used) continue;
    free(table[i].state);
    free(table[i].evicting);
    free(table[i].pending);
    free(table[i].entries);
  }
  free(table);
  free(line_list);
  table = NULL;
  line_list = NULL;
  table_capacity = 0;
  table_used = 0;
  line_list_capacity = 0;
}

static void commit_version(line_record *rec) {
  rec->seq++;
  memcpy(rec->history[rec->seq % HISTORY], rec->base, LINE_BYTES);
}

/* SET-UP */
void ref_init(int ca, int ptrs, int seed) {
  (void)seed;
  table_free();
  num_ca = ca;
  num_ptrs = ptrs;
}

void ref_set_verbose(int level) { verbose = level; }

/* MEMORY IMAGE AND VALUES */
void ref_mem_initial(long long line, svBitVecVal *data) {
  uint8_t bytes[LINE_BYTES];
  initial_bytes(line, bytes);
  pack_line(bytes, data);
}

void ref_latest(long long line, svBitVecVal *data) {
  line_record *rec = find_line(line, 1);
  pack_line(rec->base, data);
}

int ref_store(long long line, int agent, const svBitVecVal *mask, const svBitVecVal *data) {
  line_record *rec = find_line(line, 1);
  uint8_t m[LINE_BYTES], d[LINE_BYTES];
  unpack_mask(mask, m);
  unpack_line(data, d);
  int bad = rec->state[agent] != REF_LST_E && rec->state[agent] != REF_LST_M;
  if (bad) printf("REF   store by agent %d to line %llx held in %s\n", agent, line, state_name[rec->state[agent]]);
  for (int i = 0; i < LINE_BYTES; i++)
    if (m[i]) rec->base[i] = d[i];
  commit_version(rec);
  return bad;
}

/* PARTIAL WRITE ORDER */
/* Pending writes of a line are applied in the order the home took their request flits. On
   the base, a write taken before the one whose byte the base holds is already overwritten. */
static int ordered_writer(const line_record *rec, const long long *version_taken, unsigned long long subset, int b) {
  long long last = version_taken ? version_taken[b] : -1;
  int writer = -1;
  for (int i = 0; i < rec->pending_count && i < 64; i++) {
    const pending_write *w = &rec->pending[i];
    if (!((subset >> i) & 1ull) || !w->mask[b] || w->taken < last) continue;
    last = w->taken;
    writer = i;
  }
  return writer;
}

static int ordered_byte(const line_record *rec, const uint8_t *version, const long long *version_taken,
                        unsigned long long subset, int b) {
  int writer = ordered_writer(rec, version_taken, subset, b);
  return writer < 0 ? version[b] : rec->pending[writer].data[b];
}

/* Any order of calls gives the ordered result, because a byte keeps the latest taken write. */
static void apply_write(line_record *rec, const pending_write *w) {
  for (int b = 0; b < LINE_BYTES; b++) {
    if (!w->mask[b] || w->taken < rec->base_taken[b]) continue;
    rec->base[b] = w->data[b];
    if (w->taken != NOT_TAKEN) rec->base_taken[b] = w->taken;
  }
}

void ref_wp_request(long long line, int agent, int txn, const svBitVecVal *mask, const svBitVecVal *data) {
  line_record *rec = find_line(line, 1);
  if (rec->pending_count == rec->pending_capacity) {
    rec->pending_capacity = rec->pending_capacity ? 2 * rec->pending_capacity : 4;
    rec->pending = (pending_write *)realloc(rec->pending, (size_t)rec->pending_capacity * sizeof(pending_write));
  }
  pending_write *w = &rec->pending[rec->pending_count++];
  w->agent = agent;
  w->txn = txn;
  w->done = 0;
  w->taken = NOT_TAKEN;
  if (verbose) printf("REF   line %llx: partial write of agent %d txn %d pending, %d now\n", line, agent, txn, rec->pending_count);
  unpack_mask(mask, w->mask);
  unpack_line(data, w->data);
}

static int find_pending(line_record *rec, int agent, int txn) {
  for (int i = 0; i < rec->pending_count; i++)
    if (rec->pending[i].agent == agent && rec->pending[i].txn == txn) return i;
  return -1;
}

static void remove_pending(line_record *rec, int index) {
  for (int i = index; i + 1 < rec->pending_count; i++) rec->pending[i] = rec->pending[i + 1];
  rec->pending_count--;
}

/* A retried request is taken again with its resend, so the last flit on the port counts. */
void ref_wp_taken(long long line, int agent, int txn, long long cycle) {
  line_record *rec = find_line(line, 0);
  int index = rec ? find_pending(rec, agent, txn) : -1;
  if (index < 0) return;
  rec->pending[index].taken = cycle;
  if (verbose)
    printf("REF   line %llx: partial write of agent %d txn %d taken in cycle %lld\n", line, agent, txn, cycle);
}

/* A write that no read has shown yet commits at its Comp at the latest. When another pending
   write overlaps it, it stays pending until a read shows how far the line has got or the test
   ends, because the Comp of a write taken earlier may still be on its way. */
int ref_wp_comp(long long line, int agent, int txn, long long cycle) {
  line_record *rec = find_line(line, 1);
  int index = find_pending(rec, agent, txn);
  if (index < 0) return 0;
  pending_write *w = &rec->pending[index];
  w->done = 1;
  w->done_cycle = cycle;
  if (verbose) printf("REF   line %llx: Comp of partial write of agent %d txn %d\n", line, agent, txn);
  for (int i = 0; i < rec->pending_count; i++) {
    if (i == index) continue;
    for (int b = 0; b < LINE_BYTES; b++)
      if (w->mask[b] && rec->pending[i].mask[b]) return 0;
  }
  apply_write(rec, w);
  commit_version(rec);
  remove_pending(rec, index);
  return 1;
}

/* The testbench knows that this write is serialized ahead of an atomic, so it commits now. */
int ref_wp_commit(long long line, int agent, int txn) {
  line_record *rec = find_line(line, 1);
  int index = find_pending(rec, agent, txn);
  if (index < 0) return 0;
  apply_write(rec, &rec->pending[index]);
  commit_version(rec);
  remove_pending(rec, index);
  return 1;
}

void ref_wp_drop(long long line, int agent, int txn) {
  line_record *rec = find_line(line, 1);
  int index = find_pending(rec, agent, txn);
  if (index >= 0) remove_pending(rec, index);
}

int ref_pending_writes(long long line) {
  line_record *rec = find_line(line, 0);
  return rec ? rec->pending_count : 0;
}

long long ref_once_start(long long line) { return find_line(line, 1)->seq; }

/* A read agrees with version plus the pending writes in subset when each byte equals that of
   the last write of the subset taken that covers it, or the version's byte where none does. */
static int subset_matches(line_record *rec, const uint8_t *version, const long long *version_taken,
                          unsigned long long subset, const uint8_t *seen) {
  for (int b = 0; b < LINE_BYTES; b++)
    if (ordered_byte(rec, version, version_taken, subset, b) != seen[b]) return 0;
  return 1;
}

static int popcount64(unsigned long long v) {
  int n = 0;
  while (v) {
    n += (int)(v & 1ull);
    v >>= 1;
  }
  return n;
}

/* Returns the smallest matching subset that holds every write in forced, or -1 when none
   matches. A write whose bytes a later write of the subset covers is not shown by the read,
   so it stays pending unless it is forced. */
static long long best_subset(line_record *rec, const uint8_t *version, const long long *version_taken,
                             const uint8_t *seen, unsigned long long forced) {
  int n = rec->pending_count;
  int optional[64];
  int count = 0;
  long long best = -1;
  for (int i = 0; i < n && i < 64; i++)
    if (!((forced >> i) & 1ull)) optional[count++] = i;
  if (count > MAX_SUBSET_WRITES) count = MAX_SUBSET_WRITES;
  for (unsigned long long s = 0; s < (1ull << count); s++) {
    unsigned long long subset = forced;
    for (int j = 0; j < count; j++)
      if ((s >> j) & 1ull) subset |= 1ull << optional[j];
    if ((best < 0 || popcount64(subset) < popcount64((unsigned long long)best)) &&
        subset_matches(rec, version, version_taken, subset, seen))
      best = (long long)subset;
  }
  return best;
}

static void report_read(const char *kind, line_record *rec, int agent, const uint8_t *seen) {
  printf("REF   %s of line %llx by agent %d does not match, %d writes pending\n", kind, rec->line, agent,
         rec->pending_count);
  print_line("seen", seen);
  print_line("expected", rec->base);
  for (int i = 0; i < rec->pending_count; i++) {
    uint8_t merged[LINE_BYTES];
    for (int b = 0; b < LINE_BYTES; b++) merged[b] = rec->pending[i].mask[b] ? rec->pending[i].data[b] : rec->base[b];
    print_line("or", merged);
  }
}

/* A caching agent's data must be the newest committed value. Pending partial writes that it
   shows are committed now, and so are those in forced. */
static int check_line_data(line_record *rec, const char *kind, int agent, long long issued, unsigned long long forced,
                           const uint8_t *seen) {
  /* a write whose Comp came before the read was issued is serialized before the read */
  for (int i = 0; i < rec->pending_count && i < 64; i++)
    if (rec->pending[i].done && rec->pending[i].done_cycle < issued) forced |= 1ull << i;
  long long subset = best_subset(rec, rec->base, rec->base_taken, seen, forced);
  if (subset < 0) {
    report_read(kind, rec, agent, seen);
    return 1;
  }
  if (subset == 0) return 0;
  if (verbose) printf("REF   line %llx: %s by agent %d shows writes %llx\n", rec->line, kind, agent, subset);
  for (int b = 0; b < LINE_BYTES; b++) {
    int writer = ordered_writer(rec, rec->base_taken, (unsigned long long)subset, b);
    if (writer >= 0 && rec->pending[writer].taken != NOT_TAKEN) rec->base_taken[b] = rec->pending[writer].taken;
  }
  memcpy(rec->base, seen, LINE_BYTES);

  /* A completed write whose bytes the writes shown here all cover, and that the home took
     before them, is overwritten for good. */
  unsigned long long covered_old = 0;
  for (int i = 0; i < rec->pending_count && i < 64; i++) {
    pending_write *p = &rec->pending[i];
    if (((subset >> i) & 1ull) || !p->done) continue;
    int covered = 1;
    for (int b = 0; b < LINE_BYTES && covered; b++) {
      if (!p->mask[b]) continue;
      covered = 0;
      for (int j = 0; j < rec->pending_count && j < 64; j++) {
        pending_write *q = &rec->pending[j];
        if (((subset >> j) & 1ull) && q->mask[b] && p->taken < q->taken) covered = 1;
      }
    }
    if (covered) covered_old |= 1ull << i;
  }
  for (int i = rec->pending_count - 1; i >= 0; i--)
    if (((((unsigned long long)subset) | covered_old) >> i) & 1ull) remove_pending(rec, i);
  commit_version(rec);
  return 0;
}

int ref_check_read(long long line, int agent, long long issued, const svBitVecVal *data) {
  line_record *rec = find_line(line, 1);
  uint8_t seen[LINE_BYTES];
  if (rec->lost) return 0;
  unpack_line(data, seen);
  return check_line_data(rec, "read", agent, issued, 0, seen);
}

/* STASHING */
/* The offer comes after every holder has been invalidated and the writer has its line
   complete, so no copy may remain. Returns 1 when one does, 2 when an offer is already open. */
int ref_stash_offer(long long line, int target) {
  line_record *rec = find_line(line, 1);
  int bad = 0;
  if (rec->stash_state == REF_STASH_OFFERED) {
    printf("REF   line %llx offered to agent %d while the offer to agent %d is open\n", line, target,
           rec->stash_target);
    bad = 2;
  }
  /* an evicting copy is kept only to answer a snoop */
  for (int a = 0; a < num_ca && !bad; a++)
    if (rec->state[a] != REF_LST_I && !rec->evicting[a]) {
      printf("REF   line %llx offered to agent %d while agent %d holds it in %s\n", line, target, a,
             state_name[rec->state[a]]);
      bad = 1;
    }
  rec->stash_state = REF_STASH_OFFERED;
  rec->stash_target = target;
  if (verbose) printf("REF   line %llx: stash offered to agent %d\n", line, target);
  return bad;
}

/* The fill of an accepted stash is the newest value with the writer's bytes, and with every
   write whose Comp has been seen, because the line stays locked from the stash's lookup until
   the target's CompAck. Returns 1 for wrong data, 2 when no offer to this target is open. */
int ref_check_stash(long long line, int target, int writer, int txn, const svBitVecVal *data) {
  line_record *rec = find_line(line, 1);
  uint8_t seen[LINE_BYTES];
  unsigned long long forced = 0;
  int bad = 0;
  if (rec->stash_state != REF_STASH_OFFERED || rec->stash_target != target) {
    printf("REF   line %llx: stash data to agent %d without an open offer to it\n", line, target);
    bad = 2;
  }
  rec->stash_state = REF_STASH_ACCEPTED;
  if (rec->lost) return bad;
  unpack_line(data, seen);
  int index = find_pending(rec, writer, txn);
  if (index >= 0 && index < 64) forced |= 1ull << index;
  for (int i = 0; i < rec->pending_count && i < 64; i++)
    if (rec->pending[i].done) forced |= 1ull << i;
  if (check_line_data(rec, "stash", target, 0, forced, seen)) bad = 1;
  return bad;
}

/* A decline leaves the line with no entry, and the home writes the full line to memory. */
int ref_stash_decline(long long line, int target) {
  line_record *rec = find_line(line, 1);
  int bad = rec->stash_state != REF_STASH_OFFERED || rec->stash_target != target;
  if (bad) printf("REF   line %llx: decline by agent %d without an open offer to it\n", line, target);
  rec->stash_state = REF_STASH_DECLINED;
  return bad;
}

int ref_stash_state(long long line, int *target) {
  line_record *rec = find_line(line, 0);
  *target = rec ? rec->stash_target : -1;
  return rec ? rec->stash_state : REF_STASH_NONE;
}

/* A ReadOnce may return any version committed since its request, with any pending writes
   applied over it in taken order. */
int ref_check_once(long long line, int agent, long long start, const svBitVecVal *data) {
  line_record *rec = find_line(line, 1);
  uint8_t seen[LINE_BYTES];
  if (rec->lost) return 0;
  unpack_line(data, seen);
  long long first = start;
  if (first < rec->seq - HISTORY + 1) first = rec->seq - HISTORY + 1;
  if (first < 0) first = 0;
  for (long long v = first; v <= rec->seq; v++) {
    if (v == rec->seq && best_subset(rec, rec->base, rec->base_taken, seen, 0) >= 0) return 0;
    if (v < rec->seq && best_subset(rec, rec->history[v % HISTORY], NULL, seen, 0) >= 0) return 0;
  }
  report_read("ReadOnce", rec, agent, seen);
  return 1;
}

/* A copy held in S, E or M always equals the newest value, because pending writes commit
   only after every copy is gone. */
int ref_check_copy(long long line, int agent, const svBitVecVal *data) {
  line_record *rec = find_line(line, 1);
  uint8_t seen[LINE_BYTES];
  if (rec->lost) return 0;
  unpack_line(data, seen);
  if (memcmp(seen, rec->base, LINE_BYTES) == 0) return 0;
  report_read("copy", rec, agent, seen);
  return 1;
}

int ref_check_memory(long long line, const svBitVecVal *data) {
  line_record *rec = find_line(line, 0);
  uint8_t seen[LINE_BYTES], expected[LINE_BYTES];
  unpack_line(data, seen);
  if (rec == NULL) {
    initial_bytes(line, expected);
    if (memcmp(seen, expected, LINE_BYTES) == 0) return 0;
    printf("REF   memory of line %llx changed, but no agent wrote it\n", line);
    print_line("memory", seen);
    print_line("expected", expected);
    return 1;
  }
  if (rec->lost) return 0;
  for (int a = 0; a < num_ca; a++)
    if (rec->state[a] == REF_LST_M) return 0;
  if (rec->pending_count) {
    for (int i = 0; i < rec->pending_count; i++)
      if (!rec->pending[i].done) {
        printf("REF   line %llx still has a partial write without Comp at the end\n", line);
        return 1;
      }
    unsigned long long all = (1ull << (rec->pending_count < 63 ? rec->pending_count : 63)) - 1;
    if (subset_matches(rec, rec->base, rec->base_taken, all, seen) ||
        best_subset(rec, rec->base, rec->base_taken, seen, 0) >= 0)
      return 0;
  }
  if (memcmp(seen, rec->base, LINE_BYTES) == 0) return 0;
  printf("REF   memory of line %llx does not match\n", line);
  print_line("memory", seen);
  print_line("expected", rec->base);
  return 1;
}

/* HOLDERS */
int ref_holder(long long line, int agent, int state) {
  if (agent < 0 || agent >= num_ca) {
    printf("REF   line %llx: holder state set for agent %d, which is not a caching agent (0 to %d)\n", line, agent,
           num_ca - 1);
    return 2;
  }
  line_record *rec = find_line(line, 1);
  int old = rec->state[agent];
  if (old == REF_LST_S) rec->readers--;
  if (old == REF_LST_E || old == REF_LST_M) rec->writers--;
  rec->state[agent] = (uint8_t)state;
  if (state == REF_LST_S) rec->readers++;
  if (state == REF_LST_E || state == REF_LST_M) rec->writers++;

  /* counted mode starts past the pointer slots and ends with a single owner or no holder */
  if (rec->writers > 0 || rec->readers + rec->writers == 0) rec->counted = 0;
  else if (rec->readers > num_ptrs) rec->counted = 1;

  if (verbose) printf("REF   line %llx agent %d %s -> %s\n", line, agent, state_name[old], state_name[state]);
  if (state == REF_LST_I) rec->evicting[agent] = 0;

  /* an evicting copy can no longer be read or written, so it does not count here */
  int readers = 0;
  int writers = 0;
  for (int a = 0; a < num_ca; a++) {
    if (rec->evicting[a]) continue;
    if (rec->state[a] == REF_LST_S) readers++;
    if (rec->state[a] == REF_LST_E || rec->state[a] == REF_LST_M) writers++;
  }
  if (writers > 1 || (writers == 1 && readers > 0)) {
    printf("REF   line %llx has %d writers and %d readers after agent %d went %s -> %s\n", line, writers, readers,
           agent, state_name[old], state_name[state]);
    return 1;
  }
  return 0;
}

void ref_evicting(long long line, int agent) {
  line_record *rec = find_line(line, 1);
  if (agent < num_ca) rec->evicting[agent] = 1;
}

int ref_holder_state(long long line, int agent) {
  if (agent < 0 || agent >= num_ca) {
    printf("REF   line %llx: holder state read for agent %d, which is not a caching agent (0 to %d)\n", line, agent,
           num_ca - 1);
    return -1;
  }
  line_record *rec = find_line(line, 0);
  return rec ? rec->state[agent] : REF_LST_I;
}

int ref_holder_count(long long line) {
  line_record *rec = find_line(line, 0);
  return rec ? rec->readers + rec->writers : 0;
}

int ref_counted(long long line) {
  line_record *rec = find_line(line, 0);
  return rec ? rec->counted : 0;
}

void ref_drop_all_holders(void) {
  for (long long i = 0; i < table_capacity; i++) {
    if (!table[i].used) continue;
    memset(table[i].state, 0, (size_t)num_ca);
    memset(table[i].evicting, 0, (size_t)num_ca);
    table[i].readers = 0;
    table[i].writers = 0;
    table[i].counted = 0;
    table[i].pending_count = 0;
    memset(table[i].base_taken, 0, sizeof(table[i].base_taken));
    table[i].home_owned = 0;
    table[i].stash_state = REF_STASH_NONE;
  }
  ref_dir_reset();
}

/* MEMORY ERRORS */
void ref_set_error(long long line, int flags) { find_line(line, 1)->errors = flags; }

int ref_error(long long line) {
  line_record *rec = find_line(line, 0);
  return rec ? rec->errors : 0;
}

void ref_mark_lost(long long line) { find_line(line, 1)->lost = 1; }

int ref_lost(long long line) {
  line_record *rec = find_line(line, 0);
  return rec ? rec->lost : 0;
}

/* LINE LIST */
int ref_line_count(void) { return (int)table_used; }

long long ref_line_at(int index) { return index < table_used ? line_list[index] : -1; }

/* DIRECTORY OUTCOME */
static int overflow_targets(long long line, int excluded);

void ref_predict(long long line, int agent, int op, int *grant, int *snoop, int *snoop_count, int *reply) {
  line_record *rec = find_line(line, 1);
  int owner = -1, others = 0, dirty = 0;
  for (int a = 0; a < num_ca; a++) {
    if (a == agent) continue;
    if (rec->state[a] == REF_LST_S) others++;
    if (rec->state[a] == REF_LST_E || rec->state[a] == REF_LST_M) {
      owner = a;
      dirty = rec->state[a] == REF_LST_M;
    }
  }
  int mine = agent < num_ca ? rec->state[agent] : REF_LST_I;
  *grant = -1;
  *snoop = REF_SNP_NONE;
  *snoop_count = 0;
  *reply = REF_REPLY_MEMORY;

  /* a home-owned line is recalled or served from the home buffer without snoops */
  if (rec->home_owned && owner < 0 && others == 0) {
    switch (op) {
      case REF_READ_SHARED: *grant = REF_LST_E; break;
      case REF_READ_UNIQUE:
      case REF_UPGRADE: *grant = REF_LST_M; break;
      case REF_WRITE_PARTIAL:
      case REF_WRITE_STASH: *reply = REF_REPLY_COMP; break;
      case REF_WRITE_BACK:
      case REF_EVICT: *reply = REF_REPLY_COMP; break;
      default: *grant = REF_LST_I; break;
    }
    return;
  }

  switch (op) {
    case REF_READ_SHARED:
      if (owner >= 0) {
        *snoop = REF_SNP_FWD_SHARED;
        *snoop_count = 1;
        *reply = REF_REPLY_FORWARD;
        *grant = REF_LST_S;
      } else {
        *grant = others ? REF_LST_S : REF_LST_E;
      }
      break;
    case REF_UPGRADE:
      if (mine == REF_LST_S && !rec->counted) {
        *reply = REF_REPLY_COMP;
        *grant = REF_LST_E;
        if (others) {
          *snoop = REF_SNP_INV;
          *snoop_count = others;
        }
        break;
      }
      /* fall through: served as ReadUnique */
    case REF_READ_UNIQUE:
      *grant = REF_LST_E;
      if (owner >= 0) {
        *snoop = REF_SNP_FWD_UNIQUE;
        *snoop_count = 1;
        *reply = REF_REPLY_FORWARD;
        *grant = dirty ? REF_LST_M : REF_LST_E;
      } else if (rec->counted) {
        *snoop = REF_SNP_INV;
        *snoop_count = overflow_targets(line, agent);
      } else if (others) {
        *snoop = REF_SNP_INV;
        *snoop_count = others;
      }
      break;
    case REF_READ_ONCE:
      *grant = REF_LST_I;
      if (owner >= 0) {
        *snoop = REF_SNP_FWD_ONCE;
        *snoop_count = 1;
        *reply = REF_REPLY_FORWARD;
      }
      break;
    case REF_WRITE_PARTIAL:
    case REF_WRITE_STASH:
      *reply = REF_REPLY_COMP;
      if (owner >= 0) {
        *snoop = REF_SNP_INV_DATA;
        *snoop_count = 1;
      } else if (rec->counted) {
        *snoop = REF_SNP_INV;
        *snoop_count = overflow_targets(line, -1);
      } else if (others) {
        *snoop = REF_SNP_INV;
        *snoop_count = others;
      }
      break;
    case REF_WRITE_BACK:
      *reply = mine == REF_LST_M ? REF_REPLY_COMP_DBID : REF_REPLY_COMP;
      break;
    case REF_ATOMIC_ALU:
    case REF_ATOMIC_CAS:
      *grant = REF_LST_I;
      if (owner >= 0) {
        *snoop = REF_SNP_INV_DATA;
        *snoop_count = 1;
      } else if (rec->counted) {
        *snoop = REF_SNP_INV;
        *snoop_count = overflow_targets(line, -1);
      } else if (others) {
        *snoop = REF_SNP_INV;
        *snoop_count = others;
      }
      break;
    default:
      *reply = REF_REPLY_COMP;
      break;
  }
}

/* ATOMICS */
static int size_bytes(int size) {
  return size == REF_AMO_SIZE_32 ? 4 : size == REF_AMO_SIZE_64 ? 8 : size == REF_AMO_SIZE_128 ? 16 : 0;
}

static void get_word(const uint8_t *bytes, int n, uint64_t *low, uint64_t *high) {
  *low = 0;
  *high = 0;
  for (int i = 0; i < n && i < 8; i++) *low |= (uint64_t)bytes[i] << (8 * i);
  for (int i = 8; i < n; i++) *high |= (uint64_t)bytes[i] << (8 * (i - 8));
}

static void put_word(uint8_t *bytes, int n, uint64_t low, uint64_t high) {
  for (int i = 0; i < n && i < 8; i++) bytes[i] = (uint8_t)(low >> (8 * i));
  for (int i = 8; i < n; i++) bytes[i] = (uint8_t)(high >> (8 * (i - 8)));
}

/* old and operand hold the low n bytes of their word; returns 1 for an unsupported op */
static int amo_bytes(int op, int size, int is_cas, const uint8_t *old, const uint8_t *operand, const uint8_t *compare,
                     uint8_t *result) {
  int n = size_bytes(size);
  if (n == 0) return 1;
  if (is_cas) {
    memcpy(result, memcmp(old, compare, (size_t)n) == 0 ? operand : old, (size_t)n);
    return 0;
  }
  if (n == 16) return 1;
  uint64_t a, b, unused;
  get_word(old, n, &a, &unused);
  get_word(operand, n, &b, &unused);
  uint64_t value_mask = n == 4 ? 0xffffffffull : ~0ull;
  int64_t sa = n == 4 ? (int64_t)(int32_t)(uint32_t)a : (int64_t)a;
  int64_t sb = n == 4 ? (int64_t)(int32_t)(uint32_t)b : (int64_t)b;
  uint64_t r;
  switch (op) {
    case REF_AMO_SWAP: r = b; break;
    case REF_AMO_ADD: r = a + b; break;
    case REF_AMO_AND: r = a & b; break;
    case REF_AMO_OR: r = a | b; break;
    case REF_AMO_XOR: r = a ^ b; break;
    case REF_AMO_MIN: r = sa < sb ? a : b; break;
    case REF_AMO_MAX: r = sa > sb ? a : b; break;
    case REF_AMO_MINU: r = a < b ? a : b; break;
    case REF_AMO_MAXU: r = a > b ? a : b; break;
    default: return 1;
  }
  put_word(result, n, r & value_mask, 0);
  return 0;
}

static void unpack_word(const svBitVecVal *words, uint8_t *bytes) {
  for (int i = 0; i < 16; i++) bytes[i] = (uint8_t)(words[i / 4] >> (8 * (i % 4)));
}

static void pack_word(const uint8_t *bytes, svBitVecVal *words) {
  for (int w = 0; w < 4; w++)
    words[w] = (svBitVecVal)bytes[4 * w] | ((svBitVecVal)bytes[4 * w + 1] << 8) |
               ((svBitVecVal)bytes[4 * w + 2] << 16) | ((svBitVecVal)bytes[4 * w + 3] << 24);
}

int ref_amo_compute(int op, int size, int is_cas, const svBitVecVal *old, const svBitVecVal *operand,
                    const svBitVecVal *compare, svBitVecVal *result) {
  uint8_t o[16], p[16], c[16], r[16];
  unpack_word(old, o);
  unpack_word(operand, p);
  unpack_word(compare, c);
  memset(r, 0, sizeof(r));
  int bad = amo_bytes(op, size, is_cas, o, p, c, r);
  pack_word(r, result);
  return bad;
}

static int atomic_on_line(uint8_t *line_bytes, int offset, int op, int size, int is_cas, const uint8_t *operand,
                          const uint8_t *compare, uint8_t *old) {
  int n = size_bytes(size);
  if (n == 0 || offset < 0 || offset % n != 0 || offset + n > LINE_BYTES) return 1;
  uint8_t result[16];
  memset(old, 0, 16);
  memcpy(old, line_bytes + offset, (size_t)n);
  if (amo_bytes(op, size, is_cas, old, operand, compare, result)) return 1;
  memcpy(line_bytes + offset, result, (size_t)n);
  return 0;
}

int ref_atomic(long long line, int offset, int op, int size, int is_cas, const svBitVecVal *operand,
               const svBitVecVal *compare, svBitVecVal *old) {
  line_record *rec = find_line(line, 1);
  uint8_t p[16], c[16], o[16];
  unpack_word(operand, p);
  unpack_word(compare, c);
  int bad = atomic_on_line(rec->base, offset, op, size, is_cas, p, c, o);
  if (!bad) {
    commit_version(rec);
    rec->home_owned = 1;
  }
  pack_word(o, old);
  return bad;
}

/* Partial writes in subset, applied in taken order, explain the lane. */
static int lane_matches(line_record *rec, unsigned long long subset, int offset, int n, const uint8_t *seen) {
  for (int b = offset; b < offset + n; b++)
    if (ordered_byte(rec, rec->base, rec->base_taken, subset, b) != seen[b - offset]) return 0;
  return 1;
}

/* Checks the old value an atomic returned and performs it. Partial writes still pending on
   the line may come before it, and those that its old value shows are committed first. A
   write whose Comp came before the atomic was issued must be among them. */
int ref_atomic_check(long long line, int offset, int op, int size, int is_cas, const svBitVecVal *operand,
                     const svBitVecVal *compare, const svBitVecVal *seen, long long issued) {
  line_record *rec = find_line(line, 1);
  uint8_t p[16], c[16], s[16], o[16];
  int n = size_bytes(size);
  unpack_word(operand, p);
  unpack_word(compare, c);
  unpack_word(seen, s);
  if (n == 0 || offset < 0 || offset % n != 0 || offset + n > LINE_BYTES) return 2;

  int mismatch = 0;
  if (!rec->lost) {
    unsigned long long forced = 0, best = 0;
    int found = 0;
    int count = rec->pending_count < MAX_SUBSET_WRITES ? rec->pending_count : MAX_SUBSET_WRITES;
    for (int i = 0; i < count; i++)
      if (rec->pending[i].done && rec->pending[i].done_cycle < issued) forced |= 1ull << i;
    for (unsigned long long subset = 0; subset < (1ull << count); subset++) {
      if ((subset & forced) != forced) continue;
      if (found && popcount64(subset) >= popcount64(best)) continue;
      if (lane_matches(rec, subset, offset, n, s)) {
        best = subset;
        found = 1;
      }
    }
    if (!found) {
      mismatch = 1;
      printf("REF   atomic op %d size %d at byte %d of line %llx returned an old value the model does not allow\n",
             op, n * 8, offset, line);
      print_line("line", rec->base);
      printf("REF   seen      ");
      for (int i = n - 1; i >= 0; i--) printf("%02x", s[i]);
      printf("\n");
    } else if (best) {
      for (int i = 0; i < count; i++)
        if ((best >> i) & 1ull) apply_write(rec, &rec->pending[i]);
      for (int i = count - 1; i >= 0; i--)
        if ((best >> i) & 1ull) remove_pending(rec, i);
      commit_version(rec);
    }
  }
  if (atomic_on_line(rec->base, offset, op, size, is_cas, p, c, o)) return 2;
  commit_version(rec);
  rec->home_owned = 1;
  return mismatch;
}

int ref_home_owned(long long line) {
  line_record *rec = find_line(line, 0);
  return rec ? rec->home_owned : 0;
}

void ref_set_home_owned(long long line, int owned) { find_line(line, 1)->home_owned = owned; }

/* SELF-TEST */
typedef struct {
  int op, size, is_cas;
  uint64_t old_low, old_high, operand_low, operand_high, compare_low, compare_high;
  uint64_t result_low, result_high;
  int bad;
} amo_vector;

static const amo_vector amo_vectors[] = {
    {REF_AMO_ADD, REF_AMO_SIZE_32, 0, 0xffffffffull, 0, 1, 0, 0, 0, 0, 0, 0},
    {REF_AMO_ADD, REF_AMO_SIZE_64, 0, 0xffffffffull, 0, 1, 0, 0, 0, 0x100000000ull, 0, 0},
    {REF_AMO_SWAP, REF_AMO_SIZE_32, 0, 0x11111111ull, 0, 0xcafef00dull, 0, 0, 0, 0xcafef00dull, 0, 0},
    {REF_AMO_AND, REF_AMO_SIZE_64, 0, 0xff00ff00ff00ff00ull, 0, 0x0ff00ff00ff00ff0ull, 0, 0, 0, 0x0f000f000f000f00ull, 0, 0},
    {REF_AMO_OR, REF_AMO_SIZE_32, 0, 0x0000f0f0ull, 0, 0x0f0f0000ull, 0, 0, 0, 0x0f0ff0f0ull, 0, 0},
    {REF_AMO_XOR, REF_AMO_SIZE_64, 0, 0xaaaaaaaaaaaaaaaaull, 0, 0xffffffff00000000ull, 0, 0, 0, 0x55555555aaaaaaaaull, 0, 0},
    {REF_AMO_MIN, REF_AMO_SIZE_32, 0, 0x80000000ull, 0, 5, 0, 0, 0, 0x80000000ull, 0, 0},
    {REF_AMO_MAX, REF_AMO_SIZE_32, 0, 0xffffffffull, 0, 1, 0, 0, 0, 1, 0, 0},
    {REF_AMO_MINU, REF_AMO_SIZE_32, 0, 0xffffffffull, 0, 1, 0, 0, 0, 1, 0, 0},
    {REF_AMO_MAXU, REF_AMO_SIZE_32, 0, 0xffffffffull, 0, 1, 0, 0, 0, 0xffffffffull, 0, 0},
    {REF_AMO_MIN, REF_AMO_SIZE_64, 0, 0xfffffffffffffffeull, 0, 3, 0, 0, 0, 0xfffffffffffffffeull, 0, 0},
    {REF_AMO_MAX, REF_AMO_SIZE_64, 0, 0x8000000000000000ull, 0, 0x7fffffffffffffffull, 0, 0, 0, 0x7fffffffffffffffull, 0, 0},
    {REF_AMO_MAXU, REF_AMO_SIZE_64, 0, 0x8000000000000000ull, 0, 1, 0, 0, 0, 0x8000000000000000ull, 0, 0},
    {REF_AMO_MINU, REF_AMO_SIZE_64, 0, 0x8000000000000000ull, 0, 1, 0, 0, 0, 1, 0, 0},
    {0, REF_AMO_SIZE_32, 1, 0x1234ull, 0, 0x5678ull, 0, 0x1234ull, 0, 0x5678ull, 0, 0},
    {0, REF_AMO_SIZE_32, 1, 0x1234ull, 0, 0x5678ull, 0, 0x1235ull, 0, 0x1234ull, 0, 0},
    {0, REF_AMO_SIZE_64, 1, 0x0123456789abcdefull, 0, 7, 0, 0x0123456789abcdefull, 0, 7, 0, 0},
    {0, REF_AMO_SIZE_64, 1, 0x0123456789abcdefull, 0, 7, 0, 0x8123456789abcdefull, 0, 0x0123456789abcdefull, 0, 0},
    {REF_AMO_ADD, REF_AMO_SIZE_64, 0, 0xffffffffffffffffull, 0, 2, 0, 0, 0, 1, 0, 0},
    {REF_AMO_MIN, REF_AMO_SIZE_64, 0, 0x7fffffffffffffffull, 0, 0x8000000000000000ull, 0, 0, 0, 0x8000000000000000ull, 0, 0},
    {REF_AMO_MAXU, REF_AMO_SIZE_32, 0, 0x80000000ull, 0, 0x7fffffffull, 0, 0, 0, 0x80000000ull, 0, 0},
    {REF_AMO_SWAP, REF_AMO_SIZE_64, 0, 1, 0, 0xffffffffffffffffull, 0, 0, 0, 0xffffffffffffffffull, 0, 0},
    {REF_AMO_MAX, REF_AMO_SIZE_32, 0, 0x80000000ull, 0, 0x80000000ull, 0, 0, 0, 0x80000000ull, 0, 0},
    {0, REF_AMO_SIZE_128, 1, 1, 2, 3, 4, 1, 2, 3, 4, 0},
    {0, REF_AMO_SIZE_128, 1, 1, 2, 3, 4, 1, 3, 1, 2, 0},
    {REF_AMO_ADD, REF_AMO_SIZE_128, 0, 1, 0, 1, 0, 0, 0, 0, 0, 1},
    {9, REF_AMO_SIZE_32, 0, 1, 0, 1, 0, 0, 0, 0, 0, 1},
};

int ref_selftest(void) {
  int failures = 0;
  int count = (int)(sizeof(amo_vectors) / sizeof(amo_vectors[0]));
  for (int i = 0; i < count; i++) {
    const amo_vector *v = &amo_vectors[i];
    uint8_t o[16], p[16], c[16], r[16];
    put_word(o, 16, v->old_low, v->old_high);
    put_word(p, 16, v->operand_low, v->operand_high);
    put_word(c, 16, v->compare_low, v->compare_high);
    memset(r, 0, sizeof(r));
    int bad = amo_bytes(v->op, v->size, v->is_cas, o, p, c, r);
    uint64_t low, high;
    get_word(r, size_bytes(v->size), &low, &high);
    if (bad != v->bad || (!bad && (low != v->result_low || high != v->result_high))) {
      printf("REF   atomic vector %d: result %016llx%016llx bad %d, expected %016llx%016llx bad %d\n", i,
             (unsigned long long)high, (unsigned long long)low, bad, (unsigned long long)v->result_high,
             (unsigned long long)v->result_low, v->bad);
      failures++;
    }
  }

  /* lane placement and alignment on a line */
  uint8_t line_bytes[LINE_BYTES], before[LINE_BYTES], p[16], c[16], old[16];
  initial_bytes(0x123, line_bytes);
  memcpy(before, line_bytes, LINE_BYTES);
  memset(p, 0, sizeof(p));
  memset(c, 0, sizeof(c));
  p[0] = 1;
  if (atomic_on_line(line_bytes, 4, REF_AMO_ADD, REF_AMO_SIZE_32, 0, p, c, old)) failures++;
  uint32_t was = (uint32_t)before[4] | (uint32_t)before[5] << 8 | (uint32_t)before[6] << 16 | (uint32_t)before[7] << 24;
  uint32_t now = (uint32_t)line_bytes[4] | (uint32_t)line_bytes[5] << 8 | (uint32_t)line_bytes[6] << 16 |
                 (uint32_t)line_bytes[7] << 24;
  if (now != was + 1u || memcmp(old, before + 4, 4) != 0) failures++;
  if (memcmp(line_bytes, before, 4) != 0 || memcmp(line_bytes + 8, before + 8, LINE_BYTES - 8) != 0) failures++;
  if (!atomic_on_line(line_bytes, 2, REF_AMO_ADD, REF_AMO_SIZE_32, 0, p, c, old)) failures++;
  if (!atomic_on_line(line_bytes, 8, 0, REF_AMO_SIZE_128, 1, p, c, old)) failures++;
  if (atomic_on_line(line_bytes, 48, 0, REF_AMO_SIZE_128, 1, p, line_bytes + 48, old)) failures++;
  if (memcmp(line_bytes + 48, p, 16) != 0) failures++;
  if (failures) printf("REF   atomic self-test: %d failures\n", failures);
  return failures;
}

/* After a reset in mid-traffic the memory contents become the model's values. */
void ref_resync(long long line, const svBitVecVal *data) {
  line_record *rec = find_line(line, 1);
  unpack_line(data, rec->base);
  commit_version(rec);
}

/* The directory lists listed agents for the line, so it counts once they pass the slots. */
void ref_dir_listed(long long line, int listed) {
  line_record *rec = find_line(line, 1);
  if (listed > num_ptrs) rec->counted = 1;
}

/* DIRECTORY ENTRIES */
/* The entry of a line is followed as the set of entries that the ports still allow. A
   transaction's lookup falls between its request and its first answer, and an Evict acts
   between its request and its Comp, so an Evict whose window overlaps a lookup's may have
   acted on either side of it. Each such case splits the set, and the snoops of every
   invalidation and the kind of every reply prune it again. */
static int group_shift = 2;
static long long mode_setup[MAX_MODE_WRITES], mode_ready[MAX_MODE_WRITES];
static int mode_value[MAX_MODE_WRITES];
static int mode_writes = 0;
static int mode_base = 0; /* value before the oldest write kept */
static long long dir_stats[8];

static const char *dir_kind_name[7] = {"none", "pointer S", "counted S", "coarse S", "owner", "home owned",
                                       "stash offered"};

void ref_dir_setup(int shift) { group_shift = shift; }

void ref_dir_reset(void) {
  for (long long i = 0; i < table_capacity; i++) {
    if (!table[i].used) continue;
    memset(table[i].entries, 0, sizeof(dir_entry));
    table[i].entry_count = 1;
    table[i].evict_count = 0;
    table[i].last_lookup = 0;
  }
}

void ref_dir_mode_reset(void) {
  mode_base = 0;
  mode_writes = 0;
}

/* A write takes effect between its setup cycle and the cycle after PREADY. */
void ref_dir_mode_write(int mode, long long setup, long long ready) {
  if (mode_writes == MAX_MODE_WRITES) {
    mode_base = mode_value[0];
    memmove(mode_setup, mode_setup + 1, (MAX_MODE_WRITES - 1) * sizeof(long long));
    memmove(mode_ready, mode_ready + 1, (MAX_MODE_WRITES - 1) * sizeof(long long));
    memmove(mode_value, mode_value + 1, (MAX_MODE_WRITES - 1) * sizeof(int));
    mode_writes--;
  }
  mode_setup[mode_writes] = setup;
  mode_ready[mode_writes] = ready;
  mode_value[mode_writes] = mode & 1;
  mode_writes++;
  if (verbose) printf("REF   overflow mode %d written, setup cycle %lld, PREADY cycle %lld\n", mode & 1, setup, ready);
}

/* Modes an overflowing add may see, bit 0 counted and bit 1 coarse. A write whose PREADY
   cycle came before the request has taken effect, one whose setup cycle came after the first
   answer has not, and any other write may or may not have. */
static int modes_possible(long long sent, long long answer) {
  int base = mode_base, modes = 0;
  for (int i = 0; i < mode_writes; i++) {
    if (mode_ready[i] < sent) {
      base = mode_value[i];
      modes = 0;
    } else if (mode_setup[i] <= answer) {
      modes |= 1 << mode_value[i];
    }
  }
  return modes | (1 << base);
}

/* AGENT SETS */
static int group_of(int agent) { return agent >> group_shift; }

static int set_has(const uint64_t *set, int agent) { return (int)((set[agent >> 6] >> (agent & 63)) & 1ull); }

static void set_add(uint64_t *set, int agent) { set[agent >> 6] |= 1ull << (agent & 63); }

static void set_del(uint64_t *set, int agent) { set[agent >> 6] &= ~(1ull << (agent & 63)); }

static int set_size(const uint64_t *set) {
  int n = 0;
  for (int w = 0; w < AGENT_WORDS; w++) n += popcount64(set[w]);
  return n;
}

static void set_all(uint64_t *set) {
  memset(set, 0, AGENT_WORDS * sizeof(uint64_t));
  for (int a = 0; a < num_ca; a++) set_add(set, a);
}

static void set_groups(uint64_t *set, uint64_t groups) {
  memset(set, 0, AGENT_WORDS * sizeof(uint64_t));
  for (int a = 0; a < num_ca; a++)
    if ((groups >> group_of(a)) & 1ull) set_add(set, a);
}

static void print_set(const char *label, const uint64_t *set) {
  printf("REF     %-10s %d agents:", label, set_size(set));
  for (int a = 0; a < num_ca; a++)
    if (set_has(set, a)) printf(" %d", a);
  printf("\n");
}

/* ENTRY OPERATIONS */
static void entry_clear(dir_entry *e, int kind) {
  uint64_t applied = e->applied;
  memset(e, 0, sizeof(*e));
  e->kind = kind;
  e->applied = applied;
}

static int entry_shared(const dir_entry *e) {
  return e->kind == REF_DIR_POINTER || e->kind == REF_DIR_COUNTED || e->kind == REF_DIR_COARSE;
}

static int entry_empty(const dir_entry *e) {
  return e->kind == REF_DIR_NONE || e->kind == REF_DIR_HOME || e->kind == REF_DIR_STASH;
}

/* Evict, or the removal pass after a failed read. Returns 1 when it freed an overflowed entry. */
static int entry_remove(dir_entry *e, int agent) {
  switch (e->kind) {
    case REF_DIR_POINTER:
      set_del(e->listed, agent);
      if (set_size(e->listed) == 0) entry_clear(e, REF_DIR_NONE);
      return 0;
    case REF_DIR_COUNTED:
    case REF_DIR_COARSE: {
      int was = e->kind;
      e->count--;
      if (e->count > 0) return 0;
      entry_clear(e, REF_DIR_NONE);
      return was == REF_DIR_COARSE ? 2 : 1;
    }
    case REF_DIR_OWNER:
      if (e->owner == agent) entry_clear(e, REF_DIR_NONE);
      return 0;
    default: return 0;
  }
}

static void entry_owner(dir_entry *e, int kind, int agent) {
  entry_clear(e, kind);
  e->owner = agent;
  if (agent >= 0 && agent < num_ca) set_add(e->listed, agent);
}

static void entry_add(dir_entry *e, int agent, int modes) {
  switch (e->kind) {
    case REF_DIR_NONE:
    case REF_DIR_HOME:
    case REF_DIR_STASH: entry_owner(e, REF_DIR_OWNER, agent); break;
    case REF_DIR_OWNER:
      if (e->owner == agent) break;
      {
        /* the old owner stays listed, and a second pointer overflows at one slot */
        int old = e->owner;
        entry_clear(e, REF_DIR_POINTER);
        set_add(e->listed, old);
      }
      /* fall through */
    case REF_DIR_POINTER:
      if (set_has(e->listed, agent)) break;
      if (set_size(e->listed) < num_ptrs) {
        set_add(e->listed, agent);
        break;
      }
      {
        uint64_t groups = 1ull << group_of(agent);
        for (int a = 0; a < num_ca; a++)
          if (set_has(e->listed, a)) groups |= 1ull << group_of(a);
        entry_clear(e, modes == 2 ? REF_DIR_COARSE : REF_DIR_COUNTED);
        e->either = modes == 3;
        e->count = num_ptrs + 1;
        e->groups = groups;
        dir_stats[e->either ? 2 : modes == 2 ? 1 : 0]++;
      }
      break;
    default:
      if (e->count < num_ca) e->count++;
      e->groups |= 1ull << group_of(agent);
      break;
  }
}

/* EXPECTED SNOOPS */
static int invalidating(int op) {
  return op == REF_READ_UNIQUE || op == REF_UPGRADE || op == REF_WRITE_PARTIAL || op == REF_WRITE_STASH ||
         op == REF_ATOMIC_ALU || op == REF_ATOMIC_CAS || op == REF_OP_VICTIM;
}

static int left_out(int op, int agent) {
  return (op == REF_READ_UNIQUE || op == REF_UPGRADE) && agent >= 0 && agent < num_ca ? agent : -1;
}

/* SnpInv targets of a shared entry, in the given kind */
static void shared_targets(const dir_entry *e, int kind, int excluded, uint64_t *set) {
  if (kind == REF_DIR_POINTER) memcpy(set, e->listed, AGENT_WORDS * sizeof(uint64_t));
  else if (kind == REF_DIR_COUNTED) set_all(set);
  else set_groups(set, e->groups);
  if (excluded >= 0) set_del(set, excluded);
}

static int same_set(const uint64_t *a, const uint64_t *b) {
  return memcmp(a, b, AGENT_WORDS * sizeof(uint64_t)) == 0;
}

/* Whether entry e at the lookup explains what the ports showed. Returns the kind it was
   served as, or -1. */
static int entry_explains(const dir_entry *e, int op, int agent, int seen, int forward, const uint64_t *snooped,
                          int inv_snoops, int data_snoops) {
  uint64_t expected[AGENT_WORDS];
  int excluded = left_out(op, agent);
  if (forward >= 0) {
    if (inv_snoops != 0 || e->kind != REF_DIR_OWNER || e->owner != forward) return -1;
    return op == REF_READ_SHARED || op == REF_READ_UNIQUE || op == REF_UPGRADE || op == REF_READ_ONCE ? e->kind : -1;
  }
  switch (op) {
    case REF_READ_SHARED:
      if (inv_snoops != 0 || e->kind == REF_DIR_OWNER) return -1;
      if ((seen & REF_SEEN_MEMORY_E) && !entry_empty(e)) return -1;
      if ((seen & REF_SEEN_MEMORY_S) && !entry_shared(e)) return -1;
      return e->kind;
    case REF_WRITE_BACK:
      if (inv_snoops != 0) return -1;
      if (seen & REF_SEEN_DBID) return e->kind == REF_DIR_OWNER && e->owner == agent ? e->kind : -1;
      return e->kind == REF_DIR_OWNER && e->owner == agent ? -1 : e->kind;
    case REF_READ_ONCE:
      return inv_snoops == 0 && e->kind != REF_DIR_OWNER ? e->kind : -1;
    default: break;
  }
  if (!invalidating(op)) return e->kind;
  if (op == REF_UPGRADE) {
    int listed = e->kind == REF_DIR_POINTER && set_has(e->listed, agent);
    if ((seen & REF_SEEN_UPGRADE_COMP) && !listed) return -1;
    if ((seen & REF_SEEN_UPGRADE_DATA) && listed) return -1;
  }
  if (entry_empty(e)) return inv_snoops == 0 ? e->kind : -1;
  if (e->kind == REF_DIR_OWNER) {
    if (op == REF_READ_UNIQUE || op == REF_UPGRADE) return e->owner == agent && inv_snoops == 0 ? e->kind : -1;
    memset(expected, 0, sizeof(expected));
    set_add(expected, e->owner);
    return inv_snoops == 1 && data_snoops == 1 && same_set(expected, snooped) ? e->kind : -1;
  }
  if (data_snoops != 0) return -1;
  shared_targets(e, e->kind, excluded, expected);
  if (inv_snoops == set_size(expected) && same_set(expected, snooped)) return e->kind;
  if (!e->either) return -1;
  shared_targets(e, e->kind == REF_DIR_COUNTED ? REF_DIR_COARSE : REF_DIR_COUNTED, excluded, expected);
  if (inv_snoops == set_size(expected) && same_set(expected, snooped))
    return e->kind == REF_DIR_COUNTED ? REF_DIR_COARSE : REF_DIR_COUNTED;
  return -1;
}

static void entry_apply(dir_entry *e, int op, int agent, int seen, int modes) {
  switch (op) {
    case REF_READ_SHARED: entry_add(e, agent, modes); break;
    case REF_READ_UNIQUE:
    case REF_UPGRADE:
      if (!(e->kind == REF_DIR_OWNER && e->owner == agent)) entry_owner(e, REF_DIR_OWNER, agent);
      break;
    case REF_WRITE_PARTIAL:
      if (e->kind != REF_DIR_HOME && e->kind != REF_DIR_STASH) entry_clear(e, REF_DIR_NONE);
      break;
    case REF_WRITE_STASH: entry_owner(e, REF_DIR_STASH, -1); break;
    case REF_ATOMIC_ALU:
    case REF_ATOMIC_CAS: entry_clear(e, REF_DIR_HOME); break;
    case REF_OP_VICTIM: entry_clear(e, REF_DIR_NONE); break;
    case REF_WRITE_BACK:
      if ((seen & REF_SEEN_DBID) && e->kind == REF_DIR_OWNER && e->owner == agent) entry_clear(e, REF_DIR_NONE);
      break;
    case REF_OP_STASH_ACCEPT:
      if (e->kind == REF_DIR_STASH) entry_owner(e, REF_DIR_OWNER, agent);
      break;
    case REF_OP_STASH_DECLINE:
      if (e->kind == REF_DIR_STASH) entry_clear(e, REF_DIR_NONE);
      break;
    case REF_OP_FIXUP:
      if ((e->kind == REF_DIR_POINTER && set_has(e->listed, agent)) || e->kind == REF_DIR_COUNTED ||
          e->kind == REF_DIR_COARSE)
        entry_remove(e, agent);
      break;
    default: break;
  }
  if ((seen & REF_SEEN_ERROR) && (op == REF_READ_SHARED || op == REF_READ_UNIQUE || op == REF_UPGRADE))
    entry_remove(e, agent);
}

/* ENTRY SET */
static dir_entry *scratch = NULL;
static int scratch_count;
static int set_freed;

static void scratch_push(const dir_entry *e) {
  for (int i = 0; i < scratch_count; i++)
    if (memcmp(&scratch[i], e, sizeof(*e)) == 0) return;
  if (scratch_count == MAX_CANDIDATES) {
    dir_stats[3]++;
    return;
  }
  scratch[scratch_count++] = *e;
}

static void scratch_take(line_record *rec) {
  memcpy(rec->entries, scratch, (size_t)scratch_count * sizeof(dir_entry));
  rec->entry_count = scratch_count;
}

/* Evicts whose Comp came before the lookup window act before it, and those sent before
   its end may act on either side of it. */
static void split_on_evicts(line_record *rec, long long low, long long high) {
  if (!scratch) scratch = (dir_entry *)malloc(MAX_CANDIDATES * sizeof(dir_entry));
  scratch_count = 0;
  set_freed = 0;
  for (int k = 0; k < rec->entry_count; k++) {
    dir_entry e = rec->entries[k];
    int maybe[MAX_BRANCH];
    int count = 0;
    for (int i = 0; i < rec->evict_count; i++) {
      floating_evict *v = &rec->evicts[i];
      if ((e.applied >> i) & 1ull) continue;
      if (v->comp >= 0 && v->comp < low) {
        set_freed |= entry_remove(&e, v->agent);
        e.applied |= 1ull << i;
      } else if (v->sent < high) {
        if (count < MAX_BRANCH) maybe[count++] = i;
        else dir_stats[4]++;
      }
    }
    for (unsigned s = 0; s < (1u << count); s++) {
      dir_entry f = e;
      for (int j = 0; j < count; j++)
        if ((s >> j) & 1u) {
          set_freed |= entry_remove(&f, rec->evicts[maybe[j]].agent);
          f.applied |= 1ull << maybe[j];
        }
      scratch_push(&f);
    }
  }
  scratch_take(rec);
}

/* An Evict with its Comp that every entry has taken is dropped. */
static void drop_done_evicts(line_record *rec) {
  int i = 0;
  while (i < rec->evict_count) {
    int done = rec->evicts[i].comp >= 0;
    for (int k = 0; k < rec->entry_count && done; k++) done = (int)((rec->entries[k].applied >> i) & 1ull);
    if (!done) {
      i++;
      continue;
    }
    for (int j = i; j + 1 < rec->evict_count; j++) rec->evicts[j] = rec->evicts[j + 1];
    rec->evict_count--;
    for (int k = 0; k < rec->entry_count; k++) {
      uint64_t a = rec->entries[k].applied;
      uint64_t low_bits = a & ((1ull << i) - 1);
      rec->entries[k].applied = low_bits | ((a >> (i + 1)) << i);
    }
  }
  /* entries that differ only in Evicts now dropped are one */
  if (!scratch) scratch = (dir_entry *)malloc(MAX_CANDIDATES * sizeof(dir_entry));
  scratch_count = 0;
  for (int k = 0; k < rec->entry_count; k++) scratch_push(&rec->entries[k]);
  scratch_take(rec);
}

void ref_dir_evict_sent(long long line, int agent, long long stamp) {
  line_record *rec = find_line(line, 1);
  if (agent < 0 || agent >= num_ca) return;
  if (rec->evict_count == MAX_FLOATING) {
    printf("REF   line %llx has %d Evicts in flight, the oldest is taken as acted\n", line, MAX_FLOATING);
    for (int k = 0; k < rec->entry_count; k++)
      if (!(rec->entries[k].applied & 1ull)) {
        entry_remove(&rec->entries[k], rec->evicts[0].agent);
        rec->entries[k].applied |= 1ull;
      }
    rec->evicts[0].comp = stamp;
    drop_done_evicts(rec);
  }
  rec->evicts[rec->evict_count].agent = agent;
  rec->evicts[rec->evict_count].sent = stamp;
  rec->evicts[rec->evict_count].comp = -1;
  rec->evict_count++;
}

void ref_dir_evict_comp(long long line, int agent, long long stamp) {
  line_record *rec = find_line(line, 1);
  for (int i = 0; i < rec->evict_count; i++)
    if (rec->evicts[i].agent == agent && rec->evicts[i].comp < 0) {
      rec->evicts[i].comp = stamp;
      return;
    }
}

static const char *dir_op_name(int op) {
  switch (op) {
    case REF_READ_SHARED: return "ReadShared";
    case REF_READ_UNIQUE: return "ReadUnique";
    case REF_UPGRADE: return "Upgrade";
    case REF_WRITE_BACK: return "WriteBack";
    case REF_READ_ONCE: return "ReadOnce";
    case REF_WRITE_PARTIAL: return "WritePartial";
    case REF_ATOMIC_ALU: return "AtomicAlu";
    case REF_ATOMIC_CAS: return "AtomicCas";
    case REF_WRITE_STASH: return "WriteStash";
    case REF_OP_VICTIM: return "victim";
    default: return "pass";
  }
}

static void report_mismatch(line_record *rec, int op, int agent, int forward, const uint64_t *snooped, int inv_snoops,
                            int data_snoops) {
  uint64_t expected[AGENT_WORDS];
  printf("REF   line %llx: %s of agent %d, the snoops match no entry the ports allow\n", rec->line, dir_op_name(op),
         agent);
  printf("REF     seen %d invalidations (%d SnpInvData)%s", inv_snoops, data_snoops, forward >= 0 ? ", forward to" : "");
  if (forward >= 0) printf(" %d", forward);
  printf("\n");
  print_set("seen", snooped);
  for (int k = 0; k < rec->entry_count && k < 4; k++) {
    const dir_entry *e = &rec->entries[k];
    printf("REF     allowed entry %d: %s%s count %d groups %llx owner %d\n", k, dir_kind_name[e->kind],
           e->either ? " (either kind)" : "", e->count, (unsigned long long)e->groups, e->owner);
    if (entry_shared(e) && invalidating(op)) {
      shared_targets(e, e->kind, left_out(op, agent), expected);
      print_set("expected", expected);
    }
  }
}

/* Checks what the ports showed of one lookup against the entries allowed, keeps those that
   explain it and applies the lookup. The lookup falls after sent and before answer, and
   the next lookup of the line after next_low. The result packs the kind served (bits 2:0), either
   kind (bit 3), the set groups (bits 15:8), the overflow made (bits 17:16: 1 counted,
   2 coarse, 3 either), an overflowed entry freed by Evicts before it (bits 19:18:
   1 counted, 2 coarse), several entries still allowed (bit 20) and a mismatch (bit 30). */
int ref_dir_commit(long long line, int op, int agent, long long sent, long long answer, long long next_low, int seen,
                   int forward, const svBitVecVal *snooped_bits, int inv_snoops, int data_snoops) {
  line_record *rec = find_line(line, 1);
  uint64_t snooped[AGENT_WORDS];
  int result = 0, kept = 0, served = -1, modes, before_kind = -1, before_either = 0;
  uint64_t before_groups = 0;
  long long low = sent > rec->last_lookup ? sent : rec->last_lookup;
  if (answer < low) answer = low;
  for (int w = 0; w < AGENT_WORDS; w++)
    snooped[w] = (uint64_t)snooped_bits[2 * w] | ((uint64_t)snooped_bits[2 * w + 1] << 32);

  /* A pass inside a transaction comes after every Evict whose Comp has left. A stale
     Evict of a stash target, for one, acts on the entry stash offered. */
  if (op < REF_OP_STASH_ACCEPT) split_on_evicts(rec, low, answer);
  else split_on_evicts(rec, sent + 1, -1);
  if (set_freed) result |= set_freed << 18;
  modes = modes_possible(sent, answer);

  if (!scratch) scratch = (dir_entry *)malloc(MAX_CANDIDATES * sizeof(dir_entry));
  scratch_count = 0;
  for (int k = 0; k < rec->entry_count; k++) {
    int kind = entry_explains(&rec->entries[k], op, agent, seen, forward, snooped, inv_snoops, data_snoops);
    if (kind < 0) continue;
    if (served < 0) {
      served = kind;
      before_kind = rec->entries[k].kind;
      before_either = rec->entries[k].either;
      before_groups = rec->entries[k].groups;
    }
    scratch_push(&rec->entries[k]);
    kept++;
  }
  if (kept == 0 && !rec->lost) {
    report_mismatch(rec, op, agent, forward, snooped, inv_snoops, data_snoops);
    result |= 1 << 30;
  }
  if (kept > 0) scratch_take(rec);
  if (kept > 1) result |= 1 << 20;

  for (int k = 0; k < rec->entry_count; k++) {
    int kind = rec->entries[k].kind;
    entry_apply(&rec->entries[k], op, agent, seen, modes);
    if (kind == REF_DIR_POINTER && (rec->entries[k].kind == REF_DIR_COUNTED || rec->entries[k].kind == REF_DIR_COARSE))
      result |= (rec->entries[k].either ? 3 : rec->entries[k].kind == REF_DIR_COARSE ? 2 : 1) << 16;
  }
  scratch_count = 0;
  for (int k = 0; k < rec->entry_count; k++) scratch_push(&rec->entries[k]);
  scratch_take(rec);
  drop_done_evicts(rec);
  if (op < REF_OP_STASH_ACCEPT && next_low > rec->last_lookup) rec->last_lookup = next_low;

  if (served >= 0) {
    result |= served & 7;
    if (before_either) result |= 1 << 3;
    if (before_kind == REF_DIR_COARSE || before_either) result |= popcount64(before_groups) << 8;
  }
  if (verbose)
    printf("REF   line %llx: %s of agent %d served as %s, %d entries allowed now, first %s count %d groups %llx\n",
           line, dir_op_name(op), agent, served >= 0 ? dir_kind_name[served] : "?", rec->entry_count,
           dir_kind_name[rec->entries[0].kind], rec->entries[0].count, (unsigned long long)rec->entries[0].groups);
  return result;
}

/* The kind of the line's entry when every allowed entry agrees, else -1 */
int ref_dir_kind(long long line, int *count, int *groups) {
  line_record *rec = find_line(line, 0);
  *count = 0;
  *groups = 0;
  if (!rec) return REF_DIR_NONE;
  for (int k = 1; k < rec->entry_count; k++)
    if (rec->entries[k].kind != rec->entries[0].kind || rec->entries[k].either != rec->entries[0].either) return -1;
  *count = rec->entries[0].count;
  *groups = (int)rec->entries[0].groups;
  return rec->entries[0].either ? REF_DIR_EITHER : rec->entries[0].kind;
}

/* 0 overflows to counted, 1 to coarse, 2 to either, 3 entry sets cut short, 4 Evicts
   beyond the split limit */
long long ref_dir_stat(int which) { return which >= 0 && which < 8 ? dir_stats[which] : 0; }

/* Snoops of an invalidation of an overflowed entry, from a coarse entry's groups when the
   entry is known to be coarse, else every caching agent but the one left out */
static int overflow_targets(long long line, int excluded) {
  uint64_t set[AGENT_WORDS];
  int count, groups;
  if (ref_dir_kind(line, &count, &groups) == REF_DIR_COARSE) {
    line_record *rec = find_line(line, 0);
    set_groups(set, rec->entries[0].groups);
  } else {
    set_all(set);
  }
  if (excluded >= 0 && excluded < num_ca) set_del(set, excluded);
  return set_size(set);
}
