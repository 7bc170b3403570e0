#include <stddef.h>
#include <stdint.h>
#include <string.h>

#define AREA_WORDS 24
#define AREA_BYTES (AREA_WORDS * 8)

static uint64_t area[AREA_WORDS] __attribute__((aligned(64)));
static uint64_t expect[AREA_WORDS] __attribute__((aligned(64)));
static uint64_t temp[AREA_WORDS] __attribute__((aligned(64)));

static uint64_t seeds[] = {
    0x0123456789abcdefull,
    0xfedcba9876543210ull,
    0x8000000180000001ull,
    0x00ff00ff00ff00ffull,
    0x7f7f80807f7f8080ull,
    0xdeadbeefcafef00dull,
};

static const uint8_t byte_shifts[] = {1, 3, 7, 9};
static const uint8_t word_shifts[] = {1, 2, 5};

__attribute__((noinline)) static void bytes_forward(uint8_t *dst, const uint8_t *src, size_t count)
{
  for (size_t i = 0; i < count; i++)
    dst[i] = src[i];
}

__attribute__((noinline)) static void bytes_backward(uint8_t *dst, const uint8_t *src, size_t count)
{
  while (count-- > 0)
    dst[count] = src[count];
}

__attribute__((noinline)) static void words_forward(uint64_t *dst, const uint64_t *src, size_t count)
{
  for (size_t i = 0; i < count; i++)
    dst[i] = src[i];
}

__attribute__((noinline)) static void words_backward(uint64_t *dst, const uint64_t *src, size_t count)
{
  while (count-- > 0)
    dst[count] = src[count];
}

static void fill(uint64_t seed)
{
  uint64_t value = seed;

  for (int i = 0; i < AREA_WORDS; i++) {
    value = value * 6364136223846793005ull + 1442695040888963407ull;
    area[i] = value;
  }
}

/* expected result of a correct move, staged through a separate buffer */
static void reference_move(size_t dst, size_t src, size_t count)
{
  words_forward(expect, area, AREA_WORDS);
  bytes_forward((uint8_t *)temp, (uint8_t *)area + src, count);
  bytes_forward((uint8_t *)expect + dst, (uint8_t *)temp, count);
}

/* expected result of a forward copy onto itself, which repeats the first shift bytes */
static void reference_smear(size_t src, size_t shift, size_t count)
{
  const uint8_t *from = (const uint8_t *)area + src;
  uint8_t *to = (uint8_t *)expect + src + shift;

  words_forward(expect, area, AREA_WORDS);
  for (size_t i = 0; i < count; i++)
    to[i] = from[i % shift];
}

static int differs(void)
{
  for (int i = 0; i < AREA_WORDS; i++)
    if (area[i] != expect[i])
      return 1;
  return 0;
}

int main(void)
{
  uint8_t *bytes = (uint8_t *)area;
  int failures = 0;

  /* byte copies, destination below and above the source */
  for (size_t k = 0; k < sizeof(byte_shifts); k++) {
    size_t shift = byte_shifts[k];

    fill(seeds[k]);
    reference_move(16, 16 + shift, 64);
    bytes_forward(bytes + 16, bytes + 16 + shift, 64);
    failures += differs();

    fill(seeds[k + 1]);
    reference_move(16 + shift, 16, 64);
    bytes_backward(bytes + 16 + shift, bytes + 16, 64);
    failures += differs();
  }

  /* doubleword copies */
  for (size_t k = 0; k < sizeof(word_shifts); k++) {
    size_t shift = word_shifts[k];

    fill(seeds[k + 2]);
    reference_move(16, 16 + 8 * shift, 96);
    words_forward(area + 2, area + 2 + shift, 12);
    failures += differs();

    fill(seeds[k + 3]);
    reference_move(16 + 8 * shift, 16, 96);
    words_backward(area + 2 + shift, area + 2, 12);
    failures += differs();
  }

  /* forward copies onto themselves, every load reads a recent store */
  fill(seeds[4]);
  reference_smear(8, 3, 100);
  bytes_forward(bytes + 11, bytes + 8, 100);
  failures += differs();

  fill(seeds[5]);
  reference_smear(8, 8, 120);
  words_forward(area + 2, area + 1, 15);
  failures += differs();

  /* library moves, misaligned and aligned, both directions */
  fill(seeds[0] ^ seeds[5]);
  reference_move(5, 2, 100);
  memmove(bytes + 5, bytes + 2, 100);
  failures += differs();

  fill(seeds[1] ^ seeds[4]);
  reference_move(24, 8, 80);
  memmove(bytes + 24, bytes + 8, 80);
  failures += differs();

  fill(seeds[2] ^ seeds[3]);
  reference_move(8, 32, 120);
  memmove(bytes + 8, bytes + 32, 120);
  failures += differs();

  return failures;
}
