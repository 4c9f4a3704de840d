/* Build a linked list in shuffled order and walk it */
#include "program.h"

#define NODES 64

struct node {
  struct node *next;
  int32_t value;
  uint16_t tag;
  uint8_t flags;
};

static struct node nodes[NODES];
static uint8_t order[NODES];

int main(void) {
  uint64_t state = 7;
  int64_t total = 0;
  int64_t remaining;
  int64_t sum = 0;
  int64_t second_sum = 0;
  unsigned count = 0;
  struct node *head;

  // Shuffle the visiting order
  for (unsigned i = 0; i < NODES; i++) {
    order[i] = i;
  }
  for (unsigned i = NODES - 1; i > 0; i--) {
    unsigned j = next_random(&state) % (i + 1);
    uint8_t swap = order[i];
    order[i] = order[j];
    order[j] = swap;
  }

  // Link the nodes in that order
  for (unsigned i = 0; i < NODES; i++) {
    struct node *current = &nodes[order[i]];
    current->next = i + 1 < NODES ? &nodes[order[i + 1]] : 0;
    current->value = (int32_t)(next_random(&state) - 0x40000000);
    current->tag = (uint16_t)(0x8000 | i);
    current->flags = (uint8_t)i;
    total += current->value;
  }
  head = &nodes[order[0]];

  // Walk the list, checking each tag
  for (volatile struct node *current = head; current != 0; current = current->next) {
    sum += current->value;
    count += (current->tag & 0x7fff) == count && current->flags == (uint8_t)count;
  }

  // Unlink every other node and walk again
  remaining = total;
  for (struct node *current = head; current != 0 && current->next != 0; current = current->next) {
    remaining -= current->next->value;
    current->next = current->next->next;
  }
  for (volatile struct node *current = head; current != 0; current = current->next) {
    second_sum += current->value;
  }

  return count != NODES || sum != total || second_sum != remaining;
}
