// wk_mmu_pkg: types of the MMU (doc/mmu.rst): Sv39 page numbers, the TLB entry, the lookup
// request and result of a TLB port, the walk request and answer, the sfence.vma selectors and
// the decoded PMP region.
package wk_mmu_pkg;
  import wk_pkg::*;

  localparam int unsigned VPN_W = 27;  // VA[38:12]
  localparam int unsigned VPN_PART_W = 9;  // one level of the VPN
  localparam int unsigned PPN_W = 44;
  localparam int unsigned ASID_W = 16;
  localparam int unsigned PMP_WORD_W = PADDR_W - 2;  // PMP compares 4-byte words

  typedef logic [VPN_W-1:0] wk_vpn_t;
  typedef logic [PPN_W-1:0] wk_ppn_t;
  typedef logic [ASID_W-1:0] wk_asid_t;
  typedef logic [PMP_WORD_W-1:0] wk_pmp_word_t;

  // Page size of a leaf, also the level of the walk that found it
  typedef enum logic [1:0] {
    PG_4K = 2'd0,
    PG_2M = 2'd1,
    PG_1G = 2'd2
  } wk_pg_size_e;

  // Kind of a translated access
  typedef enum logic [1:0] {
    ACC_FETCH = 2'd0,
    ACC_LOAD  = 2'd1,  // loads and LR
    ACC_STORE = 2'd2   // stores, SC and AMOs
  } wk_acc_kind_e;

  // Requester bits of a walk
  localparam int unsigned REQ_ITLB = 0;
  localparam int unsigned REQ_DTLB = 1;
  localparam int unsigned N_REQ = 2;

  // TLB entry: the leaf PTE's page number and permission bits
  typedef struct packed {
    wk_vpn_t     vpn;
    wk_asid_t    asid;
    logic        g;
    wk_pg_size_e size;
    wk_ppn_t     ppn;
    logic        r;
    logic        w;
    logic        x;
    logic        u;
    logic        a;
    logic        d;
  } wk_tlb_entry_t;

  // Translation context of a TLB (from wk_csr_state_t)
  typedef struct packed {
    logic     dbg;   // debug mode: the Debug Module's window is reached untranslated
    logic     sv39;  // satp.MODE is Sv39 and the privilege is S or U
    wk_priv_e priv;  // privilege of the accesses
    logic     sum;
    logic     mxr;
    wk_asid_t asid;
  } wk_tlb_ctx_t;

  // Lookup port
  typedef struct packed {
    logic         valid;
    wk_vaddr_t    vaddr;
    wk_acc_kind_e kind;
    logic [1:0]   size;   // log2 of the access bytes (PMP check)
  } wk_tlb_req_t;

  // Exact PMP of a fetch window (up to 9 parcels from any 2-byte alignment, inside one line):
  // the window touches at most five 4-byte words; word 0 is the access's own check, a refusal
  // of a later word names the first window parcel that lies in it.
  localparam int unsigned FETCH_PMP_WORDS = 5;

  typedef struct packed {
    logic       valid;   // a word after the first is refused for execution
    logic [3:0] parcel;  // the first window parcel in the first refused word (1 to 8)
  } wk_fetch_pmp_t;

  typedef struct packed {
    wk_paddr_t paddr;
    logic      miss;          // no translation yet: a walk is needed or in flight
    logic      page_fault;
    logic      access_fault;  // PMP, Bare-mode upper bits, or an access fault of the walk
  } wk_tlb_rsp_t;

  // Walk request of a TLB (valid/ready): the page, and the access that missed, whose
  // permissions the walker checks before it sets A (and D for a store) under menvcfg.ADUE
  typedef struct packed {
    wk_vpn_t      vpn;
    wk_asid_t     asid;
    wk_acc_kind_e kind;
    wk_priv_e     priv;
    logic         sum;
    logic         mxr;
    logic         exact;  // a store, SC or AMO that is the oldest op: the walk may set D
  } wk_walk_req_t;

  // Answer of a walk to the TLBs in its requester mask (one cycle, no ready)
  typedef struct packed {
    logic [N_REQ-1:0] dest;
    logic             fault;  // no leaf: the fault register is set
    logic access;             // the fault is an access fault (else a page fault)
    // The access fault ended the A/D update of a leaf (its PTE write refused by PMP, or its
    // line fill failed): it holds only for an access of the walk's kind and context, whose
    // permissions passed; another access to the page walks again (its own checks come first).
    logic             upd;
    wk_walk_req_t     req;    // the walk's request (kind and context for upd)
    wk_tlb_entry_t    entry;  // the leaf; vpn and asid also name the faulting page
  } wk_walk_ans_t;

  // sfence.vma selectors
  typedef struct packed {
    logic     all_va;    // rs1 = x0
    logic     all_asid;  // rs2 = x0
    wk_vpn_t  vpn;       // rs1 VA[38:12]
    wk_asid_t asid;      // rs2[15:0]
  } wk_sfence_t;

  // Decoded PMP region (doc/mmu.rst, PMP)
  typedef enum logic [1:0] {
    PMP_OFF   = 2'd0,
    PMP_TOR   = 2'd1,
    PMP_NAPOT = 2'd2   // NA4 too, with an empty mask
  } wk_pmp_mode_e;

  typedef struct packed {
    wk_pmp_mode_e mode;
    logic         r;
    logic         w;
    logic         x;
    logic         l;
    wk_pmp_word_t lo;    // TOR: lower bound (inclusive); NAPOT: base
    wk_pmp_word_t hi;    // TOR: upper bound (exclusive); NAPOT: mask of don't-care bits
  } wk_pmp_region_t;

  // A page of size pg_size at page number pg_vpn covers the page number vpn
  function automatic logic tlb_vpn_match(wk_vpn_t pg_vpn, wk_pg_size_e pg_size, wk_vpn_t vpn);
    logic m2;
    logic m1;
    logic m0;
    m2 = (pg_vpn[26:18] == vpn[26:18]);
    m1 = (pg_vpn[17:9] == vpn[17:9]) || (pg_size == PG_1G);
    m0 = (pg_vpn[8:0] == vpn[8:0]) || (pg_size != PG_4K);
    return m2 && m1 && m0;
  endfunction

  // Physical address through a page: the PPN above the page size, VA[29:0] below it
  function automatic wk_paddr_t tlb_paddr(wk_ppn_t ppn, wk_pg_size_e pg_size, logic [29:0] va_low);
    wk_paddr_t pa;
    pa = {ppn, va_low[PAGE_OFF_W-1:0]};
    if (pg_size != PG_4K) pa[20:12] = va_low[20:12];
    if (pg_size == PG_1G) pa[29:21] = va_low[29:21];
    return pa;
  endfunction

endpackage
