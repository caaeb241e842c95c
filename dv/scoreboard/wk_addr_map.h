// Testbench address map: classifies a physical address as main memory, testbench device,
// or an address whose AXI access is answered with SLVERR or DECERR. Shared by the AXI memory
// agent (through DPI-C) and by the Spike hart of the scoreboard, so that both see the same
// error windows. Ranges are given as "lo-hi[,lo-hi...]" with inclusive hexadecimal bounds.
#ifndef WK_ADDR_MAP_H
#define WK_ADDR_MAP_H

#include <cstdint>
#include <string>
#include <vector>

enum wk_addr_kind : int {
  WK_ADDR_MEM = 0,     // cacheable main memory
  WK_ADDR_DEV = 1,     // testbench device registers
  WK_ADDR_SLVERR = 2,  // AXI SLVERR
  WK_ADDR_DECERR = 3   // AXI DECERR (also every unmapped address)
};

struct wk_addr_range {
  uint64_t lo;
  uint64_t hi;  // inclusive
  wk_addr_kind kind;
};

class wk_addr_map {
 public:
  wk_addr_map();
  // Adds ranges of one kind from a spec string; later ranges take precedence.
  bool add(const std::string &spec, wk_addr_kind kind, std::string &error);
  void clear_errors();
  wk_addr_kind kind(uint64_t addr) const;
  const std::vector<wk_addr_range> &ranges() const { return ranges_; }

 private:
  std::vector<wk_addr_range> ranges_;
};

// The single map of the simulation, configured once from plusargs.
wk_addr_map &wk_tb_addr_map();

#endif
