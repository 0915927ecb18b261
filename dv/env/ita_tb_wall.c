/* ita_tb_wall: the host's monotonic clock in milliseconds, for the progress lines of long
 * top-level runs (a simulation has no wall-clock time of its own). */
#include <time.h>

#ifdef __cplusplus
extern "C" {
#endif

long long ita_tb_wall_ms(void) {
  struct timespec now;
  clock_gettime(CLOCK_MONOTONIC, &now);
  return (long long)now.tv_sec * 1000LL + now.tv_nsec / 1000000LL;
}

#ifdef __cplusplus
}
#endif
