// tb_mmu_ptgen: random Sv39 page tables in the memory image, as supervisor software would
// build them: one root table per ASID (NAsid address spaces), a few used slots per table at
// every level with 1 GiB, 2 MiB and 4 KiB leaves, pointers, invalid and reserved encodings;
// leaves with random R/W/X (W without R included), U, A, D, RSW, some reserved bits [63:54]
// and misaligned superpages, most physical pages in cacheable memory, some in device memory.
// Global mappings are identical in every address space, as the specification requires of
// software: root slot GlobalSlot of every root points to one shared level-1 table whose
// pointers and leaves have G set, and root slot GlobalGiga holds the same global 1 GiB leaf in
// every root; a global slot is rewritten in every root in the same cycle. It also picks the
// virtual addresses of requests (slots of the tables, a few unmapped, a few non-canonical),
// rewrites random PTEs (the mutations before an sfence.vma) and draws PMP configurations.
class tb_mmu_ptgen;

  localparam int unsigned NAsid = 3;
  localparam int unsigned GlobalSlot = 3;
  localparam int unsigned GlobalGiga = 32'h1FE;
  localparam u64_t TableBase = 64'h0000_0000_9000_0000;

  tb_mmu_image img;
  int unsigned asid[NAsid];
  u64_t root[NAsid];
  // Tables by level: PPN and whether it is global
  u64_t tables1[$];
  bit glob1[$];
  u64_t tables0[$];
  bit glob0[$];
  u64_t next_table;
  int unsigned slots2[$];
  int unsigned slots1[$];
  int unsigned slots0[$];
  // Every PTE slot that holds a value: address, level, global
  u64_t slot_pa[$];
  int unsigned slot_lvl[$];
  bit slot_glob[$];
  u64_t last_pa;  // the PTE of the last rewrite

  function new(tb_mmu_image image);
    img = image;
    asid[0] = 32'h0001;
    asid[1] = 32'h02A5;
    asid[2] = 32'hFFFF;
    next_table = TableBase >> 12;
    slots2 = '{0, 1, 2, GlobalSlot, 32'h100, 32'h155, GlobalGiga, 32'h1FF};
    slots1 = '{0, 1, 2, 32'h080, 32'h1FF};
    slots0 = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 32'h1FF};
  endfunction

  function u64_t new_table();
    u64_t t;
    t = next_table;
    next_table++;
    return t;
  endfunction

  static function u64_t rnd64();
    return {$urandom(), $urandom()};
  endfunction

  // A physical page number for a leaf of the given level
  static function u64_t leaf_ppn(int unsigned level);
    u64_t ppn;
    int unsigned p;
    p = $urandom_range(99);
    if (p < 88) ppn = 64'h80000 + 64'($urandom_range(32'h7FFFF));  // cacheable
    else if (p < 96) ppn = 64'h00010 + 64'($urandom_range(32'h6FFEF));  // device
    else ppn = rnd64() & 64'hFFF_FFFF_FFFF;  // anywhere in the 56-bit space
    if (level > 0 && $urandom_range(99) < 94) ppn = ppn & ~((64'd1 << (9 * level)) - 1);
    return ppn;
  endfunction

  // A random leaf PTE
  static function u64_t leaf_pte(int unsigned level, bit g);
    u64_t pte;
    int unsigned p;
    bit [2:0] xwr;
    p = $urandom_range(99);
    if (p < 14) xwr = 3'b001;
    else if (p < 38) xwr = 3'b011;
    else if (p < 48) xwr = 3'b100;
    else if (p < 70) xwr = 3'b101;
    else if (p < 94) xwr = 3'b111;
    else if (p < 97) xwr = 3'b010;  // W without R: reserved
    else xwr = 3'b110;  // W and X without R: reserved
    pte = leaf_ppn(level) << 10;
    pte[PteV] = 1'b1;
    pte[PteR] = xwr[0];
    pte[PteW] = xwr[1];
    pte[PteX] = xwr[2];
    pte[PteU] = $urandom_range(99) < 50;
    pte[PteG] = g;
    pte[PteA] = $urandom_range(99) < 90;
    pte[PteD] = xwr[1] ? ($urandom_range(99) < 80) : ($urandom_range(99) < 30);
    pte[9:8] = 2'($urandom());  // RSW: ignored
    if ($urandom_range(99) < 3) pte[54+$urandom_range(9)] = 1'b1;
    return pte;
  endfunction

  // A pointer PTE to table ppn; a few with reserved D, A or U, or bits [63:54]
  static function u64_t ptr_pte(u64_t ppn, bit g);
    u64_t pte;
    pte = ppn << 10;
    pte[PteV] = 1'b1;
    pte[PteG] = g;
    pte[9:8] = 2'($urandom());
    case ($urandom_range(
        99
    ))
      0: pte[PteA] = 1'b1;
      1: pte[PteD] = 1'b1;
      2: pte[PteU] = 1'b1;
      3: pte[54+$urandom_range(9)] = 1'b1;
      default: ;
    endcase
    return pte;
  endfunction

  // An invalid PTE: zero, or V clear with other bits set
  static function u64_t invalid_pte();
    u64_t pte;
    pte = ($urandom_range(1) == 0) ? 64'd0 : (rnd64() & ~64'd1);
    return pte;
  endfunction

  function void set_slot(u64_t pa, int unsigned level, bit g, u64_t val, u64_t now);
    img.write(pa, val, now);
    slot_pa.push_back(pa);
    slot_lvl.push_back(level);
    slot_glob.push_back(g);
  endfunction

  // A random value for a slot at level (pointing to an existing table of matching globalness)
  function u64_t slot_value(int unsigned level, bit g);
    int unsigned p;
    int unsigned idx[$];
    p = $urandom_range(99);
    if (level > 0 && p < 62) begin
      if (level == 2) begin
        foreach (tables1[i]) if (glob1[i] == g) idx.push_back(i);
        if (idx.size() > 0) return ptr_pte(tables1[idx[$urandom_range(idx.size()-1)]], g);
      end else begin
        foreach (tables0[i]) if (glob0[i] == g) idx.push_back(i);
        if (idx.size() > 0) return ptr_pte(tables0[idx[$urandom_range(idx.size()-1)]], g);
      end
    end
    if (level == 0 && p < 3) return ptr_pte(tables0[$urandom_range(tables0.size()-1)], g);
    if (level == 0 && p < 88) return leaf_pte(0, g);
    if (p < 92) return leaf_pte(level, g);
    return invalid_pte();
  endfunction

  // Build the tables (cycle now)
  function void build(u64_t now);
    u64_t t;
    u64_t gl1;
    u64_t g1g;
    // Last-level tables: per address space a few, and two global ones
    for (int unsigned i = 0; i < 3 * NAsid + 2; i++) begin
      t = new_table();
      tables0.push_back(t);
      glob0.push_back(i >= 3 * NAsid);
      foreach (slots0[s])
      set_slot(t * PageBytes + slots0[s] * PteBytes, 0, i >= 3 * NAsid, slot_value(0, i >= 3 * NAsid
               ), now);
    end
    // Level-1 tables: two per address space, one global
    for (int unsigned i = 0; i < 2 * NAsid + 1; i++) begin
      t = new_table();
      tables1.push_back(t);
      glob1.push_back(i == 2 * NAsid);
      foreach (slots1[s])
      set_slot(t * PageBytes + slots1[s] * PteBytes, 1, i == 2 * NAsid, slot_value(1, i == 2 * NAsid
               ), now);
    end
    gl1 = ptr_pte(tables1[2*NAsid], 1'b1);
    gl1[PteA] = 1'b0;
    gl1[PteD] = 1'b0;
    gl1[PteU] = 1'b0;
    gl1 = gl1 & ~PteRsvdMask;
    g1g = leaf_pte(2, 1'b1);
    for (int unsigned a = 0; a < NAsid; a++) begin
      root[a] = new_table();
      foreach (slots2[s]) begin
        u64_t pa;
        pa = root[a] * PageBytes + slots2[s] * PteBytes;
        if (slots2[s] == GlobalSlot) set_slot(pa, 2, 1'b1, gl1, now);
        else if (slots2[s] == GlobalGiga) set_slot(pa, 2, 1'b1, g1g, now);
        else set_slot(pa, 2, 1'b0, slot_value(2, 1'b0), now);
      end
    end
  endfunction

  // Rewrite one random slot (a global root slot in every root); returns the VPN it maps
  // (some VA that walks through it) for a VA fence
  function u64_t mutate(u64_t now, output bit glob, output int unsigned level);
    int unsigned i;
    u64_t val;
    u64_t pa;
    u64_t slot;
    i = $urandom_range(slot_pa.size() - 1);
    pa = slot_pa[i];
    last_pa = pa;
    level = slot_lvl[i];
    glob = slot_glob[i];
    val = slot_value(level, glob);
    slot = (pa & 64'hFFF) >> 3;
    if (level == 2 && glob) begin
      for (int unsigned a = 0; a < NAsid; a++)
      img.write(root[a] * PageBytes + slot * PteBytes, val, now);
    end else begin
      img.write(pa, val, now);
    end
    return slot << (9 * level);
  endfunction

  // A virtual address for a request
  function u64_t pick_va(int unsigned kind);
    u64_t vpn2;
    u64_t vpn1;
    u64_t vpn0;
    u64_t va;
    vpn2 = 64'(($urandom_range(99) < 96) ? slots2[$urandom_range(slots2.size()-1)] :
               $urandom_range(511));
    vpn1 = 64'(($urandom_range(99) < 95) ? slots1[$urandom_range(slots1.size()-1)] :
               $urandom_range(511));
    vpn0 = 64'(($urandom_range(99) < 95) ? slots0[$urandom_range(slots0.size()-1)] :
               $urandom_range(511));
    va = (vpn2 << 30) | (vpn1 << 21) | (vpn0 << 12) | 64'($urandom_range(4095));
    if (va[38]) va = va | 64'hFFFF_FF80_0000_0000;
    if ($urandom_range(99) < 2) va = va ^ (64'd1 << (39 + $urandom_range(24)));
    return va;
  endfunction

  // PMP configuration: entries near the tables and the leaves' pages, a fallback entry 7;
  // with noread (else in one call of four) one table page is not readable from S
  function void gen_pmp(ref pmp_model_cfg_t c, input bit noread = 1'b0);
    u64_t base;
    u64_t bytes;
    bit [2:0] xwr;
    bit tbl;
    for (int unsigned i = 0; i < ModelEntries; i++) begin
      c.cfg[i]  = 8'h00;
      c.addr[i] = 0;
    end
    for (int unsigned i = 0; i < ModelEntries - 1; i++) begin
      int unsigned p;
      p = $urandom_range(99);
      if (p < 30) continue;
      tbl = 1'b0;
      case ($urandom_range(
          3
      ))
        0: begin  // a table page
          base = (next_table - 64'($urandom_range(3 * NAsid + 12))) << 12;
          tbl  = 1'b1;
        end
        1: base = 64'h8000_0000 + (64'($urandom_range(32'h7FFF)) << 16);  // cacheable memory
        2: base = 64'h8000_0000 + (64'($urandom_range(3)) << 29);  // a 512 MiB quarter
        default: base = 64'($urandom_range(32'h7FFF)) << 16;  // device memory
      endcase
      xwr = 3'($urandom());
      if (tbl && $urandom_range(99) < 80) xwr[0] = 1'b1;  // most table regions readable
      if (xwr[1] && !xwr[0]) xwr[1] = 1'b0;
      c.cfg[i][2:0] = xwr;
      c.cfg[i][7]   = $urandom_range(99) < 12;
      if (p < 45) begin  // NA4
        c.cfg[i][4:3] = 2'd2;
        c.addr[i] = (base >> 2) + $urandom_range(1023);
      end else if (p < 85) begin  // NAPOT of 8 bytes to 1 GiB
        bytes = 64'd8 << $urandom_range(tbl ? 13 : 27);
        base = base & ~(bytes - 1);
        c.cfg[i][4:3] = 2'd3;
        c.addr[i] = (base + bytes / 2 - 1) >> 2;
      end else begin  // TOR from the previous entry's address
        c.cfg[i][4:3] = 2'd1;
        c.addr[i] = (base + (64'($urandom_range(255)) << 12)) >> 2;
      end
    end
    // One table page without R for S (the walk's PTE reads fail PMP)
    if (noread || $urandom_range(3) == 0) begin
      int unsigned i;
      i = $urandom_range(ModelEntries - 2);
      base = (next_table - 1 - 64'($urandom_range(3 * NAsid + 10))) << 12;
      c.cfg[i] = {1'b0, 2'b00, 2'd3, 3'($urandom_range(1) << 2)};
      c.addr[i] = (base + 2047) >> 2;
    end
    // Fallback: the whole space RWX (mostly), or TOR to the end of cacheable memory
    if ($urandom_range(99) < 80) begin
      c.cfg[7]  = 8'h1F;
      c.addr[7] = (64'd1 << ModelWordW) - 1;
    end else begin
      c.cfg[7]  = 8'h0F;
      c.addr[7] = PmaLimit >> 2;
    end
  endfunction

endclass
