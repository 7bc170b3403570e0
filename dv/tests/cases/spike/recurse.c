#include <stddef.h>
#include <stdint.h>

#define SCRATCH_BYTES 24
#define SORT_COUNT 40

static int16_t values[SORT_COUNT] = {
    -3,     17,    -32768, 255,  -1,   4096, 9,     -200, 32767, 0,
    77,     -77,   1234,   -999, 31,   -31,  500,   8,    -8,    16000,
    -16000, 2,     -2,     640,  -640, 3,    30000, -300, 129,   -129,
    1,      -4096, 12,     -12,  700,  -7,   65,    -65,  2048,  -2048,
};

__attribute__((noinline)) static uint64_t mix(const int8_t *bytes, int count)
{
  uint64_t sum = 0;

  for (int i = 0; i < count; i++)
    sum = sum * 31 + (uint64_t)(int64_t)bytes[i];
  return sum;
}

/* x, y, z and w stay live across both calls, so every frame spills them */
__attribute__((noinline)) static uint64_t spill(int depth, uint64_t a, uint64_t b, uint64_t c)
{
  int8_t scratch[SCRATCH_BYTES];
  uint64_t x = a * 3 + b;
  uint64_t y = b ^ c;
  uint64_t z = c - a;
  uint64_t w = a + (uint64_t)depth;
  uint64_t left;
  uint64_t right;

  if (depth == 0)
    return a + b + c;
  for (int i = 0; i < SCRATCH_BYTES; i++)
    scratch[i] = (int8_t)(x >> (i * 2));
  left = spill(depth - 1, y, z, w);
  right = spill(depth - 1, z, w, x);
  return (left ^ (right << 1)) + x + y + z + w + mix(scratch, SCRATCH_BYTES);
}

/* the pad moves every frame of the nested call to other stack addresses */
__attribute__((noinline)) static uint64_t spill_deeper(int pad_bytes, int depth, uint64_t a, uint64_t b, uint64_t c)
{
  volatile uint8_t pad[64];

  for (int i = 0; i < pad_bytes; i++)
    pad[i] = (uint8_t)i;
  return spill(depth, a, b, c) + pad[0];
}

__attribute__((noinline)) static uint64_t ackermann(uint64_t m, uint64_t n)
{
  if (m == 0)
    return n + 1;
  if (n == 0)
    return ackermann(m - 1, 1);
  return ackermann(m - 1, ackermann(m, n - 1));
}

__attribute__((noinline)) static void quicksort(int16_t *first, int count)
{
  int16_t pivot;
  int low = 0;
  int high = count - 1;

  if (count < 2)
    return;
  pivot = first[count / 2];
  while (low <= high) {
    while (first[low] < pivot)
      low++;
    while (first[high] > pivot)
      high--;
    if (low <= high) {
      int16_t swap = first[low];
      first[low] = first[high];
      first[high] = swap;
      low++;
      high--;
    }
  }
  quicksort(first, high + 1);
  quicksort(first + low, count - low);
}

int main(void)
{
  int64_t before = 0;
  int64_t after = 0;
  int failures = 0;

  /* same recursion at two stack depths */
  failures += spill(5, 1, 2, 3) != spill_deeper(40, 5, 1, 2, 3);

  failures += ackermann(2, 3) != 9;

  /* sort, then check order and contents */
  for (int i = 0; i < SORT_COUNT; i++)
    before += values[i];
  quicksort(values, SORT_COUNT);
  for (int i = 0; i < SORT_COUNT; i++) {
    after += values[i];
    if (i > 0 && values[i - 1] > values[i])
      failures++;
  }
  failures += before != after;

  return failures;
}
