#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "skr_match_model.h"
#include "skr_model.h"

#define ADDR_MASK (SKR_MATCH_ADDR_END - 1)
#define EMPTY_DIST UINT32_MAX

/* STATE OF A RUN */
typedef struct {
  int first;
  int rows;
} pass_t;

typedef struct {
  int first;
  int beats;
} burst_t;

typedef struct {
  skr_match_job_t job;
  uint8_t *results;
  int result_count;
  pass_t *passes;
  int pass_count;
  burst_t *bursts;
  int burst_count;
} run_t;

/* A testbench keeps a running job and the next one. */
static run_t runs[SKR_MATCH_RUNS];
static run_t *run_at(int slot) {
  if (slot < 0 || slot >= SKR_MATCH_RUNS) {
    fprintf(stderr, "skr_match_model: no run slot %d\n", slot);
    exit(2);
  }
  return &runs[slot];
}

static void *grow(void *block, size_t bytes) {
  void *resized = realloc(block, bytes ? bytes : 1);
  if (!resized) {
    fprintf(stderr, "skr_match_model: out of memory\n");
    exit(2);
  }
  return resized;
}

/* START CHECKS */
static int overlaps(uint64_t start_a, uint64_t end_a, uint64_t start_b, uint64_t end_b) {
  return start_a < end_b && start_b < end_a;
}

int skr_match_check(const skr_match_job_t *job) {
  uint64_t query_end;
  uint64_t map_end;
  uint64_t result_end;

  if (job->query_count == 0) return SKR_MATCH_CFG_QUERY_COUNT;
  if (job->map_count < 2) return SKR_MATCH_CFG_MAP_COUNT;
  if (job->query_base % 16) return SKR_MATCH_CFG_QUERY_ALIGN;
  if (job->query_stride % 16 || job->query_stride < SKR_MATCH_DESC_BYTES) return SKR_MATCH_CFG_STRIDE;
  if (job->map_base % 16) return SKR_MATCH_CFG_MAP_ALIGN;
  if (job->result_base % 16) return SKR_MATCH_CFG_RESULT_ALIGN;

  query_end = job->query_base + (uint64_t)(job->query_count - 1) * job->query_stride + SKR_MATCH_DESC_BYTES;
  map_end = job->map_base + (uint64_t)job->map_count * SKR_MATCH_DESC_BYTES;
  result_end = job->result_base + (uint64_t)job->query_count * SKR_MATCH_RESULT_BYTES;
  if (query_end > SKR_MATCH_ADDR_END) return SKR_MATCH_CFG_QUERY_RANGE;
  if (map_end > SKR_MATCH_ADDR_END) return SKR_MATCH_CFG_MAP_RANGE;
  if (result_end > SKR_MATCH_ADDR_END) return SKR_MATCH_CFG_RESULT_RANGE;
  if (overlaps(job->result_base, result_end, job->query_base, query_end)) return SKR_MATCH_CFG_RESULT_QUERIES;
  if (overlaps(job->result_base, result_end, job->map_base, map_end)) return SKR_MATCH_CFG_RESULT_MAP;
  return SKR_MATCH_CFG_OK;
}

/* DESCRIPTORS */
static void read_descriptor(uint64_t addr, uint8_t *bytes) {
  for (int k = 0; k < SKR_MATCH_DESC_BYTES; k++) bytes[k] = (uint8_t)skr_mem_read_byte((int64_t)(addr + k));
}

static uint32_t distance(const uint8_t *query, const uint8_t *entry) {
  uint32_t sum = 0;
  for (int k = 0; k < SKR_MATCH_DESC_BYTES; k++) {
    int difference = (int)query[k] - (int)entry[k];
    sum += (uint32_t)(difference * difference);
  }
  return sum;
}

static void put_bytes(uint8_t *bytes, uint32_t value, int count) {
  for (int index = 0; index < count; index++) bytes[index] = (uint8_t)(value >> 8 * index);
}

/* PASSES AND BURSTS */
static void plan_passes(run_t *run, const skr_match_job_t *job, int num_pe, int num_slots) {
  int pass_queries = num_pe * num_slots;
  int count = (int)job->query_count;

  run->pass_count = (count + pass_queries - 1) / pass_queries;
  run->passes = grow(run->passes, sizeof(pass_t) * (run->pass_count + 1));
  for (int pass = 0; pass < run->pass_count; pass++) {
    int first = pass * pass_queries;
    int queries = count - first < pass_queries ? count - first : pass_queries;
    run->passes[pass].first = first;
    run->passes[pass].rows = (queries + num_pe - 1) / num_pe;
  }
  run->passes[run->pass_count].first = count;
  run->passes[run->pass_count].rows = 0;
}

/* Each burst starts at the first result not yet written and takes the
   longest run within 16 beats, one 4 KB page and one pass. */
static void plan_bursts(run_t *run, const skr_match_job_t *job) {
  int next = 0;
  int pass = 0;

  run->burst_count = 0;
  run->bursts = grow(run->bursts, sizeof(burst_t) * (job->query_count + 1));
  while (next < (int)job->query_count) {
    uint64_t addr = job->result_base + (uint64_t)next * SKR_MATCH_RESULT_BYTES;
    int page_room = (int)((SKR_MATCH_PAGE_BYTES - addr % SKR_MATCH_PAGE_BYTES) / SKR_MATCH_RESULT_BYTES);
    int beats = SKR_MATCH_MAX_BEATS;
    while (run->passes[pass + 1].first <= next) pass++;
    if (beats > page_room) beats = page_room;
    if (beats > run->passes[pass + 1].first - next) beats = run->passes[pass + 1].first - next;
    run->bursts[run->burst_count].first = next;
    run->bursts[run->burst_count].beats = beats;
    run->burst_count++;
    next += beats;
  }
}

/* JOB */
int skr_match_run(int slot, const skr_match_job_t *job, int num_pe, int num_slots) {
  run_t *run = run_at(slot);
  int code = skr_match_check(job);
  int queries = (int)job->query_count;
  int entries = (int)job->map_count;
  uint8_t *map;
  uint8_t query[SKR_MATCH_DESC_BYTES];

  run->result_count = 0;
  run->pass_count = 0;
  run->burst_count = 0;
  run->job = *job;
  if (code != SKR_MATCH_CFG_OK) return code;
  if (num_pe < 1 || num_slots < 1) {
    fprintf(stderr, "skr_match_model: build of %d x %d\n", num_pe, num_slots);
    exit(2);
  }

  map = grow(NULL, (size_t)entries * SKR_MATCH_DESC_BYTES);
  for (int entry = 0; entry < entries; entry++)
    read_descriptor(job->map_base + (uint64_t)entry * SKR_MATCH_DESC_BYTES, map + (size_t)entry * SKR_MATCH_DESC_BYTES);

  run->results = grow(run->results, (size_t)queries * SKR_MATCH_RESULT_BYTES);
  for (int j = 0; j < queries; j++) {
    uint32_t best_dist = EMPTY_DIST;
    uint32_t second_dist = EMPTY_DIST;
    int best_index = 0;
    int second_index = 0;
    uint8_t *result = run->results + (size_t)j * SKR_MATCH_RESULT_BYTES;
    int passed;

    read_descriptor(job->query_base + (uint64_t)j * job->query_stride, query);
    for (int entry = 0; entry < entries; entry++) {
      uint32_t dist = distance(query, map + (size_t)entry * SKR_MATCH_DESC_BYTES);
      if (dist < best_dist) {
        second_dist = best_dist;
        second_index = best_index;
        best_dist = dist;
        best_index = entry;
      } else if (dist < second_dist) {
        second_dist = dist;
        second_index = entry;
      }
    }

    passed = ((uint64_t)best_dist << SKR_MATCH_RATIO_SHIFT) < (uint64_t)job->ratio * second_dist;
    put_bytes(result, (uint32_t)j, 2);
    put_bytes(result + 2, (uint32_t)best_index, 3);
    put_bytes(result + 5, (uint32_t)second_index, 3);
    put_bytes(result + 8, best_dist, 3);
    put_bytes(result + 11, second_dist, 3);
    result[14] = (uint8_t)passed;
    result[15] = 0;
  }
  free(map);

  run->result_count = queries;
  plan_passes(run, job, num_pe, num_slots);
  plan_bursts(run, job);
  return code;
}

/* RESULTS OF A RUN */
const uint8_t *skr_match_result(int slot, int query) {
  run_t *run = run_at(slot);
  if (query < 0 || query >= run->result_count) return NULL;
  return run->results + (size_t)query * SKR_MATCH_RESULT_BYTES;
}

int skr_match_pass_count(int slot) { return run_at(slot)->pass_count; }

int skr_match_pass_first(int slot, int pass) {
  run_t *run = run_at(slot);
  if (pass < 0 || pass > run->pass_count) return -1;
  return run->passes[pass].first;
}

int skr_match_pass_rows(int slot, int pass) {
  run_t *run = run_at(slot);
  if (pass < 0 || pass >= run->pass_count) return -1;
  return run->passes[pass].rows;
}

int skr_match_burst_count(int slot) { return run_at(slot)->burst_count; }

int skr_match_burst_first(int slot, int burst) {
  run_t *run = run_at(slot);
  if (burst < 0 || burst >= run->burst_count) return -1;
  return run->bursts[burst].first;
}

int skr_match_burst_beats(int slot, int burst) {
  run_t *run = run_at(slot);
  if (burst < 0 || burst >= run->burst_count) return -1;
  return run->bursts[burst].beats;
}

int skr_match_passed_before(int slot, int count) {
  run_t *run = run_at(slot);
  int passed = 0;
  if (count > run->result_count) count = run->result_count;
  for (int query = 0; query < count; query++) passed += run->results[(size_t)query * SKR_MATCH_RESULT_BYTES + 14] & 1;
  return passed;
}

int skr_match_passes_before(int slot, int count) {
  run_t *run = run_at(slot);
  int done = 0;
  while (done < run->pass_count && run->passes[done + 1].first <= count) done++;
  return done;
}

int64_t skr_match_array_beats(int slot, int count) {
  run_t *run = run_at(slot);
  int64_t rows = 0;
  if (count > run->pass_count) count = run->pass_count;
  for (int pass = 0; pass < count; pass++) rows += run->passes[pass].rows;
  return rows * 8 * (int64_t)run->job.map_count;
}

/* Bytes are written one by one, so a file may cross any page. */
int64_t skr_match_load_file(const char *path, int64_t addr) {
  FILE *file = fopen(path, "rb");
  uint8_t buffer[65536];
  int64_t size = 0;
  size_t got;

  if (!file) {
    fprintf(stderr, "skr_match_model: cannot open %s\n", path);
    return -1;
  }
  while ((got = fread(buffer, 1, sizeof(buffer), file)) > 0) {
    for (size_t index = 0; index < got; index++) skr_mem_write_byte(addr + size + (int64_t)index, buffer[index]);
    size += (int64_t)got;
  }
  fclose(file);
  return size;
}

/* DPI ENTRY POINTS */
/* Register fields keep only their own bits, as the register file does. */
static skr_match_job_t job_of(int64_t query_base, int query_stride, int query_count, int64_t map_base,
                              int map_count, int64_t result_base, int ratio) {
  skr_match_job_t job;
  job.query_base = (uint64_t)query_base & ADDR_MASK;
  job.query_stride = (uint32_t)query_stride & 0xFFFF;
  job.query_count = (uint32_t)query_count & 0xFFFF;
  job.map_base = (uint64_t)map_base & ADDR_MASK;
  job.map_count = (uint32_t)map_count & 0x1FFFF;
  job.result_base = (uint64_t)result_base & ADDR_MASK;
  job.ratio = (uint32_t)ratio & 0xFFFF;
  return job;
}

int skr_match_model_check(int64_t query_base, int query_stride, int query_count, int64_t map_base,
                          int map_count, int64_t result_base) {
  skr_match_job_t job = job_of(query_base, query_stride, query_count, map_base, map_count, result_base, 0);
  return skr_match_check(&job);
}

int skr_match_model_run(int slot, int64_t query_base, int query_stride, int query_count, int64_t map_base,
                        int map_count, int64_t result_base, int ratio, int num_pe, int num_slots) {
  skr_match_job_t job = job_of(query_base, query_stride, query_count, map_base, map_count, result_base, ratio);
  return skr_match_run(slot, &job, num_pe, num_slots);
}

int skr_match_model_result_word(int slot, int query, int word) {
  const uint8_t *result = skr_match_result(slot, query);
  uint32_t value = 0;
  if (!result || word < 0 || word > 3) return -1;
  for (int byte = 3; byte >= 0; byte--) value = value << 8 | result[4 * word + byte];
  return (int)value;
}

int skr_match_model_pass_count(int slot) { return skr_match_pass_count(slot); }
int skr_match_model_pass_first(int slot, int pass) { return skr_match_pass_first(slot, pass); }
int skr_match_model_pass_rows(int slot, int pass) { return skr_match_pass_rows(slot, pass); }
int skr_match_model_burst_count(int slot) { return skr_match_burst_count(slot); }
int skr_match_model_burst_first(int slot, int burst) { return skr_match_burst_first(slot, burst); }
int skr_match_model_burst_beats(int slot, int burst) { return skr_match_burst_beats(slot, burst); }
int skr_match_model_passed_before(int slot, int count) { return skr_match_passed_before(slot, count); }
int skr_match_model_passes_before(int slot, int count) { return skr_match_passes_before(slot, count); }
int64_t skr_match_model_array_beats(int slot, int count) { return skr_match_array_beats(slot, count); }
int64_t skr_match_model_load_file(const char *path, int64_t addr) { return skr_match_load_file(path, addr); }
