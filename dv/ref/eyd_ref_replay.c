/* ==========================================================================
 * eyd_ref_replay.c : replay a reference model trace
 * ========================================================================== */

#include "eyd_ref.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* ==========================================================================
 * Parsing
 * ========================================================================== */

static int words(const char *text, uint32_t *w, int n) {
  if (!text || !strcmp(text, "-")) return 0;
  if ((int)strlen(text) != 8 * n) return -1;
  for (int i = 0; i < n; i++) {
    char part[9];
    memcpy(part, text + 8 * i, 8);
    part[8] = 0;
    w[i] = (uint32_t)strtoul(part, NULL, 16);
  }
  return 1;
}

/* ==========================================================================
 * Replay
 * ========================================================================== */

int main(int argc, char **argv) {
  if (argc != 2) {
    fprintf(stderr, "usage: %s TRACE\n", argv[0]);
    return 2;
  }
  FILE *in = fopen(argv[1], "r");
  if (!in) {
    perror(argv[1]);
    return 2;
  }
  static char text[4096];
  long number = 0;
  while (fgets(text, sizeof text, in)) {
    char *field[12] = {0};
    int count = 0;
    number++;
    for (char *tok = strtok(text, " \n"); tok && count < 12; tok = strtok(NULL, " \n"))
      field[count++] = tok;
    if (!count) continue;
    uint32_t a[16], b[16];
    int rc = 0;
    const char *kind = field[0];

    if (!strcmp(kind, "init")) {
      eyd_ref_init(atoi(field[1]));
    } else if (!strcmp(kind, "reset")) {
      eyd_ref_reset();
    } else if (!strcmp(kind, "request")) {
      words(field[2], a, 8);
      int has = words(field[3], b, 16);
      rc = eyd_ref_request(atoi(field[1]), a, has ? b : NULL);
    } else if (!strcmp(kind, "beat")) {
      words(field[2], a, 8);
      rc = eyd_ref_dma_beat(atoi(field[1]), a);
    } else if (!strcmp(kind, "response")) {
      words(field[3], a, 8);
      int has = words(field[4], b, 16);
      rc = eyd_ref_response(atoi(field[1]), atoi(field[2]), a, has ? b : NULL);
    } else if (!strcmp(kind, "memory")) {
      int has = words(field[5], b, 16);
      rc = eyd_ref_memory(atoi(field[1]), atoi(field[2]), strtoull(field[3], NULL, 16),
                          atoi(field[4]), has ? b : NULL);
    } else if (!strcmp(kind, "config")) {
      rc = eyd_ref_config(atoi(field[1]), atoi(field[2]), strtoull(field[3], NULL, 16));
    } else if (!strcmp(kind, "final")) {
      rc = eyd_ref_final();
    } else if (!strcmp(kind, "maint")) {
      rc = eyd_ref_maint(atoi(field[1]), strtoull(field[2], NULL, 16), strtoull(field[3], NULL, 16),
                         atoi(field[4]), atoi(field[5]));
    } else if (!strcmp(kind, "maint_done")) {
      rc = eyd_ref_maint_done();
    } else if (!strcmp(kind, "dir_check")) {
      rc = eyd_ref_dir_check(strtoull(field[1], NULL, 16), atoi(field[2]), atoi(field[3]),
                             atoi(field[4]), atoi(field[5]), atoi(field[6]), atoi(field[7]));
    } else {
      fprintf(stderr, "line %ld: unknown call %s\n", number, kind);
      return 2;
    }
    if (rc) {
      printf("line %ld: %s: %s\n", number, kind, eyd_ref_error());
      return 1;
    }
  }
  long requests, checks, max_hyps, dropped;
  eyd_ref_stats(&requests, &checks, &max_hyps, &dropped);
  printf("replayed %ld calls: %ld requests, %ld checks, at most %ld orders, %ld dropped\n", number,
         requests, checks, max_hyps, dropped);
  return dropped ? 1 : 0;
}
