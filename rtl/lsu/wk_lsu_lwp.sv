// wk_lsu_lwp: load-wait predictor of the load-store unit. 2**LWP_IDX_W wait bits in flops,
// indexed by lwp_index() of the load's PC. Read combinationally in M1 (the pipeline op's index
// from the LQ), the bit is registered into M2 by the pipeline; forced to zero when the enable
// (wkctrl.LOAD_WAIT) is low. A violation request sets the victim's bit at the end of its cycle
// (the write is not bypassed to a read of the same cycle). Every CLEAR_CYCLES cycles a
// free-running counter clears all bits, so a load that stopped conflicting speculates again.
// The bits are a hint: any value is correct.
module wk_lsu_lwp
  import wk_lsu_pkg::*;
#(
    parameter int unsigned CLEAR_CYCLES = 16384
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    // Control: wkctrl.LOAD_WAIT
    input  logic        enable_i,
    // M1 read
    input  wk_lwp_idx_t rd_idx_i,
    output logic        rd_wait_o,
    // Training by a violation request
    input  logic        train_valid_i,
    input  wk_lwp_idx_t train_idx_i
);

  localparam int unsigned Entries = 2 ** LWP_IDX_W;
  localparam int unsigned CntW = $clog2(CLEAR_CYCLES);

  if (CLEAR_CYCLES < 2 || (CLEAR_CYCLES & (CLEAR_CYCLES - 1)) != 0) begin : g_bad_clear
    $error("wk_lsu_lwp: CLEAR_CYCLES must be a power of two of at least 2");
  end

  logic [Entries-1:0] wait_q;
  logic [Entries-1:0] wait_d;
  logic [   CntW-1:0] clear_cnt_q;
  logic               clear_now;

  // The counter wraps every CLEAR_CYCLES cycles; the wrap cycle clears every bit (a training
  // write in that cycle is lost, which only delays the next wait of that load).
  assign clear_now = (clear_cnt_q == CntW'(CLEAR_CYCLES - 1));

  always_comb begin
    wait_d = wait_q;
    if (train_valid_i) wait_d[train_idx_i] = 1'b1;
    if (clear_now) wait_d = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q      <= '0;
      clear_cnt_q <= '0;
    end else begin
      wait_q      <= wait_d;
      clear_cnt_q <= clear_cnt_q + CntW'(1);
    end
  end

  assign rd_wait_o = enable_i && wait_q[rd_idx_i];

endmodule
