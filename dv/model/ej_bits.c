#include "ej_model_int.h"

int64_t ej_sext(int64_t value, int width)
{
  uint64_t mask = (width >= 64) ? ~0ull : ((1ull << width) - 1);
  uint64_t sign = 1ull << (width - 1);
  uint64_t bits = (uint64_t)value & mask;
  return (int64_t)((bits ^ sign) - sign);
}

int64_t ej_zext(int64_t value, int width)
{
  uint64_t mask = (width >= 64) ? ~0ull : ((1ull << width) - 1);
  return (int64_t)((uint64_t)value & mask);
}

int64_t ej_sat(int64_t value, int width, int *saturated)
{
  int64_t high = (int64_t)((1ull << (width - 1)) - 1);
  int64_t low = -high - 1;
  if (value > high) {
    if (saturated)
      *saturated += 1;
    return high;
  }
  if (value < low) {
    if (saturated)
      *saturated += 1;
    return low;
  }
  return value;
}

/* round to nearest, ties away from zero */
int64_t ej_round_shift(int64_t value, int shift)
{
  int64_t half;
  if (shift <= 0)
    return value * ((int64_t)1 << -shift);
  half = (int64_t)1 << (shift - 1);
  if (value >= 0)
    return (value + half) >> shift;
  return -((-value + half) >> shift);
}
