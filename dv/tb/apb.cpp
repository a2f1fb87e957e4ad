// =============================================================================
// apb.cpp : APB master for the register file
// =============================================================================

#include "apb.h"

#include <cstdio>

namespace tmb_tb {

ApbMaster::ApbMaster(TbEnv& env) : env_(env) { env_.add_agent(this); }

ApbMaster::~ApbMaster() { env_.remove_agent(this); }

void ApbMaster::post(bool write, uint32_t address, uint32_t data,
                     std::function<void(const ApbResult&)> done) {
  queue_.push_back({write, address, data, std::move(done)});
}

ApbResult ApbMaster::write(uint32_t address, uint32_t data) {
  ApbResult result;
  bool      finished = false;
  post(true, address, data, [&](const ApbResult& r) {
    result = r;
    finished = true;
  });
  while (!finished) env_.step();
  return result;
}

ApbResult ApbMaster::read(uint32_t address) {
  ApbResult result;
  bool      finished = false;
  post(false, address, 0, [&](const ApbResult& r) {
    result = r;
    finished = true;
  });
  while (!finished) env_.step();
  return result;
}

uint32_t ApbMaster::read_value(uint32_t address) {
  ApbResult result = read(address);
  if (result.error) {
    char text[80];
    std::snprintf(text, sizeof text, "APB read of 0x%04x returned PSLVERR", address);
    env_.error(text);
  }
  return result.data;
}

void ApbMaster::write_ok(uint32_t address, uint32_t data) {
  ApbResult result = write(address, data);
  if (result.error) {
    char text[96];
    std::snprintf(text, sizeof text, "APB write of 0x%08x to 0x%04x returned PSLVERR", data,
                  address);
    env_.error(text);
  }
}

uint64_t ApbMaster::read64(uint32_t address) {
  uint64_t low = read_value(address);
  uint64_t high = read_value(address + 4);
  return low | (high << 32);
}

// =============================================================================
// Pins
// =============================================================================

void ApbMaster::drive(TbEnv& env) {
  Vtmb_top& d = env.dut();

  // Reset ends a transfer in flight with an error
  if (phase_ != Phase::IDLE && env.in_reset()) {
    phase_ = Phase::IDLE;
    ApbResult result;
    result.error = true;
    result.cycle = env.cycle();
    if (current_.done) current_.done(result);
  }

  if (phase_ == Phase::IDLE && !queue_.empty() && !env.in_internal_reset()) {
    if (gap_left_ > 0) {
      gap_left_--;
    } else {
      current_ = queue_.front();
      queue_.pop_front();
      phase_ = Phase::SETUP;
      waited_ = 0;
    }
  }
  switch (phase_) {
    case Phase::IDLE:
      d.psel = 0;
      d.penable = 0;
      break;
    case Phase::SETUP:
      d.psel = 1;
      d.penable = 0;
      d.pwrite = current_.write ? 1 : 0;
      d.paddr = static_cast<SData>(current_.address);
      d.pwdata = current_.write ? current_.data : 0;
      break;
    case Phase::ACCESS:
      d.psel = 1;
      d.penable = 1;
      break;
  }
}

void ApbMaster::sample(TbEnv& env) {
  Vtmb_top& d = env.dut();
  if (phase_ == Phase::SETUP) {
    phase_ = Phase::ACCESS;
    return;
  }
  if (phase_ != Phase::ACCESS) return;
  if (!d.pready) {
    // A transfer started during the reset sweep waits for it uncounted
    if (env.in_reset_sweep()) return;
    if (++waited_ > timeout_) {
      char text[80];
      std::snprintf(text, sizeof text, "APB access to 0x%04x saw no pready in %u cycles",
                    current_.address, timeout_);
      env.fail(text);
    }
    return;
  }
  ApbResult result;
  result.data = d.prdata;
  result.error = d.pslverr != 0;
  result.cycle = env.cycle();
  phase_ = Phase::IDLE;
  gap_left_ = gap_;
  if (current_.done) current_.done(result);
}

}  // namespace tmb_tb
