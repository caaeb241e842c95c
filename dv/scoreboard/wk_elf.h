// Minimal ELF64 little-endian loader for RISC-V test programs.
// Reads PT_LOAD segments (file bytes plus zero fill up to p_memsz) at their physical
// addresses and the symbol table, so that the testbench can find tohost and fromhost.
// No external library; the format follows the System V ABI ELF-64 object file format.
#ifndef WK_ELF_H
#define WK_ELF_H

#include <cstdint>
#include <map>
#include <string>
#include <vector>

struct wk_elf_segment {
  uint64_t addr;               // physical load address
  std::vector<uint8_t> bytes;  // p_memsz bytes, zero filled past p_filesz
};

class wk_elf_image {
 public:
  // Returns false and sets error() when the file is missing or not a RISC-V ELF64 LE.
  bool load(const std::string &path);
  const std::string &error() const { return error_; }
  uint64_t entry() const { return entry_; }
  const std::vector<wk_elf_segment> &segments() const { return segments_; }
  // Symbol lookup; returns false when the symbol is absent.
  bool symbol(const std::string &name, uint64_t &value) const;

 private:
  std::string error_;
  uint64_t entry_ = 0;
  std::vector<wk_elf_segment> segments_;
  std::map<std::string, uint64_t> symbols_;
};

#endif
