#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

void tb_coef_file(const char *name);
int tb_coef_lookup(int phases, int fsw_khz, int vin_mv, int vout_mv, int *rate, int *coef);

#ifdef __cplusplus
}
#endif

#define CASE_PATH "dv/tests/cases/comp_coef.txt"

/* The repository root comes from AG_ROOT, or else from where this file was compiled. */
static void case_path(char *path, size_t size) {
  const char *root = getenv("AG_ROOT");
  if (root && root[0]) {
    snprintf(path, size, "%s/%s", root, CASE_PATH);
    return;
  }
  snprintf(path, size, "%s", __FILE__);
  char *cut = strstr(path, "/dv/c/");
  if (cut) {
    snprintf(cut, size - (size_t)(cut - path), "/%s", CASE_PATH);
  } else {
    snprintf(path, size, "%s", CASE_PATH);
  }
}

/* COMPENSATOR CASES */
static char coef_override[1024];

/* An empty name goes back to the project's case file. */
void tb_coef_file(const char *name) { snprintf(coef_override, sizeof(coef_override), "%s", name); }

/* One line per operating point: phases fsw_khz vin_mv vout_mv rate_log2, then b0 b1 b2 b3 a1 a2 a3
   as 24-bit hex register values, then design figures that are not read here. The first line that
   matches wins. */
int tb_coef_lookup(int phases, int fsw_khz, int vin_mv, int vout_mv, int *rate, int *coef) {
  char path[1024];
  char line[512];
  if (coef_override[0])
    snprintf(path, sizeof(path), "%s", coef_override);
  else
    case_path(path, sizeof(path));
  FILE *file = fopen(path, "r");
  if (!file) {
    fprintf(stderr, "tb_coef_lookup: cannot open %s\n", path);
    return -1;
  }

  int found = -1;
  while (found != 0 && fgets(line, sizeof(line), file)) {
    int key[5];
    unsigned value[7];
    if (line[0] == '#') continue;
    int count = sscanf(line, "%d %d %d %d %d %x %x %x %x %x %x %x", &key[0], &key[1], &key[2],
                       &key[3], &key[4], &value[0], &value[1], &value[2], &value[3], &value[4],
                       &value[5], &value[6]);
    if (count != 12) continue;
    if (key[0] != phases || key[1] != fsw_khz || key[2] != vin_mv || key[3] != vout_mv) continue;
    *rate = key[4];
    for (int i = 0; i < 7; i++) coef[i] = (int)((value[i] & 0xffffffu) ^ 0x800000u) - 0x800000;
    found = 0;
  }
  fclose(file);
  return found;
}
