// Minimal ELF64 little-endian loader: see wk_elf.h.
#include "wk_elf.h"

#include <cstring>
#include <fstream>
#include <iterator>

namespace {

// Field offsets of the ELF-64 file header, program header and section header.
constexpr size_t kEhdrSize = 64;
constexpr uint16_t kMachineRiscv = 243;
constexpr uint32_t kPtLoad = 1;
constexpr uint32_t kShtSymtab = 2;

template <typename T>
T get(const std::vector<uint8_t> &f, size_t off) {
  T v = 0;
  for (size_t i = 0; i < sizeof(T); i++) v |= static_cast<T>(f[off + i]) << (8 * i);
  return v;
}

}  // namespace

bool wk_elf_image::load(const std::string &path) {
  std::ifstream in(path, std::ios::binary);
  if (!in) {
    error_ = "cannot open " + path;
    return false;
  }
  std::vector<uint8_t> f((std::istreambuf_iterator<char>(in)), std::istreambuf_iterator<char>());
  if (f.size() < kEhdrSize || f[0] != 0x7f || f[1] != 'E' || f[2] != 'L' || f[3] != 'F') {
    error_ = path + " is not an ELF file";
    return false;
  }
  if (f[4] != 2 || f[5] != 1 || get<uint16_t>(f, 18) != kMachineRiscv) {
    error_ = path + " is not a little-endian ELF64 RISC-V file";
    return false;
  }
  entry_ = get<uint64_t>(f, 24);
  const uint64_t phoff = get<uint64_t>(f, 32);
  const uint64_t shoff = get<uint64_t>(f, 40);
  const uint16_t phentsize = get<uint16_t>(f, 54);
  const uint16_t phnum = get<uint16_t>(f, 56);
  const uint16_t shentsize = get<uint16_t>(f, 58);
  const uint16_t shnum = get<uint16_t>(f, 60);
  segments_.clear();
  symbols_.clear();
  for (uint16_t i = 0; i < phnum; i++) {
    const size_t ph = phoff + static_cast<size_t>(i) * phentsize;
    if (ph + 56 > f.size()) {
      error_ = path + ": truncated program header";
      return false;
    }
    if (get<uint32_t>(f, ph) != kPtLoad) continue;
    const uint64_t offset = get<uint64_t>(f, ph + 8);
    const uint64_t paddr = get<uint64_t>(f, ph + 24);
    const uint64_t filesz = get<uint64_t>(f, ph + 32);
    const uint64_t memsz = get<uint64_t>(f, ph + 40);
    if (memsz == 0) continue;
    if (offset + filesz > f.size() || filesz > memsz) {
      error_ = path + ": segment outside the file";
      return false;
    }
    wk_elf_segment seg;
    seg.addr = paddr;
    seg.bytes.assign(memsz, 0);
    std::memcpy(seg.bytes.data(), f.data() + offset, filesz);
    segments_.push_back(std::move(seg));
  }
  // Symbol table: SHT_SYMTAB section whose sh_link names its string table.
  for (uint16_t i = 0; i < shnum; i++) {
    const size_t sh = shoff + static_cast<size_t>(i) * shentsize;
    if (sh + 64 > f.size()) break;
    if (get<uint32_t>(f, sh + 4) != kShtSymtab) continue;
    const uint64_t symoff = get<uint64_t>(f, sh + 24);
    const uint64_t symsize = get<uint64_t>(f, sh + 32);
    const uint32_t link = get<uint32_t>(f, sh + 40);
    const uint64_t entsize = get<uint64_t>(f, sh + 56);
    const size_t strsh = shoff + static_cast<size_t>(link) * shentsize;
    if (entsize < 24 || strsh + 64 > f.size()) continue;
    const uint64_t stroff = get<uint64_t>(f, strsh + 24);
    const uint64_t strsize = get<uint64_t>(f, strsh + 32);
    for (uint64_t s = 0; s + entsize <= symsize; s += entsize) {
      const size_t e = symoff + s;
      if (e + 24 > f.size()) break;
      const uint32_t name = get<uint32_t>(f, e);
      if (name == 0 || name >= strsize || stroff + strsize > f.size()) continue;
      const char *p = reinterpret_cast<const char *>(f.data() + stroff + name);
      const size_t maxlen = strsize - name;
      symbols_[std::string(p, strnlen(p, maxlen))] = get<uint64_t>(f, e + 8);
    }
  }
  if (segments_.empty()) {
    error_ = path + ": no loadable segment";
    return false;
  }
  return true;
}

bool wk_elf_image::symbol(const std::string &name, uint64_t &value) const {
  auto it = symbols_.find(name);
  if (it == symbols_.end()) return false;
  value = it->second;
  return true;
}
