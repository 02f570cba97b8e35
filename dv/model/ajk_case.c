#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ajk_model.h"

/* Case file lines: "write ADDR DATA" (hex), "expect_error N", "qubits N",
 * "columns N", "prob GROUP P" and "logical COL COL ...". '#' starts a comment. */
int ajk_case_load(const char *path, ajk_case_t *c) {
  FILE *file = fopen(path, "r");
  char line[8192];
  int number = 0;

  memset(c, 0, sizeof(*c));
  if (file == NULL) {
    fprintf(stderr, "ajk_case_load: cannot open %s\n", path);
    return -1;
  }
  while (fgets(line, sizeof(line), file) != NULL) {
    char *cursor = line, *end;
    char word[32];
    int used;
    number++;
    char *hash = strchr(line, '#');
    if (hash) *hash = '\0';
    if (sscanf(cursor, "%31s%n", word, &used) != 1) continue;
    cursor += used;

    if (strcmp(word, "write") == 0) {
      unsigned addr, data;
      if (c->writes >= AJK_CASE_MAX_WRITES || sscanf(cursor, "%x %x", &addr, &data) != 2) goto bad;
      c->write_addr[c->writes] = addr;
      c->write_data[c->writes++] = data;
    } else if (strcmp(word, "expect_error") == 0) {
      if (sscanf(cursor, "%d", &c->expect_error) != 1) goto bad;
    } else if (strcmp(word, "qubits") == 0) {
      if (sscanf(cursor, "%d", &c->qubits) != 1) goto bad;
    } else if (strcmp(word, "columns") == 0) {
      if (sscanf(cursor, "%d", &c->columns) != 1) goto bad;
    } else if (strcmp(word, "prob") == 0) {
      int group;
      double p;
      if (sscanf(cursor, "%d %lf", &group, &p) != 2 || group < 0 || group >= AJK_M_MAX_COLS) goto bad;
      c->prob[group] = p;
    } else if (strcmp(word, "logical") == 0) {
      if (c->logicals >= AJK_CASE_MAX_LOGICAL) goto bad;
      uint8_t *op = c->logical[c->logicals++];
      for (;;) {
        long column = strtol(cursor, &end, 10);
        if (end == cursor) break;
        if (column < 0 || column >= AJK_M_MAX_COLUMNS) goto bad;
        op[column] = 1;
        cursor = end;
      }
    } else {
      goto bad;
    }
  }
  fclose(file);
  return 0;

bad:
  fprintf(stderr, "ajk_case_load: %s:%d does not parse\n", path, number);
  fclose(file);
  return -1;
}

int ajk_case_apply(const ajk_case_t *c, ajk_model_t *m) {
  for (int i = 0; i < c->writes; i++) ajk_model_reg_write(m, c->write_addr[i], c->write_data[i], 0xF, 1);
  return m->enabled ? 0 : ajk_model_commit(m);
}

int ajk_case_logical_failure(const ajk_case_t *c, const uint8_t *error, const uint8_t *correction) {
  for (int op = 0; op < c->logicals; op++) {
    int parity = 0;
    for (int col = 0; col < AJK_M_MAX_COLUMNS; col++)
      parity ^= c->logical[op][col] & ((error[col] ^ correction[col]) & 1);
    if (parity) return 1;
  }
  return 0;
}
