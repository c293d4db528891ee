/* Sparse memory */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "scp_internal.h"
#include "scp_model.h"

#define PAGE_BITS 12
#define PAGE_BYTES (1u << PAGE_BITS)
#define HASH_SIZE 65536u
#define ADDR_MASK 0xFFFFFFFFFFull

typedef struct page {
  uint64_t number;
  struct page *next;
  uint8_t data[PAGE_BYTES];
  uint8_t mark[PAGE_BYTES];
} page;

static page *table[HASH_SIZE];

static unsigned hash_of(uint64_t number) {
  return (unsigned)((number * 0x9E3779B97F4A7C15ull) >> 48) & (HASH_SIZE - 1);
}

static page *find_page(uint64_t addr, int create) {
  uint64_t number = (addr & ADDR_MASK) >> PAGE_BITS;
  unsigned slot = hash_of(number);
  page *p;

  for (p = table[slot]; p; p = p->next) {
    if (p->number == number) return p;
  }
  if (!create) return NULL;

  p = calloc(1, sizeof(*p));
  if (!p) abort();
  p->number = number;
  p->next = table[slot];
  table[slot] = p;
  return p;
}

void scp_mem_reset(void) {
  unsigned i;

  for (i = 0; i < HASH_SIZE; i++) {
    while (table[i]) {
      page *next = table[i]->next;
      free(table[i]);
      table[i] = next;
    }
  }
}

uint8_t scp_mem_get8(uint64_t addr) {
  page *p = find_page(addr, 0);
  return p ? p->data[addr & (PAGE_BYTES - 1)] : 0;
}

void scp_mem_put8(uint64_t addr, uint8_t value) {
  page *p = find_page(addr, 1);
  p->data[addr & (PAGE_BYTES - 1)] = value;
}

void scp_mem_get(uint64_t addr, uint8_t *data, size_t bytes) {
  size_t i;
  for (i = 0; i < bytes; i++) data[i] = scp_mem_get8(addr + i);
}

void scp_mem_put(uint64_t addr, const uint8_t *data, size_t bytes) {
  size_t i;
  for (i = 0; i < bytes; i++) scp_mem_put8(addr + i, data[i]);
}

uint32_t scp_mem_get32(uint64_t addr) {
  uint8_t bytes[4];
  scp_mem_get(addr, bytes, 4);
  return (uint32_t)scp_get_le(bytes, 4);
}

int scp_mem_marked(uint64_t addr) {
  page *p = find_page(addr, 0);
  return p ? p->mark[addr & (PAGE_BYTES - 1)] : 0;
}

void scp_mem_visit_marks(uint64_t base, uint64_t bytes, scp_mark_visitor visit, void *user) {
  uint64_t end = base + bytes;
  uint64_t first = base >> PAGE_BITS;
  uint64_t last = (end + PAGE_BYTES - 1) >> PAGE_BITS;
  unsigned i;

  /* Walk the stored pages rather than the range, which can be far larger */
  for (i = 0; i < HASH_SIZE; i++) {
    page *p;
    for (p = table[i]; p; p = p->next) {
      unsigned offset;
      if (p->number < first || p->number >= last) continue;
      for (offset = 0; offset < PAGE_BYTES; offset++) {
        uint64_t addr = (p->number << PAGE_BITS) + offset;
        if (p->mark[offset] && addr >= base && addr < end) visit(addr, user);
      }
    }
  }
}

unsigned long long scp_mem_read64(unsigned long long addr) {
  uint8_t bytes[8];
  scp_mem_get(addr & ~7ull, bytes, 8);
  return scp_get_le(bytes, 8);
}

void scp_mem_write64(unsigned long long addr, unsigned long long data, unsigned char strb) {
  uint64_t base = addr & ~7ull;
  int i;

  for (i = 0; i < 8; i++) {
    page *p;
    if (!((strb >> i) & 1)) continue;
    p = find_page(base + i, 1);
    p->data[(base + i) & (PAGE_BYTES - 1)] = (uint8_t)(data >> (8 * i));
    p->mark[(base + i) & (PAGE_BYTES - 1)] = 1;
  }
}

void scp_mem_store64(unsigned long long addr, unsigned long long data, unsigned char strb) {
  uint64_t base = addr & ~7ull;
  int i;

  for (i = 0; i < 8; i++) {
    if ((strb >> i) & 1) scp_mem_put8(base + i, (uint8_t)(data >> (8 * i)));
  }
}

void scp_mem_clear_marks(unsigned long long addr, unsigned long long bytes) {
  uint64_t end = addr + bytes;
  uint64_t first = addr >> PAGE_BITS;
  uint64_t last = (end + PAGE_BYTES - 1) >> PAGE_BITS;
  unsigned i;

  for (i = 0; i < HASH_SIZE; i++) {
    page *p;
    for (p = table[i]; p; p = p->next) {
      unsigned offset;
      if (p->number < first || p->number >= last) continue;
      for (offset = 0; offset < PAGE_BYTES; offset++) {
        uint64_t byte = (p->number << PAGE_BITS) + offset;
        if (byte >= addr && byte < end) p->mark[offset] = 0;
      }
    }
  }
}

/* Bus faults */

#define MAX_FAULTS 16

static struct {
  uint64_t low;
  uint64_t high;
  int on_read;
  int on_write;
} faults[MAX_FAULTS];
static int fault_count;

void scp_model_add_fault(unsigned long long low, unsigned long long high, int on_read, int on_write) {
  if (fault_count == MAX_FAULTS) {
    fprintf(stderr, "scp_model: more than %d bus faults\n", MAX_FAULTS);
    abort();
  }
  faults[fault_count].low = low;
  faults[fault_count].high = high;
  faults[fault_count].on_read = on_read != 0;
  faults[fault_count].on_write = on_write != 0;
  fault_count++;
}

void scp_model_clear_faults(void) {
  fault_count = 0;
}

int scp_fault_hits(uint64_t addr, uint64_t bytes, int on_write) {
  int i;
  if (!bytes) return 0;
  for (i = 0; i < fault_count; i++) {
    if (!(on_write ? faults[i].on_write : faults[i].on_read)) continue;
    if (addr <= faults[i].high && addr + bytes - 1 >= faults[i].low) return 1;
  }
  return 0;
}

uint64_t scp_fault_first(uint64_t addr, uint64_t bytes, int on_write) {
  uint64_t first = bytes;
  int i;
  for (i = 0; i < fault_count; i++) {
    if (!(on_write ? faults[i].on_write : faults[i].on_read)) continue;
    if (!bytes || addr > faults[i].high || addr + bytes - 1 < faults[i].low) continue;
    if (faults[i].low <= addr) return 0;
    if (faults[i].low - addr < first) first = faults[i].low - addr;
  }
  return first;
}

void scp_put_le(uint8_t *p, uint64_t value, int bytes) {
  int i;
  for (i = 0; i < bytes; i++) p[i] = (uint8_t)(value >> (8 * i));
}

uint64_t scp_get_le(const uint8_t *p, int bytes) {
  uint64_t value = 0;
  int i;
  for (i = bytes - 1; i >= 0; i--) value = (value << 8) | p[i];
  return value;
}

void scp_rng_seed(scp_rng *rng, uint32_t seed) {
  rng->x = seed ? seed : 1;
}

uint32_t scp_rng_next(scp_rng *rng) {
  uint32_t x = rng->x;
  x ^= x << 13;
  x ^= x >> 17;
  x ^= x << 5;
  rng->x = x;
  return x;
}

void scp_image_init(scp_image *image) {
  memset(image, 0, sizeof(*image));
}

void scp_image_free(scp_image *image) {
  int i;
  for (i = 0; i < image->count; i++) free(image->span[i].data);
  free(image->span);
  memset(image, 0, sizeof(*image));
}

void scp_image_add(scp_image *image, const char *label, uint64_t addr, const uint8_t *data,
                   size_t bytes) {
  scp_span *span;

  if (image->count == image->capacity) {
    image->capacity = image->capacity ? 2 * image->capacity : 16;
    image->span = realloc(image->span, (size_t)image->capacity * sizeof(scp_span));
    if (!image->span) abort();
  }
  span = &image->span[image->count++];
  span->addr = addr;
  span->bytes = bytes;
  snprintf(span->label, sizeof(span->label), "%s", label);
  span->data = malloc(bytes ? bytes : 1);
  if (!span->data) abort();
  if (bytes) memcpy(span->data, data, bytes);
}

void scp_image_store(const scp_image *image) {
  int i;
  for (i = 0; i < image->count; i++) {
    scp_mem_put(image->span[i].addr, image->span[i].data, image->span[i].bytes);
  }
}
