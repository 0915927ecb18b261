// ita_tb_main: simulation loop of the top-level testbench built with tracing (ITA_WAVES=1,
// make sim WAVES=1, make test WAVES=1); the build without tracing uses Verilator's --main.
// Verilator ignores $dumpoff and $dumpon, so the window of the waveform is kept here: the
// testbench calls ita_wave_open() when the window starts and ita_wave_close() when it ends
// (ita_tb_top), and every time step in between is written to the FST file after its eval().
// The file is closed, so that it can be read, at the window's end and when the run ends
// before it: at $finish, at a failing test's exit (ita_tb_exit, here instead of
// dv/env/ita_tb_exit.c) and at the run's time limits (SIGXCPU from the CPU-time limit,
// SIGTERM from the wall-clock one).
#include <csignal>
#include <cstdio>
#include <memory>
#include <unistd.h>

#include "Vita_tb_top.h"
#include "verilated.h"
#include "verilated_fst_c.h"

namespace {

Vita_tb_top* g_top = nullptr;
std::unique_ptr<VerilatedFstC> g_wave;
bool g_wave_end = false;              // the window ends after this time step's dump
volatile std::sig_atomic_t g_signal;  // a time limit's signal, handled between time steps

void wave_close() {
  if (g_wave) g_wave->close();
  g_wave.reset();
}

// The loop closes the file after the current time step and ends the run by the same signal
// (the run scripts read the limit from the exit status). SIGALRM ends a run whose time step
// does not end within ten seconds; a repeated SIGXCPU (sent every second) is ignored.
void on_limit(int sig) {
  if (g_signal != 0) return;
  g_signal = sig;
  alarm(10);
}

}  // namespace

extern "C" {

// Opens the waveform file (once in a run) and traces every level of the testbench.
void ita_wave_open(const char* file) {
  if (g_wave || g_wave_end) return;
  g_wave.reset(new VerilatedFstC);
  g_top->trace(g_wave.get(), 99);
  g_wave->open(file);
}

// Ends the window: the current time step is still written, then the file is closed.
void ita_wave_close() { g_wave_end = true; }

// The exit of a failing test (see dv/env/ita_tb_exit.c), with the waveform closed first.
void ita_tb_exit(int code) {
  wave_close();
  std::fflush(stdout);
  std::fflush(stderr);
  _exit(code);
}
}

int main(int argc, char** argv) {
  const std::unique_ptr<VerilatedContext> contextp{new VerilatedContext};
  contextp->traceEverOn(true);
  contextp->threads(1);
  contextp->commandArgs(argc, argv);
  const std::unique_ptr<Vita_tb_top> topp{new Vita_tb_top{contextp.get(), ""}};
  g_top = topp.get();
  std::signal(SIGXCPU, on_limit);
  std::signal(SIGTERM, on_limit);
  while (!contextp->gotFinish()) {
    topp->eval();
    if (g_wave) {
      g_wave->dump(contextp->time());
      if (g_wave_end) wave_close();
    }
    if (g_signal != 0) {
      wave_close();
      std::fflush(stdout);
      std::signal(g_signal, SIG_DFL);
      std::raise(g_signal);
    }
    if (!topp->eventsPending()) break;
    contextp->time(topp->nextTimeSlot());
  }
  topp->final();
  wave_close();
#if VM_COVERAGE
  contextp->coveragep()->write();
#endif
  contextp->statsPrintSummary();
  return 0;
}
