// Types and constants of the MMU unit testbench (tb_mmu): the translation context of one
// lookup, the outcome of a page-table walk, an allowed lookup result, an sfence.vma record and
// the outcomes of the walkers' D-cache port. Included by tb_mmu_pkg.

typedef longint unsigned u64_t;

localparam int unsigned Levels = 3;  // Sv39
localparam int unsigned PteBytes = 8;
localparam u64_t PageBytes = 64'd4096;
localparam int unsigned SatpSv39 = 8;
localparam int unsigned PrivU = 0;
localparam int unsigned PrivS = 1;
localparam int unsigned PrivM = 3;
localparam int unsigned KindFetch = 0;
localparam int unsigned KindLoad = 1;
localparam int unsigned KindStore = 2;

// PTE bits (privileged specification, Sv39 page table entry)
localparam int unsigned PteV = 0;
localparam int unsigned PteR = 1;
localparam int unsigned PteW = 2;
localparam int unsigned PteX = 3;
localparam int unsigned PteU = 4;
localparam int unsigned PteG = 5;
localparam int unsigned PteA = 6;
localparam int unsigned PteD = 7;
localparam u64_t PtePpnMask = 64'h003F_FFFF_FFFF_FC00;  // PPN in bits [53:10]
localparam u64_t PteRsvdMask = 64'hFFC0_0000_0000_0000;  // bits [63:54]: N, PBMT, reserved

// Cacheable main memory (the PMA table of wk_pkg): fetch outside it is an access fault
localparam u64_t PmaBase = 64'h0000_0000_8000_0000;
localparam u64_t PmaLimit = 64'h0000_0001_0000_0000;

// CSR state seen by one lookup
typedef struct {
  int unsigned priv;        // current privilege: fetch
  int unsigned ld_st_priv;  // effective privilege of loads and stores (MPRV selects MPP)
  bit          sum;
  bit          mxr;
  int unsigned satp_mode;   // 0 Bare, 8 Sv39
  int unsigned asid;
  u64_t        root_ppn;
  bit          adue;        // menvcfg.ADUE: the walk sets A and D (Svadu), else they fault (Svade)
  bit          oldest;      // the DTLB lookup's op is the oldest in the ROB (a store may set D)
} ctx_t;

// Why a result is what it is (the coverage of fault kinds)
typedef enum int unsigned {
  WhyOk,
  WhyPteInvalid,     // V clear, or W without R
  WhyPteReserved,    // bits [63:54] set, or D/A/U on a pointer
  WhyPtrLevel0,      // a pointer at the last level
  WhyMisaligned,     // superpage PPN not aligned
  WhyPerm,           // R/W/X, U/S, SUM, MXR
  WhyAccessedDirty,  // A clear, or D clear on a store (Svade)
  WhyCanonical,      // VA[63:39] not VA[38]
  WhyPtePmp,         // PMP fails the PTE read
  WhyPteBusErr,      // SLVERR/DECERR on the PTE read
  WhyLeafPmp,        // PMP fails the access
  WhyFetchPma,       // fetch outside cacheable memory
  WhyBareUpper,      // Bare mode with VA[63:56] set
  WhyAdPmp,          // PMP fails the A/D update's write of the PTE (Svadu)
  WhyDcFault,        // the D-cache answered a PTE read or an A/D update with a bus error
  WhyN
} why_e;

// Outcome of one walk (a path of PTE versions)
typedef enum int unsigned {
  WalkLeaf,
  WalkPageFault,
  WalkAccessFault
} walk_kind_e;

typedef struct {
  walk_kind_e  kind;
  why_e        why;
  u64_t        pte;      // the leaf
  int unsigned level;    // level of the leaf (2: 1 GiB, 1: 2 MiB, 0: 4 KiB) or of the fault
  bit          g;        // global: G in the leaf or in a pointer above it
  u64_t        last_pa;  // address of the last PTE read
} walk_t;

// An allowed lookup result
typedef enum int unsigned {
  ResOk,
  ResPageFault,
  ResAccessFault
} res_kind_e;

typedef struct {
  res_kind_e   kind;
  u64_t        paddr;
  bit          miss_only;  // no result: the lookup must miss (Svadu: the walk sets A or D)
  why_e        why;
  int unsigned level;      // page size of the leaf (for coverage)
  bit          g;
} res_t;

// One committed sfence.vma (cycle of the commit pulse)
typedef struct {
  u64_t        cycle;
  bit          all_va;    // rs1 = x0
  bit          all_asid;  // rs2 = x0
  u64_t        vpn;       // rs1 VA[38:12]
  int unsigned asid;      // rs2[15:0]
} fence_t;

// Events of the coverage (tb_mmu_cov)
typedef enum int unsigned {
  EvMerge,
  EvGenDrop,
  EvBothBusy,
  EvOutOfOrder,
  EvBusErr,
  EvWcHit,
  EvSfAll,
  EvSfAsid,
  EvSfVa,
  EvSfVaAsid,
  EvSatp,
  EvSecondFence,
  EvN
} cov_ev_e;

function automatic string why_name(why_e w);
  case (w)
    WhyOk: return "ok";
    WhyPteInvalid: return "PTE invalid";
    WhyPteReserved: return "PTE reserved bits";
    WhyPtrLevel0: return "pointer at level 0";
    WhyMisaligned: return "misaligned superpage";
    WhyPerm: return "permission";
    WhyAccessedDirty: return "A/D clear";
    WhyCanonical: return "non-canonical VA";
    WhyPtePmp: return "PMP of PTE read";
    WhyPteBusErr: return "bus error on PTE read";
    WhyLeafPmp: return "PMP of access";
    WhyFetchPma: return "fetch outside cacheable memory";
    WhyBareUpper: return "Bare VA[63:56] set";
    WhyAdPmp: return "PMP of A/D update";
    WhyDcFault: return "D-cache bus error";
    default: return "?";
  endcase
endfunction

function automatic string res_text(res_t r);
  case (r.kind)
    ResOk:
    return $sformatf("pa %014h (%s)", r.paddr, r.level == 2 ? "1G" : r.level == 1 ? "2M" : "4K");
    ResPageFault: return $sformatf("page fault (%s)", why_name(r.why));
    default: return $sformatf("access fault (%s)", why_name(r.why));
  endcase
endfunction

function automatic string tb_mmu_pmp_text(pmp_model_cfg_t c);
  string s;
  s = "";
  for (int unsigned i = 0; i < ModelEntries; i++)
  s = {s, $sformatf(" %0d:%02h/%014h", i, c.cfg[i], c.addr[i])};
  return s;
endfunction

// The walkers' D-cache port (tb_mmu_dc): operation kinds and outcomes, as wk_dc_pkg numbers
// them (doc/dcache.rst, Walker port)
localparam int unsigned DcOpRd = 0;
localparam int unsigned DcOpAd = 1;
localparam int unsigned DcOutN = 8;

function automatic string dc_out_name(int unsigned o);
  case (o)
    0: return "DATA";
    1: return "MEM";
    2: return "ALIAS";
    3: return "RETRY";
    4: return "WAIT";
    5: return "FAULT";
    6: return "DONE";
    7: return "CHANGED";
    default: return "?";
  endcase
endfunction
