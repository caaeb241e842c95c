// Reference core of the scoreboard self-test: a second Spike hart that plays the core. It
// runs the program against a model of the testbench device (console, cycle counter,
// interrupt lines raised and lowered after a delay, scratch register), takes interrupts as
// its lines rise, perturbs counter reads as a real core's timing would, and emits retire
// records. A fault mode corrupts the record stream so that the self-test can show that the
// scoreboard catches it.
#ifndef WK_REFCORE_H
#define WK_REFCORE_H

#include <cstdint>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "wk_elf.h"
#include "wk_retire_rec.h"
#include "wk_spike_hart.h"

class wk_refcore {
 public:
  bool init(const std::string &elf, const wk_hart_cfg &cfg, const std::string &fault,
            uint64_t fault_at, uint64_t seed);
  // Next record for the scoreboard; false when the program has ended (or hangs in WFI).
  bool next(uint64_t &cycle, wk_retire_rec &rec);
  bool fault_applied() const { return fault_applied_; }

 private:
  struct irq_event {
    uint64_t due;
    uint64_t mask;
    bool set;
  };
  bool produce(wk_retire_rec &rec);
  void advance(uint64_t cycles);
  uint64_t rand();
  bool dev_load(uint64_t addr, size_t len, uint8_t *bytes);
  bool dev_store(uint64_t addr, size_t len, const uint8_t *bytes);
  bool corrupt(wk_retire_rec &rec);

  wk_elf_image elf_;
  std::unique_ptr<wk_spike_hart> hart_;
  uint64_t tohost_ = 0;
  uint64_t now_ = 0;
  uint64_t rng_ = 0x9E3779B97F4A7C15ull;
  uint64_t produced_ = 0;
  int after_end_ = -1;
  std::string fault_;
  uint64_t fault_at_ = 0;
  bool fault_applied_ = false;
  std::deque<wk_retire_rec> pending_;
  // Testbench device model.
  uint64_t irq_delay_ = 0;
  uint64_t irq_level_ = 0;
  uint8_t scratch_[8] = {};
  std::vector<irq_event> events_;
  std::string console_;
};

#endif
