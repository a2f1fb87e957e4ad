// =============================================================================
// tb_env.h : clock, reset, watchdog, seed and test registry
// =============================================================================

#pragma once

#include <cstdint>
#include <functional>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vtmb_top.h"
#include "tmb_regs.h"
#include "verilated.h"

// Session count of the model. The build passes the value it gave the RTL's
// TMB_SESSIONS define.
#ifndef TMB_BUILD_SESSIONS
#error "TMB_BUILD_SESSIONS must give the session count of the model"
#endif

namespace tmb_tb {

constexpr int kSessions    = TMB_BUILD_SESSIONS;
constexpr int kSessionBits = kSessions > 1 ? 32 - __builtin_clz(unsigned(kSessions - 1)) : 1;

// printf-style text of any length
std::string text(const char* pattern, ...) __attribute__((format(printf, 1, 2)));

// =============================================================================
// Packed-struct access
// =============================================================================

using u128 = unsigned __int128;

inline void put_bits(CData& pin, u128 value) { pin = static_cast<CData>(value); }
inline void put_bits(SData& pin, u128 value) { pin = static_cast<SData>(value); }
inline void put_bits(IData& pin, u128 value) { pin = static_cast<IData>(value); }
inline void put_bits(QData& pin, u128 value) { pin = static_cast<QData>(value); }
template <std::size_t N>
inline void put_bits(VlWide<N>& pin, u128 value) {
  for (std::size_t i = 0; i < N; i++) {
    pin[i] = (i < 4) ? static_cast<EData>(value >> (32 * i)) : 0;
  }
}

inline u128 get_bits(CData pin) { return pin; }
inline u128 get_bits(SData pin) { return pin; }
inline u128 get_bits(IData pin) { return pin; }
inline u128 get_bits(QData pin) { return pin; }
template <std::size_t N>
inline u128 get_bits(const VlWide<N>& pin) {
  u128 value = 0;
  for (std::size_t i = 0; i < N && i < 4; i++) value |= u128(pin[i]) << (32 * i);
  return value;
}

// Packs fields most significant first, as a SystemVerilog packed struct.
class BitPacker {
 public:
  BitPacker& field(uint64_t value, unsigned width) {
    u128 mask = (width >= 128) ? ~u128(0) : ((u128(1) << width) - 1);
    value_ = (value_ << width) | (u128(value) & mask);
    return *this;
  }
  BitPacker& field128(u128 value, unsigned width) {
    u128 mask = (width >= 128) ? ~u128(0) : ((u128(1) << width) - 1);
    value_ = (value_ << width) | (value & mask);
    return *this;
  }
  u128 value() const { return value_; }

 private:
  u128 value_ = 0;
};

// Unpacks fields most significant first from a struct of total width bits.
class BitUnpacker {
 public:
  BitUnpacker(u128 value, unsigned width) : value_(value), left_(width) {}
  uint64_t field(unsigned width) {
    left_ -= width;
    u128 mask = (u128(1) << width) - 1;
    return static_cast<uint64_t>((value_ >> left_) & mask);
  }

 private:
  u128     value_;
  unsigned left_;
};

// =============================================================================
// Environment
// =============================================================================

class TbEnv;

using TestFunction = std::function<void(TbEnv&)>;

struct TestRegistrar {
  TestRegistrar(const char* name, TestFunction function);
};

// Defines and registers a test body taking `env`.
#define TB_TEST(name)                                                    \
  static void name(::tmb_tb::TbEnv& env);                                \
  static ::tmb_tb::TestRegistrar name##_registrar(#name, name);          \
  static void name(::tmb_tb::TbEnv& env)

struct TbFailure : std::runtime_error {
  explicit TbFailure(const std::string& reason) : std::runtime_error(reason) {}
};

// Per-cycle hooks. Drive hooks set inputs before the clock edge; sample hooks
// see inputs and outputs settled just before the edge, so valid && ready in a
// sample hook is a transfer in this cycle.
class Agent {
 public:
  virtual ~Agent() = default;
  virtual void drive(TbEnv&) {}
  virtual void sample(TbEnv&) {}
};

class TbEnv {
 public:
  TbEnv(int argc, char** argv);
  ~TbEnv();

  Vtmb_top&          dut() { return *top_; }
  VerilatedContext&  context() { return *context_; }
  const std::string& test_name() const { return test_name_; }

  // Time
  uint64_t cycle() const { return cycle_; }
  void     step(uint64_t cycles = 1);
  void     wait_until(const std::function<bool()>& condition, uint64_t limit, const std::string& what);
  void     set_watchdog(uint64_t cycles) { watchdog_ = cycles; }
  uint64_t watchdog() const { return watchdog_; }

  // Reset
  void reset(unsigned cycles = 8);
  void set_reset(bool asserted) {
    if (reset_asserted_ && !asserted) release_cycle_ = cycle_;
    reset_asserted_ = asserted;
  }
  bool in_reset() const { return reset_asserted_; }
  // Internal reset ends two edges after rst_n rises (interface section 8)
  static constexpr unsigned SYNC_CYCLES = 2;
  // Clocks with rst_n high before its first falling edge
  static constexpr unsigned POWER_UP_CYCLES = 4;
  bool     in_internal_reset() const {
    return reset_asserted_ || cycle_ < release_cycle_ + SYNC_CYCLES;
  }
  uint64_t reset_release_cycle() const { return release_cycle_; }
  uint64_t first_cycle_after_reset() const { return release_cycle_ + SYNC_CYCLES; }
  // The session tables write their reset values in the first
  // SWEEP_CYCLES cycles after reset, and ord_req and APB take transfers
  // from the cycle after (interface section 8). The sweep takes one cycle a
  // session, so the reduced build does not use the register header's figure.
  static constexpr unsigned SWEEP_CYCLES = kSessions;
  static_assert(kSessions != TMB_SESSIONS || SWEEP_CYCLES == TMB_RESET_SWEEP_CYCLES,
                "reset sweep differs from the register header");
  uint64_t first_access_cycle() const { return first_cycle_after_reset() + SWEEP_CYCLES; }
  bool     in_reset_sweep() const { return !in_internal_reset() && cycle_ < first_access_cycle(); }

  // Random numbers
  uint64_t         seed() const { return seed_; }
  std::mt19937_64& rng() { return rng_; }
  uint64_t         random(uint64_t low, uint64_t high);
  bool             chance(double probability);

  // Plusargs
  bool        has_plusarg(const std::string& name) const;
  std::string plusarg(const std::string& name, const std::string& fallback) const;
  int64_t     plusarg_int(const std::string& name, int64_t fallback) const;

  // Agents and hooks
  void add_agent(Agent* agent) { agents_.push_back(agent); }
  void remove_agent(Agent* agent);
  int  on_drive(std::function<void()> hook);
  int  on_sample(std::function<void()> hook);
  void remove_hook(int id);
  void at_end(std::function<void()> check) { end_checks_.push_back(std::move(check)); }

  // Reporting
  [[noreturn]] void fail(const std::string& reason);
  void              error(const std::string& reason);
  void              check(bool condition, const std::string& reason) {
    if (!condition) error(reason);
  }
  void     note(const char* format, ...) __attribute__((format(printf, 2, 3)));
  unsigned errors() const { return error_count_; }
  const std::string& first_error() const { return first_error_; }

  // Prints `target NAME: VALUE UNIT (limit LIMIT) [make TARGET]` and records
  // an error when the measurement misses the limit.
  void target(const std::string& name, double value, double limit, const std::string& unit,
              bool at_most, const std::string& make_target = "test");

  // Run folder files
  std::string run_file(const std::string& suffix) const;
  std::string source_root() const;

  // Runs the end checks; called by main.
  void finish();

 private:
  struct Hook {
    int                   id;
    std::function<void()> function;
  };

  void half_cycle_checks();

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtmb_top>         top_;
  std::vector<std::string>          args_;
  std::string                       test_name_;
  uint64_t                          seed_ = 1;
  std::mt19937_64                   rng_;
  uint64_t                          cycle_ = 0;
  uint64_t                          watchdog_ = 2000000;
  uint64_t                          release_cycle_ = 0;
  bool                              reset_asserted_ = true;
  std::vector<Agent*>               agents_;
  std::vector<Hook>                 drive_hooks_;
  std::vector<Hook>                 sample_hooks_;
  std::vector<std::function<void()>> end_checks_;
  int                               next_hook_ = 1;
  unsigned                          error_count_ = 0;
  std::string                       first_error_;
  bool                              finishing_ = false;
};

// Registry access for main.
std::vector<std::string> test_names();
bool                     run_registered(const std::string& name, TbEnv& env);

}  // namespace tmb_tb
