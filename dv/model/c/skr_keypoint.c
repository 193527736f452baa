#include <string.h>

#include "skr_model_int.h"
#include "skr_tables.h"

/* Floor shift by a signed amount, left for a negative amount. */
static int64_t shift_floor(int64_t v, int amount) {
  if (amount >= 0) return v >> amount;
  return (int64_t)((uint64_t)v << -amount);
}

static int64_t abs64(int64_t v) { return v < 0 ? -v : v; }

int skr_bit_length(uint64_t value) {
  int n = 0;
  while (value) {
    n++;
    value >>= 1;
  }
  return n;
}

/* RECIPROCAL */
void skr_recip(uint64_t a, uint32_t *y_out, int *p_out) {
  if (!a) {
    *y_out = (1u << 25) - 1;
    *p_out = 0;
    return;
  }
  int p = skr_bit_length(a) - 1;
  int64_t m = shift_floor((int64_t)a, p - 23);
  int64_t y = (int64_t)skr_recip_seed[(m >> 17) & 63] << 8;

  for (int i = 0; i < 2; i++) {
    int64_t product = (m * y) >> 23;
    int64_t correction = ((int64_t)1 << 25) - product;
    y = (y * correction) >> 24;
  }
  *y_out = (uint32_t)y;
  *p_out = p;
}

/* RECIPROCAL SQUARE ROOT */
void skr_rsqrt(uint64_t a, uint32_t *y_out, int *q_out) {
  if (!a) {
    *y_out = 0;
    *q_out = 0;
    return;
  }
  int q = (skr_bit_length(a) - 1) >> 1;
  int64_t m = shift_floor((int64_t)a, 2 * q - 22);
  int64_t y = (int64_t)skr_rsqrt_seed[(m >> 18) - 16] << 8;

  for (int i = 0; i < 2; i++) {
    int64_t square = (y * y) >> 24;
    int64_t product = (m * square) >> 22;
    int64_t correction = 3 * ((int64_t)1 << 24) - product;
    y = (y * correction) >> 25;
  }
  *y_out = (uint32_t)y;
  *q_out = q;
}

/* CORDIC */
void skr_cordic_vector(int32_t dx, int32_t dy, int32_t *magnitude, int *angle) {
  int32_t x;
  int32_t y;
  int32_t z;

  if (dx < 0) {
    x = -dx * 8;
    y = -dy * 8;
    z = 1 << 19;
  } else {
    x = dx * 8;
    y = dy * 8;
    z = 0;
  }
  for (int i = 0; i < SKR_CORDIC_STEPS; i++) {
    int32_t xs = x >> i;
    int32_t ys = y >> i;
    if (y >= 0) {
      x += ys;
      y -= xs;
      z += skr_cordic_atan[i];
    } else {
      x -= ys;
      y += xs;
      z -= skr_cordic_atan[i];
    }
  }
  *magnitude = x >> 3;
  *angle = ((z + 8) >> 4) & 0xFFFF;
}

void skr_cordic_rotate(int angle, int32_t *c, int32_t *s) {
  int flip = ((angle + 0x4000) & 0xFFFF) >= 0x8000;
  int t = flip ? (angle + 0x8000) & 0xFFFF : angle & 0xFFFF;
  int32_t z = (int32_t)(int16_t)t * 16;
  int32_t x = SKR_CORDIC_GAIN_INV;
  int32_t y = 0;

  for (int i = 0; i < SKR_CORDIC_STEPS; i++) {
    int32_t xs = x >> i;
    int32_t ys = y >> i;
    if (z >= 0) {
      x -= ys;
      y += xs;
      z -= skr_cordic_atan[i];
    } else {
      x += ys;
      y -= xs;
      z += skr_cordic_atan[i];
    }
  }
  *c = flip ? -x : x;
  *s = flip ? -y : y;
}

/* REFINER */
typedef struct {
  int64_t k[3][3];  /* normalized Hessian, 4 H */
  int32_t offset[3];
  int singular;
} fit_t;

static void fit(const skr_box_t box, int mx, int my, int mk, int64_t r[3], fit_t *f) {
#define D(dx, dy, dk) ((int64_t)box[2 + mk + (dk)][2 + my + (dy)][2 + mx + (dx)])
  int64_t h[3][3];

  /* gradient and Hessian */
  r[0] = 2 * (D(1, 0, 0) - D(-1, 0, 0));
  r[1] = 2 * (D(0, 1, 0) - D(0, -1, 0));
  r[2] = 2 * (D(0, 0, 1) - D(0, 0, -1));
  h[0][0] = 4 * (D(1, 0, 0) + D(-1, 0, 0) - 2 * D(0, 0, 0));
  h[1][1] = 4 * (D(0, 1, 0) + D(0, -1, 0) - 2 * D(0, 0, 0));
  h[2][2] = 4 * (D(0, 0, 1) + D(0, 0, -1) - 2 * D(0, 0, 0));
  h[0][1] = D(1, 1, 0) - D(1, -1, 0) - D(-1, 1, 0) + D(-1, -1, 0);
  h[0][2] = D(1, 0, 1) - D(1, 0, -1) - D(-1, 0, 1) + D(-1, 0, -1);
  h[1][2] = D(0, 1, 1) - D(0, 1, -1) - D(0, -1, 1) + D(0, -1, -1);
#undef D
  h[1][0] = h[0][1];
  h[2][0] = h[0][2];
  h[2][1] = h[1][2];

  /* block normalization */
  int64_t peak = 0;
  for (int i = 0; i < 3; i++) {
    if (abs64(r[i]) > peak) peak = abs64(r[i]);
    for (int j = 0; j < 3; j++)
      if (abs64(h[i][j]) > peak) peak = abs64(h[i][j]);
  }
  int e = skr_bit_length((uint64_t)peak) - 15;
  if (e < 0) e = 0;
  int64_t rn[3];
  int64_t kmax = 0;
  for (int i = 0; i < 3; i++) {
    rn[i] = r[i] >> e;
    for (int j = 0; j < 3; j++) {
      f->k[i][j] = h[i][j] >> e;
      if (abs64(f->k[i][j]) > kmax) kmax = abs64(f->k[i][j]);
    }
  }

  /* adjugate and determinant */
  int64_t (*n)[3] = f->k;
  int64_t adj[3][3];
  adj[0][0] = n[1][1] * n[2][2] - n[1][2] * n[1][2];
  adj[0][1] = n[0][2] * n[1][2] - n[0][1] * n[2][2];
  adj[0][2] = n[0][1] * n[1][2] - n[0][2] * n[1][1];
  adj[1][1] = n[0][0] * n[2][2] - n[0][2] * n[0][2];
  adj[1][2] = n[0][1] * n[0][2] - n[0][0] * n[1][2];
  adj[2][2] = n[0][0] * n[1][1] - n[0][1] * n[0][1];
  adj[1][0] = adj[0][1];
  adj[2][0] = adj[0][2];
  adj[2][1] = adj[1][2];
  int64_t det = n[0][0] * adj[0][0] + n[0][1] * adj[0][1] + n[0][2] * adj[0][2];

  f->singular = abs64(det) <= (kmax * kmax * kmax) >> 20;

  uint32_t y_recip;
  int p;
  skr_recip((uint64_t)abs64(det), &y_recip, &p);

  /* offsets */
  for (int i = 0; i < 3; i++) {
    int64_t num = -(adj[i][0] * rn[0] + adj[i][1] * rn[1] + adj[i][2] * rn[2]);
    int64_t o;
    if (abs64(num) >= ((int64_t)1 << (p + 2))) {
      o = ((num < 0) != (det < 0)) ? -(1 << 21) : (1 << 21);
    } else {
      int64_t u = shift_floor(num, p - 20);
      if (det < 0) u = -u;
      o = (u * (int64_t)y_recip) >> 24;
      if (o > (1 << 21)) o = 1 << 21;
      if (o < -(1 << 21)) o = -(1 << 21);
    }
    f->offset[i] = (int32_t)o;
  }
}

static int step_of(int32_t offset) {
  if (offset > (1 << 19)) return 1;
  if (offset < -(1 << 19)) return -1;
  return 0;
}

void skr_snapshot(const skr_octave_t *oct, int x, int y, int k, skr_box_t box) {
  for (int l = 0; l < 5; l++)
    for (int row = 0; row < 5; row++)
      for (int col = 0; col < 5; col++) {
        int level = k - 2 + l;
        box[l][row][col] = level < 0 || level > 4 ? 0 : skr_dog(oct, level, x - 2 + col, y - 2 + row);
      }
}

int skr_refine(const skr_box_t box, skr_keypoint_t *kp, int contrast, int edge_ratio) {
  fit_t f;
  int64_t r[3];
  int mx = 0;
  int my = 0;
  int mk = 0;

  fit(box, 0, 0, 0, r, &f);
  if (f.singular) return SKR_FIT_SINGULAR;

  int sx = step_of(f.offset[0]);
  int sy = step_of(f.offset[1]);
  int sk = step_of(f.offset[2]);
  if (sx || sy || sk) {
    mx = sx;
    my = sy;
    mk = sk;
    kp->relocated = 1;
    if (kp->k + mk < 1 || kp->k + mk > 3) return SKR_FIT_UNSTABLE;
    fit(box, mx, my, mk, r, &f);
    if (f.singular) return SKR_FIT_SINGULAR;
    if (step_of(f.offset[0]) || step_of(f.offset[1]) || step_of(f.offset[2]))
      return SKR_FIT_UNSTABLE;
  }

  kp->xf = kp->x + mx;
  kp->yf = kp->y + my;
  kp->kf = kp->k + mk;
  memcpy(kp->offset, f.offset, sizeof(kp->offset));

  /* response */
  int64_t sum = r[0] * f.offset[0] + r[1] * f.offset[1] + r[2] * f.offset[2];
  int64_t response = (int64_t)box[2 + mk][2 + my][2 + mx] * 64 + ((sum + (1 << 16)) >> 17);
  kp->response = (int32_t)response;
  if (abs64(response) < (int64_t)contrast * 64) return SKR_FIT_CONTRAST;

  /* edge test */
  int64_t trace = f.k[0][0] + f.k[1][1];
  int64_t det2 = f.k[0][0] * f.k[1][1] - f.k[0][1] * f.k[0][1];
  int64_t ratio = edge_ratio;
  if (det2 <= 0) return SKR_FIT_EDGE;
  if (!(16 * ratio * trace * trace < (ratio + 16) * (ratio + 16) * det2)) return SKR_FIT_EDGE;
  return SKR_FIT_ACCEPTED;
}

int skr_scale_field(const skr_keypoint_t *kp) {
  return (int)((((int64_t)kp->kf << 20) + kp->offset[2] + 64) >> 7);
}

/* LATTICE SAMPLES */
static int clamp(int v, int lo, int hi) { return v < lo ? lo : v > hi ? hi : v; }

static int32_t bilinear(const skr_octave_t *oct, const uint16_t *img, int64_t px16, int64_t py16) {
  int64_t px8 = (px16 + 128) >> 8;
  int64_t py8 = (py16 + 128) >> 8;
  int ix = (int)(px8 >> 8);
  int iy = (int)(py8 >> 8);
  int64_t fx = px8 & 255;
  int64_t fy = py8 & 255;
  int x0 = clamp(ix, 0, oct->w - 1);
  int x1 = clamp(ix + 1, 0, oct->w - 1);
  int y0 = clamp(iy, 0, oct->h - 1);
  int y1 = clamp(iy + 1, 0, oct->h - 1);
  const uint16_t *row0 = img + (size_t)y0 * oct->w;
  const uint16_t *row1 = img + (size_t)y1 * oct->w;
  int64_t top = (256 - fx) * row0[x0] + fx * row0[x1];
  int64_t bottom = (256 - fx) * row1[x0] + fx * row1[x1];
  int64_t sum = (256 - fy) * top + fy * bottom;
  return (int32_t)((sum + (1 << 13)) >> 14);
}

static void cell_gradient(const int32_t *samples, int stride, int a, int b, int32_t *du, int32_t *dv) {
  int32_t s00 = samples[b * stride + a];
  int32_t s10 = samples[b * stride + a + 1];
  int32_t s01 = samples[(b + 1) * stride + a];
  int32_t s11 = samples[(b + 1) * stride + a + 1];
  *du = (s10 + s11) - (s00 + s01);
  *dv = (s01 + s11) - (s00 + s10);
}

static int spacing_index(const skr_keypoint_t *kp) { return (skr_scale_field(kp) + 64) >> 7; }

/* ORIENTATION */
#define ORI_POINTS 11
#define ORI_BINS 36

int skr_orientation(const skr_octave_t *oct, const skr_keypoint_t *kp, int *angles) {
  const uint16_t *img = oct->g[kp->kf];
  int64_t cx = ((int64_t)kp->xf << 16) + (kp->offset[0] >> 4);
  int64_t cy = ((int64_t)kp->yf << 16) + (kp->offset[1] >> 4);
  int64_t step = skr_ori_spacing[spacing_index(kp)];
  int32_t samples[ORI_POINTS * ORI_POINTS];
  int64_t hist[ORI_BINS];
  int64_t smooth[ORI_BINS];

  for (int j = 0; j < ORI_POINTS; j++)
    for (int i = 0; i < ORI_POINTS; i++)
      samples[j * ORI_POINTS + i] = bilinear(oct, img, cx + (i - 5) * step, cy + (j - 5) * step);

  /* weighted votes */
  memset(hist, 0, sizeof(hist));
  for (int b = 0; b < ORI_POINTS - 1; b++)
    for (int a = 0; a < ORI_POINTS - 1; a++) {
      int qa = a >= 5 ? a - 5 : 4 - a;
      int qb = b >= 5 ? b - 5 : 4 - b;
      int64_t weight = skr_ori_weight[qb][qa];
      if (!weight) continue;
      int32_t du;
      int32_t dv;
      int32_t magnitude;
      int angle;
      cell_gradient(samples, ORI_POINTS, a, b, &du, &dv);
      skr_cordic_vector(du, dv, &magnitude, &angle);
      int64_t vote = ((int64_t)magnitude * weight) >> 16;
      int64_t position = (int64_t)angle * ORI_BINS;
      int bin = (int)(position >> 16);
      int64_t upper = (vote * (position & 0xFFFF)) >> 16;
      hist[bin] += vote - upper;
      hist[(bin + 1) % ORI_BINS] += upper;
    }

  /* smoothing */
  int64_t top = 0;
  for (int k = 0; k < ORI_BINS; k++) {
    smooth[k] = hist[(k + ORI_BINS - 1) % ORI_BINS] + 2 * hist[k] + hist[(k + 1) % ORI_BINS];
    if (smooth[k] > top) top = smooth[k];
  }

  /* peaks */
  int peaks = 0;
  for (int k = 0; k < ORI_BINS; k++) {
    int64_t left = smooth[(k + ORI_BINS - 1) % ORI_BINS];
    int64_t centre = smooth[k];
    int64_t right = smooth[(k + 1) % ORI_BINS];
    if (!(centre > left && centre >= right && 5 * centre >= 4 * top)) continue;

    int64_t num = right - left;
    int64_t den = 2 * centre - left - right;
    uint32_t y_recip;
    int p;
    skr_recip((uint64_t)den, &y_recip, &p);
    int64_t aligned = shift_floor(num, p - 20);
    int64_t delta = (aligned * (int64_t)y_recip) >> 25;
    int64_t position = ((int64_t)k << 20) + delta;
    angles[peaks++] = (int)(((position * 58254 + (1 << 24)) >> 25) & 0xFFFF);
  }
  return peaks;
}

/* DESCRIPTOR */
#define DESC_POINTS 17
#define DESC_CELLS 16

void skr_descriptor(const skr_octave_t *oct, const skr_keypoint_t *kp, int angle, uint8_t *desc) {
  const uint16_t *img = oct->g[kp->kf];
  int64_t cx = ((int64_t)kp->xf << 16) + (kp->offset[0] >> 4);
  int64_t cy = ((int64_t)kp->yf << 16) + (kp->offset[1] >> 4);
  int64_t spacing = skr_desc_spacing[spacing_index(kp)];
  int32_t samples[DESC_POINTS * DESC_POINTS];
  int64_t hist[SKR_DESC_BYTES];
  int32_t c;
  int32_t s;

  /* rotated lattice */
  skr_cordic_rotate(angle, &c, &s);
  int64_t ux = (c * spacing) >> 16;
  int64_t uy = (s * spacing) >> 16;
  int64_t vx = -uy;
  int64_t vy = ux;
  for (int j = 0; j < DESC_POINTS; j++)
    for (int i = 0; i < DESC_POINTS; i++) {
      int64_t px = cx + (i - 8) * ux + (j - 8) * vx;
      int64_t py = cy + (i - 8) * uy + (j - 8) * vy;
      samples[j * DESC_POINTS + i] = bilinear(oct, img, px, py);
    }

  /* trilinear votes */
  memset(hist, 0, sizeof(hist));
  for (int b = 0; b < DESC_CELLS; b++)
    for (int a = 0; a < DESC_CELLS; a++) {
      int qa = a >= 8 ? a - 8 : 7 - a;
      int qb = b >= 8 ? b - 8 : 7 - b;
      int32_t du;
      int32_t dv;
      int32_t magnitude;
      int rel;
      cell_gradient(samples, DESC_POINTS, a, b, &du, &dv);
      skr_cordic_vector(du, dv, &magnitude, &rel);
      int64_t vote = ((int64_t)magnitude * skr_desc_weight[qb][qa]) >> 16;
      int col0 = (2 * a - 3) >> 3;
      int col_frac = (2 * a - 3) & 7;
      int row0 = (2 * b - 3) >> 3;
      int row_frac = (2 * b - 3) & 7;
      int bin0 = rel >> 13;
      int64_t bin_frac = rel & 0x1FFF;
      for (int dr = 0; dr < 2; dr++) {
        int row = row0 + dr;
        int row_weight = dr ? row_frac : 8 - row_frac;
        if (row < 0 || row > 3) continue;
        for (int dc = 0; dc < 2; dc++) {
          int col = col0 + dc;
          int col_weight = dc ? col_frac : 8 - col_frac;
          if (col < 0 || col > 3) continue;
          int64_t part = vote * row_weight * col_weight;
          int64_t upper = (part * bin_frac) >> 13;
          int element = (4 * row + col) * 8;
          hist[element + bin0] += part - upper;
          hist[element + ((bin0 + 1) & 7)] += upper;
        }
      }
    }

  /* normalize, clamp and renormalize */
  int64_t top = 0;
  for (int i = 0; i < SKR_DESC_BYTES; i++)
    if (hist[i] > top) top = hist[i];
  int e = skr_bit_length((uint64_t)top) - 16;
  if (e < 0) e = 0;
  int64_t norm = 0;
  for (int i = 0; i < SKR_DESC_BYTES; i++) {
    hist[i] >>= e;
    norm += hist[i] * hist[i];
  }
  uint32_t y1;
  int q1;
  skr_rsqrt((uint64_t)norm, &y1, &q1);
  int64_t clamped[SKR_DESC_BYTES];
  int64_t norm2 = 0;
  for (int i = 0; i < SKR_DESC_BYTES; i++) {
    int64_t v = (hist[i] * (int64_t)y1) >> (8 + q1);
    clamped[i] = v > 13107 ? 13107 : v;
    norm2 += clamped[i] * clamped[i];
  }
  uint32_t y2;
  int q2;
  skr_rsqrt((uint64_t)norm2, &y2, &q2);
  for (int i = 0; i < SKR_DESC_BYTES; i++) {
    int64_t v = (clamped[i] * (int64_t)y2 + ((int64_t)1 << (14 + q2))) >> (15 + q2);
    desc[i] = (uint8_t)(v > 255 ? 255 : v);
  }
}
