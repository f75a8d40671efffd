/* Matrix multiply kernel */

#include "bsm_test.h"

#define SIZE 16

static long a[SIZE][SIZE];
static long b[SIZE][SIZE];
static long c[SIZE][SIZE];

int MAIN(void)
{
  long state = 7;

  mark_region();
  do {
    /* Fresh operands, masked rather than reduced by a remainder */
    for (int i = 0; i < SIZE; i++) {
      for (int j = 0; j < SIZE; j++) {
        state = state * 1103515245 + 12345;
        a[i][j] = ((state >> 16) & 1023) - 512;
        state = state * 1103515245 + 12345;
        b[i][j] = ((state >> 16) & 1023) - 512;
      }
    }

    for (int i = 0; i < SIZE; i++) {
      for (int j = 0; j < SIZE; j++) {
        long sum = 0;
        for (int k = 0; k < SIZE; k++) sum += a[i][k] * b[k][j];
        c[i][j] = sum;
      }
    }

    /* The sum of C equals the column sums of A dotted with the row sums of B */
    long total = 0, expected = 0;
    for (int i = 0; i < SIZE; i++)
      for (int j = 0; j < SIZE; j++) total += c[i][j];
    for (int k = 0; k < SIZE; k++) {
      long column = 0, row = 0;
      for (int i = 0; i < SIZE; i++) column += a[i][k];
      for (int j = 0; j < SIZE; j++) row += b[k][j];
      expected += column * row;
    }
    if (total != expected) return 1;

    /* Spot check one element with a division-based form */
    long element = 0;
    for (int k = 0; k < SIZE; k++) element += (a[3][k] * b[k][5] * 3) / 3;
    if (element != c[3][5]) return 2;
  } while (!window_done());
  mark_region();
  return 0;
}
