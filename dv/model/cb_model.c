#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include <openssl/evp.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* SIZES */
#define LINE_BYTES 64
#define PAGE_BYTES 4096
#define NUM_PARTS 16
#define NO_TIME UINT64_MAX

/* HASH TABLE
 * Open addressing on 64-bit keys, values are pointers. Line addresses are at
 * most 42 bits, so an all-ones key marks an empty slot. */
#define EMPTY_KEY UINT64_MAX

typedef struct {
  uint64_t *keys;
  void **values;
  size_t capacity;
  size_t count;
} table_t;

static uint64_t mix64(uint64_t x) {
  x += 0x9e3779b97f4a7c15ULL;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ULL;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebULL;
  return x ^ (x >> 31);
}

static void table_init(table_t *t, size_t capacity) {
  t->capacity = capacity;
  t->count = 0;
  t->keys = (uint64_t *)malloc(capacity * sizeof(uint64_t));
  t->values = (void **)calloc(capacity, sizeof(void *));
  for (size_t i = 0; i < capacity; i++) t->keys[i] = EMPTY_KEY;
}

static void table_put(table_t *t, uint64_t key, void *value);

static void table_grow(table_t *t) {
  table_t bigger;
  table_init(&bigger, t->capacity * 2);
  for (size_t i = 0; i < t->capacity; i++) {
    if (t->keys[i] != EMPTY_KEY) table_put(&bigger, t->keys[i], t->values[i]);
  }
  free(t->keys);
  free(t->values);
  *t = bigger;
}

static void **table_slot(table_t *t, uint64_t key, int create) {
  if (create && 2 * (t->count + 1) > t->capacity) table_grow(t);
  size_t mask = t->capacity - 1;
  size_t i = mix64(key) & mask;
  while (t->keys[i] != EMPTY_KEY) {
    if (t->keys[i] == key) return &t->values[i];
    i = (i + 1) & mask;
  }
  if (!create) return NULL;
  t->keys[i] = key;
  t->values[i] = NULL;
  t->count++;
  return &t->values[i];
}

static void table_put(table_t *t, uint64_t key, void *value) {
  *table_slot(t, key, 1) = value;
}

static void *table_get(table_t *t, uint64_t key) {
  void **slot = table_slot(t, key, 0);
  return slot ? *slot : NULL;
}

static void table_free(table_t *t, int free_values) {
  if (free_values) {
    for (size_t i = 0; i < t->capacity; i++) {
      if (t->keys[i] != EMPTY_KEY) free(t->values[i]);
    }
  }
  free(t->keys);
  free(t->values);
  t->keys = NULL;
  t->values = NULL;
  t->capacity = 0;
  t->count = 0;
}

/* BIT VECTOR HELPERS
 * svBitVecVal word j holds bits 32j+31..32j, so byte k of a line (address
 * offset k) is bits 8k+7..8k. */
static void vec_to_bytes(const svBitVecVal *vec, uint8_t *bytes, int count) {
  for (int k = 0; k < count; k++) bytes[k] = (vec[k / 4] >> (8 * (k % 4))) & 0xff;
}

static void bytes_to_vec(const uint8_t *bytes, svBitVecVal *vec, int count) {
  for (int j = 0; j < count / 4; j++) vec[j] = 0;
  for (int k = 0; k < count; k++) vec[k / 4] |= (svBitVecVal)bytes[k] << (8 * (k % 4));
}

static uint64_t vec_to_u64(const svBitVecVal *vec) {
  return (uint64_t)vec[0] | ((uint64_t)vec[1] << 32);
}

/* INITIAL MEMORY CONTENTS
 * Every byte never written holds a fixed function of its address. */
static uint8_t init_byte(uint64_t byte_addr) {
  uint64_t word = mix64((byte_addr >> 3) ^ 0x5a17c0debeefULL);
  return (word >> (8 * (byte_addr & 7))) & 0xff;
}

static void init_line(uint64_t line, uint8_t *bytes) {
  for (int k = 0; k < LINE_BYTES; k++) bytes[k] = init_byte(line * LINE_BYTES + k);
}

/* MEMORY STORE */
static table_t memory;
static int memory_ready;

static void memory_setup(void) {
  if (!memory_ready) {
    table_init(&memory, 1 << 16);
    memory_ready = 1;
  }
}

void cbm_mem_read(long long line, svBitVecVal *data) {
  uint8_t bytes[LINE_BYTES];
  memory_setup();
  uint8_t *stored = (uint8_t *)table_get(&memory, (uint64_t)line);
  if (stored)
    memcpy(bytes, stored, LINE_BYTES);
  else
    init_line((uint64_t)line, bytes);
  bytes_to_vec(bytes, data, LINE_BYTES);
}

void cbm_mem_write(long long line, const svBitVecVal *data, const svBitVecVal *strb) {
  uint8_t bytes[LINE_BYTES];
  uint64_t mask = vec_to_u64(strb);
  memory_setup();
  uint8_t *stored = (uint8_t *)table_get(&memory, (uint64_t)line);
  if (!stored) {
    stored = (uint8_t *)malloc(LINE_BYTES);
    init_line((uint64_t)line, stored);
    table_put(&memory, (uint64_t)line, stored);
  }
  vec_to_bytes(data, bytes, LINE_BYTES);
  for (int k = 0; k < LINE_BYTES; k++) {
    if ((mask >> k) & 1) stored[k] = bytes[k];
  }
}

int cbm_init_byte(long long byte_addr) { return init_byte((uint64_t)byte_addr); }

/* REFERENCE MODEL OF LINE CONTENTS
 * Each line keeps the value it had before any tracked write (base) and the
 * tracked writes as events. A write is open from its AW handshake to its B
 * handshake. A byte may read as the value of any write that was accepted
 * before the read returned and that no other write superseded before the
 * read was accepted. Write Y supersedes write X when Y was accepted after X
 * was acknowledged and Y itself was acknowledged with OKAY. Writes that end
 * with an error, or are cut off by a reset, may or may not have landed, so
 * they stay candidates but never supersede. */
typedef struct event {
  struct event *next;
  int handle;
  uint64_t mask;
  uint8_t data[LINE_BYTES];
  uint64_t accept;
  uint64_t ack;   /* NO_TIME while open */
  int maybe;      /* ended with an error or a reset */
} event_t;

typedef struct {
  uint64_t line;
  uint8_t base[LINE_BYTES];
  event_t *events;
} line_rec_t;

typedef struct {
  int count;
  uint64_t times[8];  /* newest error responses from memory for this line */
} err_rec_t;

static table_t lines;
static table_t handles;
static table_t errors;
static int next_handle = 1;
static int model_ready;
static char message[512];

static void model_setup(void) {
  if (!model_ready) {
    table_init(&lines, 1 << 12);
    table_init(&handles, 1 << 10);
    table_init(&errors, 1 << 8);
    model_ready = 1;
  }
  memory_setup();
}

static line_rec_t *line_record(uint64_t line, int create) {
  line_rec_t *rec = (line_rec_t *)table_get(&lines, line);
  if (!rec && create) {
    rec = (line_rec_t *)calloc(1, sizeof(line_rec_t));
    rec->line = line;
    init_line(line, rec->base);
    table_put(&lines, line, rec);
  }
  return rec;
}

int cbm_wr_open(long long line, const svBitVecVal *mask, const svBitVecVal *data,
                long long accept) {
  model_setup();
  line_rec_t *rec = line_record((uint64_t)line, 1);
  event_t *ev = (event_t *)calloc(1, sizeof(event_t));
  ev->handle = next_handle++;
  ev->mask = vec_to_u64(mask);
  vec_to_bytes(data, ev->data, LINE_BYTES);
  ev->accept = (uint64_t)accept;
  ev->ack = NO_TIME;
  ev->next = rec->events;
  rec->events = ev;
  table_put(&handles, (uint64_t)ev->handle, rec);
  return ev->handle;
}

void cbm_wr_close(int handle, int ok, long long ack) {
  model_setup();
  line_rec_t *rec = (line_rec_t *)table_get(&handles, (uint64_t)handle);
  if (!rec) return;
  for (event_t *ev = rec->events; ev; ev = ev->next) {
    if (ev->handle == handle) {
      ev->ack = (uint64_t)ack;
      ev->maybe = !ok;
      break;
    }
  }
  table_put(&handles, (uint64_t)handle, NULL);
}

/* Candidate values of one byte for a read accepted at ar and returned at r */
static int byte_ok(line_rec_t *rec, int k, uint8_t seen, uint64_t ar, uint64_t r,
                   uint8_t *latest) {
  uint64_t bit = 1ULL << k;
  int base_live = 1;
  int ok = 0;
  uint64_t newest = 0;
  *latest = rec->base[k];

  for (event_t *x = rec->events; x; x = x->next) {
    if (!(x->mask & bit) || x->accept > r) continue;
    int live = 1;
    for (event_t *y = rec->events; y; y = y->next) {
      if (y == x || !(y->mask & bit) || y->maybe || y->ack == NO_TIME) continue;
      if (x->ack != NO_TIME && y->accept > x->ack && y->ack < ar) {
        live = 0;
        break;
      }
    }
    if (!x->maybe && x->ack != NO_TIME && x->ack < ar) base_live = 0;
    if (live) {
      if (x->data[k] == seen) ok = 1;
      if (x->accept >= newest) {
        newest = x->accept;
        *latest = x->data[k];
      }
    }
  }
  if (base_live && rec->base[k] == seen) ok = 1;
  return ok;
}

int cbm_rd_check(long long line, const svBitVecVal *mask, const svBitVecVal *data,
                 long long ar, long long r, svBitVecVal *bad) {
  uint8_t seen[LINE_BYTES];
  uint8_t expect[LINE_BYTES];
  uint64_t lanes = vec_to_u64(mask);
  uint64_t wrong = 0;
  model_setup();
  vec_to_bytes(data, seen, LINE_BYTES);
  line_rec_t *rec = line_record((uint64_t)line, 0);
  line_rec_t fresh;
  if (!rec) {
    memset(&fresh, 0, sizeof(fresh));
    init_line((uint64_t)line, fresh.base);
    rec = &fresh;
  }
  for (int k = 0; k < LINE_BYTES; k++) {
    expect[k] = 0;
    if (!((lanes >> k) & 1)) continue;
    if (!byte_ok(rec, k, seen[k], (uint64_t)ar, (uint64_t)r, &expect[k])) wrong |= 1ULL << k;
  }
  bad[0] = (svBitVecVal)wrong;
  bad[1] = (svBitVecVal)(wrong >> 32);
  if (wrong) {
    int k = __builtin_ctzll(wrong);
    int used = snprintf(message, sizeof(message),
                        "line 0x%011llx byte %d read 0x%02x in cycles %lld..%lld, base 0x%02x",
                        (unsigned long long)line, k, seen[k], ar, r, rec->base[k]);
    for (event_t *ev = rec->events; ev && used < (int)sizeof(message) - 80; ev = ev->next) {
      if (!((ev->mask >> k) & 1)) continue;
      if (ev->ack == NO_TIME)
        used += snprintf(message + used, sizeof(message) - used, ", write 0x%02x open since %llu",
                         ev->data[k], (unsigned long long)ev->accept);
      else
        used += snprintf(message + used, sizeof(message) - used, ", write 0x%02x %llu..%llu%s",
                         ev->data[k], (unsigned long long)ev->accept,
                         (unsigned long long)ev->ack, ev->maybe ? " (error)" : "");
    }
  }
  return wrong ? 1 : 0;
}

/* Expected contents when no write is open (directed tests) */
void cbm_line_value(long long line, svBitVecVal *data) {
  uint8_t bytes[LINE_BYTES];
  uint64_t newest[LINE_BYTES];
  model_setup();
  line_rec_t *rec = line_record((uint64_t)line, 0);
  if (!rec) {
    init_line((uint64_t)line, bytes);
  } else {
    memcpy(bytes, rec->base, LINE_BYTES);
    memset(newest, 0, sizeof(newest));
    for (event_t *ev = rec->events; ev; ev = ev->next) {
      for (int k = 0; k < LINE_BYTES; k++) {
        if (((ev->mask >> k) & 1) && !ev->maybe && ev->accept + 1 > newest[k]) {
          newest[k] = ev->accept + 1;
          bytes[k] = ev->data[k];
        }
      }
    }
  }
  bytes_to_vec(bytes, data, LINE_BYTES);
}

const char *cbm_message(void) { return message; }

/* Drop writes that no read accepted at or after oldest can return */
void cbm_gc(long long oldest) {
  model_setup();
  for (size_t i = 0; i < lines.capacity; i++) {
    if (lines.keys[i] == EMPTY_KEY) continue;
    line_rec_t *rec = (line_rec_t *)lines.values[i];
    event_t **link = &rec->events;
    while (*link) {
      event_t *x = *link;
      uint64_t covered = 0;
      if (x->ack != NO_TIME) {
        for (event_t *y = rec->events; y; y = y->next) {
          if (y != x && !y->maybe && y->ack != NO_TIME && y->accept > x->ack &&
              y->ack < (uint64_t)oldest)
            covered |= y->mask;
        }
      }
      if (x->ack != NO_TIME && (x->mask & ~covered) == 0) {
        *link = x->next;
        free(x);
      } else {
        link = &x->next;
      }
    }
  }
}

/* After a reset of the cache every dirty line is gone, so the memory holds
 * the only copy. Every line restarts from what the memory holds now. */
void cbm_reset(void) {
  model_setup();
  for (size_t i = 0; i < lines.capacity; i++) {
    if (lines.keys[i] == EMPTY_KEY) continue;
    line_rec_t *rec = (line_rec_t *)lines.values[i];
    while (rec->events) {
      event_t *ev = rec->events;
      rec->events = ev->next;
      free(ev);
    }
  }
  table_free(&lines, 1);
  table_free(&handles, 0);
  table_init(&lines, 1 << 12);
  table_init(&handles, 1 << 10);
  for (size_t i = 0; i < memory.capacity; i++) {
    if (memory.keys[i] == EMPTY_KEY) continue;
    line_rec_t *rec = line_record(memory.keys[i], 1);
    memcpy(rec->base, memory.values[i], LINE_BYTES);
  }
}

/* A line whose cached copy was lost to an uncorrectable error reads as what
 * the memory holds, so its tracked writes are dropped. */
void cbm_drop_line(long long line) {
  model_setup();
  line_rec_t *rec = line_record((uint64_t)line, 1);
  while (rec->events) {
    event_t *ev = rec->events;
    rec->events = ev->next;
    table_put(&handles, (uint64_t)ev->handle, NULL);
    free(ev);
  }
  uint8_t *stored = (uint8_t *)table_get(&memory, (uint64_t)line);
  if (stored)
    memcpy(rec->base, stored, LINE_BYTES);
  else
    init_line((uint64_t)line, rec->base);
}

/* MEMORY ERRORS SEEN PER LINE */
void cbm_mem_err(long long line, long long when) {
  model_setup();
  err_rec_t *rec = (err_rec_t *)table_get(&errors, (uint64_t)line);
  if (!rec) {
    rec = (err_rec_t *)calloc(1, sizeof(err_rec_t));
    table_put(&errors, (uint64_t)line, rec);
  }
  rec->times[rec->count % 8] = (uint64_t)when;
  rec->count++;
}

int cbm_err_in_window(long long line, long long from, long long to) {
  model_setup();
  err_rec_t *rec = (err_rec_t *)table_get(&errors, (uint64_t)line);
  if (!rec) return 0;
  int kept = rec->count < 8 ? rec->count : 8;
  for (int i = 0; i < kept; i++) {
    if (rec->times[i] >= (uint64_t)from && rec->times[i] <= (uint64_t)to) return 1;
  }
  /* Older errors were overwritten: be permissive rather than wrong */
  return rec->count > 8;
}

/* COUNTERS OF SEQUENTIAL TRAFFIC
 * Exact while requests are issued one at a time, no partition is at
 * capacity and no SAE occurs. A lookup that finds the line resident is a hit
 * in the requester's partition, whoever installed it. */
enum { KindRead = 0, KindWrite = 1, KindStash = 2 };
enum { CntHits = 0, CntMisses = 1, CntOcc = 2, CntWritebacks = 3 };

static table_t resident;
static int resident_ready;
static int owns[NUM_PARTS];
static int rand_key_loaded;  /* no allocation before the first RAND_KEY load */
static uint32_t counts[NUM_PARTS][4];

static void resident_setup(void) {
  if (!resident_ready) {
    table_init(&resident, 1 << 12);
    resident_ready = 1;
  }
}

void cbm_cnt_owns(int pid, int has_clusters) { owns[pid & 15] = has_clusters; }

int cbm_cnt_lookup(int pid, long long line, int kind, int fill_ok) {
  resident_setup();
  pid &= 15;
  if (table_get(&resident, (uint64_t)line)) {
    counts[pid][CntHits]++;
    return 1;
  }
  counts[pid][CntMisses]++;
  if (owns[pid] && rand_key_loaded && fill_ok && (kind == KindRead || kind == KindStash)) {
    table_put(&resident, (uint64_t)line, (void *)(intptr_t)(pid + 1));
    counts[pid][CntOcc]++;
  }
  return 0;
}

int cbm_cnt_resident(long long line) {
  resident_setup();
  return table_get(&resident, (uint64_t)line) != NULL;
}

int cbm_cnt_get(int pid, int which) { return (int)counts[pid & 15][which & 3]; }

void cbm_cnt_clear(int keep_occupancy) {
  for (int p = 0; p < NUM_PARTS; p++) {
    uint32_t occ = counts[p][CntOcc];
    memset(counts[p], 0, sizeof(counts[p]));
    if (keep_occupancy) counts[p][CntOcc] = occ;
  }
}

void cbm_cnt_reset(void) {
  resident_setup();
  table_free(&resident, 0);
  table_init(&resident, 1 << 12);
  memset(counts, 0, sizeof(counts));
  memset(owns, 0, sizeof(owns));
  rand_key_loaded = 0;
}

/* AES-128
 * Bit 127 of a key or block is the most significant bit of its first byte
 * (FIPS-197 byte order). */
static void vec_to_block(const svBitVecVal *vec, uint8_t *block) {
  for (int i = 0; i < 16; i++) {
    int lsb = 120 - 8 * i;
    block[i] = (vec[lsb / 32] >> (lsb % 32)) & 0xff;
  }
}

static void block_to_vec(const uint8_t *block, svBitVecVal *vec) {
  for (int j = 0; j < 4; j++) vec[j] = 0;
  for (int i = 0; i < 16; i++) {
    int lsb = 120 - 8 * i;
    vec[lsb / 32] |= (svBitVecVal)block[i] << (lsb % 32);
  }
}

/* Expanded keys are kept for the few keys in use at once */
#define KEY_CACHE 8
static struct {
  uint8_t key[16];
  EVP_CIPHER_CTX *ctx;
} key_cache[KEY_CACHE];
static int key_cache_next;

static EVP_CIPHER_CTX *cipher_for(const uint8_t *key) {
  for (int i = 0; i < KEY_CACHE; i++) {
    if (key_cache[i].ctx && memcmp(key_cache[i].key, key, 16) == 0) return key_cache[i].ctx;
  }
  int slot = key_cache_next;
  key_cache_next = (key_cache_next + 1) % KEY_CACHE;
  if (!key_cache[slot].ctx) key_cache[slot].ctx = EVP_CIPHER_CTX_new();
  EVP_CIPHER_CTX *ctx = key_cache[slot].ctx;
  if (!ctx || EVP_EncryptInit_ex(ctx, EVP_aes_128_ecb(), NULL, key, NULL) != 1 ||
      EVP_CIPHER_CTX_set_padding(ctx, 0) != 1) {
    fprintf(stderr, "cbm_aes128: OpenSSL AES-128 key setup failed\n");
    exit(2);
  }
  memcpy(key_cache[slot].key, key, 16);
  return ctx;
}

void cbm_aes128(const svBitVecVal *key, const svBitVecVal *plain, svBitVecVal *cipher) {
  uint8_t key_bytes[16], in[16], out[32];
  int length = 0;
  vec_to_block(key, key_bytes);
  vec_to_block(plain, in);
  EVP_CIPHER_CTX *ctx = cipher_for(key_bytes);
  if (EVP_EncryptUpdate(ctx, out, &length, in, 16) != 1 || length != 16) {
    fprintf(stderr, "cbm_aes128: OpenSSL AES-128 failed\n");
    exit(2);
  }
  block_to_vec(out, cipher);
}

/* FIPS-197 appendix C.1, run once so a broken library cannot pass silently */
int cbm_aes_selftest(void) {
  static const uint8_t key[16] = {0x00, 0x01, 0x02, 0x03, 0x04, 0x05, 0x06, 0x07,
                                  0x08, 0x09, 0x0a, 0x0b, 0x0c, 0x0d, 0x0e, 0x0f};
  static const uint8_t plain[16] = {0x00, 0x11, 0x22, 0x33, 0x44, 0x55, 0x66, 0x77,
                                    0x88, 0x99, 0xaa, 0xbb, 0xcc, 0xdd, 0xee, 0xff};
  static const uint8_t expect[16] = {0x69, 0xc4, 0xe0, 0xd8, 0x6a, 0x7b, 0x04, 0x30,
                                     0xd8, 0xcd, 0xb7, 0x80, 0x70, 0xb4, 0xc5, 0x5a};
  svBitVecVal key_vec[4], plain_vec[4], cipher_vec[4];
  uint8_t out[16];
  block_to_vec(key, key_vec);
  block_to_vec(plain, plain_vec);
  cbm_aes128(key_vec, plain_vec, cipher_vec);
  vec_to_block(cipher_vec, out);
  return memcmp(out, expect, 16) == 0;
}

/* ALLOCATION
 * Data lines of every slice as Allocation and eviction assigns them. The
 * model is exact only when the test fixes each partition's commit order in a
 * slice, for example by sending all of a slice's lines through one port. */
#define NUM_SLICES 4
enum { LineFree = 0, LineChosen = 1, LineResident = 2 };

typedef struct {
  uint64_t addr;
  int state;
} data_line_t;

static int alloc_clusters;
static int alloc_lines;
static data_line_t *alloc_map[NUM_SLICES];
static uint64_t alloc_owned[NUM_PARTS];
static uint8_t alloc_key[16];
static uint64_t alloc_draws[NUM_SLICES][NUM_PARTS];
static int alloc_last[NUM_SLICES][NUM_PARTS];
static unsigned int last_draw;
static long long last_victim = -1;

void cbm_alloc_reset(void) {
  for (int s = 0; s < NUM_SLICES; s++) {
    if (alloc_map[s]) memset(alloc_map[s], 0, sizeof(data_line_t) * alloc_clusters * alloc_lines);
    for (int p = 0; p < NUM_PARTS; p++) {
      alloc_draws[s][p] = 0;
      alloc_last[s][p] = -1;
    }
  }
  memset(alloc_owned, 0, sizeof(alloc_owned));
  memset(alloc_key, 0, sizeof(alloc_key));
  rand_key_loaded = 0;
}

void cbm_alloc_config(int clusters, int lines_per_cluster) {
  alloc_clusters = clusters;
  alloc_lines = lines_per_cluster;
  for (int s = 0; s < NUM_SLICES; s++) {
    free(alloc_map[s]);
    alloc_map[s] = (data_line_t *)calloc((size_t)clusters * lines_per_cluster, sizeof(data_line_t));
  }
  cbm_alloc_reset();
}

/* A load of RAND_KEY restarts every stream at draw zero */
void cbm_alloc_key(const svBitVecVal *key) {
  vec_to_block(key, alloc_key);
  memset(alloc_draws, 0, sizeof(alloc_draws));
  rand_key_loaded = 1;
}

int cbm_alloc_key_loaded(void) { return rand_key_loaded; }

void cbm_alloc_owns(int pid, long long clusters) { alloc_owned[pid & 15] = (uint64_t)clusters; }

/* Draw n of stream k in slice s: word n % 4 of AES(RAND_KEY, {k, s, 48'b0, n / 4}) */
unsigned int cbm_alloc_draw(int slice, int stream, long long n) {
  uint8_t in[16], out[32];
  int length = 0;
  uint64_t block = (uint64_t)n >> 2;
  int word = (int)(n & 3);
  memset(in, 0, sizeof(in));
  in[0] = (uint8_t)stream;
  in[1] = (uint8_t)slice;
  for (int i = 0; i < 8; i++) in[8 + i] = (uint8_t)(block >> (56 - 8 * i));
  if (EVP_EncryptUpdate(cipher_for(alloc_key), out, &length, in, 16) != 1 || length != 16) {
    fprintf(stderr, "cbm_alloc_draw: OpenSSL AES-128 failed\n");
    exit(2);
  }
  int msb = 12 - 4 * word;
  return ((unsigned int)out[msb] << 24) | ((unsigned int)out[msb + 1] << 16) |
         ((unsigned int)out[msb + 2] << 8) | out[msb + 3];
}

static int usable(int pid, int cluster) { return (alloc_owned[pid] >> cluster) & 1; }

/* One committing miss of p that will install. Returns the data line it
 * chose (cluster * lines + line), or -1 when p owns no cluster or no
 * RAND_KEY has been loaded since reset. */
int cbm_alloc_commit(int slice, int pid, long long line) {
  data_line_t *map = alloc_map[slice & 3];
  int count = 0;
  pid &= 15;
  if (!rand_key_loaded) return -1;
  unsigned int draw = cbm_alloc_draw(slice, pid, (long long)alloc_draws[slice][pid]++);
  last_draw = draw;
  last_victim = -1;

  for (int step = 1; step <= alloc_clusters; step++) {
    int cluster = (alloc_last[slice][pid] + step + alloc_clusters) % alloc_clusters;
    if (!usable(pid, cluster)) continue;
    count++;
    for (int l = 0; l < alloc_lines; l++) {
      data_line_t *entry = &map[cluster * alloc_lines + l];
      if (entry->state != LineFree) continue;
      entry->addr = (uint64_t)line;
      entry->state = LineChosen;
      alloc_last[slice][pid] = cluster;
      return cluster * alloc_lines + l;
    }
  }
  if (count == 0) return -1;

  /* At capacity: the k-th usable cluster in ascending order */
  uint64_t k = ((uint64_t)(draw >> 11) * (uint64_t)count) >> 21;
  int cluster = 0;
  for (int c = 0; c < alloc_clusters; c++) {
    if (!usable(pid, c)) continue;
    if (k-- == 0) {
      cluster = c;
      break;
    }
  }
  int index = cluster * alloc_lines + (int)((draw >> 1) & (unsigned int)(alloc_lines - 1));
  if (map[index].state != LineFree) last_victim = (long long)map[index].addr;
  map[index].addr = (uint64_t)line;
  map[index].state = LineChosen;
  return index;
}

/* Draw of the last commit, and the address it evicted or -1 */
unsigned int cbm_alloc_last_draw(void) { return last_draw; }
long long cbm_alloc_last_victim(void) { return last_victim; }

/* Every chosen line has been installed */
void cbm_alloc_settle(void) {
  for (int s = 0; s < NUM_SLICES; s++) {
    for (int i = 0; i < alloc_clusters * alloc_lines; i++) {
      if (alloc_map[s][i].state == LineChosen) alloc_map[s][i].state = LineResident;
    }
  }
}

/* INVAL of partition p: resident lines of its clusters are freed, and lines
 * that a miss has chosen and not yet installed stay with that miss */
void cbm_alloc_inval(int pid) {
  pid &= 15;
  for (int s = 0; s < NUM_SLICES; s++) {
    for (int i = 0; i < alloc_clusters * alloc_lines; i++) {
      if (usable(pid, i / alloc_lines) && alloc_map[s][i].state == LineResident) {
        alloc_map[s][i].state = LineFree;
      }
    }
  }
}

int cbm_alloc_holds(int slice, long long line) {
  for (int i = 0; i < alloc_clusters * alloc_lines; i++) {
    data_line_t *entry = &alloc_map[slice & 3][i];
    if (entry->state != LineFree && entry->addr == (uint64_t)line) return 1;
  }
  return 0;
}

/* UPSTREAM BURSTS
 * Beat addresses follow the AXI4 rules for FIXED, INCR and WRAP. The port
 * refuses a reserved type, a size of 7, a WRAP that is not 2, 4, 8 or 16
 * beats or starts unaligned, and an INCR whose last beat lies in a later
 * 4 KiB page than its start. */
enum { BurstFixed = 0, BurstIncr = 1, BurstWrap = 2 };

int cbm_burst_refused(long long addr, int len, int size, int burst) {
  uint64_t beats = (uint64_t)len + 1;
  uint64_t bytes = 1ULL << (size & 7);
  uint64_t start = (uint64_t)addr;
  uint64_t last = (start & ~(bytes - 1)) + (uint64_t)len * bytes;
  if (burst > BurstWrap || size > 6) return 1;
  if (burst == BurstIncr) return last / PAGE_BYTES != start / PAGE_BYTES;
  if (burst != BurstWrap) return 0;
  if (beats != 2 && beats != 4 && beats != 8 && beats != 16) return 1;
  return (start & (bytes - 1)) != 0;
}

long long cbm_beat_addr(long long addr, int len, int size, int burst, int n) {
  uint64_t start = (uint64_t)addr;
  uint64_t bytes = 1ULL << size;
  uint64_t aligned = start & ~(bytes - 1);
  if (n == 0 || burst == BurstFixed) return addr;
  if (burst == BurstWrap) {
    uint64_t window = bytes * ((uint64_t)len + 1);
    uint64_t lower = start - start % window;
    return (long long)(lower + (aligned - lower + (uint64_t)n * bytes) % window);
  }
  return (long long)(aligned + (uint64_t)n * bytes);
}

/* Byte lanes of beat n within its line, from the beat address up to the end
 * of its size-aligned container */
long long cbm_beat_lanes(long long addr, int len, int size, int burst, int n) {
  uint64_t beat = (uint64_t)cbm_beat_addr(addr, len, size, burst, n);
  uint64_t bytes = 1ULL << size;
  int first = (int)(beat % LINE_BYTES);
  int last = (int)((beat & ~(bytes - 1)) % LINE_BYTES + bytes - 1);
  uint64_t lanes = 0;
  if (size > 6) return 0;
  for (int k = first; k <= last; k++) lanes |= 1ULL << k;
  return (long long)lanes;
}

/* PARTITION CONFIGURATION
 * Acceptance of MSHR and TOKENS writes, and the memory transactions that an
 * empty token bucket allows since its rate was set. Every slice has its own
 * bucket, and the bound is per slice. */
enum { PartMshr = 0x0C, PartTokens = 0x10 };
enum { DirRead = 0, DirWrite = 1 };

static int part_mshrs;
static unsigned part_min[NUM_PARTS];
static unsigned part_max[NUM_PARTS];
static unsigned part_rate[NUM_PARTS][2];
static uint64_t bucket_since[NUM_PARTS][2];
static uint64_t bucket_credit[NUM_PARTS][2];  /* in 1/256 line, before bucket_since */

void cbm_part_reset(int mshrs) {
  part_mshrs = mshrs;
  for (int p = 0; p < NUM_PARTS; p++) {
    part_min[p] = 0;
    part_max[p] = (unsigned)mshrs;
  }
  memset(part_rate, 0, sizeof(part_rate));
  memset(bucket_since, 0, sizeof(bucket_since));
  memset(bucket_credit, 0, sizeof(bucket_credit));
}

/* At least one MSHR of a slice stays unreserved, so the sum of the minimums
 * is at most MSHRS - 1 */
static int mshr_refused(int pid, unsigned min, unsigned max) {
  unsigned sum = min;
  if (max == 0 || max > (unsigned)part_mshrs || min > max) return 1;
  for (int p = 0; p < NUM_PARTS; p++) {
    if (p != pid) sum += part_min[p];
  }
  return sum > (unsigned)part_mshrs - 1;
}

static void bucket_rate(int pid, int dir, unsigned rate, uint64_t now) {
  unsigned old = part_rate[pid][dir];
  if (old == 0) {
    bucket_credit[pid][dir] = 0;
  } else {
    bucket_credit[pid][dir] += (uint64_t)old * (now - bucket_since[pid][dir]);
  }
  bucket_since[pid][dir] = now;
  part_rate[pid][dir] = rate;
}

/* Returns 1 when the write is accepted */
int cbm_part_write(int pid, int offset, unsigned value, long long now) {
  pid &= 15;
  if (offset == PartMshr) {
    unsigned min = value & 0x7F;
    unsigned max = (value >> 16) & 0x7F;
    if (mshr_refused(pid, min, max)) return 0;
    part_min[pid] = min;
    part_max[pid] = max;
    return 1;
  }
  if (offset == PartTokens) {
    unsigned rd = value & 0x1FF;
    unsigned wr = (value >> 16) & 0x1FF;
    if (rd > 256 || wr > 256) return 0;
    bucket_rate(pid, DirRead, rd, (uint64_t)now);
    bucket_rate(pid, DirWrite, wr, (uint64_t)now);
    return 1;
  }
  return 1;
}

unsigned cbm_part_read(int pid, int offset) {
  pid &= 15;
  if (offset == PartMshr) return part_min[pid] | (part_max[pid] << 16);
  if (offset == PartTokens) return part_rate[pid][DirRead] | (part_rate[pid][DirWrite] << 16);
  return 0;
}

/* Transactions of one direction on one memory port from the cycle of the
 * TOKENS write that ended an unregulated span up to now. The bucket starts
 * empty there, and a transaction that issues in that very cycle is charged
 * without going below empty, hence the one added. The cap never binds on this
 * count, since a bucket drained as fast as it fills never reaches it. Returns
 * -1 while the direction is unregulated. */
long long cbm_bucket_bound(int pid, int dir, long long now) {
  uint64_t credit;
  pid &= 15;
  dir &= 1;
  if (part_rate[pid][dir] == 0) return -1;
  credit = bucket_credit[pid][dir] +
           (uint64_t)part_rate[pid][dir] * ((uint64_t)now - bucket_since[pid][dir]);
  return (long long)(credit / 256 + 1);
}

#ifdef __cplusplus
}
#endif
