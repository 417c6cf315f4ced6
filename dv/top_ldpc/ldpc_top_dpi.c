#include <stdint.h>
#include <stdio.h>

#include "abj_model_fe.h"

/* Copies a file into the shared memory model and returns its length, or -1. */
int ldpc_top_load(const char *path, int64_t addr) {
  FILE *file = fopen(path, "rb");
  int count = 0;
  int c;
  if (file == NULL) return -1;
  while ((c = fgetc(file)) != EOF) abj_mem_write8(addr + count++, c);
  fclose(file);
  return count;
}
