// tb_mmu_pkg: the classes of the MMU unit testbench tb_mmu, one per included file: the memory
// image of the page tables with its write history (tb_mmu_image), the reference model of
// translation, PMP and sfence.vma (tb_mmu_ref), the page-table generator (tb_mmu_ptgen) and
// the walkers' memory agent (tb_mmu_mem), the model of the D-cache's walker port (tb_mmu_dc)
// and the checker of A/D updates (tb_mmu_adchk), with the byte-wise PMP model shared with
// tb_mmu_tlb and tb_mmu_pmp (tb_mmu_pmp_model.svh) and the testbench's types.
package tb_mmu_pkg;

  `include "tb_mmu_pmp_model.svh"
  `include "tb_mmu_types.svh"
  `include "tb_mmu_image.svh"
  `include "tb_mmu_ref.svh"
  `include "tb_mmu_ptgen.svh"
  `include "tb_mmu_mem.svh"
  `include "tb_mmu_dc.svh"
  `include "tb_mmu_adchk.svh"

endpackage
