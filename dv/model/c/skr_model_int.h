#ifndef SKR_MODEL_INT_H
#define SKR_MODEL_INT_H

#include <stdint.h>

#define SKR_NUM_SCALES 6
#define SKR_DESC_BYTES 128
#define SKR_MAX_PEAKS 36

typedef struct {
  int w;
  int h;
  uint16_t *g[SKR_NUM_SCALES];
} skr_octave_t;

/* REFINER RESULTS */
enum {
  SKR_FIT_ACCEPTED = 0,
  SKR_FIT_CONTRAST,
  SKR_FIT_EDGE,
  SKR_FIT_SINGULAR,
  SKR_FIT_UNSTABLE
};

typedef struct {
  int x;  /* detected position and level */
  int y;
  int k;
  int dog;  /* detected DoG value */
  int xf;  /* final integer position and level */
  int yf;
  int kf;
  int32_t offset[3];  /* x, y, s in Q.20 */
  int32_t response;  /* Q.6 */
  int relocated;
} skr_keypoint_t;

static inline int skr_dog(const skr_octave_t *oct, int k, int x, int y) {
  int i = y * oct->w + x;
  return (int)oct->g[k + 1][i] - (int)oct->g[k][i];
}

int skr_bit_length(uint64_t value);
void skr_recip(uint64_t a, uint32_t *y, int *p);
void skr_rsqrt(uint64_t a, uint32_t *y, int *q);
void skr_cordic_vector(int32_t dx, int32_t dy, int32_t *magnitude, int *angle);
void skr_cordic_rotate(int angle, int32_t *c, int32_t *s);

typedef int32_t skr_box_t[5][5][5];  /* [level][row][column], centre [2][2][2] */

void skr_snapshot(const skr_octave_t *oct, int x, int y, int k, skr_box_t box);
int skr_refine(const skr_box_t box, skr_keypoint_t *kp, int contrast, int edge_ratio);
int skr_scale_field(const skr_keypoint_t *kp);
int skr_orientation(const skr_octave_t *oct, const skr_keypoint_t *kp, int *angles);
void skr_descriptor(const skr_octave_t *oct, const skr_keypoint_t *kp, int angle,
                    uint8_t *desc);

#endif
