#include <time.h>

namespace {

double process_seconds() {
  timespec now;
  clock_gettime(CLOCK_PROCESS_CPUTIME_ID, &now);
  return static_cast<double>(now.tv_sec) + static_cast<double>(now.tv_nsec) * 1e-9;
}

// taken when the simulator loads this file, ahead of time zero
const double load_time = process_seconds();

}  // namespace

// processor time of the simulation process since this file was loaded, in seconds
extern "C" double tb_process_time() { return process_seconds() - load_time; }
