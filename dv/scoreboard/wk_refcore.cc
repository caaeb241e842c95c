// Reference core of the scoreboard self-test: see wk_refcore.h.
#include "wk_refcore.h"

#include <cstdio>
#include <cstring>

namespace {

constexpr uint64_t kDevBase = 0x11000000ull;
constexpr uint64_t kRegConsole = 0x00;
constexpr uint64_t kRegCycle = 0x08;
constexpr uint64_t kRegIrqDelay = 0x10;
constexpr uint64_t kRegIrqSet = 0x18;
constexpr uint64_t kRegIrqClr = 0x20;
constexpr uint64_t kRegIrqLevel = 0x28;
constexpr uint64_t kRegScratch = 0x30;
constexpr uint32_t kWfi = 0x10500073;
constexpr uint64_t kWfiLimit = 1000000;
constexpr int kRecordsAfterEnd = 4;

// Device line bit n drives mip bit: machine external, supervisor external, timer, software.
uint64_t lines_to_mip(uint64_t lines) {
  return ((lines & 1) ? 1ull << 11 : 0) | ((lines & 2) ? 1ull << 9 : 0) |
         ((lines & 4) ? 1ull << 7 : 0) | ((lines & 8) ? 1ull << 3 : 0);
}

constexpr uint64_t kLineMip = (1ull << 11) | (1ull << 9) | (1ull << 7) | (1ull << 3);

}  // namespace

uint64_t wk_refcore::rand() {
  rng_ ^= rng_ << 13;
  rng_ ^= rng_ >> 7;
  rng_ ^= rng_ << 17;
  return rng_;
}

bool wk_refcore::init(const std::string &elf, const wk_hart_cfg &cfg, const std::string &fault,
                      uint64_t fault_at, uint64_t seed) {
  if (!elf_.load(elf)) {
    std::fprintf(stderr, "[refcore] ERROR %s\n", elf_.error().c_str());
    return false;
  }
  if (!elf_.symbol("tohost", tohost_)) {
    std::fprintf(stderr, "[refcore] ERROR no tohost symbol\n");
    return false;
  }
  hart_.reset(new wk_spike_hart(cfg, wk_tb_addr_map()));
  std::string error;
  if (!hart_->load_elf(elf_, error)) {
    std::fprintf(stderr, "[refcore] ERROR %s\n", error.c_str());
    return false;
  }
  hart_->dev_load = [this](uint64_t a, size_t l, uint8_t *b) { return dev_load(a, l, b); };
  hart_->dev_store = [this](uint64_t a, size_t l, const uint8_t *b) { return dev_store(a, l, b); };
  fault_ = fault;
  fault_at_ = fault_at;
  rng_ ^= seed * 0xD1B54A32D192ED03ull;
  if (rng_ == 0) rng_ = 1;
  return true;
}

void wk_refcore::advance(uint64_t cycles) {
  now_ += cycles;
  bool changed = false;
  for (auto it = events_.begin(); it != events_.end();) {
    if (it->due <= now_) {
      irq_level_ = it->set ? (irq_level_ | it->mask) : (irq_level_ & ~it->mask);
      it = events_.erase(it);
      changed = true;
    } else {
      ++it;
    }
  }
  if (changed) hart_->set_line_mip(kLineMip, lines_to_mip(irq_level_));
}

bool wk_refcore::dev_load(uint64_t addr, size_t len, uint8_t *bytes) {
  const uint64_t off = addr - kDevBase;
  uint64_t v = 0;
  if (off == kRegCycle) v = now_;
  if (off == kRegIrqLevel) v = irq_level_;
  for (size_t i = 0; i < len; i++) {
    if (off >= kRegScratch && off + i < kRegScratch + 8)
      bytes[i] = scratch_[off + i - kRegScratch];
    else
      bytes[i] = static_cast<uint8_t>(v >> (8 * (i % 8)));
  }
  return true;
}

bool wk_refcore::dev_store(uint64_t addr, size_t len, const uint8_t *bytes) {
  const uint64_t off = addr - kDevBase;
  uint64_t v = 0;
  for (size_t i = 0; i < len && i < 8; i++) v |= static_cast<uint64_t>(bytes[i]) << (8 * i);
  if (off >= kRegScratch && off < kRegScratch + 8) {
    for (size_t i = 0; i < len && off + i < kRegScratch + 8; i++)
      scratch_[off + i - kRegScratch] = bytes[i];
  } else if (off == kRegConsole) {
    const char c = static_cast<char>(v & 0xFF);
    if (c == '\n') {
      std::printf("[console] %s\n", console_.c_str());
      console_.clear();
    } else {
      console_ += c;
    }
  } else if (off == kRegIrqDelay) {
    irq_delay_ = v;
  } else if (off == kRegIrqSet || off == kRegIrqClr) {
    events_.push_back({now_ + irq_delay_, v & 0xF, off == kRegIrqSet});
  }
  return true;
}

bool wk_refcore::produce(wk_retire_rec &rec) {
  // A few core cycles pass per record, so device delays land at varied instructions.
  advance(1 + rand() % 3);
  wk_step_ctl ctl;
  ctl.hold_interrupts = false;
  hart_->step(ctl, rec);
  uint32_t csr = 0;
  if (!rec.trap && rec.rd_we && wk_insn_is_csr(rec.insn, csr) && csr != 0x344 && csr != 0x144 &&
      !wk_csr_is_custom(csr) && wk_csr_is_nondeterministic(csr)) {
    // A real core's counters differ from Spike's: the record carries another value, still
    // increasing from read to read (at least one cycle passes per record).
    rec.rd_value = now_ * 4 + (rand() % 4);
    hart_->set_xreg(rec.rd, rec.rd_value);
  }
  if (!rec.trap && rec.insn == kWfi) {
    uint64_t waited = 0;
    while (hart_->pending_enabled() == 0 && waited < kWfiLimit) {
      advance(1);
      waited++;
    }
    if (waited >= kWfiLimit) {
      std::fprintf(stderr, "[refcore] WFI never woke up\n");
      return false;
    }
  }
  return true;
}

bool wk_refcore::corrupt(wk_retire_rec &rec) {
  if (fault_applied_ || fault_ == "none" || produced_ < fault_at_) return false;
  bool hit = true;
  if (fault_ == "rd_value" && rec.rd_we && !rec.trap)
    rec.rd_value ^= 1ull << (rand() % 64);
  else if (fault_ == "pc")
    rec.pc += 4;
  else if (fault_ == "insn" && !rec.trap)
    rec.insn ^= 1u << 20;
  else if (fault_ == "priv")
    rec.priv = rec.priv == 3 ? 1 : 3;
  else if (fault_ == "rd" && rec.rd_we && !rec.trap)
    rec.rd = rec.rd == 31 ? 30 : rec.rd + 1;
  else if (fault_ == "store_data" && rec.mem_we && !rec.trap)
    rec.mem_wdata ^= 1;
  else if (fault_ == "store_addr" && rec.mem_we && !rec.trap)
    rec.mem_addr += 8;
  else if (fault_ == "load_addr" && rec.mem_valid && !rec.mem_we && !rec.trap)
    rec.mem_addr ^= 0x10;
  else if (fault_ == "trap_cause" && rec.trap && !rec.interrupt)
    rec.cause ^= 1;
  else if (fault_ == "trap_tval" && rec.trap && !rec.interrupt)
    rec.tval ^= 4;
  else
    hit = false;
  return hit;
}

bool wk_refcore::next(uint64_t &cycle, wk_retire_rec &rec) {
  if (pending_.empty()) {
    if (after_end_ >= kRecordsAfterEnd) return false;
    wk_retire_rec r;
    if (!produce(r)) return false;
    if (after_end_ >= 0) after_end_++;
    if (after_end_ < 0 && !r.trap && r.mem_we && r.mem_addr == tohost_ && (r.mem_wdata & 1))
      after_end_ = 0;
    const bool at = !fault_applied_ && produced_ >= fault_at_;
    if (at && fault_ == "missing") {
      fault_applied_ = true;
      if (!produce(r)) return false;
    } else if (at && fault_ == "duplicate") {
      fault_applied_ = true;
      pending_.push_back(r);
    } else if (at && fault_ == "spurious_irq") {
      // An interrupt the hart cannot take: machine external while MEIE is clear.
      fault_applied_ = true;
      wk_retire_rec irq;
      irq.pc = r.pc;
      irq.priv = r.priv;
      irq.trap = true;
      irq.interrupt = true;
      irq.cause = (1ull << 63) | 11;
      pending_.push_back(irq);
    } else if (corrupt(r)) {
      fault_applied_ = true;
    }
    pending_.push_back(r);
  }
  rec = pending_.front();
  pending_.pop_front();
  produced_++;
  cycle = now_;
  return true;
}
