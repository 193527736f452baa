#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "skr_model.h"

static const char *const counter_names[] = {
    "CNT_CANDIDATES",      "CNT_ACCEPTED",       "CNT_REJ_CONTRAST", "CNT_REJ_EDGE",
    "CNT_REJ_SINGULAR",    "CNT_REJ_UNSTABLE",   "CNT_DROP_TILE_CAP", "CNT_DROP_BUDGET",
    "CNT_DROP_NO_PEAK",    "CNT_DROP_RING_FULL", "CNT_DROP_ERROR",   "CNT_ORIENTED",
    "CNT_RECORD_JOBS",     "CNT_RECORDS",        "CNT_CYCLES",       "CNT_FRONT_PAIRS",
    "CNT_FRONT_CYCLES",    "CNT_KP_CYCLES",      "CNT_DROP_STAGE",   "CNT_DROP_KP_STOP",
    "CNT_MERGE_CYCLES",
};
#define NUM_COUNTERS (int)(sizeof(counter_names) / sizeof(counter_names[0]))

static void usage(void) {
  fprintf(stderr,
          "usage: skr_model_cli [--no-desc] [--no-budget] [--candidates] [--info FILE]\n"
          "                     SCENE.pgm REGISTERS.txt RECORDS.bin COUNTERS.txt\n");
  exit(2);
}

int main(int argc, char **argv) {
  int desc_en = 1;
  int budget_en = 1;
  int candidates = 0;
  const char *info_path = NULL;
  const char *paths[4];
  int npaths = 0;

  for (int i = 1; i < argc; i++) {
    if (!strcmp(argv[i], "--no-desc")) desc_en = 0;
    else if (!strcmp(argv[i], "--no-budget")) budget_en = 0;
    else if (!strcmp(argv[i], "--candidates")) candidates = 1;
    else if (!strcmp(argv[i], "--info") && i + 1 < argc) info_path = argv[++i];
    else if (argv[i][0] == '-' || npaths == 4) usage();
    else paths[npaths++] = argv[i];
  }
  if (npaths != 4) usage();

  /* register writes */
  FILE *regs = fopen(paths[1], "r");
  if (!regs) {
    fprintf(stderr, "skr_model_cli: cannot read %s\n", paths[1]);
    return 1;
  }
  skr_model_reset();
  skr_model_set_candidate_records(candidates);
  uint32_t in_lo = 0, in_hi = 0, pitch = 0, format = 0, frame_size = 0;
  char line[256];
  int line_number = 0;
  while (fgets(line, sizeof(line), regs)) {
    line_number++;
    char *hash = strchr(line, '#');
    if (hash) *hash = 0;
    char *rest = line;
    while (*rest == ' ' || *rest == '\t') rest++;
    if (!*rest || *rest == '\n' || *rest == '\r') continue;
    char *end;
    unsigned long offset = strtoul(rest, &end, 16);
    if (end == rest) goto bad_line;
    rest = end;
    unsigned long value = strtoul(rest, &end, 16);
    if (end == rest) goto bad_line;
    skr_model_reg_write((int)offset, (int)(uint32_t)value);
    switch (offset) {
      case 0x040: in_lo = (uint32_t)value; break;
      case 0x044: in_hi = (uint32_t)value & 0xFF; break;
      case 0x048: pitch = (uint32_t)value & 0xFFFFFF; break;
      case 0x04C: frame_size = (uint32_t)value; break;
      case 0x050: format = (uint32_t)value; break;
      default: break;
    }
    continue;
  bad_line:
    fprintf(stderr, "skr_model_cli: %s:%d: expected \"offset value\" in hex\n", paths[1], line_number);
    fclose(regs);
    return 1;
  }
  fclose(regs);

  /* scene */
  skr_mem_clear();
  int64_t in_addr = (int64_t)in_lo | (int64_t)in_hi << 32;
  int size = skr_mem_load_pgm(paths[0], in_addr, (int)pitch, (int)(format & 1));
  if (size < 0) {
    fprintf(stderr, "skr_model_cli: cannot load %s\n", paths[0]);
    return 1;
  }
  if ((size & 0xFFFF) < (int)(frame_size & 0xFFF) || (size >> 16) < (int)(frame_size >> 16 & 0xFFF)) {
    fprintf(stderr, "skr_model_cli: %s is smaller than FRAME_SIZE\n", paths[0]);
    return 1;
  }

  int code = skr_model_run(desc_en, budget_en);

  /* records */
  FILE *out = fopen(paths[2], "wb");
  if (!out) {
    fprintf(stderr, "skr_model_cli: cannot write %s\n", paths[2]);
    return 1;
  }
  int words = desc_en ? 36 : 4;
  for (int i = 0; i < skr_model_record_count(); i++)
    for (int w = 0; w < words; w++) {
      uint32_t v = (uint32_t)skr_model_record_word(i, w);
      unsigned char bytes[4] = {v & 255, v >> 8 & 255, v >> 16 & 255, v >> 24};
      fwrite(bytes, 1, 4, out);
    }
  fclose(out);

  /* counters */
  FILE *text = fopen(paths[3], "w");
  if (!text) {
    fprintf(stderr, "skr_model_cli: cannot write %s\n", paths[3]);
    return 1;
  }
  fprintf(text, "CFG_CODE %d\n", code);
  fprintf(text, "STAGE_FULL %d\n", skr_model_stage_full());
  for (int c = 0; c < NUM_COUNTERS; c++)
    if (skr_model_counter_known(0x100 + 4 * c))
      fprintf(text, "%s %u\n", counter_names[c], (uint32_t)skr_model_counter(0x100 + 4 * c));
  fclose(text);

  if (info_path) {
    FILE *info = fopen(info_path, "w");
    if (!info) {
      fprintf(stderr, "skr_model_cli: cannot write %s\n", info_path);
      return 1;
    }
    for (int i = 0; i < skr_model_record_count(); i++)
      fprintf(info, "%d %d %d %d\n", i, skr_model_record_octave(i), skr_model_record_stripe(i),
              skr_model_record_stage_index(i));
    fclose(info);
  }
  return 0;
}
