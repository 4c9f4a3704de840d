/* Matrix transpose out of place and in place */
#include "program.h"

#define ROWS 12
#define COLUMNS 10
#define SQUARE 8

static volatile int32_t source[ROWS][COLUMNS];
static volatile int32_t target[COLUMNS][ROWS];
static volatile uint16_t square[SQUARE][SQUARE];

int main(void) {
  int errors = 0;

  // Out of place, 32-bit elements
  for (unsigned i = 0; i < ROWS; i++) {
    for (unsigned j = 0; j < COLUMNS; j++) {
      source[i][j] = (int32_t)(i * 1000 + j) - 5000;
    }
  }
  for (unsigned i = 0; i < ROWS; i++) {
    for (unsigned j = 0; j < COLUMNS; j++) {
      target[j][i] = source[i][j];
    }
  }
  for (unsigned j = 0; j < COLUMNS; j++) {
    for (unsigned i = 0; i < ROWS; i++) {
      errors += target[j][i] != (int32_t)(i * 1000 + j) - 5000;
    }
  }

  // In place, 16-bit elements
  for (unsigned i = 0; i < SQUARE; i++) {
    for (unsigned j = 0; j < SQUARE; j++) {
      square[i][j] = (uint16_t)(0x8000 + i * 16 + j);
    }
  }
  for (unsigned i = 0; i < SQUARE; i++) {
    for (unsigned j = i + 1; j < SQUARE; j++) {
      uint16_t swap = square[i][j];
      square[i][j] = square[j][i];
      square[j][i] = swap;
    }
  }
  for (unsigned i = 0; i < SQUARE; i++) {
    for (unsigned j = 0; j < SQUARE; j++) {
      errors += square[i][j] != (uint16_t)(0x8000 + j * 16 + i);
    }
  }
  return errors;
}
