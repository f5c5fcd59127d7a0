// Top-level test runner

#include <poll.h>
#include <signal.h>
#include <sys/wait.h>
#include <unistd.h>

#include <algorithm>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <exception>
#include <string>
#include <vector>

#include "harness.h"
#include "tests.h"
#include "verilated.h"

namespace {

using tb::TestCase;

struct Arguments {
  std::string test;
  uint64_t seed = 1;
  int jobs = 1;
  int adc_phase = -1;
  bool verbose = false;
  bool zero_init = false;
  bool no_assert = false;
  bool list = false;
  double timeout_seconds = 900.0;
  std::vector<std::string> plusargs;
};

void usage() {
  std::printf(
      "usage: cg_tb [--jobs N] [--phase P] [--timeout S] [--verbose] [--zero-init] [--no-assert] TEST|all [SEED]\n"
      "       cg_tb --list\n"
      "--zero-init and --no-assert are for diagnosis only; a run with them is not a pass\n");
}

const TestCase *find_test(const std::string &name) {
  for (const TestCase &test : tb::test_table()) {
    if (name == test.name) return &test;
  }
  return nullptr;
}

// Run one test in this process; true on pass
bool run_one(const TestCase &test, const Arguments &args) {
  tb::Options options;
  options.test = test.name;
  options.seed = args.seed;
  options.watchdog_cycles = test.watchdog_cycles;
  options.adc_phase = args.adc_phase;
  options.verbose = args.verbose;
  options.rand_reset = args.zero_init ? 0 : 2;
  options.assertions = !args.no_assert;
  options.plusargs = args.plusargs;

  std::printf("[%s] start, seed %llu\n", test.name, static_cast<unsigned long long>(args.seed));
  std::fflush(stdout);
  tb::Harness h(options);
  bool aborted = false;
  try {
    h.power_on();
    test.run(h);
    h.finish();
  } catch (const tb::TestAbort &abort) {
    h.error("aborted: %s", abort.what());
    aborted = true;
  } catch (const std::exception &failure) {
    h.error("exception: %s", failure.what());
    aborted = true;
  }

  const double seconds = h.wall_seconds();
  const bool pass = h.errors() == 0 && !aborted;
  std::printf("[%s] %s: %d errors, %llu core cycles, %llu dumps compared, %.1f s, %.0f core cycles/s\n",
              test.name, pass ? "PASS" : "FAIL", h.errors(), static_cast<unsigned long long>(h.cycle()),
              static_cast<unsigned long long>(h.dumps_matched_total()), seconds,
              seconds > 0 ? static_cast<double>(h.cycle()) / seconds : 0.0);
  std::fflush(stdout);
  return pass;
}

struct Child {
  const TestCase *test = nullptr;
  pid_t pid = -1;
  int fd = -1;
  std::string output;
  std::chrono::steady_clock::time_point start;
};

// Run tests as separate processes, at most jobs at a time
int run_parallel(const std::vector<const TestCase *> &tests, const Arguments &args) {
  int passed = 0;
  int failed = 0;
  size_t next = 0;
  std::vector<Child> running;

  while (next < tests.size() || !running.empty()) {
    // Start tests up to the job limit
    while (next < tests.size() && static_cast<int>(running.size()) < args.jobs) {
      int pipe_fds[2];
      if (pipe(pipe_fds) != 0) {
        std::perror("pipe");
        return 2;
      }
      std::fflush(stdout);
      const pid_t pid = fork();
      if (pid == 0) {
        close(pipe_fds[0]);
        dup2(pipe_fds[1], STDOUT_FILENO);
        dup2(pipe_fds[1], STDERR_FILENO);
        close(pipe_fds[1]);
        const bool pass = run_one(*tests[next], args);
        std::fflush(stdout);
        _exit(pass ? 0 : 1);
      }
      close(pipe_fds[1]);
      Child child;
      child.test = tests[next];
      child.pid = pid;
      child.fd = pipe_fds[0];
      child.start = std::chrono::steady_clock::now();
      running.push_back(child);
      std::printf("started %s\n", tests[next]->name);
      std::fflush(stdout);
      ++next;
    }

    // Collect output
    std::vector<pollfd> fds;
    for (const Child &child : running) fds.push_back(pollfd{child.fd, POLLIN, 0});
    poll(fds.data(), fds.size(), 1000);
    for (size_t n = 0; n < running.size(); ++n) {
      if (!(fds[n].revents & (POLLIN | POLLHUP))) continue;
      char buffer[4096];
      const ssize_t count = read(running[n].fd, buffer, sizeof buffer);
      if (count > 0) running[n].output.append(buffer, static_cast<size_t>(count));
      if (count <= 0) running[n].fd = -running[n].fd - 1;
    }

    // Reap finished or overdue tests
    for (size_t n = 0; n < running.size();) {
      Child &child = running[n];
      const double elapsed =
          std::chrono::duration<double>(std::chrono::steady_clock::now() - child.start).count();
      bool timed_out = false;
      if (child.fd >= 0 && elapsed > args.timeout_seconds) {
        kill(child.pid, SIGKILL);
        timed_out = true;
      }
      if (child.fd >= 0 && !timed_out) {
        ++n;
        continue;
      }
      int status = 0;
      waitpid(child.pid, &status, 0);
      if (child.fd >= 0) close(child.fd);
      if (child.fd < 0) close(-child.fd - 1);
      const bool pass = !timed_out && WIFEXITED(status) && WEXITSTATUS(status) == 0;
      std::fputs(child.output.c_str(), stdout);
      if (timed_out) std::printf("[%s] FAIL: killed after %.0f s\n", child.test->name, elapsed);
      else if (WIFSIGNALED(status)) std::printf("[%s] FAIL: killed by signal %d\n", child.test->name, WTERMSIG(status));
      std::printf("finished %s: %s\n", child.test->name, pass ? "PASS" : "FAIL");
      std::fflush(stdout);
      (pass ? passed : failed)++;
      running.erase(running.begin() + static_cast<long>(n));
    }
  }

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  Arguments args;
  std::vector<std::string> positional;
  for (int n = 1; n < argc; ++n) {
    const std::string arg = argv[n];
    if (arg == "--list") args.list = true;
    else if (arg == "--verbose") args.verbose = true;
    else if (arg == "--zero-init") args.zero_init = true;
    else if (arg == "--no-assert") args.no_assert = true;
    else if (arg == "--jobs" && n + 1 < argc) args.jobs = std::max(1, std::atoi(argv[++n]));
    else if (arg == "--phase" && n + 1 < argc) args.adc_phase = std::atoi(argv[++n]);
    else if (arg == "--timeout" && n + 1 < argc) args.timeout_seconds = std::atof(argv[++n]);
    else if (arg.rfind("+", 0) == 0) args.plusargs.push_back(arg);
    else if (arg.rfind("-", 0) == 0) {
      usage();
      return 2;
    } else positional.push_back(arg);
  }

  if (args.list) {
    for (const TestCase &test : tb::test_table()) {
      std::printf("%s %llu %s\n", test.name, static_cast<unsigned long long>(test.watchdog_cycles),
                  test.build == tb::Build::kFast ? "fast" : "default");
    }
    return 0;
  }
  if (positional.empty() || positional.size() > 2) {
    usage();
    return 2;
  }
  args.test = positional[0];
  if (positional.size() == 2) args.seed = std::strtoull(positional[1].c_str(), nullptr, 0);

  // Run every test, each in its own process
  if (args.test == "all") {
    // Start the longest tests first to shorten the whole run
    std::vector<const TestCase *> tests;
    for (const TestCase &test : tb::test_table()) tests.push_back(&test);
    std::stable_sort(tests.begin(), tests.end(), [](const TestCase *a, const TestCase *b) {
      return a->watchdog_cycles > b->watchdog_cycles;
    });
    return run_parallel(tests, args);
  }

  // Run one test here
  const TestCase *test = find_test(args.test);
  if (!test) {
    std::printf("unknown test %s\n", args.test.c_str());
    std::printf("0 passed, 1 failed\n");
    return 2;
  }
  const bool pass = run_one(*test, args);
  std::printf("%d passed, %d failed\n", pass ? 1 : 0, pass ? 0 : 1);
  return pass ? 0 : 1;
}
