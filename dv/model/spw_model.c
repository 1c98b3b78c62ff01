#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include "spw_model.h"

#define SPAD_BYTES (1 << 18)
#define WAY_BYTES (1 << 15)
#define NO_POS 0x7fffffff

#define PUSH(arr, n, cap, item)                                       \
  do {                                                                \
    if ((n) == (cap)) {                                               \
      (cap) = (cap) ? 2 * (cap) : 4;                                  \
      (arr) = (__typeof__(arr))realloc((arr), (size_t)(cap) * sizeof(*(arr))); \
      if (!(arr)) {                                                   \
        fprintf(stderr, "spw_model: out of memory\n");                \
        exit(1);                                                      \
      }                                                               \
    }                                                                 \
    (arr)[(n)++] = (item);                                            \
  } while (0)

typedef struct {
  uint64_t gseq;
  uint8_t val;
  int8_t tile;
  int32_t store;
  int32_t store_low;
} write_rec_t;

typedef struct {
  int64_t op;
  uint8_t val;
} store_rec_t;

typedef struct {
  int64_t op;
  int32_t low;
  int32_t high;
} coh_rec_t;

typedef struct {
  uint64_t addr;
  write_rec_t *hist;
  int nhist, chist;
  store_rec_t *stores;
  int nstores, cstores;
  int written;
  coh_rec_t *coh;
  int ncoh, ccoh;
  int32_t coh_base;
} byte_state_t;

typedef struct {
  int64_t op;
  uint64_t floor_seq;
} acquire_t;

typedef struct {
  int64_t op;
  uint64_t addr;
  uint32_t data;
  uint64_t resp_seq;
  int own_mask;
} load_rec_t;

typedef struct {
  int64_t handle;
  uint64_t addr;
  uint64_t mask;
  uint8_t val[64];
  int32_t store[64];
  int32_t store_low[64];
} pending_write_t;

static char message[1024];
static uint64_t seed_mix;

static byte_state_t **bytes;
static int nbytes, cbytes;
static uint64_t *hash_keys;
static int32_t *hash_vals;
static uint64_t hash_size;

static uint8_t spad_data[SPAD_BYTES];
static uint8_t spad_defined[SPAD_BYTES];
static int spad_size = SPAD_BYTES;

static uint64_t next_seq = 1;
static uint64_t last_ack_seq = 1;
static int64_t reset_op = 0;
static int64_t lost_op = 0;

static acquire_t *acquires;
static int nacquires, cacquires;
static int64_t *open_loads;
static int nopen, copen;
static load_rec_t *records;
static int nrecords, crecords;
static pending_write_t *pending;
static int npending, cpending;

static uint64_t mix64(uint64_t x) {
  x += 0x9e3779b97f4a7c15ULL;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ULL;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebULL;
  return x ^ (x >> 31);
}

static uint8_t initial_value(uint64_t addr) { return (uint8_t)mix64(addr ^ seed_mix); }

// byte table

static void hash_insert(uint64_t addr, int32_t index) {
  uint64_t slot = mix64(addr) & (hash_size - 1);
  while (hash_keys[slot]) slot = (slot + 1) & (hash_size - 1);
  hash_keys[slot] = addr + 1;
  hash_vals[slot] = index;
}

static void hash_grow(void) {
  uint64_t old_size = hash_size;
  uint64_t *old_keys = hash_keys;
  int32_t *old_vals = hash_vals;
  hash_size = old_size ? old_size * 2 : 1 << 16;
  hash_keys = (uint64_t *)calloc(hash_size, sizeof(uint64_t));
  hash_vals = (int32_t *)calloc(hash_size, sizeof(int32_t));
  for (uint64_t i = 0; i < old_size; i++)
    if (old_keys[i]) hash_insert(old_keys[i] - 1, old_vals[i]);
  free(old_keys);
  free(old_vals);
}

static byte_state_t *find_byte(uint64_t addr, int create) {
  if (hash_size) {
    uint64_t slot = mix64(addr) & (hash_size - 1);
    while (hash_keys[slot]) {
      if (hash_keys[slot] == addr + 1) return bytes[hash_vals[slot]];
      slot = (slot + 1) & (hash_size - 1);
    }
  }
  if (!create) return NULL;
  if ((uint64_t)(nbytes + 1) * 2 > hash_size) hash_grow();
  // entries are allocated one by one so pointers stay valid as the table grows
  byte_state_t *fresh = (byte_state_t *)calloc(1, sizeof(byte_state_t));
  fresh->addr = addr;
  write_rec_t init = {0, initial_value(addr), -1, -1, -1};
  PUSH(fresh->hist, fresh->nhist, fresh->chist, init);
  PUSH(bytes, nbytes, cbytes, fresh);
  hash_insert(addr, nbytes - 1);
  return fresh;
}

static uint8_t l2_value(uint64_t addr) {
  byte_state_t *b = find_byte(addr, 0);
  return b ? b->hist[b->nhist - 1].val : initial_value(addr);
}

// setup and resets

void spw_model_init(int seed) {
  seed_mix = mix64((uint64_t)(uint32_t)seed * 0x100000001ULL + 0x5357);
  memset(spad_defined, 0, sizeof(spad_defined));
  spad_size = SPAD_BYTES;
}

void spw_model_map(int ways, long long spad_base) {
  (void)spad_base;
  int size = SPAD_BYTES - WAY_BYTES * ways;
  int keep = size < spad_size ? size : spad_size;
  memset(spad_defined + keep, 0, (size_t)(SPAD_BYTES - keep));
  spad_size = size;
}

void spw_model_tile_reset(long long op) {
  reset_op = op;
  memset(spad_defined, 0, sizeof(spad_defined));
  spad_size = SPAD_BYTES;
  nopen = 0;
  nrecords = 0;
}

// Stores up to op lose their claim on rule 1: their WRITE may have been
// answered with an error, so L2 can hold an older value for good.
void spw_model_l2_loss(long long op) {
  if (op > lost_op) lost_op = op;
}

// scratchpad

void spw_model_spad_store(int offset, int data, int strb) {
  for (int i = 0; i < 4; i++) {
    if (!((strb >> i) & 1)) continue;
    spad_data[offset + i] = (uint8_t)(data >> (8 * i));
    spad_defined[offset + i] = 1;
  }
}

int spw_model_spad_word(int offset) {
  uint32_t word = 0;
  for (int i = 0; i < 4; i++) word |= (uint32_t)spad_data[offset + i] << (8 * i);
  return (int)word;
}

int spw_model_spad_defined(int offset) {
  int mask = 0;
  for (int i = 0; i < 4; i++) mask |= spad_defined[offset + i] << i;
  return mask;
}

int spw_model_spad_check(int offset, int data) {
  for (int i = 0; i < 4; i++) {
    if (!spad_defined[offset + i]) continue;
    uint8_t seen = (uint8_t)(data >> (8 * i));
    if (seen != spad_data[offset + i]) {
      snprintf(message, sizeof(message),
               "scratchpad offset 0x%05x byte %d: expected 0x%02x, seen 0x%02x", offset, i,
               spad_data[offset + i], seen);
      return 1;
    }
  }
  return 0;
}

// tile stores and loads

// A tile atomic is recorded when it is answered, which can be after a
// younger store to its word was accepted, so stores are kept in op order and
// the store indices held by L2 writes move with them.
static void insert_store(byte_state_t *b, int pos, store_rec_t rec) {
  PUSH(b->stores, b->nstores, b->cstores, rec);
  if (pos == b->nstores - 1) return;
  memmove(&b->stores[pos + 1], &b->stores[pos], (size_t)(b->nstores - 1 - pos) * sizeof(rec));
  b->stores[pos] = rec;
  if (pos < b->written) b->written++;
  for (int i = 0; i < b->nhist; i++) {
    if (b->hist[i].tile != 0) continue;
    if (b->hist[i].store >= pos) b->hist[i].store++;
    if (b->hist[i].store_low >= pos) b->hist[i].store_low++;
  }
  for (int k = 0; k < npending; k++) {
    uint64_t offset = b->addr - pending[k].addr;
    if (b->addr < pending[k].addr || offset >= 64) continue;
    if (pending[k].store[offset] >= pos) pending[k].store[offset]++;
    if (pending[k].store_low[offset] >= pos) pending[k].store_low[offset]++;
  }
}

void spw_model_store(long long op, long long addr, int data, int strb) {
  for (int i = 0; i < 4; i++) {
    if (!((strb >> i) & 1)) continue;
    byte_state_t *b = find_byte((uint64_t)addr + i, 1);
    uint8_t val = (uint8_t)(data >> (8 * i));
    int pos = b->nstores;
    while (pos > 0 && b->stores[pos - 1].op > op) pos--;
    if (pos > 0 && b->stores[pos - 1].op == op && b->written < pos) {
      b->stores[pos - 1].val = val;
    } else {
      store_rec_t rec = {op, val};
      insert_store(b, pos, rec);
    }
  }
}

void spw_model_load_begin(long long op) { PUSH(open_loads, nopen, copen, (int64_t)op); }

void spw_model_load_end(long long op) {
  for (int i = 0; i < nopen; i++) {
    if (open_loads[i] == op) {
      open_loads[i] = open_loads[--nopen];
      return;
    }
  }
}

static int64_t oldest_open_load(void) {
  int64_t oldest = INT64_MAX;
  for (int i = 0; i < nopen; i++)
    if (open_loads[i] < oldest) oldest = open_loads[i];
  return oldest;
}

void spw_model_acquire(long long op) {
  acquire_t rec = {op, next_seq};
  PUSH(acquires, nacquires, cacquires, rec);
}

// An acquire-release acquires only after its release, so every write
// acknowledged before it completed is visible to later loads.
void spw_model_acquire_late(long long op) {
  for (int i = nacquires - 1; i >= 0; i--) {
    if (acquires[i].op == op) {
      if (last_ack_seq > acquires[i].floor_seq) acquires[i].floor_seq = last_ack_seq;
      return;
    }
  }
}

void spw_model_ack(void) { last_ack_seq = next_seq; }

static uint64_t acquire_floor(int64_t op) {
  uint64_t floor = 0;
  for (int i = 0; i < nacquires; i++)
    if (acquires[i].op < op && acquires[i].floor_seq > floor) floor = acquires[i].floor_seq;
  return floor;
}

static int floor_index(const byte_state_t *b, uint64_t floor_seq) {
  if (floor_seq == 0) return 0;
  int lo = 0, hi = b->nhist - 1;
  while (lo < hi) {
    int mid = (lo + hi + 1) / 2;
    if (b->hist[mid].gseq < floor_seq)
      lo = mid;
    else
      hi = mid - 1;
  }
  return lo;
}

static int coherence_floor(const byte_state_t *b, int64_t op) {
  int floor = b->coh_base;
  for (int i = 0; i < b->ncoh; i++)
    if (b->coh[i].op < op && b->coh[i].low > floor) floor = b->coh[i].low;
  return floor;
}

// Returns 1 when value may be read by load op. low and high bound the
// L2 writes it matches, or are NO_POS when only the tile's unperformed
// store matches.
static int byte_allowed(byte_state_t *b, int64_t op, uint8_t value, uint64_t floor_seq, int *low,
                        int *high, int *own) {
  int floor = floor_index(b, floor_seq);
  int coh = coherence_floor(b, op);
  if (coh > floor) floor = coh;
  *low = NO_POS;
  *high = -1;
  *own = 0;

  int last = -1;
  for (int i = b->nstores - 1; i >= 0; i--) {
    if (b->stores[i].op < op) {
      last = i;
      break;
    }
  }
  if (last >= 0 && b->stores[last].op < reset_op) last = -1;
  int relaxed = last >= 0 && b->stores[last].op < lost_op;

  if (last >= 0 && !relaxed) {
    // A WRITE byte whose value several stores share is credited to the
    // newest of them, but may carry an older one. The last store counts as
    // performed only from a WRITE that must carry it, and other tiles'
    // writes count from the first WRITE that may. A WRITE of younger stores
    // alone says nothing about this load, which L2 may have served before it.
    int performed = NO_POS;
    int may_perform = NO_POS;
    for (int i = 1; i < b->nhist; i++) {
      if (b->hist[i].tile != 0 || b->hist[i].store < last || b->hist[i].store_low > last) continue;
      if (may_perform == NO_POS) may_perform = i;
      if (b->hist[i].store_low >= last) {
        performed = i;
        break;
      }
    }
    if (value == b->stores[last].val) {
      if (performed == NO_POS) {
        *own = 1;
      } else {
        // one store can reach L2 in several WRITEs, so it spans their positions
        int start = performed > floor ? performed : floor;
        for (int i = start; i < b->nhist; i++) {
          if (b->hist[i].tile == 0 && b->hist[i].store >= last && b->hist[i].store_low <= last &&
              b->hist[i].val == value) {
            if (i < *low) *low = i;
            *high = i;
          }
        }
      }
    }
    if (may_perform != NO_POS) {
      int start = may_perform + 1 > floor ? may_perform + 1 : floor;
      for (int i = start; i < b->nhist; i++) {
        if (b->hist[i].tile > 0 && b->hist[i].val == value) {
          if (i < *low) *low = i;
          if (i > *high) *high = i;
        }
      }
    }
  } else {
    for (int i = floor; i < b->nhist; i++) {
      if (b->hist[i].val == value) {
        if (i < *low) *low = i;
        if (i > *high) *high = i;
      }
    }
    if (relaxed && value == b->stores[last].val) *own = 1;
  }
  return *own || *low != NO_POS;
}

static int recheck_record(const load_rec_t *rec) {
  uint64_t floor_seq = acquire_floor(rec->op);
  for (int i = 0; i < 4; i++) {
    if ((rec->own_mask >> i) & 1) continue;
    byte_state_t *b = find_byte(rec->addr + i, 1);
    uint8_t value = (uint8_t)(rec->data >> (8 * i));
    int floor = floor_index(b, floor_seq);
    int found = 0;
    for (int k = floor; k < b->nhist && b->hist[k].gseq < rec->resp_seq; k++) {
      if (b->hist[k].val == value) {
        found = 1;
        break;
      }
    }
    if (!found) {
      snprintf(message, sizeof(message),
               "acquire ordering: load op %lld of 0x%010llx byte %d returned 0x%02x, but a load "
               "ahead of its acquire has since returned a write newer than every write of that "
               "value",
               (long long)rec->op, (unsigned long long)rec->addr, i, value);
      return 1;
    }
  }
  return 0;
}

static int64_t acquire_before(int64_t op) {
  int64_t found = -1;
  for (int i = 0; i < nacquires; i++)
    if (acquires[i].op < op && acquires[i].op > found) found = acquires[i].op;
  return found;
}

static void prune_records(void) {
  int64_t oldest = oldest_open_load();
  int kept = 0;
  for (int i = 0; i < nrecords; i++) {
    int64_t acq = acquire_before(records[i].op);
    if (acq >= 0 && oldest < acq) records[kept++] = records[i];
  }
  nrecords = kept;
}

static void prune_coherence(byte_state_t *b) {
  int64_t oldest = oldest_open_load();
  int kept = 0;
  for (int i = 0; i < b->ncoh; i++) {
    if (b->coh[i].op < oldest) {
      if (b->coh[i].low > b->coh_base) b->coh_base = b->coh[i].low;
    } else {
      b->coh[kept++] = b->coh[i];
    }
  }
  b->ncoh = kept;
}

int spw_model_load_check(long long op, long long addr, int data) {
  uint64_t floor_seq = acquire_floor(op);
  int low[4], high[4], own[4];
  byte_state_t *b[4];
  for (int i = 0; i < 4; i++) {
    b[i] = find_byte((uint64_t)addr + i, 1);
    uint8_t value = (uint8_t)(data >> (8 * i));
    if (!byte_allowed(b[i], op, value, floor_seq, &low[i], &high[i], &own[i])) {
      int last = b[i]->nstores - 1;
      snprintf(message, sizeof(message),
               "load op %lld of 0x%010llx byte %d: 0x%02x is no allowed write (L2 holds 0x%02x, "
               "tile stores %d, last stored 0x%02x)",
               op, (unsigned long long)addr, i, value, b[i]->hist[b[i]->nhist - 1].val,
               b[i]->nstores, last >= 0 ? b[i]->stores[last].val : 0);
      return 1;
    }
  }

  // coherence with loads on either side in program order
  uint64_t read_seq = 0;
  int own_mask = 0;
  for (int i = 0; i < 4; i++) {
    if (own[i]) {
      own_mask |= 1 << i;
      continue;
    }
    for (int k = 0; k < b[i]->ncoh; k++) {
      if (b[i]->coh[k].op > op && b[i]->coh[k].high < low[i]) {
        snprintf(message, sizeof(message),
                 "coherence: load op %lld of 0x%010llx byte %d read an older write than load op "
                 "%lld after it",
                 op, (unsigned long long)addr, i, (long long)b[i]->coh[k].op);
        return 1;
      }
    }
    coh_rec_t rec = {op, low[i], high[i]};
    PUSH(b[i]->coh, b[i]->ncoh, b[i]->ccoh, rec);
    if (b[i]->ncoh > 64) prune_coherence(b[i]);
    if (b[i]->hist[low[i]].gseq > read_seq) read_seq = b[i]->hist[low[i]].gseq;
  }

  // a later acquire must now order every write older than this one
  for (int k = 0; k < nacquires; k++) {
    if (acquires[k].op <= op || read_seq <= acquires[k].floor_seq) continue;
    acquires[k].floor_seq = read_seq;
    for (int r = 0; r < nrecords; r++)
      if (records[r].op > acquires[k].op && recheck_record(&records[r])) return 1;
  }

  int64_t acq = acquire_before(op);
  if (acq >= 0 && oldest_open_load() < acq) {
    load_rec_t rec = {op, (uint64_t)addr, (uint32_t)data, next_seq, own_mask};
    PUSH(records, nrecords, crecords, rec);
    if (nrecords > 8192) prune_records();
  }
  return 0;
}

// L2 side

static pending_write_t *find_pending(long long handle) {
  for (int i = 0; i < npending; i++)
    if (pending[i].handle == handle) return &pending[i];
  return NULL;
}

static void drop_pending(long long handle) {
  for (int i = 0; i < npending; i++) {
    if (pending[i].handle == handle) {
      pending[i] = pending[--npending];
      return;
    }
  }
}

int spw_model_write_check(long long handle, long long block, const svBitVecVal *mask,
                          const svBitVecVal *data) {
  pending_write_t rec;
  memset(&rec, 0, sizeof(rec));
  rec.handle = handle;
  rec.addr = (uint64_t)block;
  rec.mask = (uint64_t)mask[0] | ((uint64_t)mask[1] << 32);
  for (int i = 0; i < 64; i++) {
    rec.val[i] = (uint8_t)(data[i / 4] >> (8 * (i % 4)));
    rec.store[i] = -1;
    rec.store_low[i] = -1;
    if (!((rec.mask >> i) & 1)) continue;
    uint64_t addr = (uint64_t)block + i;
    byte_state_t *b = find_byte(addr, 0);
    if (!b || b->nstores == 0) {
      snprintf(message, sizeof(message),
               "WRITE to 0x%010llx carries byte %d (0x%010llx) that the tile never stored",
               (unsigned long long)block, i, (unsigned long long)addr);
      return 1;
    }
    int match = -1;
    for (int k = b->written; k < b->nstores; k++) {
      if (b->stores[k].val == rec.val[i]) {
        match = k;
        break;
      }
    }
    if (match < 0 && b->stores[b->nstores - 1].val == rec.val[i]) match = b->nstores - 1;
    if (match < 0) {
      snprintf(message, sizeof(message),
               "WRITE to 0x%010llx byte %d carries 0x%02x, no unwritten store of the tile "
               "(latest 0x%02x)",
               (unsigned long long)block, i, rec.val[i], b->stores[b->nstores - 1].val);
      return 1;
    }
    // stores of one value cannot be told apart: only the oldest counts as
    // written, so later WRITEs are judged against every store that may
    // still be unwritten, and the byte is credited to the newest, so a
    // release is satisfied by a WRITE of the last store's value
    int newest = match;
    for (int k = b->nstores - 1; k > match; k--) {
      if (b->stores[k].val == rec.val[i]) {
        newest = k;
        break;
      }
    }
    if (match + 1 > b->written) b->written = match + 1;
    rec.store[i] = newest;
    rec.store_low[i] = match;
  }
  PUSH(pending, npending, cpending, rec);
  return 0;
}

void spw_model_write_perform(long long handle) {
  pending_write_t *rec = find_pending(handle);
  if (!rec) return;
  uint64_t seq = next_seq++;
  for (int i = 0; i < 64; i++) {
    if (!((rec->mask >> i) & 1)) continue;
    byte_state_t *b = find_byte(rec->addr + i, 1);
    write_rec_t w = {seq, rec->val[i], 0, rec->store[i], rec->store_low[i]};
    PUSH(b->hist, b->nhist, b->chist, w);
  }
  drop_pending(handle);
}

void spw_model_write_drop(long long handle) { drop_pending(handle); }

void spw_model_vt_write(int tile, long long addr, int data, int strb) {
  uint64_t seq = next_seq++;
  for (int i = 0; i < 4; i++) {
    if (!((strb >> i) & 1)) continue;
    byte_state_t *b = find_byte((uint64_t)addr + i, 1);
    write_rec_t w = {seq, (uint8_t)(data >> (8 * i)), (int8_t)tile, -1, -1};
    PUSH(b->hist, b->nhist, b->chist, w);
  }
}

void spw_model_l2_block(long long block, svBitVecVal *data) {
  for (int w = 0; w < 16; w++) data[w] = 0;
  for (int i = 0; i < 64; i++)
    data[i / 4] |= (svBitVecVal)l2_value((uint64_t)block + i) << (8 * (i % 4));
}

int spw_model_l2_byte(long long addr) { return l2_value((uint64_t)addr); }

int spw_model_release_check(long long op) {
  for (int n = 0; n < nbytes; n++) {
    byte_state_t *b = bytes[n];
    int last = -1;
    for (int i = b->nstores - 1; i >= 0; i--) {
      if (b->stores[i].op < op) {
        last = i;
        break;
      }
    }
    if (last < 0 || b->stores[last].op < reset_op || b->stores[last].op < lost_op) continue;
    int performed = 0;
    for (int i = b->nhist - 1; i > 0; i--) {
      if (b->hist[i].tile == 0 && b->hist[i].store >= last) {
        performed = 1;
        break;
      }
    }
    write_rec_t *top = &b->hist[b->nhist - 1];
    if (!performed || (top->tile == 0 && top->store < last)) {
      snprintf(message, sizeof(message),
               "byte 0x%010llx last stored 0x%02x by op %lld, L2 holds 0x%02x (%s)",
               (unsigned long long)b->addr, b->stores[last].val, (long long)b->stores[last].op,
               top->val, performed ? "overwritten by an older store" : "never written back");
      return 1;
    }
  }
  return 0;
}

long long spw_model_writes_performed(void) { return (long long)(next_seq - 1); }

// atomics

#define AMO_TILE 100

static float word_float(uint32_t word) {
  float value;
  memcpy(&value, &word, sizeof value);
  return value;
}

static uint32_t float_word(float value) {
  uint32_t word;
  memcpy(&word, &value, sizeof word);
  return word;
}

// subnormals become zeros of their own sign
static uint32_t flush_subnormal(uint32_t word) {
  return (word & 0x7f800000u) == 0 ? (word & 0x80000000u) : word;
}

int spw_model_amo(int op, int old_word, int operand_word, int cmp_word) {
  uint32_t old = (uint32_t)old_word;
  uint32_t operand = (uint32_t)operand_word;
  uint32_t result;
  switch (op) {
    case 0: result = old + operand; break;
    case 1: result = old & operand; break;
    case 2: result = old | operand; break;
    case 3: result = old ^ operand; break;
    case 4: result = (int32_t)old < (int32_t)operand ? old : operand; break;
    case 5: result = (int32_t)old > (int32_t)operand ? old : operand; break;
    case 6: result = old < operand ? old : operand; break;
    case 7: result = old > operand ? old : operand; break;
    case 8: result = operand; break;
    case 9: result = old == (uint32_t)cmp_word ? operand : old; break;
    case 10: {
      volatile float sum = word_float(flush_subnormal(old)) + word_float(flush_subnormal(operand));
      result = flush_subnormal(float_word(sum));
      if ((result & 0x7f800000u) == 0x7f800000u && (result & 0x007fffffu) != 0)
        result = 0x7fc00000u;
      break;
    }
    default: result = old; break;
  }
  return (int)result;
}

// an ATOMIC performed in L2: returns the old word and writes the new one
int spw_model_l2_atomic(long long addr, int op, int operand, int cmp) {
  uint32_t old = 0;
  for (int i = 0; i < 4; i++) old |= (uint32_t)l2_value((uint64_t)addr + i) << (8 * i);
  spw_model_vt_write(AMO_TILE, addr, spw_model_amo(op, (int)old, operand, cmp), 0xf);
  return (int)old;
}

void spw_model_spad_forget(int offset) {
  for (int i = 0; i < 4; i++) spad_defined[offset + i] = 0;
}

const char *spw_model_message(void) { return message; }
