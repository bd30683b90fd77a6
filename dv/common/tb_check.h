// Failure counting and the closing line shared by every C++ testbench.
#pragma once

#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <set>
#include <string>
#include <vector>

#if defined(VM_COVERAGE) && VM_COVERAGE
#include "verilated.h"
#include "verilated_cov.h"
#endif

namespace tb {

inline int& failures() {
  static int count = 0;
  return count;
}

// NAMED CASES
// A test split into cases prints one line per case, "PASS test:case" or "FAIL test:case", and
// carries on after a failed case. dv/run_tests.sh matches the failed ones against
// dv/known_issues.txt. Checks that fail outside every case count against the case "frame".
// A top-level bench raises Verilator's error limit and hooks its error count in here, so an
// RTL assertion that fires inside a case fails that case instead of stopping the run.
struct CaseBook {
  std::string test;
  std::string current;
  bool open = false;
  int failures_at_open = 0;
  long errors_at_open = 0;
  std::vector<std::string> planned;
  std::set<std::string> reported;
  int failed = 0;
  int frame_failures = 0;
  long case_errors = 0;  // RTL assertion failures charged to cases
  std::function<long()> assertion_errors;
};

inline CaseBook& cases() {
  static CaseBook book;
  return book;
}

// STOP AT THE FIRST FAILURE
// With DHK_STOP_AT_FAILURE set, the first failed check or case ends the run with a FAIL verdict.
// The mutant rows use it, because a killed row needs no more of its test. A failed case still
// prints its own line first, so that dv/run_tests.sh can match it against dv/known_issues.txt.
inline bool stop_at_failure() {
  static const bool stop = std::getenv("DHK_STOP_AT_FAILURE") != nullptr;
  return stop;
}

inline void stop_run() {
  std::printf("stopped at the first failure\nFAIL\n");
  std::fflush(stdout);
  std::fflush(stderr);
  std::_Exit(1);
}

inline void end_case();

inline void fail(const char* file, int line, const char* fmt, ...) {
  int shown = failures() - (cases().open ? cases().failures_at_open : 0);
  if (shown < 20) {
    std::fprintf(stderr, "%s:%d: ", file, line);
    va_list args;
    va_start(args, fmt);
    std::vfprintf(stderr, fmt, args);
    va_end(args);
    std::fputc('\n', stderr);
  }
  ++failures();
  if (!cases().test.empty() && !cases().open) ++cases().frame_failures;
  if (!stop_at_failure()) return;
  end_case();
  stop_run();
}

// A coverage build writes its counts where make coverage asks for them.
inline void write_coverage() {
#if defined(VM_COVERAGE) && VM_COVERAGE
  if (const char* path = std::getenv("DHK_COVERAGE_FILE")) {
    Verilated::threadContextp()->coveragep()->write(path);
  }
#endif
}

inline long assertion_errors() { return cases().assertion_errors ? cases().assertion_errors() : 0; }

// FORCED FAULTS
// A case that forces a fault into the engine can make the assertions that watch the disturbed
// schedule fire until the engine has stopped the job. The case marks the start of that window
// and closes it here. The failures inside it are printed and counted apart, and every
// assertion after it fails the case as usual.
inline long excuse_assertions_since(long mark, const char* what) {
  long excused = assertion_errors() - mark;
  CaseBook& book = cases();
  if (book.open) book.errors_at_open += excused;
  book.case_errors += excused;
  std::printf("%s: %ld RTL assertion failures between the forced fault and the stop, excused\n", what, excused);
  return excused;
}

// Names the cases that must report, so a run that stops early fails the ones it never reached.
inline void plan_cases(const std::string& test, const std::vector<std::string>& names) {
  cases().test = test;
  cases().planned.insert(cases().planned.end(), names.begin(), names.end());
}

inline void end_case() {
  CaseBook& book = cases();
  if (!book.open) return;
  long errors = assertion_errors() - book.errors_at_open;
  book.case_errors += errors;
  bool passed = failures() == book.failures_at_open && errors == 0;
  if (errors != 0) std::printf("%s:%s: %ld RTL assertion failures\n", book.test.c_str(), book.current.c_str(), errors);
  std::printf("%s %s:%s\n", passed ? "PASS" : "FAIL", book.test.c_str(), book.current.c_str());
  std::fflush(stdout);
  if (!passed) ++book.failed;
  book.reported.insert(book.current);
  book.open = false;
  if (!passed && stop_at_failure()) stop_run();
}

inline void begin_case(const std::string& test, const std::string& name) {
  end_case();
  CaseBook& book = cases();
  book.test = test;
  book.current = name;
  book.open = true;
  book.failures_at_open = failures();
  book.errors_at_open = assertion_errors();
  std::printf("case %s:%s\n", test.c_str(), name.c_str());
}

// Prints the verdict line that dv/run_tests.sh reads and returns the exit code.
inline int finish(const char* name, long checks) {
  write_coverage();
  CaseBook& book = cases();
  end_case();
  long stray_errors = assertion_errors() - book.case_errors;
  if (stray_errors != 0) std::printf("%s: %ld RTL assertion failures outside every case\n", name, stray_errors);
  if (!book.test.empty()) {
    if (book.frame_failures != 0 || stray_errors != 0) {
      std::printf("FAIL %s:frame\n", book.test.c_str());
      ++book.failed;
    }
    for (const auto& planned : book.planned) {
      if (book.reported.count(planned)) continue;
      std::printf("%s:%s: not run\nFAIL %s:%s\n", book.test.c_str(), planned.c_str(), book.test.c_str(),
                  planned.c_str());
      ++book.failed;
    }
  }
  if (checks == 0) {
    std::printf("%s: no checks ran\nFAIL\n", name);
    return 1;
  }
  if (failures() != 0 || book.failed != 0 || stray_errors != 0) {
    std::printf("%s: %d of %ld checks failed, %d cases failed\nFAIL\n", name, failures(), checks, book.failed);
    return 1;
  }
  std::printf("%s: %ld checks\nPASS\n", name, checks);
  return 0;
}

}  // namespace tb

#define TB_CHECK(cond, ...)                        \
  do {                                             \
    ++tb_checks;                                   \
    if (!(cond)) tb::fail(__FILE__, __LINE__, __VA_ARGS__); \
  } while (0)
