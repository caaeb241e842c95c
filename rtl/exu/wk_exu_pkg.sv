// wk_exu_pkg: types shared by the execution pipelines of wk_exu.
// A unit result on its way to a result bus and a completion port.
package wk_exu_pkg;

  import wk_pkg::*;

  // A result leaving an execution unit into the result-bus and completion registers.
  typedef struct packed {
    logic        valid;
    logic        rd_we;
    wk_preg_t    pdst;
    wk_rob_ptr_t rob_ptr;
    wk_br_mask_t br_mask;  // resolution of this cycle already cleared
    wk_xlen_t    data;
  } wk_exu_result_t;

endpackage
