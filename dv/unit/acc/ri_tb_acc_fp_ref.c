/* Copy of the floating-point cell bench's reference (dv/unit/fp/ri_tb_fp_ref.c), kept here
 * until this bench's branch carries that file; replace this file by listing that one in
 * acc_tb.f and bsch_tb.f then. Unchanged below this comment. */
/* ri_tb_fp_ref: independent reference of the binary32 operations of the Rialto-NPU
 * numerics chapter (Binary32 operations), called by the floating-point cell bench through
 * DPI-C. Built on the host's IEEE double arithmetic: a sum or product of two binary32
 * values is computed in double (products exactly; sums correctly rounded to 53 bits,
 * which is at least 2*24+2 bits, so rounding that double to 24 bits again gives the
 * correctly rounded result), then rounded to 24 significant bits with an unbounded
 * exponent, then flushed below 2^-126 and overflowed to infinity at 2^128. */
#include <math.h>
#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define QNAN32 0x7FC00000u
#define QNAN16 0x7FC0u

static double f32_in(uint32_t b) {
  /* binary32 bits to double; subnormal inputs read as zero of the same sign */
  uint32_t e = (b >> 23) & 0xFF;
  float f;
  if (e == 0) b &= 0x80000000u;
  memcpy(&f, &b, 4);
  return (double)f;
}

static int is_nan32(uint32_t b) { return ((b >> 23) & 0xFF) == 0xFF && (b & 0x7FFFFF); }

/* round a finite double to 24 significant bits (ties to even), unbounded exponent,
 * then apply the binary32 range: flush below 2^-126, infinity from 2^128 */
static uint32_t round24(double v) {
  int e;
  double m, r;
  float f;
  uint32_t b;
  if (v == 0.0) {
    f = (float)v;
    memcpy(&b, &f, 4);
    return b;
  }
  m = frexp(v, &e);            /* v = m * 2^e, 0.5 <= |m| < 1 */
  r = nearbyint(ldexp(m, 24)); /* default rounding mode: to nearest, ties to even */
  v = ldexp(r, e - 24);
  if (fabs(v) < ldexp(1.0, -126)) return signbit(v) ? 0x80000000u : 0u;
  if (fabs(v) >= ldexp(1.0, 128)) return signbit(v) ? 0xFF800000u : 0x7F800000u;
  f = (float)v; /* exact: v has 24 significant bits and a normal exponent */
  memcpy(&b, &f, 4);
  return b;
}

static uint32_t bf16_to_f32_bits(uint16_t x) { return ((uint32_t)x) << 16; }

uint32_t ri_ref_fadd(uint32_t a, uint32_t b) {
  double x, y, s;
  if (is_nan32(a) || is_nan32(b)) return QNAN32;
  x = f32_in(a);
  y = f32_in(b);
  if (isinf(x) && isinf(y) && (signbit(x) != signbit(y))) return QNAN32;
  if (isinf(x)) return signbit(x) ? 0xFF800000u : 0x7F800000u;
  if (isinf(y)) return signbit(y) ? 0xFF800000u : 0x7F800000u;
  s = x + y; /* IEEE: exact zero of opposite signs is +0, -0 + -0 is -0 */
  return round24(s);
}

uint32_t ri_ref_fmul(uint32_t a, uint32_t b) {
  double x, y;
  if (is_nan32(a) || is_nan32(b)) return QNAN32;
  x = f32_in(a);
  y = f32_in(b);
  if ((isinf(x) && y == 0.0) || (isinf(y) && x == 0.0)) return QNAN32;
  if (isinf(x) || isinf(y)) return (signbit(x) != signbit(y)) ? 0xFF800000u : 0x7F800000u;
  return round24(x * y); /* a 24 x 24-bit product is exact in double */
}

uint32_t ri_ref_bmul(uint16_t w, uint16_t x) {
  return ri_ref_fmul(bf16_to_f32_bits(w), bf16_to_f32_bits(x));
}

uint32_t ri_ref_bf2f(uint16_t x) {
  uint32_t b = bf16_to_f32_bits(x);
  if (((b >> 23) & 0xFF) == 0) b &= 0x80000000u;
  if (is_nan32(b)) return QNAN32;
  return b;
}

uint32_t ri_ref_i2f(int32_t a) {
  return round24((double)a); /* an INT32 is exact in double */
}

uint16_t ri_ref_f2bf(uint32_t a) {
  uint32_t b = a;
  if (is_nan32(b)) return QNAN16;
  if (((b >> 23) & 0xFF) == 0) b &= 0x80000000u;
  b = b + 0x7FFFu + ((b >> 16) & 1u); /* ties to even on the low 16 bits */
  return (uint16_t)(b >> 16);
}

int32_t ri_ref_f2i(uint32_t a) {
  double x, r;
  if (is_nan32(a)) return 0;
  x = f32_in(a);
  if (isinf(x)) return signbit(x) ? INT32_MIN : INT32_MAX;
  r = nearbyint(x); /* ties to even */
  if (r >= 2147483647.0) return INT32_MAX;
  if (r <= -2147483648.0) return INT32_MIN;
  return (int32_t)r;
}

#ifdef __cplusplus
}
#endif
