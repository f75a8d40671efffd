/* Linked-list walk kernel */

#include "bsm_test.h"

#define NODES 512
#define PASSES 4

struct node {
  struct node *next;
  long value;
  long pad[2];
};

static struct node nodes[NODES];
static int order[NODES];

int MAIN(void)
{
  unsigned long state = 99;

  mark_region();
  do {
    /* Link the nodes in a fresh shuffled order. The index is scaled by a
       multiply rather than a remainder, so that divides do not dominate. */
    for (int i = 0; i < NODES; i++) order[i] = i;
    for (int i = NODES - 1; i > 0; i--) {
      state = state * 6364136223846793005UL + 1442695040888963407UL;
      int j = ((state >> 33) * (unsigned long)(i + 1)) >> 31;
      int swap = order[i];
      order[i] = order[j];
      order[j] = swap;
    }
    for (int i = 0; i < NODES; i++) {
      nodes[order[i]].value = order[i];
      nodes[order[i]].next = i + 1 < NODES ? &nodes[order[i + 1]] : 0;
    }

    long sum = 0;
    int visited = 0;
    for (int pass = 0; pass < PASSES; pass++) {
      for (struct node *node = &nodes[order[0]]; node; node = node->next) {
        sum += node->value;
        visited++;
      }
    }

    if (visited != NODES * PASSES) return 1;
    if (sum != (long)PASSES * NODES * (NODES - 1) / 2) return 2;
  } while (!window_done());
  mark_region();
  return 0;
}
