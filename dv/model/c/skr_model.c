#include <stdlib.h>
#include <string.h>

#include "skr_model.h"
#include "skr_model_int.h"

/* REGISTER MAP */
#define REG_RING_RD 0x020
#define REG_RING_WATERMARK 0x028
#define REG_IN_ADDR_LO 0x040
#define REG_IN_ADDR_HI 0x044
#define REG_IN_PITCH 0x048
#define REG_FRAME_SIZE 0x04C
#define REG_FORMAT 0x050
#define REG_OCTAVES 0x054
#define REG_STRIPE_W 0x058
#define REG_CONTRAST 0x05C
#define REG_EDGE_RATIO 0x060
#define REG_BUDGET 0x064
#define REG_RING_BASE_LO 0x068
#define REG_RING_BASE_HI 0x06C
#define REG_RING_SIZE 0x070
#define REG_STAGE_BASE_LO 0x074
#define REG_STAGE_BASE_HI 0x078
#define REG_STAGE_SIZE 0x07C
#define REG_BASE1_ADDR_LO 0x080
#define REG_COEF 0x400
#define REG_COUNTER 0x100
#define NUM_COUNTERS 21
#define REG_LAST_COUNTER 0x180

/* BUILD */
#define VERSION_MAJOR 1
#define VERSION_MINOR 2

enum {
  CNT_CANDIDATES,
  CNT_ACCEPTED,
  CNT_REJ_CONTRAST,
  CNT_REJ_EDGE,
  CNT_REJ_SINGULAR,
  CNT_REJ_UNSTABLE,
  CNT_DROP_TILE_CAP,
  CNT_DROP_BUDGET,
  CNT_DROP_NO_PEAK,
  CNT_DROP_RING_FULL,
  CNT_DROP_ERROR,
  CNT_ORIENTED,
  CNT_RECORD_JOBS,
  CNT_RECORDS,
  CNT_CYCLES,
  CNT_FRONT_PAIRS,
  CNT_FRONT_CYCLES,
  CNT_KP_CYCLES,
  CNT_DROP_STAGE,
  CNT_DROP_KP_STOP,
  CNT_MERGE_CYCLES
};

/* FLAGS */
#define FLAG_CANDIDATE 0x01
#define FLAG_MINIMUM 0x02
#define FLAG_RELOCATED 0x04
#define FLAG_NO_DESC 0x08

#define MAX_OCTAVES 4
#define TILE_W 64
#define TILE_H 32
#define TILE_CAP 16
#define HALO 56
#define FILTER_REACH 15
#define TAPS 16
#define RECORD_WORDS 36
#define RECORD_BYTES 144
#define HEADER_BYTES 16
#define STAGE_MAX_RECORDS 16384

typedef struct {
  uint32_t word[RECORD_WORDS];
  int stripe;
  int octave;
  int x;  /* detected position and level, the merge key */
  int y;
  int k;
  int stage_index;  /* place in the pass's staging order */
} record_t;

/* MODEL STATE */
static uint32_t staged[0x1000 / 4];
static int candidate_records;
static int64_t current_ring_base;
static int current_ring_size;
static int working_ring_size;
static int ring_rd;
static int ring_wr;

static skr_octave_t octaves[MAX_OCTAVES];
static int num_octaves;
static record_t *records;
static int record_count;
static int record_capacity;
static uint32_t counters[NUM_COUNTERS];
static uint32_t last_counters[NUM_COUNTERS];  /* frame-end copies */
static int idle_host;
static int record_words = RECORD_WORDS;
static int pass_jobs[MAX_OCTAVES];  /* records finished in each pass */
static uint32_t pass_counters[MAX_OCTAVES][NUM_COUNTERS];  /* counters at the end of each pass */
static int stage_full;

static uint32_t reg(int offset) { return staged[offset >> 2]; }

static int64_t reg_addr(int offset_lo) {
  return (int64_t)reg(offset_lo) | (int64_t)(reg(offset_lo + 4) & 0xFF) << 32;
}

static int coef(int bank, int scale, int tap) {
  return (int)reg(REG_COEF + 0x200 * bank + 0x40 * scale + 4 * tap);
}

static void free_octaves(void) {
  for (int o = 0; o < MAX_OCTAVES; o++) {
    for (int s = 0; s < SKR_NUM_SCALES; s++) {
      free(octaves[o].g[s]);
      octaves[o].g[s] = NULL;
    }
    octaves[o].w = 0;
    octaves[o].h = 0;
  }
  num_octaves = 0;
}

void skr_model_reset(void) {
  memset(staged, 0, sizeof(staged));
  staged[REG_RING_WATERMARK >> 2] = 0xFFFF;
  candidate_records = 0;
  idle_host = 0;
  current_ring_base = 0;
  current_ring_size = 0;
  working_ring_size = 0;
  ring_rd = 0;
  ring_wr = 0;
  free_octaves();
  record_count = 0;
  memset(counters, 0, sizeof(counters));
  memset(last_counters, 0, sizeof(last_counters));
  memset(pass_jobs, 0, sizeof(pass_jobs));
  memset(pass_counters, 0, sizeof(pass_counters));
  stage_full = 0;
}

/* Stores a write with the field mask of its register. Unmapped and read-only
   offsets are ignored. */
void skr_model_reg_write(int offset, int value) {
  uint32_t v = (uint32_t)value;
  uint32_t mask;

  offset &= 0xFFC;
  if (offset >= REG_COEF && offset < REG_COEF + 0x400) {
    int scale = (offset >> 6) & 7;
    int tap = (offset >> 2) & 15;
    if (scale >= SKR_NUM_SCALES) return;
    staged[offset >> 2] = v & (tap == 0 ? 0x1FFFF : 0xFFFF);
    return;
  }
  if (offset >= REG_BASE1_ADDR_LO && offset < REG_BASE1_ADDR_LO + 48) {
    int field = offset & 0xC;
    mask = field == 0 ? 0xFFFFFFFFu : field == 4 ? 0xFF : field == 8 ? 0xFFFFFF : 0;
    staged[offset >> 2] = v & mask;
    return;
  }
  switch (offset) {
    case REG_RING_RD:
      if ((v & 0xFFFF) >= (uint32_t)working_ring_size) return;
      ring_rd = (int)(v & 0xFFFF);
      return;
    case REG_RING_WATERMARK: mask = 0xFFFF; break;
    case REG_IN_ADDR_LO: mask = 0xFFFFFFFFu; break;
    case REG_IN_ADDR_HI: mask = 0xFF; break;
    case REG_IN_PITCH: mask = 0xFFFFFF; break;
    case REG_FRAME_SIZE: mask = 0x0FFF0FFF; break;
    case REG_FORMAT: mask = 0xFFFFFFFFu; break;
    case REG_OCTAVES: mask = 0x7; break;
    case REG_STRIPE_W: mask = 0x3FF; break;
    case REG_CONTRAST: mask = 0xFFFF; break;
    case REG_EDGE_RATIO: mask = 0xFF; break;
    case REG_BUDGET: mask = 0xF; break;
    case REG_RING_BASE_LO: mask = 0xFFFFFFFFu; break;
    case REG_RING_BASE_HI: mask = 0xFF; break;
    case REG_RING_SIZE: mask = 0xFFFF; break;
    case REG_STAGE_BASE_LO: mask = 0xFFFFFFFFu; break;
    case REG_STAGE_BASE_HI: mask = 0xFF; break;
    case REG_STAGE_SIZE: mask = 0xFFFF; break;
    default: return;
  }
  staged[offset >> 2] = v & mask;
}

void skr_model_set_candidate_records(int enable) { candidate_records = enable != 0; }

void skr_model_set_idle_host(int enable) { idle_host = enable != 0; }

/* CONFIGURATION CHECKS */
static int kernel_sum_ok(int bank) {
  for (int s = 0; s < SKR_NUM_SCALES; s++) {
    int64_t sum = coef(bank, s, 0);
    for (int t = 1; t < TAPS; t++) sum += 2 * (int64_t)coef(bank, s, t);
    if (sum != 65536) return 0;
  }
  return 1;
}

/* Byte ranges [start, end) of the overlap checks, without wrapping. */
static int overlap(int64_t start_a, int64_t end_a, int64_t start_b, int64_t end_b) {
  return start_a < end_b && start_b < end_a;
}

static int64_t stage_capacity(void) {
  int64_t size = reg(REG_STAGE_SIZE);
  return size < STAGE_MAX_RECORDS ? size : STAGE_MAX_RECORDS;
}

static int config_check(int desc_en) {
  int width = (int)(reg(REG_FRAME_SIZE) & 0xFFF);
  int height = (int)(reg(REG_FRAME_SIZE) >> 16 & 0xFFF);
  int fmt10 = (int)(reg(REG_FORMAT) & 1);
  int noct = (int)reg(REG_OCTAVES);
  int stripe = (int)reg(REG_STRIPE_W);
  int64_t in_addr = reg_addr(REG_IN_ADDR_LO);
  int64_t pitch = reg(REG_IN_PITCH);
  int64_t ring_base = reg_addr(REG_RING_BASE_LO);
  int ring_size = (int)reg(REG_RING_SIZE);

  if (width % 16 || width < 64 || width > 3840) return 1;
  if (height % 8 || height < 64 || height > 2160) return 2;
  if (reg(REG_FORMAT) >> 1) return 3;
  if (noct < 1 || noct > 4) return 4;
  if (stripe % 64 || stripe < 64 || stripe > 512) return 5;
  if (in_addr % 16 || pitch % 16 || pitch < (int64_t)width * (fmt10 ? 2 : 1)) return 6;
  for (int o = 1; o < noct; o++) {
    int64_t base = reg_addr(REG_BASE1_ADDR_LO + 16 * (o - 1));
    int64_t base_pitch = reg(REG_BASE1_ADDR_LO + 16 * (o - 1) + 8);
    if (base % 16 || base_pitch % 16 || base_pitch < 2 * (int64_t)(width >> o)) return 7;
  }
  if (ring_base % 16) return 8;
  if (ring_size < 2) return 9;
  if (ring_base == current_ring_base && ring_size == current_ring_size &&
      (ring_rd >= ring_size || ring_wr >= ring_size))
    return 10;
  if (!kernel_sum_ok(0)) return 11;
  if (noct > 1 && !kernel_sum_ok(1)) return 12;

  /* staging buffer */
  int64_t record_bytes = desc_en ? RECORD_BYTES : HEADER_BYTES;
  int64_t stage_base = reg_addr(REG_STAGE_BASE_LO);
  int64_t stage_end = stage_base + stage_capacity() * record_bytes;
  if (stage_base % 16 || reg(REG_STAGE_SIZE) < 1) return 13;
  if (overlap(stage_base, stage_end, ring_base, ring_base + ring_size * record_bytes)) return 14;
  for (int o = 1; o < noct; o++) {
    int64_t base = reg_addr(REG_BASE1_ADDR_LO + 16 * (o - 1));
    int64_t base_pitch = reg(REG_BASE1_ADDR_LO + 16 * (o - 1) + 8);
    int64_t base_end = base + (int64_t)((height >> o) - 1) * base_pitch + 2 * (int64_t)(width >> o);
    if (overlap(stage_base, stage_end, base, base_end)) return 15;
  }
  int64_t in_end = in_addr + (int64_t)(height - 1) * pitch + (int64_t)width * (fmt10 ? 2 : 1);
  if (overlap(stage_base, stage_end, in_addr, in_end)) return 16;
  return 0;
}

/* SCALE IMAGES */
static void gauss_scale(const uint16_t *base, int w, int h, const uint32_t *c, uint16_t *out,
                        uint16_t *vert, uint32_t *row) {
  const uint16_t *up[TAPS];
  const uint16_t *down[TAPS];

  /* vertical pass */
  for (int y = 0; y < h; y++) {
    for (int k = 1; k < TAPS; k++) {
      int ya = y - k < 0 ? 0 : y - k;
      int yb = y + k > h - 1 ? h - 1 : y + k;
      up[k] = base + (size_t)ya * w;
      down[k] = base + (size_t)yb * w;
    }
    const uint16_t *centre = base + (size_t)y * w;
    for (int x = 0; x < w; x++) row[x] = c[0] * centre[x] + 32768u;
    for (int k = 1; k < TAPS; k++) {
      uint32_t ck = c[k];
      if (!ck) continue;
      const uint16_t *a = up[k];
      const uint16_t *b = down[k];
      for (int x = 0; x < w; x++) row[x] += ck * ((uint32_t)a[x] + b[x]);
    }
    uint16_t *v = vert + (size_t)y * (w + 2 * FILTER_REACH) + FILTER_REACH;
    for (int x = 0; x < w; x++) v[x] = (uint16_t)(row[x] >> 16);
    for (int k = 1; k <= FILTER_REACH; k++) {
      v[-k] = v[0];
      v[w - 1 + k] = v[w - 1];
    }
  }

  /* horizontal pass */
  for (int y = 0; y < h; y++) {
    const uint16_t *v = vert + (size_t)y * (w + 2 * FILTER_REACH) + FILTER_REACH;
    for (int x = 0; x < w; x++) row[x] = c[0] * v[x] + 32768u;
    for (int k = 1; k < TAPS; k++) {
      uint32_t ck = c[k];
      if (!ck) continue;
      const uint16_t *a = v - k;
      const uint16_t *b = v + k;
      for (int x = 0; x < w; x++) row[x] += ck * ((uint32_t)a[x] + b[x]);
    }
    uint16_t *g = out + (size_t)y * w;
    for (int x = 0; x < w; x++) g[x] = (uint16_t)(row[x] >> 16);
  }
}

static void build_octave(int o, const uint16_t *base, int w, int h) {
  int bank = o == 0 ? 0 : 1;
  uint16_t *vert = malloc(sizeof(uint16_t) * (size_t)(w + 2 * FILTER_REACH) * h);
  uint32_t *row = malloc(sizeof(uint32_t) * (size_t)w);

  octaves[o].w = w;
  octaves[o].h = h;
  for (int s = 0; s < SKR_NUM_SCALES; s++) {
    uint32_t c[TAPS];
    for (int t = 0; t < TAPS; t++) c[t] = (uint32_t)coef(bank, s, t);
    octaves[o].g[s] = malloc(sizeof(uint16_t) * (size_t)w * h);
    gauss_scale(base, w, h, c, octaves[o].g[s], vert, row);
  }
  free(vert);
  free(row);
}

static uint16_t *input_base(int w, int h) {
  int64_t addr = reg_addr(REG_IN_ADDR_LO);
  int64_t pitch = reg(REG_IN_PITCH);
  int fmt10 = (int)(reg(REG_FORMAT) & 1);
  uint16_t *base = malloc(sizeof(uint16_t) * (size_t)w * h);

  for (int y = 0; y < h; y++) {
    int64_t row = addr + y * pitch;
    for (int x = 0; x < w; x++) {
      int v;
      if (fmt10) {
        v = skr_mem_read_byte(row + 2 * x) | skr_mem_read_byte(row + 2 * x + 1) << 8;
        v = (v & 0x3FF) << 6;
      } else {
        v = (skr_mem_read_byte(row + x) & 0xFF) << 8;
      }
      base[(size_t)y * w + x] = (uint16_t)v;
    }
  }
  return base;
}

static uint16_t *decimated_base(int o) {
  const skr_octave_t *prev = &octaves[o - 1];
  int w = prev->w >> 1;
  int h = prev->h >> 1;
  uint16_t *base = malloc(sizeof(uint16_t) * (size_t)w * h);

  for (int y = 0; y < h; y++)
    for (int x = 0; x < w; x++) base[(size_t)y * w + x] = prev->g[3][(size_t)2 * y * prev->w + 2 * x];
  return base;
}

/* CANDIDATES */
static int is_extremum(const skr_octave_t *oct, int k, int x, int y, int d) {
  int is_max = 1;
  int is_min = 1;

  for (int dk = -1; dk <= 1; dk++)
    for (int dy = -1; dy <= 1; dy++)
      for (int dx = -1; dx <= 1; dx++) {
        if (!dk && !dy && !dx) continue;
        int n = skr_dog(oct, k + dk, x + dx, y + dy);
        if (n >= d) is_max = 0;
        if (n <= d) is_min = 0;
        if (!is_max && !is_min) return 0;
      }
  return 1;
}

static int candidate_at(const skr_octave_t *oct, int k, int x, int y, int contrast) {
  int d = skr_dog(oct, k, x, y);
  int magnitude = d < 0 ? -d : d;
  if (2 * magnitude <= contrast) return 0;
  return is_extremum(oct, k, x, y, d);
}

/* RECORDS */
static record_t *new_record(int stripe, int octave, int x, int y, int k) {
  if (record_count == record_capacity) {
    record_capacity = record_capacity ? 2 * record_capacity : 1024;
    records = realloc(records, sizeof(record_t) * (size_t)record_capacity);
  }
  record_t *r = &records[record_count++];
  memset(r, 0, sizeof(*r));
  r->stripe = stripe;
  r->octave = octave;
  r->x = x;
  r->y = y;
  r->k = k;
  return r;
}

static void pack_header(record_t *r, uint32_t x, uint32_t y, int scale, int angle, int32_t response,
                        int octave, int level, int peak, int flags) {
  uint32_t resp = (uint32_t)response & 0xFFFFFF;
  r->word[0] = (x & 0xFFFFFF) | (y & 0xFF) << 24;
  r->word[1] = (y >> 8 & 0xFFFF) | (uint32_t)(scale & 0xFFFF) << 16;
  r->word[2] = (uint32_t)(angle & 0xFFFF) | (resp & 0xFFFF) << 16;
  r->word[3] = resp >> 16 | (uint32_t)((octave & 3) | (level & 3) << 2) << 8 |
               (uint32_t)(peak & 0xFF) << 16 | (uint32_t)(flags & 0xFF) << 24;
}

static void count(int index) {
  if (counters[index] != 0xFFFFFFFFu) counters[index]++;
}

/* KEYPOINT SELECTION */
typedef struct {
  skr_keypoint_t kp;
  int stripe;
  int tile;
  int kept;
} accepted_t;

static void select_keypoints(accepted_t *list, int n, int tiles, int budget) {
  if (!budget) {
    int *tile_count = calloc((size_t)tiles, sizeof(int));
    for (int i = 0; i < n; i++) {
      if (tile_count[list[i].tile]++ < TILE_CAP) {
        list[i].kept = 1;
      } else {
        list[i].kept = 0;
        count(CNT_DROP_TILE_CAP);
      }
    }
    free(tile_count);
    return;
  }

  /* Rank counts the keypoints of the tile that beat this one. */
  int *first = malloc(sizeof(int) * (size_t)tiles);
  int *next = malloc(sizeof(int) * (size_t)n);
  int *last = malloc(sizeof(int) * (size_t)tiles);
  for (int t = 0; t < tiles; t++) first[t] = last[t] = -1;
  for (int i = 0; i < n; i++) {
    int t = list[i].tile;
    next[i] = -1;
    if (last[t] < 0) first[t] = i; else next[last[t]] = i;
    last[t] = i;
  }
  for (int i = 0; i < n; i++) {
    int32_t ri = list[i].kp.response < 0 ? -list[i].kp.response : list[i].kp.response;
    int rank = 0;
    for (int j = first[list[i].tile]; j >= 0; j = next[j]) {
      if (j == i) continue;
      int32_t rj = list[j].kp.response < 0 ? -list[j].kp.response : list[j].kp.response;
      if (rj > ri || (rj == ri && j < i)) rank++;
    }
    list[i].kept = rank < budget;
    if (!list[i].kept) count(CNT_DROP_BUDGET);
  }
  free(first);
  free(next);
  free(last);
}

/* KEYPOINT RECORDS */
static void keypoint_records(const skr_octave_t *oct, const accepted_t *a, int o, int desc_en) {
  int angles[SKR_MAX_PEAKS];
  int peaks = skr_orientation(oct, &a->kp, angles);

  if (!peaks) {
    count(CNT_DROP_NO_PEAK);
    return;
  }
  count(CNT_ORIENTED);

  const skr_keypoint_t *kp = &a->kp;
  int64_t fx = ((int64_t)kp->xf << 20) + kp->offset[0];
  int64_t fy = ((int64_t)kp->yf << 20) + kp->offset[1];
  uint32_t x = (uint32_t)((fx * (1 << o) + 128) >> 8);
  uint32_t y = (uint32_t)((fy * (1 << o) + 128) >> 8);
  int scale = skr_scale_field(kp);
  int flags = (kp->dog < 0 ? FLAG_MINIMUM : 0) | (kp->relocated ? FLAG_RELOCATED : 0) |
              (desc_en ? 0 : FLAG_NO_DESC);

  for (int p = 0; p < peaks; p++) {
    record_t *r = new_record(a->stripe, o, kp->x, kp->y, kp->k);
    pack_header(r, x, y, scale, angles[p], kp->response, o, kp->kf, p, flags);
    if (desc_en) {
      uint8_t desc[SKR_DESC_BYTES];
      skr_descriptor(oct, kp, angles[p], desc);
      for (int i = 0; i < SKR_DESC_BYTES; i++) r->word[4 + i / 4] |= (uint32_t)desc[i] << (8 * (i % 4));
    }
    count(CNT_RECORD_JOBS);
  }
}

/* MERGE */
/* Detected row, column and level, then staging order, which keeps the
   peaks of one keypoint in ascending order. */
static int merge_order(const void *a, const void *b) {
  const record_t *ra = a;
  const record_t *rb = b;
  if (ra->y != rb->y) return ra->y < rb->y ? -1 : 1;
  if (ra->x != rb->x) return ra->x < rb->x ? -1 : 1;
  if (ra->k != rb->k) return ra->k < rb->k ? -1 : 1;
  return (ra->stage_index > rb->stage_index) - (ra->stage_index < rb->stage_index);
}

static void add_count(int index, uint64_t amount) {
  uint64_t total = counters[index] + amount;
  counters[index] = total > 0xFFFFFFFFu ? 0xFFFFFFFFu : (uint32_t)total;
}

/* Records from first on are the pass's records in staging order. A pass
   past the staging capacity merges none of them. */
static void merge_pass(int o, int first) {
  int jobs = record_count - first;
  pass_jobs[o] = jobs;
  if (jobs > stage_capacity()) {
    add_count(CNT_DROP_STAGE, (uint64_t)jobs);
    stage_full = 1;
    record_count = first;
    return;
  }
  for (int i = 0; i < jobs; i++) records[first + i].stage_index = i;
  qsort(records + first, (size_t)jobs, sizeof(record_t), merge_order);
  if (!idle_host) {
    add_count(CNT_RECORDS, (uint64_t)jobs);
    return;
  }

  /* ring slots */
  int size = working_ring_size;
  int fill = ((ring_wr - ring_rd) % size + size) % size;
  int kept = jobs < size - 1 - fill ? jobs : size - 1 - fill;
  add_count(CNT_RECORDS, (uint64_t)kept);
  add_count(CNT_DROP_RING_FULL, (uint64_t)(jobs - kept));
  ring_wr = (ring_wr + kept) % size;
}

/* PASS */
static void run_pass(int o, int desc_en, int budget) {
  const skr_octave_t *oct = &octaves[o];
  int w = oct->w;
  int h = oct->h;
  int stripe_w = (int)reg(REG_STRIPE_W);
  int contrast = (int)reg(REG_CONTRAST);
  int edge_ratio = (int)reg(REG_EDGE_RATIO);
  int stripes = (w + stripe_w - 1) / stripe_w;
  int tiles_x = (w + TILE_W - 1) / TILE_W;
  int tiles = tiles_x * ((h + TILE_H - 1) / TILE_H);
  accepted_t *list = NULL;
  int n = 0;
  int capacity = 0;
  int first = record_count;

  for (int j = 0; j < stripes; j++) {
    int x0 = j * stripe_w;
    int xe = x0 + stripe_w < w ? x0 + stripe_w : w;
    int width = xe - x0;
    add_count(CNT_FRONT_PAIRS, (uint64_t)(h + 2 * FILTER_REACH) * (uint64_t)((width + 2 * HALO) / 2));

    int xa = x0 < 5 ? 5 : x0;
    int xb = xe > w - 5 ? w - 5 : xe;
    for (int y = 5; y <= h - 6; y++)
      for (int x = xa; x < xb; x++)
        for (int k = 1; k <= 3; k++) {
          if (!candidate_at(oct, k, x, y, contrast)) continue;
          count(CNT_CANDIDATES);
          int d = skr_dog(oct, k, x, y);

          if (candidate_records) {
            record_t *r = new_record(j, o, x, y, k);
            uint32_t px = (uint32_t)(x << o) << 12;
            uint32_t py = (uint32_t)(y << o) << 12;
            pack_header(r, px, py, 0, 0, d * 64, o, k, 0,
                        FLAG_CANDIDATE | (d < 0 ? FLAG_MINIMUM : 0) | (desc_en ? 0 : FLAG_NO_DESC));
            count(CNT_RECORD_JOBS);
            continue;
          }

          skr_keypoint_t kp;
          memset(&kp, 0, sizeof(kp));
          kp.x = x;
          kp.y = y;
          kp.k = k;
          kp.dog = d;
          skr_box_t box;
          skr_snapshot(oct, x, y, k, box);
          int result = skr_refine(box, &kp, contrast, edge_ratio);
          switch (result) {
            case SKR_FIT_ACCEPTED: count(CNT_ACCEPTED); break;
            case SKR_FIT_CONTRAST: count(CNT_REJ_CONTRAST); continue;
            case SKR_FIT_EDGE: count(CNT_REJ_EDGE); continue;
            case SKR_FIT_SINGULAR: count(CNT_REJ_SINGULAR); continue;
            default: count(CNT_REJ_UNSTABLE); continue;
          }
          if (n == capacity) {
            capacity = capacity ? 2 * capacity : 256;
            list = realloc(list, sizeof(accepted_t) * (size_t)capacity);
          }
          list[n].kp = kp;
          list[n].stripe = j;
          list[n].tile = (y / TILE_H) * tiles_x + x / TILE_W;
          list[n].kept = 0;
          n++;
        }
  }

  if (!candidate_records) {
    select_keypoints(list, n, tiles, budget);
    for (int i = 0; i < n; i++)
      if (list[i].kept) keypoint_records(oct, &list[i], o, desc_en);
  }
  free(list);
  merge_pass(o, first);
}

int skr_model_run(int desc_en, int budget_en) {
  int code = config_check(desc_en);
  if (code) return code;

  int64_t ring_base = reg_addr(REG_RING_BASE_LO);
  int ring_size = (int)reg(REG_RING_SIZE);
  if (ring_base != current_ring_base || ring_size != current_ring_size) {
    ring_rd = 0;
    ring_wr = 0;
  }
  current_ring_base = ring_base;
  current_ring_size = ring_size;
  working_ring_size = ring_size;

  free_octaves();
  record_count = 0;
  memset(counters, 0, sizeof(counters));
  memset(pass_jobs, 0, sizeof(pass_jobs));
  memset(pass_counters, 0, sizeof(pass_counters));
  stage_full = 0;
  record_words = desc_en ? RECORD_WORDS : 4;

  int width = (int)(reg(REG_FRAME_SIZE) & 0xFFF);
  int height = (int)(reg(REG_FRAME_SIZE) >> 16 & 0xFFF);
  int budget = budget_en ? (int)(reg(REG_BUDGET) & 0xF) : 0;
  num_octaves = (int)reg(REG_OCTAVES);

  for (int o = 0; o < num_octaves; o++) {
    uint16_t *base = o == 0 ? input_base(width, height) : decimated_base(o);
    build_octave(o, base, width >> o, height >> o);
    free(base);
    run_pass(o, desc_en, budget);
    memcpy(pass_counters[o], counters, sizeof(counters));
  }
  if (!idle_host) ring_wr = (int)((ring_wr + (int64_t)record_count) % ring_size);
  memcpy(last_counters, counters, sizeof(counters));
  return 0;
}

/* RESULTS */
int skr_model_record_count(void) { return record_count; }

int skr_model_record_word(int index, int word) {
  if (index < 0 || index >= record_count || word < 0 || word >= record_words) return 0;
  return (int)records[index].word[word];
}

int skr_model_record_stripe(int index) {
  return index >= 0 && index < record_count ? records[index].stripe : -1;
}

int skr_model_record_octave(int index) {
  return index >= 0 && index < record_count ? records[index].octave : -1;
}

int skr_model_record_stage_index(int index) {
  return index >= 0 && index < record_count ? records[index].stage_index : -1;
}

int skr_model_pass_records(int octave) {
  return octave >= 0 && octave < num_octaves ? pass_jobs[octave] : 0;
}

int skr_model_stage_full(void) { return stage_full; }

int skr_model_pass_counter(int octave, int offset) {
  int index = (offset - REG_COUNTER) >> 2;
  if (octave < 0 || octave >= num_octaves || offset & 3 || index < 0 || index >= NUM_COUNTERS)
    return 0;
  return (int)pass_counters[octave][index];
}

int skr_model_build(int desc_en, int budget_en) {
  return (desc_en != 0) | (budget_en != 0) << 1 | VERSION_MAJOR << 12 | VERSION_MINOR << 8;
}

int skr_model_counter(int offset) {
  int index = (offset - REG_COUNTER) >> 2;
  if (offset & 3 || index < 0 || index >= NUM_COUNTERS) return 0;
  return (int)counters[index];
}

int skr_model_last_counter(int offset) {
  int index = (offset - REG_LAST_COUNTER) >> 2;
  if (offset & 3 || index < 0 || index >= NUM_COUNTERS) return 0;
  return (int)last_counters[index];
}

int skr_model_mapped(int offset) {
  offset &= 0xFFC;
  if (offset <= 0x018 || (offset >= REG_RING_RD && offset <= REG_RING_WATERMARK)) return 1;
  if (offset >= REG_IN_ADDR_LO && offset <= REG_STAGE_SIZE) return 1;
  if (offset >= REG_BASE1_ADDR_LO && offset < REG_BASE1_ADDR_LO + 48) return (offset & 0xC) != 0xC;
  if (offset >= REG_COUNTER && offset < REG_COUNTER + 4 * NUM_COUNTERS) return 1;
  if (offset >= REG_LAST_COUNTER && offset < REG_LAST_COUNTER + 4 * NUM_COUNTERS) return 1;
  if (offset >= REG_COEF && offset < REG_COEF + 0x400) return ((offset >> 6) & 7) < SKR_NUM_SCALES;
  return 0;
}

int skr_model_counter_known(int offset) {
  int index = (offset - REG_COUNTER) >> 2;
  if (offset & 3 || index < 0 || index >= NUM_COUNTERS) return 0;
  return index != CNT_CYCLES && index != CNT_FRONT_CYCLES && index != CNT_KP_CYCLES &&
         index != CNT_MERGE_CYCLES;
}

int skr_model_gauss(int octave, int scale, int x, int y) {
  if (octave < 0 || octave >= num_octaves || scale < 0 || scale >= SKR_NUM_SCALES) return -1;
  const skr_octave_t *oct = &octaves[octave];
  if (x < 0 || y < 0 || x >= oct->w || y >= oct->h) return -1;
  return oct->g[scale][(size_t)y * oct->w + x];
}

int skr_model_base(int octave, int x, int y) {
  if (octave < 1 || octave >= MAX_OCTAVES) return -1;
  return skr_model_gauss(octave - 1, 3, 2 * x, 2 * y);
}

/* UNIT ENTRY POINTS */
int skr_model_refine(const int *box, int x, int y, int level, int octave, int contrast,
                     int edge_ratio, int *fields) {
  skr_box_t snapshot;
  skr_keypoint_t kp;

  memcpy(snapshot, box, sizeof(snapshot));
  memset(&kp, 0, sizeof(kp));
  kp.x = x;
  kp.y = y;
  kp.k = level;
  kp.dog = snapshot[2][2][2];
  int result = skr_refine(snapshot, &kp, contrast, edge_ratio);
  int64_t fx = ((int64_t)kp.xf << 20) + kp.offset[0];
  int64_t fy = ((int64_t)kp.yf << 20) + kp.offset[1];
  fields[0] = (int)((fx * (1 << octave) + 128) >> 8);
  fields[1] = (int)((fy * (1 << octave) + 128) >> 8);
  fields[2] = skr_scale_field(&kp);
  fields[3] = kp.response;
  fields[4] = kp.kf;
  fields[5] = kp.relocated;
  fields[6] = kp.offset[0];
  fields[7] = kp.offset[1];
  fields[8] = kp.offset[2];
  return result;
}

static const skr_octave_t *unit_octave(int octave, int level) {
  if (octave < 0 || octave >= num_octaves || level < 1 || level > 3) return NULL;
  return &octaves[octave];
}

static skr_keypoint_t unit_keypoint(int xf, int yf, int kf, int ox, int oy, int os) {
  skr_keypoint_t kp;
  memset(&kp, 0, sizeof(kp));
  kp.xf = xf;
  kp.yf = yf;
  kp.kf = kf;
  kp.offset[0] = ox;
  kp.offset[1] = oy;
  kp.offset[2] = os;
  return kp;
}

int skr_model_orientation(int octave, int xf, int yf, int kf, int ox, int oy, int os, int *angles) {
  const skr_octave_t *oct = unit_octave(octave, kf);
  if (!oct) return -1;
  skr_keypoint_t kp = unit_keypoint(xf, yf, kf, ox, oy, os);
  return skr_orientation(oct, &kp, angles);
}

int skr_model_descriptor(int octave, int xf, int yf, int kf, int ox, int oy, int os, int angle,
                         unsigned char *bytes) {
  const skr_octave_t *oct = unit_octave(octave, kf);
  if (!oct) return -1;
  skr_keypoint_t kp = unit_keypoint(xf, yf, kf, ox, oy, os);
  skr_descriptor(oct, &kp, angle, bytes);
  return 0;
}

void skr_model_recip(int64_t a, int *y, int *p) {
  uint32_t value;
  skr_recip((uint64_t)a, &value, p);
  *y = (int)value;
}

void skr_model_rsqrt(int64_t a, int *y, int *q) {
  uint32_t value;
  skr_rsqrt((uint64_t)a, &value, q);
  *y = (int)value;
}

void skr_model_cordic_vector(int du, int dv, int *magnitude, int *angle) {
  int32_t m;
  skr_cordic_vector(du, dv, &m, angle);
  *magnitude = m;
}

void skr_model_cordic_rotate(int angle, int *cs, int *sn) {
  int32_t c;
  int32_t s;
  skr_cordic_rotate(angle, &c, &s);
  *cs = c;
  *sn = s;
}
