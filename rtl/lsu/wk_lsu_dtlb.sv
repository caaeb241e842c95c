// wk_lsu_dtlb: the DTLB port group of the load-store unit, Bare translation until the MMU
// lands. Combinational in M2: the physical address is VA[55:0]; a virtual address with a
// non-zero bit above bit 55 is an access fault. The CSR state is the future translation
// context (privilege, satp); in Bare mode it only marks a privileged access.
module wk_lsu_dtlb
  import wk_pkg::*;
(
    input  wk_vaddr_t     vaddr_i,      // M2 virtual address
    input  wk_csr_state_t csr_state_i,
    output wk_paddr_t     paddr_o,
    output logic          fault_o,      // access fault (bits above the physical address)
    output logic          priv_o        // privileged access (AxPROT[0])
);

  assign paddr_o = vaddr_i[PADDR_W-1:0];
  assign fault_o = |vaddr_i[VADDR_W-1:PADDR_W];
  assign priv_o  = (csr_state_i.ld_st_priv != PRIV_U);

  logic unused_state;
  assign unused_state = ^{csr_state_i.priv, csr_state_i.sum, csr_state_i.mxr,
                          csr_state_i.satp_mode, csr_state_i.satp_asid, csr_state_i.satp_ppn,
                          csr_state_i.fs, csr_state_i.frm, csr_state_i.wkctrl,
                          csr_state_i.ucnt_read_ok};

endmodule
