// lsu_tb_dtlb: the DTLB side of the LSU unit test, answering in the same cycle as the MMU's
// DTLB does (M2). Bare translation (identity; bits above 55 non-zero are an access fault),
// except in the translated windows of lsu_tb_pkg: pool pages, the error-line page, a read-only
// page (store page fault), a page without access (page faults), a PMP-denied page (access
// faults) and a page whose lookups miss half of the time (a walk in flight: the LSU replays the
// op through the ROB). The miss decision of each cycle is drawn at the clock edge before it.
module lsu_tb_dtlb
  import wk_pkg::*;
  import wk_mmu_pkg::*;
  import lsu_tb_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  wk_tlb_req_t lsu_mmu_dtlb_req_i,
    output wk_tlb_rsp_t mmu_lsu_dtlb_rsp_o
);

  logic miss_draw;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) miss_draw <= 1'b0;
    else miss_draw <= 1'($urandom_range(1, 0));
  end

  always_comb begin
    longint unsigned va;
    int unsigned page;
    pg_kind_e k;
    bit st;
    va = longint'(lsu_mmu_dtlb_req_i.vaddr);
    st = (lsu_mmu_dtlb_req_i.kind == ACC_STORE);
    mmu_lsu_dtlb_rsp_o = '0;
    mmu_lsu_dtlb_rsp_o.paddr = wk_paddr_t'(to_pa(va));
    if (!in_win(va)) begin
      mmu_lsu_dtlb_rsp_o.access_fault = (va[63:56] != '0);
    end else begin
      page = int'((va - WinBase) >> 12);
      k = win_kind(page);
      case (k)
        PG_RO:   mmu_lsu_dtlb_rsp_o.page_fault = st;
        PG_NONE: mmu_lsu_dtlb_rsp_o.page_fault = 1'b1;
        PG_PMP:  mmu_lsu_dtlb_rsp_o.access_fault = 1'b1;
        PG_MISS: mmu_lsu_dtlb_rsp_o.miss = miss_draw;
        default: ;
      endcase
      if (mmu_lsu_dtlb_rsp_o.miss) mmu_lsu_dtlb_rsp_o.paddr = '0;
    end
  end

endmodule
