#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "skr_match_model.h"
#include "skr_model.h"

static void usage(void) {
  fprintf(stderr, "usage: skr_match_model_cli [--pe P] [--slots S] JOB.txt RESULTS.bin COUNTS.txt\n");
  exit(2);
}

/* A job file holds "name value" lines and "load FILE ADDRESS" lines, FILE
   relative to the job file's folder. */
static int read_job(const char *path, skr_match_job_t *job) {
  FILE *file = fopen(path, "r");
  char line[1024];
  char folder[1024];
  const char *slash = strrchr(path, '/');
  int line_number = 0;
  int seen = 0;

  if (!file) {
    fprintf(stderr, "skr_match_model_cli: cannot read %s\n", path);
    return -1;
  }
  snprintf(folder, sizeof(folder), "%.*s", slash ? (int)(slash - path) : 1, slash ? path : ".");
  memset(job, 0, sizeof(*job));
  skr_mem_clear();
  while (fgets(line, sizeof(line), file)) {
    char name[64];
    char text[900];
    unsigned long long value;
    unsigned long long addr;
    line_number++;
    if (line[0] == '#' || line[0] == '\n') continue;
    if (sscanf(line, "load %899s %lli", text, &addr) == 2) {
      char full[2048];
      snprintf(full, sizeof(full), "%s/%s", folder, text);
      if (skr_match_load_file(full, (int64_t)addr) < 0) goto fail;
      continue;
    }
    if (sscanf(line, "%63s %lli", name, &value) != 2) {
      fprintf(stderr, "skr_match_model_cli: %s:%d: unparsed line\n", path, line_number);
      goto fail;
    }
    if (!strcmp(name, "q_base")) job->query_base = value;
    else if (!strcmp(name, "q_stride")) job->query_stride = (uint32_t)value;
    else if (!strcmp(name, "q_count")) job->query_count = (uint32_t)value;
    else if (!strcmp(name, "m_base")) job->map_base = value;
    else if (!strcmp(name, "m_count")) job->map_count = (uint32_t)value;
    else if (!strcmp(name, "r_base")) job->result_base = value;
    else if (!strcmp(name, "ratio")) job->ratio = (uint32_t)value;
    else {
      fprintf(stderr, "skr_match_model_cli: %s:%d: unknown setting %s\n", path, line_number, name);
      goto fail;
    }
    seen++;
  }
  fclose(file);
  if (seen != 7) {
    fprintf(stderr, "skr_match_model_cli: %s holds %d of the 7 settings\n", path, seen);
    return -1;
  }
  return 0;
fail:
  fclose(file);
  return -1;
}

int main(int argc, char **argv) {
  const char *paths[3];
  int path_count = 0;
  int num_pe = 64;
  int num_slots = 8;
  skr_match_job_t job;
  FILE *out;
  int code;

  for (int index = 1; index < argc; index++) {
    if (!strcmp(argv[index], "--pe") && index + 1 < argc) num_pe = atoi(argv[++index]);
    else if (!strcmp(argv[index], "--slots") && index + 1 < argc) num_slots = atoi(argv[++index]);
    else if (argv[index][0] == '-' || path_count == 3) usage();
    else paths[path_count++] = argv[index];
  }
  if (path_count != 3 || num_pe < 1 || num_slots < 1) usage();
  if (read_job(paths[0], &job) < 0) return 1;

  code = skr_match_run(0, &job, num_pe, num_slots);

  out = fopen(paths[1], "wb");
  if (!out) {
    fprintf(stderr, "skr_match_model_cli: cannot write %s\n", paths[1]);
    return 1;
  }
  if (code == SKR_MATCH_CFG_OK)
    for (uint32_t query = 0; query < job.query_count; query++)
      fwrite(skr_match_result(0, (int)query), 1, SKR_MATCH_RESULT_BYTES, out);
  fclose(out);

  out = fopen(paths[2], "w");
  if (!out) {
    fprintf(stderr, "skr_match_model_cli: cannot write %s\n", paths[2]);
    return 1;
  }
  fprintf(out, "CFG_CODE %d\n", code);
  if (code == SKR_MATCH_CFG_OK) {
    fprintf(out, "CNT_RESULTS %u\n", job.query_count);
    fprintf(out, "CNT_PASSED %d\n", skr_match_passed_before(0, (int)job.query_count));
    fprintf(out, "CNT_PASSES %d\n", skr_match_pass_count(0));
    fprintf(out, "CNT_ARRAY_BEATS %lld\n", (long long)skr_match_array_beats(0, skr_match_pass_count(0)));
    for (int pass = 0; pass < skr_match_pass_count(0); pass++)
      fprintf(out, "PASS %d %d\n", skr_match_pass_first(0, pass), skr_match_pass_rows(0, pass));
    for (int burst = 0; burst < skr_match_burst_count(0); burst++)
      fprintf(out, "BURST %d %d\n", skr_match_burst_first(0, burst), skr_match_burst_beats(0, burst));
  }
  fclose(out);
  return 0;
}
