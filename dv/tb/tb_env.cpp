// =============================================================================
// tb_env.cpp : clock, reset, watchdog, seed and test registry
// =============================================================================

#include "tb_env.h"

#include <unistd.h>

#include <algorithm>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <map>
#include <sys/stat.h>

namespace tmb_tb {

// =============================================================================
// Registry
// =============================================================================

static std::map<std::string, TestFunction>& registry() {
  static std::map<std::string, TestFunction> tests;
  return tests;
}

TestRegistrar::TestRegistrar(const char* name, TestFunction function) {
  registry()[name] = std::move(function);
}

std::vector<std::string> test_names() {
  std::vector<std::string> names;
  for (const auto& entry : registry()) names.push_back(entry.first);
  return names;
}

bool run_registered(const std::string& name, TbEnv& env) {
  auto found = registry().find(name);
  if (found == registry().end()) return false;
  found->second(env);
  return true;
}

// =============================================================================
// Construction
// =============================================================================

TbEnv::TbEnv(int argc, char** argv) {
  for (int i = 1; i < argc; i++) args_.emplace_back(argv[i]);
  test_name_ = plusarg("test", "");
  seed_ = static_cast<uint64_t>(plusarg_int("seed", 1));
  watchdog_ = static_cast<uint64_t>(plusarg_int("watchdog", 2000000));
  rng_.seed(seed_);

  // Random initial state of every flop and RAM, seeded from +seed=
  context_ = std::make_unique<VerilatedContext>();
  context_->commandArgs(argc, argv);
  context_->randReset(2);
  if (!has_plusarg("verilator+seed+")) context_->randSeed(static_cast<int>(seed_ % 0x7fffffff) + 1);
  context_->fatalOnError(false);
  context_->errorLimit(1000);
  top_ = std::make_unique<Vtmb_top>(context_.get(), "tmb_top");

  // Quiet inputs
  Vtmb_top& d = *top_;
  d.clk = 0;
  d.xgmii_rxd = 0x0707070707070707ull;
  d.xgmii_rxc = 0xff;
  d.ord_req_tvalid = 0;
  d.ord_fld_tvalid = 0;
  d.ord_dec_tvalid = 0;
  d.rxp_tready = 0;
  d.htx_tvalid = 0;
  d.hrx_tready = 0;
  d.psel = 0;
  d.penable = 0;
  d.pwrite = 0;
  d.paddr = 0;
  d.pwdata = 0;

  // Power-up with rst_n high for a few clocks, so the reset synchronizer
  // holds ones, then a real falling edge of rst_n. Verilator acts on an
  // asynchronous reset only at an edge, and a synchronizer that starts at a
  // random 0 would give none. Assertions are off until that edge because
  // the random state runs unreset before it.
  context_->assertOn(false);
  d.rst_n = 1;
  d.eval();
  for (unsigned n = 0; n < POWER_UP_CYCLES; n++) {
    d.clk = 1;
    d.eval();
    d.clk = 0;
    d.eval();
  }
  d.rst_n = 0;
  d.eval();
  context_->errorCount(0);
  context_->gotError(false);
  context_->gotFinish(false);
  context_->assertOn(true);
}

TbEnv::~TbEnv() {
  if (top_) top_->final();
}

// =============================================================================
// Time
// =============================================================================

void TbEnv::step(uint64_t cycles) {
  for (uint64_t n = 0; n < cycles; n++) {
    Vtmb_top& d = *top_;

    // Drive phase
    d.rst_n = reset_asserted_ ? 0 : 1;
    for (Agent* agent : agents_) agent->drive(*this);
    for (size_t i = 0; i < drive_hooks_.size(); i++) drive_hooks_[i].function();
    d.clk = 0;
    d.eval();

    // Sample phase
    for (Agent* agent : agents_) agent->sample(*this);
    for (size_t i = 0; i < sample_hooks_.size(); i++) sample_hooks_[i].function();

    // Rising edge
    d.clk = 1;
    d.eval();
    context_->timeInc(1);
    cycle_++;
    half_cycle_checks();
  }
}

void TbEnv::half_cycle_checks() {
  if (context_->errorCount() > 0 || context_->gotError()) {
    context_->gotError(false);
    if (!finishing_) {
      fail("assertion or $error in the RTL in cycle " + std::to_string(cycle_ - 1) +
           (reset_asserted_ ? " with rst_n low" : "") + " (see log)");
    }
  }
  if (context_->gotFinish() && !finishing_) fail("$finish or $stop in the RTL");
  if (cycle_ >= watchdog_ && !finishing_) {
    fail("watchdog: test still running after " + std::to_string(watchdog_) + " cycles");
  }
}

void TbEnv::wait_until(const std::function<bool()>& condition, uint64_t limit,
                       const std::string& what) {
  uint64_t deadline = cycle_ + limit;
  while (!condition()) {
    if (cycle_ >= deadline) {
      fail("timeout after " + std::to_string(limit) + " cycles waiting for " + what);
    }
    step();
  }
}

void TbEnv::reset(unsigned cycles) {
  set_reset(true);
  step(cycles);
  set_reset(false);
}

// =============================================================================
// Random numbers
// =============================================================================

uint64_t TbEnv::random(uint64_t low, uint64_t high) {
  std::uniform_int_distribution<uint64_t> pick(low, high);
  return pick(rng_);
}

bool TbEnv::chance(double probability) {
  if (probability <= 0.0) return false;
  if (probability >= 1.0) return true;
  std::uniform_real_distribution<double> pick(0.0, 1.0);
  return pick(rng_) < probability;
}

// =============================================================================
// Plusargs
// =============================================================================

bool TbEnv::has_plusarg(const std::string& name) const {
  for (const std::string& arg : args_) {
    if (arg.rfind("+" + name, 0) == 0) return true;
  }
  return false;
}

std::string TbEnv::plusarg(const std::string& name, const std::string& fallback) const {
  std::string prefix = "+" + name + "=";
  for (const std::string& arg : args_) {
    if (arg.rfind(prefix, 0) == 0) return arg.substr(prefix.size());
  }
  return fallback;
}

int64_t TbEnv::plusarg_int(const std::string& name, int64_t fallback) const {
  std::string text = plusarg(name, "");
  if (text.empty()) return fallback;
  return static_cast<int64_t>(std::stoll(text, nullptr, 0));
}

// =============================================================================
// Hooks
// =============================================================================

void TbEnv::remove_agent(Agent* agent) {
  agents_.erase(std::remove(agents_.begin(), agents_.end(), agent), agents_.end());
}

int TbEnv::on_drive(std::function<void()> hook) {
  drive_hooks_.push_back({next_hook_, std::move(hook)});
  return next_hook_++;
}

int TbEnv::on_sample(std::function<void()> hook) {
  sample_hooks_.push_back({next_hook_, std::move(hook)});
  return next_hook_++;
}

void TbEnv::remove_hook(int id) {
  auto match = [id](const Hook& hook) { return hook.id == id; };
  drive_hooks_.erase(std::remove_if(drive_hooks_.begin(), drive_hooks_.end(), match),
                     drive_hooks_.end());
  sample_hooks_.erase(std::remove_if(sample_hooks_.begin(), sample_hooks_.end(), match),
                      sample_hooks_.end());
}

// =============================================================================
// Reporting
// =============================================================================

void TbEnv::fail(const std::string& reason) {
  std::printf("FATAL @%llu: %s\n", static_cast<unsigned long long>(cycle_), reason.c_str());
  std::fflush(stdout);
  throw TbFailure(reason);
}

void TbEnv::error(const std::string& reason) {
  std::printf("ERROR @%llu: %s\n", static_cast<unsigned long long>(cycle_), reason.c_str());
  if (error_count_ == 0) first_error_ = reason;
  error_count_++;
  if (error_count_ >= 50 && !finishing_) fail("too many errors, first: " + first_error_);
}

std::string text(const char* pattern, ...) {
  va_list args;
  va_start(args, pattern);
  va_list again;
  va_copy(again, args);
  int         length = std::vsnprintf(nullptr, 0, pattern, args);
  std::string out(size_t(length > 0 ? length : 0), '\0');
  if (length > 0) std::vsnprintf(out.data(), out.size() + 1, pattern, again);
  va_end(again);
  va_end(args);
  return out;
}

void TbEnv::note(const char* format, ...) {
  std::printf("@%llu: ", static_cast<unsigned long long>(cycle_));
  va_list args;
  va_start(args, format);
  std::vprintf(format, args);
  va_end(args);
  std::printf("\n");
}

void TbEnv::target(const std::string& name, double value, double limit, const std::string& unit,
                   bool at_most, const std::string& make_target) {
  auto text = [](double number) {
    char buffer[64];
    if (std::fabs(number - std::round(number)) < 1e-9) {
      std::snprintf(buffer, sizeof buffer, "%.0f", number);
    } else {
      std::snprintf(buffer, sizeof buffer, "%.2f", number);
    }
    return std::string(buffer);
  };
  std::printf("target %s: %s %s (limit %s%s) [make %s]\n", name.c_str(), text(value).c_str(),
              unit.c_str(), at_most ? "" : ">= ", text(limit).c_str(), make_target.c_str());
  bool met = at_most ? (value <= limit) : (value >= limit);
  if (!met) error("target " + name + " missed: " + text(value) + " " + unit);
}

// =============================================================================
// Files
// =============================================================================

// Two lines of one test and seed that differ in their plusargs run at the same
// time, so the runner names each run with +run.
std::string TbEnv::run_file(const std::string& suffix) const {
  ::mkdir("pcap", 0755);
  return "pcap/" + plusarg("run", test_name_ + "." + std::to_string(seed_)) + suffix;
}

// The build compiles this file by absolute path, so the repository root is
// found from the source location. The run folder is searched as a fallback.
std::string TbEnv::source_root() const {
  std::string here = __FILE__;
  for (int up = 0; up < 3; up++) {
    size_t slash = here.find_last_of('/');
    if (slash == std::string::npos) {
      here.clear();
      break;
    }
    here = here.substr(0, slash);
  }
  struct stat info;
  if (!here.empty() && ::stat((here + "/scripts/check_pcaps.sh").c_str(), &info) == 0) return here;
  char buffer[4096];
  std::string dir = ::getcwd(buffer, sizeof buffer) ? buffer : ".";
  while (!dir.empty()) {
    if (::stat((dir + "/scripts/check_pcaps.sh").c_str(), &info) == 0) return dir;
    size_t slash = dir.find_last_of('/');
    if (slash == std::string::npos || slash == 0) break;
    dir = dir.substr(0, slash);
  }
  return "";
}

void TbEnv::finish() {
  finishing_ = true;
  for (auto& check : end_checks_) check();
}

}  // namespace tmb_tb
