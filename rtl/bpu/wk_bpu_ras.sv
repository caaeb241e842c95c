// wk_bpu_ras: return stack of the prediction unit, with checkpoint repair.
// RAS_ENTRIES words of PC[63:1] with a valid bit each and a pointer at the top word; circular
// (overflow overwrites the oldest word). Read: the top word, combinational from the pointer
// register (P1). Update, one per cycle at the clock edge: an optional restore from a
// checkpoint (pointer and top word) followed by an optional push or pop on the restored state.
// Restore and push write two different words in the same cycle.
// Reset: pointer and valid bits cleared; the words are not reset.
module wk_bpu_ras
  import wk_pkg::*;
  import wk_bpu_pkg::*;
#(
    parameter int unsigned RAS_ENTRIES = wk_cfg_pkg::RAS_ENTRIES
) (
    input  logic                       clk_i,                // clock
    input  logic                       rst_ni,               // asynchronous reset, active low
    // Top of stack (P1)
    output logic       [RAS_PTR_W-1:0] top_ptr_o,            // pointer, for the checkpoint
    output logic                       top_valid_o,          // the top word was pushed since reset
    output wk_bpu_pc_t                 top_o,                // return address at the top
    // Update
    input  logic                       restore_i,            // restore from the checkpoint first
    input  logic       [RAS_PTR_W-1:0] restore_ptr_i,        // checkpoint pointer
    input  logic                       restore_top_valid_i,  // checkpoint top valid bit
    input  wk_bpu_pc_t                 restore_top_i,        // checkpoint top word
    input  logic                       push_i,               // push push_pc_i
    input  wk_bpu_pc_t                 push_pc_i,
    input  logic                       pop_i                 // pop (ignored with push_i)
);

  localparam int unsigned PtrW = (RAS_ENTRIES > 1) ? $clog2(RAS_ENTRIES) : 1;

  if ((RAS_ENTRIES < 2) || ((RAS_ENTRIES & (RAS_ENTRIES - 1)) != 0)) begin : g_bad_entries
    $error("wk_bpu_ras: RAS_ENTRIES must be a power of two, at least 2");
  end
  if (PtrW > RAS_PTR_W) begin : g_bad_ptr
    $error("wk_bpu_ras: RAS_ENTRIES exceeds the checkpoint pointer of wk_cfg_pkg::RAS_ENTRIES");
  end

  typedef logic [PtrW-1:0] ptr_t;

  ptr_t                         ptr_q;
  ptr_t                         ptr_d;
  ptr_t                         base_ptr;
  ptr_t                         push_ptr;
  logic       [RAS_ENTRIES-1:0] valid_q;
  wk_bpu_pc_t                   stack_q  [RAS_ENTRIES];

  // Pointer after the restore, then the push or pop.
  always_comb begin
    base_ptr = restore_i ? ptr_t'(restore_ptr_i) : ptr_q;
    push_ptr = base_ptr + ptr_t'(1);
    ptr_d    = base_ptr;
    if (push_i) ptr_d = push_ptr;
    else if (pop_i) ptr_d = base_ptr - ptr_t'(1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ptr_q <= '0;
    else ptr_q <= ptr_d;
  end

  // Word writes: the restored top at the checkpoint pointer, the pushed address above it.
  for (genvar i = 0; i < RAS_ENTRIES; i++) begin : g_word
    logic restore_we;
    logic push_we;
    assign restore_we = restore_i && (ptr_t'(restore_ptr_i) == ptr_t'(i));
    assign push_we    = push_i && (push_ptr == ptr_t'(i));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) valid_q[i] <= 1'b0;
      else if (push_we) valid_q[i] <= 1'b1;
      else if (restore_we) valid_q[i] <= restore_top_valid_i;
    end

    always_ff @(posedge clk_i) begin
      if (push_we) stack_q[i] <= push_pc_i;
      else if (restore_we) stack_q[i] <= restore_top_i;
    end
  end

  assign top_ptr_o   = RAS_PTR_W'(ptr_q);
  assign top_valid_o = valid_q[ptr_q];
  assign top_o       = stack_q[ptr_q];

endmodule
