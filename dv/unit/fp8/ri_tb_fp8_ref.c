/* ri_tb_fp8_ref: independent reference of the FP8 rules of the Rialto-NPU numerics
 * chapter (FP8), called by the FP8 bench through DPI-C. Written from the values, not from
 * bit manipulation: a byte's value is formed with ldexp from its fields; a product is the
 * double product of two such values; a conversion picks the nearest grid value by a
 * search over the format's finite non-negative values plus the first grid point above
 * the largest one (the overflow point of an unbounded exponent), a tie taking the even
 * encoding. It also supplies the bench's directed binary32 inputs for the converter. */
#include <math.h>
#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define QNAN32 0x7FC00000u
#define QNAN16 0x7FC0u

/* value of an FP8 byte; NaN for the NaN encodings */
static double f8_value(uint8_t v, int e5m2) {
  int s = v >> 7;
  int e, m, mw, bias;
  double mag;
  if (e5m2) {
    e = (v >> 2) & 0x1F;
    m = v & 3;
    mw = 2;
    bias = 15;
    if (e == 31) return m ? NAN : (s ? -INFINITY : INFINITY);
  } else {
    e = (v >> 3) & 0xF;
    m = v & 7;
    mw = 3;
    bias = 7;
    if (e == 15 && m == 7) return NAN;
  }
  if (e == 0)
    mag = ldexp((double)m, 1 - bias - mw);
  else
    mag = ldexp((double)((1 << mw) + m), e - bias - mw);
  return s ? -mag : mag;
}

static uint32_t f32_bits(double d) {
  float f = (float)d;
  uint32_t b;
  memcpy(&b, &f, 4);
  return b;
}

/* f8bf: the BF16 encoding of the value (exact), canonical NaN */
uint16_t ri_ref8_f8bf(uint8_t v, uint8_t e5m2) {
  double d = f8_value(v, e5m2);
  uint32_t b;
  if (isnan(d)) return QNAN16;
  b = f32_bits(d);
  if (b & 0xFFFFu) return 0xDEADu; /* not a BF16 value: cannot happen for a correct spec */
  return (uint16_t)(b >> 16);
}

/* fmul8: the binary32 product of two FP8 values */
uint32_t ri_ref8_fmul8(uint8_t w, uint8_t w_e5m2, uint8_t x, uint8_t x_e5m2) {
  double a = f8_value(w, w_e5m2);
  double b = f8_value(x, x_e5m2);
  double p;
  if (isnan(a) || isnan(b)) return QNAN32;
  if ((isinf(a) && b == 0.0) || (isinf(b) && a == 0.0)) return QNAN32;
  p = a * b; /* exact: 4-bit significands */
  if (p != 0.0 && !isinf(p) && fabs(p) < ldexp(1.0, -126)) return 0xDEADBEEFu;
  if ((double)(float)p != p) return 0xDEADBEEFu;
  return f32_bits(p);
}

/* f2f8: binary32 to FP8 by nearest-value search */
uint8_t ri_ref8_f2f8(uint32_t a, uint8_t e5m2, uint8_t e5m2_inf) {
  float f;
  double v, best_d = 0.0, ovf_pt;
  int s = (a >> 31) & 1;
  int best = -1, max_code, code;
  uint8_t ovf_res;
  memcpy(&f, &a, 4);
  if (isnan(f)) return e5m2 ? 0x7E : 0x7F;
  max_code = e5m2 ? 0x7B : 0x7E;
  /* the grid point above the largest value: E4M3 1.111b * 2^8 = 480 (odd encoding
   * 0x7F), E5M2 2^16 = 65536 (even, the encoding 0x7C of infinity) */
  ovf_pt = e5m2 ? 65536.0 : 480.0;
  ovf_res = (uint8_t)((s << 7) | ((e5m2 && e5m2_inf) ? 0x7C : max_code));
  if (isinf(f)) return ovf_res;
  v = fabs((double)f);
  for (code = 0; code <= max_code + 1; code++) {
    double g = (code <= max_code) ? f8_value((uint8_t)code, e5m2) : ovf_pt;
    double d = fabs(g - v);
    if (best < 0 || d < best_d || (d == best_d && (code & 1) == 0)) {
      best = code;
      best_d = d;
    }
  }
  if (v > ovf_pt || best > max_code) return ovf_res;
  return (uint8_t)((s << 7) | best);
}

/* Directed converter inputs: signed zeros, binary32 subnormals, infinities, NaNs, the
 * largest finite binary32, and for both formats every grid value, every midpoint between
 * neighbouring grid values (zero, subnormals, the overflow point included) and one
 * binary32 unit in the last place either side of each, both signs. */
#define EDGE_MAX 8192
static uint32_t edge[EDGE_MAX];
static int edge_n = -1;

static void edge_add(double d) {
  if (edge_n < EDGE_MAX) edge[edge_n++] = f32_bits(d);
}

static void edge_around(double d) {
  float f = (float)d;
  edge_add(d);
  edge_add(-d);
  edge_add(nextafterf(f, INFINITY));
  edge_add(-(double)nextafterf(f, INFINITY));
  if (f > 0.0f) {
    edge_add(nextafterf(f, 0.0f));
    edge_add(-(double)nextafterf(f, 0.0f));
  }
}

static void edge_build(void) {
  static const uint32_t fixed[] = {0x00000000u, 0x80000000u, 0x00000001u, 0x80000001u,
                                   0x007FFFFFu, 0x807FFFFFu, 0x00800000u, 0x7F7FFFFFu,
                                   0xFF7FFFFFu, 0x7F800000u, 0xFF800000u, 0x7FC00000u,
                                   0xFFC00000u, 0x7F800001u, 0xFFFFFFFFu, 0x7FBFFFFFu,
                                   0xCE6E6B28u, 0x476FFFFFu, 0x47700000u, 0x43E80000u};
  int fmt, code, i;
  edge_n = 0;
  for (i = 0; i < (int)(sizeof(fixed) / sizeof(fixed[0])); i++) edge[edge_n++] = fixed[i];
  for (fmt = 0; fmt < 2; fmt++) {
    int max_code = fmt ? 0x7B : 0x7E;
    double ovf_pt = fmt ? 65536.0 : 480.0;
    for (code = 0; code <= max_code; code++) {
      double g = f8_value((uint8_t)code, fmt);
      double n = (code < max_code) ? f8_value((uint8_t)(code + 1), fmt) : ovf_pt;
      edge_around(g);
      edge_around((g + n) / 2.0);
    }
    edge_around(ovf_pt);
  }
}

int ri_ref8_edge_count(void) {
  if (edge_n < 0) edge_build();
  return edge_n;
}

uint32_t ri_ref8_edge(int i) {
  if (edge_n < 0) edge_build();
  return (i >= 0 && i < edge_n) ? edge[i] : 0u;
}

#ifdef __cplusplus
}
#endif
