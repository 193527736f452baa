/* Bit-exact reference model of Sikar-SIFT and the memory it shares with the testbench. */
#ifndef SKR_MODEL_H
#define SKR_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* MEMORY SHARED WITH THE TESTBENCH */
void skr_mem_clear(void);
void skr_mem_write_byte(int64_t addr, int value);
int skr_mem_read_byte(int64_t addr);
/* 16-byte beat as four 32-bit words, word 0 holding bytes 0..3 */
void skr_mem_read_beat(int64_t addr, uint32_t *data);
void skr_mem_write_beat(int64_t addr, const uint32_t *data, int strobes);
/* Loads a PGM scene (P5, maxval 255 or 1023) at addr with the given pitch.
   Returns width | height << 16, or -1. */
int skr_mem_load_pgm(const char *path, int64_t addr, int pitch, int fmt10);

/* MODEL */
/* Register image: the model sees the same APB writes as the engine. */
void skr_model_reset(void);
void skr_model_reg_write(int offset, int value);
/* 1 makes every detector candidate a candidate record, as the present build does */
void skr_model_set_candidate_records(int enable);
/* Runs one frame from the staged registers and the shared memory.
   Returns the configuration check code (0 when the frame runs). */
int skr_model_run(int desc_en, int budget_en);
/* Expected records in ring order, for a ring that never fills. */
int skr_model_record_count(void);
/* 32-bit word w (0..35, or 0..3 without descriptor) of record i */
int skr_model_record_word(int index, int word);
/* Stripe and octave in which record i was detected */
int skr_model_record_stripe(int index);
int skr_model_record_octave(int index);
/* Counter register value at its APB offset, for a ring that never fills */
int skr_model_counter(int offset);
/* Scale image sample G_s of octave o at (x, y), in-frame positions */
int skr_model_gauss(int octave, int scale, int x, int y);
/* Expected octave base pixel written for octave o (1..3) */
int skr_model_base(int octave, int x, int y);

#ifdef __cplusplus
}
#endif

#endif
