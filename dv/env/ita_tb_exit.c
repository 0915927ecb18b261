/* ita_tb_exit: ends the simulation with a non-zero exit code right after a test's FAIL line,
 * so that the FAIL line stays the last line of the output. */
#include <stdio.h>
#include <unistd.h>

#ifdef __cplusplus
extern "C" {
#endif

void ita_tb_exit(int code) {
  fflush(stdout);
  fflush(stderr);
  _exit(code);
}

#ifdef __cplusplus
}
#endif
