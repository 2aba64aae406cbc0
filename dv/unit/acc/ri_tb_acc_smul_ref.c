/* ri_tb_acc_smul_ref: independent reference of smul(P, s) of the Rialto-NPU numerics
 * chapter (INT4 weights), called by the accumulator unit bench through DPI-C. Written from
 * the chapter's text on the host's IEEE double arithmetic: the exact product of the value
 * of P (an INT32 integer, or a binary32 value with a subnormal read as zero of its sign)
 * and the value of the BF16 scale s (a subnormal read as zero of its sign) has at most
 * 32 + 8 significant bits and an exponent within double's range, so the double product is
 * exact; it is then rounded once to 24 significant bits (ties to even, unbounded
 * exponent), flushed to zero of its sign below 2^-126 and made infinite from 2^128. NaN in
 * or 0 * inf gives 0x7FC00000; inf times a non-zero value is infinity of the product's
 * sign; an INT32 P = 0 is +0, so the result is a zero of the sign of s. */
#include <math.h>
#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

enum { K_ZERO, K_FIN, K_INF, K_NAN };

typedef struct {
  int kind;
  int neg;
  double mag; /* |value| for K_FIN */
} val_t;

static val_t from_bf16(uint16_t s) {
  val_t v;
  unsigned e = (s >> 7) & 0xFF, f = s & 0x7F;
  v.neg = (s >> 15) & 1;
  v.mag = 0.0;
  if (e == 0) v.kind = K_ZERO;
  else if (e == 0xFF) v.kind = f ? K_NAN : K_INF;
  else {
    v.kind = K_FIN;
    v.mag = ldexp(1.0 + f / 128.0, (int)e - 127);
  }
  return v;
}

static val_t from_f32(uint32_t b) {
  val_t v;
  unsigned e = (b >> 23) & 0xFF, f = b & 0x7FFFFF;
  v.neg = (b >> 31) & 1;
  v.mag = 0.0;
  if (e == 0) v.kind = K_ZERO;
  else if (e == 0xFF) v.kind = f ? K_NAN : K_INF;
  else {
    v.kind = K_FIN;
    v.mag = ldexp(1.0 + f / 8388608.0, (int)e - 127);
  }
  return v;
}

static val_t from_i32(int32_t p) {
  val_t v;
  v.neg = p < 0;
  v.kind = (p == 0) ? K_ZERO : K_FIN;
  v.mag = fabs((double)p);
  return v;
}

static uint32_t smul(val_t p, val_t s) {
  uint32_t sign = (uint32_t)(p.neg ^ s.neg) << 31;
  double x, m, r;
  int e;
  float f;
  uint32_t b;
  if (p.kind == K_NAN || s.kind == K_NAN) return 0x7FC00000u;
  if ((p.kind == K_ZERO && s.kind == K_INF) || (p.kind == K_INF && s.kind == K_ZERO))
    return 0x7FC00000u;
  if (p.kind == K_INF || s.kind == K_INF) return sign | 0x7F800000u;
  if (p.kind == K_ZERO || s.kind == K_ZERO) return sign;
  x = p.mag * s.mag;           /* exact */
  m = frexp(x, &e);            /* x = m * 2^e, 0.5 <= m < 1 */
  r = nearbyint(ldexp(m, 24)); /* ties to even (default rounding mode) */
  x = ldexp(r, e - 24);
  if (x < ldexp(1.0, -126)) return sign;
  if (x >= ldexp(1.0, 128)) return sign | 0x7F800000u;
  f = (float)x; /* exact: 24 significant bits, normal exponent */
  memcpy(&b, &f, 4);
  return sign | b;
}

uint32_t ri_ref_smul_i(int32_t p, uint16_t s) { return smul(from_i32(p), from_bf16(s)); }

uint32_t ri_ref_smul_f(uint32_t p, uint16_t s) { return smul(from_f32(p), from_bf16(s)); }

#ifdef __cplusplus
}
#endif
