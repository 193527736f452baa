#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "skr_model.h"

/* PAGE TABLE */
#define PAGE_BITS 12
#define PAGE_SIZE (1 << PAGE_BITS)
#define TABLE_SIZE 4096 /* buckets, a power of two */

typedef struct page {
  int64_t number;
  struct page *next;
  uint8_t bytes[PAGE_SIZE];
} page_t;

static page_t *table[TABLE_SIZE];

static unsigned bucket_of(int64_t number) {
  uint64_t key = (uint64_t)number * 0x9E3779B97F4A7C15ull;
  return (unsigned)(key >> 52) & (TABLE_SIZE - 1);
}

static page_t *find_page(int64_t number, int create) {
  unsigned bucket = bucket_of(number);
  page_t *page;

  for (page = table[bucket]; page; page = page->next)
    if (page->number == number) return page;
  if (!create) return NULL;

  page = (page_t *)calloc(1, sizeof(*page));
  if (!page) {
    fprintf(stderr, "skr_mem: out of memory\n");
    exit(2);
  }
  page->number = number;
  page->next = table[bucket];
  table[bucket] = page;
  return page;
}

/* BYTE ACCESS */
void skr_mem_clear(void) {
  for (int bucket = 0; bucket < TABLE_SIZE; bucket++) {
    page_t *page = table[bucket];
    while (page) {
      page_t *next = page->next;
      free(page);
      page = next;
    }
    table[bucket] = NULL;
  }
}

void skr_mem_write_byte(int64_t addr, int value) {
  page_t *page = find_page(addr >> PAGE_BITS, 1);
  page->bytes[addr & (PAGE_SIZE - 1)] = (uint8_t)value;
}

/* Bytes never written read as 0. */
int skr_mem_read_byte(int64_t addr) {
  page_t *page = find_page(addr >> PAGE_BITS, 0);
  return page ? page->bytes[addr & (PAGE_SIZE - 1)] : 0;
}

/* BEAT ACCESS */
void skr_mem_read_beat(int64_t addr, uint32_t *data) {
  for (int word = 0; word < 4; word++) {
    uint32_t value = 0;
    for (int byte = 3; byte >= 0; byte--)
      value = value << 8 | (uint32_t)skr_mem_read_byte(addr + 4 * word + byte);
    data[word] = value;
  }
}

void skr_mem_write_beat(int64_t addr, const uint32_t *data, int strobes) {
  for (int byte = 0; byte < 16; byte++)
    if (strobes >> byte & 1)
      skr_mem_write_byte(addr + byte, (int)(data[byte / 4] >> 8 * (byte % 4) & 0xFF));
}

/* PGM SCENES */
static int read_field(FILE *file) {
  int c = fgetc(file);
  int value = 0;
  int digits = 0;

  for (;;) {
    while (c == ' ' || c == '\t' || c == '\r' || c == '\n') c = fgetc(file);
    if (c != '#') break;
    while (c != '\n' && c != EOF) c = fgetc(file);
  }
  while (c >= '0' && c <= '9') {
    value = value * 10 + (c - '0');
    digits++;
    c = fgetc(file);
  }
  /* exactly one white-space character ends the header */
  return digits ? value : -1;
}

/* An 8-bit scene loaded as 10-bit is scaled by 4, and a 10-bit scene loaded
   as 8-bit keeps its upper 8 bits, so either file serves either format. */
int skr_mem_load_pgm(const char *path, int64_t addr, int pitch, int fmt10) {
  FILE *file = fopen(path, "rb");
  int width, height, maxval;

  if (!file) {
    fprintf(stderr, "skr_mem: cannot open %s\n", path);
    return -1;
  }
  if (fgetc(file) != 'P' || fgetc(file) != '5') {
    fprintf(stderr, "skr_mem: %s is not a binary PGM\n", path);
    fclose(file);
    return -1;
  }
  width = read_field(file);
  height = read_field(file);
  maxval = read_field(file);
  if (width <= 0 || height <= 0 || (maxval != 255 && maxval != 1023) ||
      pitch < width * (fmt10 ? 2 : 1)) {
    fprintf(stderr, "skr_mem: %s has an unusable header or pitch\n", path);
    fclose(file);
    return -1;
  }

  for (int y = 0; y < height; y++) {
    for (int x = 0; x < width; x++) {
      int value;
      if (maxval == 255) {
        value = fgetc(file);
      } else {
        int high = fgetc(file);
        int low = fgetc(file);
        value = low < 0 ? -1 : high << 8 | low;
      }
      if (value < 0 || value > maxval) {
        fprintf(stderr, "skr_mem: %s is cut short or out of range\n", path);
        fclose(file);
        return -1;
      }

      int64_t row = addr + (int64_t)y * pitch;
      if (fmt10) {
        int sample = maxval == 255 ? value << 2 : value;
        skr_mem_write_byte(row + 2 * x, sample & 0xFF);
        skr_mem_write_byte(row + 2 * x + 1, sample >> 8);
      } else {
        skr_mem_write_byte(row + x, maxval == 255 ? value : value >> 2);
      }
    }
  }

  fclose(file);
  return width | height << 16;
}
