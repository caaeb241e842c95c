// lsu_tb_dtlb: the DTLB side of the LSU unit test, answering in the same cycle as the MMU's
// DTLB does (M2), with the MMU's outstanding-miss and wake-up rules (doc/mmu.rst, Misses; doc/
// lsu.rst, DTLB miss). Bare translation (identity; bits above 55 non-zero are an access fault),
// except in the translated windows of lsu_tb_pkg: pool pages, the error-line page, a read-only
// page (store page fault), a PMP-denied page (access faults), and two pages that need walks:
// - the no-access page misses until its walk answers with a page fault, which the fault register
//   then reports until it is cleared (by a generation advance, or at random);
// - the walked page misses until its walk fills it; the entry is evicted at random (another
//   walk's fill); its PTE has D clear until a store walk that may set D (the store is the oldest
//   op, lsu_mmu_dtlb_oldest_o) sets it, and D clear again at half of the evictions (the PTE
//   rewritten): a younger store that hits the entry with D clear misses without a walk (it
//   waits until it is the oldest).
// One miss is outstanding at a time: a miss with none outstanding starts a walk of random
// latency (a quarter of them long, so that many ops wait together); a miss while one is
// outstanding starts nothing. The walk ends in its answer or, one time in eight, in a
// generation advance that drops it; generation advances also come at random with no walk.
// wake_o is high in the cycle after an answer or an advance (a register, as the MMU's).
module lsu_tb_dtlb
  import wk_pkg::*;
  import wk_mmu_pkg::*;
  import lsu_tb_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  wk_tlb_req_t lsu_mmu_dtlb_req_i,
    input  logic        lsu_mmu_dtlb_oldest_i,
    output wk_tlb_rsp_t mmu_lsu_dtlb_rsp_o,
    output logic        mmu_lsu_dtlb_wake_o
);

  localparam int unsigned WalkPage = 3;  // PG_MISS
  localparam int unsigned FaultPage = 6;  // PG_NONE

  logic        busy_q;  // a walk is outstanding
  int unsigned busy_cnt_q;  // cycles to its end
  int unsigned busy_page_q;
  logic        busy_d_q;  // the walk may set D
  logic        filled_q;  // the walked page is in the DTLB
  logic        ent_d_q;  // its entry has D set
  logic        pte_d_q;  // its PTE has D set
  logic        fault_q;  // the fault register holds the no-access page
  logic        wake_q;
  // Counts for the test's mechanism check
  int unsigned n_walks;
  int unsigned n_answers;
  int unsigned n_drops;
  int unsigned n_faults;
  int unsigned n_dwait;
  int unsigned n_evicts;
  int unsigned n_gen_idle;

  // Lookup of this cycle
  logic        lk_miss;
  logic        lk_walk;  // the miss needs a walk (not a D wait)
  int unsigned lk_page;
  logic        lk_store;

  always_comb begin
    longint unsigned va;
    pg_kind_e k;
    va = longint'(lsu_mmu_dtlb_req_i.vaddr);
    lk_store = (lsu_mmu_dtlb_req_i.kind == ACC_STORE);
    lk_miss = 1'b0;
    lk_walk = 1'b0;
    lk_page = 0;
    mmu_lsu_dtlb_rsp_o = '0;
    mmu_lsu_dtlb_rsp_o.paddr = wk_paddr_t'(to_pa(va));
    if (!in_win(va)) begin
      mmu_lsu_dtlb_rsp_o.access_fault = (va[63:56] != '0);
    end else begin
      lk_page = int'((va - WinBase) >> 12);
      k = win_kind(lk_page);
      case (k)
        PG_RO:   mmu_lsu_dtlb_rsp_o.page_fault = lk_store;
        PG_NONE: begin
          mmu_lsu_dtlb_rsp_o.page_fault = fault_q;
          lk_miss = !fault_q;
          lk_walk = !fault_q;
        end
        PG_PMP:  mmu_lsu_dtlb_rsp_o.access_fault = 1'b1;
        PG_MISS: begin
          lk_miss = !filled_q || (lk_store && !ent_d_q);
          lk_walk = !filled_q || lsu_mmu_dtlb_oldest_i;
        end
        default: ;
      endcase
    end
    if (!lsu_mmu_dtlb_req_i.valid) begin
      lk_miss = 1'b0;
      lk_walk = 1'b0;
    end
    mmu_lsu_dtlb_rsp_o.miss = lk_miss;
    if (lk_miss) begin
      mmu_lsu_dtlb_rsp_o.paddr = '0;
      mmu_lsu_dtlb_rsp_o.page_fault = 1'b0;
    end
  end

  assign mmu_lsu_dtlb_wake_o = wake_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      busy_cnt_q <= 0;
      busy_page_q <= 0;
      busy_d_q <= 1'b0;
      filled_q <= 1'b0;
      ent_d_q <= 1'b0;
      pte_d_q <= 1'b0;
      fault_q <= 1'b0;
      wake_q <= 1'b0;
      n_walks <= 0;
      n_answers <= 0;
      n_drops <= 0;
      n_faults <= 0;
      n_dwait <= 0;
      n_evicts <= 0;
      n_gen_idle <= 0;
    end else begin
      wake_q <= 1'b0;
      if (lk_miss && !lk_walk) n_dwait <= n_dwait + 1;
      if (busy_q) begin
        if (busy_cnt_q != 0) begin
          busy_cnt_q <= busy_cnt_q - 1;
        end else if ($urandom_range(7, 0) == 0) begin
          // generation advance: the walk is dropped, the fault register cleared
          busy_q  <= 1'b0;
          fault_q <= 1'b0;
          wake_q  <= 1'b1;
          n_drops <= n_drops + 1;
        end else begin
          busy_q <= 1'b0;
          wake_q <= 1'b1;
          n_answers <= n_answers + 1;
          if (busy_page_q == FaultPage) begin
            fault_q  <= 1'b1;
            n_faults <= n_faults + 1;
          end else begin
            if (busy_d_q) pte_d_q <= 1'b1;
            filled_q <= 1'b1;
            ent_d_q  <= pte_d_q || busy_d_q;
          end
        end
      end else if (lk_miss && lk_walk) begin
        busy_q <= 1'b1;
        busy_cnt_q <= ($urandom_range(3, 0) == 0) ? $urandom_range(80, 40) : $urandom_range(30, 2);
        busy_page_q <= lk_page;
        busy_d_q <= lk_store && lsu_mmu_dtlb_oldest_i;
        n_walks <= n_walks + 1;
      end else if ($urandom_range(1023, 0) == 0) begin
        // a generation advance with no walk outstanding
        fault_q <= 1'b0;
        wake_q <= 1'b1;
        n_gen_idle <= n_gen_idle + 1;
      end
      // another walk's fill evicts the entry; the fault register is replaced
      if ($urandom_range(255, 0) == 0 && filled_q) begin
        filled_q <= 1'b0;
        n_evicts <= n_evicts + 1;
        // half the time software has rewritten the PTE with D clear meanwhile
        if ($urandom_range(1, 0) == 0) pte_d_q <= 1'b0;
      end
      if ($urandom_range(255, 0) == 0) fault_q <= 1'b0;
    end
  end

endmodule
