/* Bit-exact reference model of one descriptor matcher job. */
#ifndef SKR_MATCH_MODEL_H
#define SKR_MATCH_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define SKR_MATCH_DESC_BYTES 128
#define SKR_MATCH_RESULT_BYTES 16
#define SKR_MATCH_MAX_BEATS 16
#define SKR_MATCH_PAGE_BYTES 4096
#define SKR_MATCH_RATIO_SHIFT 16
#define SKR_MATCH_ADDR_END (1ull << 40)

/* start check codes, lowest failing one reported */
enum {
  SKR_MATCH_CFG_OK = 0,
  SKR_MATCH_CFG_QUERY_COUNT = 1,
  SKR_MATCH_CFG_MAP_COUNT = 2,
  SKR_MATCH_CFG_QUERY_ALIGN = 3,
  SKR_MATCH_CFG_STRIDE = 4,
  SKR_MATCH_CFG_MAP_ALIGN = 5,
  SKR_MATCH_CFG_RESULT_ALIGN = 6,
  SKR_MATCH_CFG_QUERY_RANGE = 7,
  SKR_MATCH_CFG_MAP_RANGE = 8,
  SKR_MATCH_CFG_RESULT_RANGE = 9,
  SKR_MATCH_CFG_RESULT_QUERIES = 10,
  SKR_MATCH_CFG_RESULT_MAP = 11,
};

/* Job registers as the host writes them, before the start checks. */
typedef struct {
  uint64_t query_base; /* 40 bits */
  uint32_t query_stride; /* 16 bits */
  uint32_t query_count; /* 16 bits */
  uint64_t map_base;
  uint32_t map_count; /* 17 bits */
  uint64_t result_base;
  uint32_t ratio; /* 16 bits */
} skr_match_job_t;

/* JOB */
int skr_match_check(const skr_match_job_t *job);
/* Runs a job on the shared memory for a build of num_pe x num_slots and keeps
   it in run slot 0 to SKR_MATCH_RUNS - 1. Returns the start check code, and
   keeps results only for code 0. */
#define SKR_MATCH_RUNS 4
int skr_match_run(int slot, const skr_match_job_t *job, int num_pe, int num_slots);

/* RESULTS OF A RUN */
/* the 16 bytes of result j */
const uint8_t *skr_match_result(int slot, int query);
int skr_match_pass_count(int slot);
int skr_match_pass_first(int slot, int pass); /* first query of a pass, Q for pass == count */
int skr_match_pass_rows(int slot, int pass);  /* U */
/* write bursts of a complete job, in order */
int skr_match_burst_count(int slot);
int skr_match_burst_first(int slot, int burst);
int skr_match_burst_beats(int slot, int burst);
/* counter values when results 0 to results - 1 are the ones written */
int skr_match_passed_before(int slot, int results);
int skr_match_passes_before(int slot, int results);
/* CNT_ARRAY_BEATS after the runs of passes 0 to passes - 1 */
int64_t skr_match_array_beats(int slot, int passes);

/* Copies a file's bytes into the shared memory at addr. Returns the size or -1. */
int64_t skr_match_load_file(const char *path, int64_t addr);

/* DPI ENTRY POINTS */
int skr_match_model_check(int64_t query_base, int query_stride, int query_count, int64_t map_base,
                          int map_count, int64_t result_base);
int skr_match_model_run(int slot, int64_t query_base, int query_stride, int query_count, int64_t map_base,
                        int map_count, int64_t result_base, int ratio, int num_pe, int num_slots);
/* 32-bit word w (0 to 3) of result j, word 0 holding bytes 0 to 3 */
int skr_match_model_result_word(int slot, int query, int word);
int skr_match_model_pass_count(int slot);
int skr_match_model_pass_first(int slot, int pass);
int skr_match_model_pass_rows(int slot, int pass);
int skr_match_model_burst_count(int slot);
int skr_match_model_burst_first(int slot, int burst);
int skr_match_model_burst_beats(int slot, int burst);
int skr_match_model_passed_before(int slot, int results);
int skr_match_model_passes_before(int slot, int results);
int64_t skr_match_model_array_beats(int slot, int passes);
int64_t skr_match_model_load_file(const char *path, int64_t addr);

#ifdef __cplusplus
}
#endif

#endif
