// Testbench address map: see wk_addr_map.h.
#include "wk_addr_map.h"

#include <cstdlib>

namespace {
// Main memory and device window as laid down in doc/testbench.rst.
constexpr uint64_t kMemLo = 0x80000000ull;
constexpr uint64_t kMemHi = 0xFFFFFFFFull;
constexpr uint64_t kDevLo = 0x11000000ull;
constexpr uint64_t kDevHi = 0x11000FFFull;
}  // namespace

wk_addr_map::wk_addr_map() {
  ranges_.push_back({kMemLo, kMemHi, WK_ADDR_MEM});
  ranges_.push_back({kDevLo, kDevHi, WK_ADDR_DEV});
}

bool wk_addr_map::add(const std::string &spec, wk_addr_kind kind, std::string &error) {
  size_t pos = 0;
  while (pos < spec.size()) {
    size_t end = spec.find(',', pos);
    if (end == std::string::npos) end = spec.size();
    const std::string item = spec.substr(pos, end - pos);
    const size_t dash = item.find('-');
    if (dash == std::string::npos) {
      error = "address range '" + item + "' is not lo-hi";
      return false;
    }
    char *e1 = nullptr;
    char *e2 = nullptr;
    const std::string los = item.substr(0, dash);
    const std::string his = item.substr(dash + 1);
    const uint64_t lo = std::strtoull(los.c_str(), &e1, 16);
    const uint64_t hi = std::strtoull(his.c_str(), &e2, 16);
    if (*e1 != 0 || *e2 != 0 || los.empty() || his.empty() || hi < lo) {
      error = "address range '" + item + "' is malformed";
      return false;
    }
    if ((lo & 0xFFF) != 0 || (hi & 0xFFF) != 0xFFF) {
      error = "address range '" + item + "' is not 4 KiB aligned";
      return false;
    }
    ranges_.push_back({lo, hi, kind});
    pos = end + 1;
  }
  return true;
}

void wk_addr_map::clear_errors() {
  std::vector<wk_addr_range> keep;
  for (const auto &r : ranges_)
    if (r.kind == WK_ADDR_MEM || r.kind == WK_ADDR_DEV) keep.push_back(r);
  ranges_ = keep;
}

wk_addr_kind wk_addr_map::kind(uint64_t addr) const {
  for (auto it = ranges_.rbegin(); it != ranges_.rend(); ++it)
    if (addr >= it->lo && addr <= it->hi) return it->kind;
  return WK_ADDR_DECERR;
}

wk_addr_map &wk_tb_addr_map() {
  static wk_addr_map map;
  return map;
}
