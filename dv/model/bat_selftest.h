#ifndef BAT_SELFTEST_H
#define BAT_SELFTEST_H

#ifdef __cplusplus
extern "C" {
#endif

int bm_selftest(const char *cases_dir, const char *generated_dir);

#ifdef __cplusplus
}
#endif

#endif
