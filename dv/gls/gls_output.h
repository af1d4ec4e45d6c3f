/* Output files of the gate-level vector generators */
#ifndef GLS_OUTPUT_H
#define GLS_OUTPUT_H

#include <stdio.h>
#include <stdlib.h>

/* Opens FOLDER/NAME for writing, or stops the generator */
static inline FILE *open_output(const char *folder, const char *name) {
  char path[4096];
  FILE *file;
  snprintf(path, sizeof path, "%s/%s", folder, name);
  file = fopen(path, "w");
  if (file == NULL) {
    perror(path);
    exit(1);
  }
  return file;
}

#endif
