/* CRC-32 kernel */

#include "bsm_test.h"

#define LENGTH 1024
#define POLYNOMIAL 0xedb88320u

static unsigned char buffer[LENGTH];
static unsigned int table[256];

static unsigned int crc_bitwise(const unsigned char *data, int length)
{
  unsigned int crc = 0xffffffffu;
  for (int i = 0; i < length; i++) {
    crc ^= data[i];
    for (int bit = 0; bit < 8; bit++) crc = (crc >> 1) ^ (POLYNOMIAL & -(crc & 1));
  }
  return ~crc;
}

static unsigned int crc_table(const unsigned char *data, int length)
{
  unsigned int crc = 0xffffffffu;
  for (int i = 0; i < length; i++) crc = (crc >> 8) ^ table[(crc ^ data[i]) & 0xff];
  return ~crc;
}

int MAIN(void)
{
  static const unsigned char check_string[9] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
  unsigned int state = 1;

  /* Build the table */
  for (unsigned int i = 0; i < 256; i++) {
    unsigned int crc = i;
    for (int bit = 0; bit < 8; bit++) crc = (crc >> 1) ^ (POLYNOMIAL & -(crc & 1));
    table[i] = crc;
  }

  /* Known answer of the standard check string */
  if (crc_table(check_string, 9) != 0xcbf43926u) return 1;

  mark_region();
  do {
    /* Fill the buffer with fresh bytes */
    for (int i = 0; i < LENGTH; i++) {
      state = state * 1103515245u + 12345u;
      buffer[i] = state >> 16;
    }

    unsigned int fast = crc_table(buffer, LENGTH);
    unsigned int slow = crc_bitwise(buffer, LENGTH / 4);

    /* Each method checks the other */
    if (slow != crc_table(buffer, LENGTH / 4)) return 2;
    if (fast != crc_bitwise(buffer, LENGTH)) return 3;
  } while (!window_done());
  mark_region();
  return 0;
}
