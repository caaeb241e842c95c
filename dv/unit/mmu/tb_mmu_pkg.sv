// tb_mmu_pkg: the classes of the MMU unit testbench tb_mmu, one per included file: the memory
// image of the page tables with its write history (tb_mmu_image), the reference model of
// translation, PMP and sfence.vma (tb_mmu_ref), the page-table generator (tb_mmu_ptgen) and
// the walkers' memory agent (tb_mmu_mem), with the byte-wise PMP model shared with
// tb_mmu_tlb and tb_mmu_pmp (tb_mmu_pmp_model.svh) and the testbench's types.
package tb_mmu_pkg;

  `include "tb_mmu_pmp_model.svh"
  `include "tb_mmu_types.svh"
  `include "tb_mmu_image.svh"
  `include "tb_mmu_ref.svh"
  `include "tb_mmu_ptgen.svh"
  `include "tb_mmu_mem.svh"

endpackage
