/* Sort kernel */

#include "bsm_test.h"

#define COUNT 384

static unsigned long values[COUNT];
static unsigned long scratch[COUNT];

/* Merge sort, bottom up */
static void merge_sort(unsigned long *data, unsigned long *temp, int count)
{
  for (int width = 1; width < count; width *= 2) {
    for (int left = 0; left < count; left += 2 * width) {
      int middle = left + width < count ? left + width : count;
      int right = left + 2 * width < count ? left + 2 * width : count;
      int i = left, j = middle, k = left;
      while (i < middle && j < right) temp[k++] = data[i] <= data[j] ? data[i++] : data[j++];
      while (i < middle) temp[k++] = data[i++];
      while (j < right) temp[k++] = data[j++];
    }
    for (int i = 0; i < count; i++) data[i] = temp[i];
  }
}

/* Insertion sort of a short run, as a second method */
static void insertion_sort(unsigned long *data, int count)
{
  for (int i = 1; i < count; i++) {
    unsigned long key = data[i];
    int j = i - 1;
    while (j >= 0 && data[j] > key) {
      data[j + 1] = data[j];
      j--;
    }
    data[j + 1] = key;
  }
}

int MAIN(void)
{
  unsigned long state = 0x2545f4914f6cdd1dUL;

  mark_region();
  do {
    unsigned long sum = 0, parity = 0;

    /* Fill with fresh pseudo-random values */
    for (int i = 0; i < COUNT; i++) {
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      values[i] = state >> (i & 7);
      sum += values[i];
      parity ^= values[i];
    }
    for (int i = 0; i < COUNT / 4; i++) scratch[i] = values[i];

    merge_sort(values, scratch, COUNT);

    /* Check order and that the values are unchanged */
    unsigned long check_sum = 0, check_parity = 0;
    for (int i = 0; i < COUNT; i++) {
      if (i > 0 && values[i - 1] > values[i]) return 1;
      check_sum += values[i];
      check_parity ^= values[i];
    }
    if (check_sum != sum || check_parity != parity) return 2;
  } while (!window_done());
  mark_region();

  /* Compare with insertion sort on a run */
  unsigned long run = 12345;
  for (int i = 0; i < 48; i++) {
    run = run * 6364136223846793005UL + 1442695040888963407UL;
    scratch[i] = run >> 33;
  }
  insertion_sort(scratch, 48);
  for (int i = 1; i < 48; i++)
    if (scratch[i - 1] > scratch[i]) return 3;
  return 0;
}
