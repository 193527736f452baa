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
/* 1 when the host takes no record during the frame. The counters and the
   write index then follow the ring rule with RING_RD as it stands, so records
   past the free slots are counted in CNT_DROP_RING_FULL. The records below are
   still those of a ring that never fills, and the ring holds the first ones. */
void skr_model_set_idle_host(int enable);
/* Runs one frame from the staged registers and the shared memory.
   Returns the configuration check code (0 when the frame runs). */
int skr_model_run(int desc_en, int budget_en);
/* Expected records in ring order, for a ring that never fills. Passes past
   the staging capacity give none. */
int skr_model_record_count(void);
/* 32-bit word w (0..35, or 0..3 without descriptor) of record i */
int skr_model_record_word(int index, int word);
/* Stripe and octave in which record i was detected */
int skr_model_record_stripe(int index);
int skr_model_record_octave(int index);
/* Index of record i in the staging buffer of its pass */
int skr_model_record_stage_index(int index);
/* Records finished in a pass, merged or not */
int skr_model_pass_records(int octave);
/* 1 when a pass exceeded the staging capacity (ERR_INFO.STAGE_FULL) */
int skr_model_stage_full(void);
/* BUILD register value of a build with these options */
int skr_model_build(int desc_en, int budget_en);
/* Counter register value at its APB offset, for a ring that never fills
   unless the host is idle */
int skr_model_counter(int offset);
/* The same at the end of pass o, for a frame stopped in a later pass */
int skr_model_pass_counter(int octave, int offset);
/* 1 for a counter that the model predicts, 0 for the clock counters */
int skr_model_counter_known(int offset);
/* Frame-end copy at its APB offset (0x180 to 0x1D0): the counter at the end of
   the last frame that ran, 0 after reset */
int skr_model_last_counter(int offset);
/* 1 for an APB offset inside the register map */
int skr_model_mapped(int offset);
/* Scale image sample G_s of octave o at (x, y), in-frame positions */
int skr_model_gauss(int octave, int scale, int x, int y);
/* Expected octave base pixel written for octave o (1..3) */
int skr_model_base(int octave, int x, int y);

/* UNIT ENTRY POINTS */
/* Refiner on one snapshot box[l][r][c] (125 values, index 25 l + 5 r + c) of a
   candidate at (x, y, level) in octave o. Returns 0 accepted, 1 contrast,
   2 edge, 3 singular or 4 unstable. fields: x and y (Q12.12), scale (Q3.13),
   response (Q18.6), final level, relocated, offsets x, y, s (Q.20). */
int skr_model_refine(const int *box, int x, int y, int level, int octave, int contrast,
                     int edge_ratio, int *fields);
/* Orientation and descriptor of a keypoint on the scale images of the last run.
   Offsets in Q.20. Orientation returns the number of peaks (at most 36), or -1. */
int skr_model_orientation(int octave, int xf, int yf, int kf, int ox, int oy, int os, int *angles);
int skr_model_descriptor(int octave, int xf, int yf, int kf, int ox, int oy, int os, int angle,
                         unsigned char *bytes);
/* Shared arithmetic units */
void skr_model_recip(int64_t a, int *y, int *p);
void skr_model_rsqrt(int64_t a, int *y, int *q);
void skr_model_cordic_vector(int du, int dv, int *magnitude, int *angle);
void skr_model_cordic_rotate(int angle, int *cs, int *sn);

#ifdef __cplusplus
}
#endif

#endif
