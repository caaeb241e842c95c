// wk_cdc_fifo_formal: SymbiYosys harness of wk_cdc_fifo, bound into the proved instance; proved
// with two free clocks (sby multiclock: a step is any change of either clock).
// Immediate assertions only (the form the Yosys proof takes); each has a concurrent twin of the
// same name after its f_ prefix (a_) in wk_cdc_fifo_sva or wk_rst_sync_sva, which the Verilator
// unit tests run. Inputs are free in functional mode (test_mode_i low); both resets are low in
// the first step and either may fall again at any step. At every step: a reset input resets
// both sides, no ready or valid in reset, the Gray copies match the binary pointers, the reset
// synchronizers never hold 10, the occupancy stays within DEPTH overall and as each side sees
// it, each synchronizer stage holds a pointer no newer than the stage before it; since the last
// edge of its clock with no reset since, each pointer moved by at most one and its Gray copy by
// at most one bit, and a waiting read output held. A tracked word, picked by a free input at
// any write, is read out in order and unchanged.
module wk_cdc_fifo_formal #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 8,
    localparam int unsigned AddrWidth = $clog2(DEPTH),
    localparam int unsigned PtrWidth = AddrWidth + 1
) (
    input logic                              test_mode_i,
    input logic                              wr_clk_i,
    input logic                              wr_rst_ni,
    input logic                              wr_valid_i,
    input logic                              wr_ready_o,
    input logic [   WIDTH-1:0]               wr_data_i,
    input logic                              rd_clk_i,
    input logic                              rd_rst_ni,
    input logic                              rd_valid_o,
    input logic                              rd_ready_i,
    input logic [   WIDTH-1:0]               rd_data_o,
    // Internal state of the instance
    input logic                              wr_side_rst_n,
    input logic                              rd_side_rst_n,
    input logic [PtrWidth-1:0]               wr_ptr_q,
    input logic [PtrWidth-1:0]               wr_gray_q,
    input logic [PtrWidth-1:0]               rd_ptr_q,
    input logic [PtrWidth-1:0]               rd_gray_q,
    input logic [   WIDTH-1:0]               mem_q        [DEPTH],
    input logic [         1:0][PtrWidth-1:0] wr_sync_q,             // read pointer, write domain
    input logic [         1:0][PtrWidth-1:0] rd_sync_q,             // write pointer, read domain
    input logic [         1:0]               wr_rst_sync_q,         // write-side reset synchronizer
    input logic [         1:0]               rd_rst_sync_q          // read-side reset synchronizer
);

  typedef logic [PtrWidth-1:0] ptr_t;

  function automatic ptr_t gray_to_bin(ptr_t gray);
    ptr_t bin;
    bin[PtrWidth-1] = gray[PtrWidth-1];
    for (int i = PtrWidth - 2; i >= 0; i--) bin[i] = bin[i+1] ^ gray[i];
    return bin;
  endfunction

  function automatic ptr_t bin_to_gray(ptr_t bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic int unsigned ones(ptr_t value);
    int unsigned count;
    count = 0;
    for (int unsigned i = 0; i < PtrWidth; i++) count += 32'(value[i]);
    return count;
  endfunction

  logic pick;
  logic init;
  logic [31:0] unused_const;

  wk_formal_free u_free (
      .seq_o  (pick),
      .const_o(unused_const),
      .init_o (init)
  );

  logic both_rst_n;

  assign both_rst_n = wr_rst_ni & rd_rst_ni;

  always_comb begin
    assume (!test_mode_i);
    if (init) assume (!both_rst_n);
  end

  // Pointers as binary values; distances are modulo 2^PtrWidth, as in the design.
  ptr_t wr_rd_ptr;  // read pointer as the write side sees it
  ptr_t wr_rd_ptr_0;  // first synchronizer stage into the write domain
  ptr_t rd_wr_ptr;  // write pointer as the read side sees it
  ptr_t rd_wr_ptr_0;  // first synchronizer stage into the read domain

  assign wr_rd_ptr   = gray_to_bin(wr_sync_q[1]);
  assign wr_rd_ptr_0 = gray_to_bin(wr_sync_q[0]);
  assign rd_wr_ptr   = gray_to_bin(rd_sync_q[1]);
  assign rd_wr_ptr_0 = gray_to_bin(rd_sync_q[0]);

  // Tracked word: taken at a write when pick is high and no word was taken since the last reset;
  // done_q is set when the read side takes it. Both end with a reset input.
  logic             trk_q;
  ptr_t             trk_ptr_q;
  logic [WIDTH-1:0] trk_data_q;
  logic             done_q;
  logic             wr_push;
  logic             rd_pop;
  logic             trk_live;

  assign wr_push  = wr_valid_i & wr_ready_o;
  assign rd_pop   = rd_valid_o & rd_ready_i;
  assign trk_live = trk_q & ~done_q;

  always_ff @(posedge wr_clk_i or negedge both_rst_n) begin
    if (!both_rst_n) begin
      trk_q     <= 1'b0;
      trk_ptr_q <= '0;
    end else if (!trk_q && wr_push && pick) begin
      trk_q     <= 1'b1;
      trk_ptr_q <= wr_ptr_q;
    end
  end

  always_ff @(posedge wr_clk_i) begin
    if (!trk_q && wr_push && pick) trk_data_q <= wr_data_i;
  end

  always_ff @(posedge rd_clk_i or negedge both_rst_n) begin
    if (!both_rst_n) done_q <= 1'b0;
    else if (trk_live && rd_pop && rd_ptr_q == trk_ptr_q) done_q <= 1'b1;
  end

  // Properties at every step.
  always_comb begin
    f_wr_rst_sync_form : assert (wr_rst_sync_q != 2'b10);
    f_rd_rst_sync_form : assert (rd_rst_sync_q != 2'b10);
    f_rst_both : assert (both_rst_n || (!wr_side_rst_n && !rd_side_rst_n));
    f_wr_not_ready_in_reset : assert (wr_side_rst_n || !wr_ready_o);
    f_rd_not_valid_in_reset : assert (rd_side_rst_n || !rd_valid_o);
    f_wr_gray : assert (wr_gray_q == bin_to_gray(wr_ptr_q));
    f_rd_gray : assert (rd_gray_q == bin_to_gray(rd_ptr_q));
    f_occupancy : assert (32'(ptr_t'(wr_ptr_q - rd_ptr_q)) <= DEPTH);
    // Read domain: rd_ptr_q <= second stage <= first stage <= wr_ptr_q.
    f_rd_sync_order :
    assert (ptr_t'(rd_wr_ptr - rd_ptr_q) <= ptr_t'(rd_wr_ptr_0 - rd_ptr_q) &&
            ptr_t'(rd_wr_ptr_0 - rd_ptr_q) <= ptr_t'(wr_ptr_q - rd_ptr_q));
    // Write domain: second stage <= first stage <= rd_ptr_q.
    f_wr_sync_order :
    assert (ptr_t'(wr_rd_ptr_0 - wr_rd_ptr) <= ptr_t'(rd_ptr_q - wr_rd_ptr) &&
            ptr_t'(rd_ptr_q - wr_rd_ptr) <= ptr_t'(wr_ptr_q - wr_rd_ptr));
    f_wr_occupancy : assert (32'(ptr_t'(wr_ptr_q - wr_rd_ptr)) <= DEPTH);
    f_rd_occupancy : assert (32'(ptr_t'(rd_wr_ptr - rd_ptr_q)) <= DEPTH);
    f_trk_inside : assert (!trk_live || ptr_t'(trk_ptr_q - rd_ptr_q) < ptr_t'(wr_ptr_q - rd_ptr_q));
    f_trk_stored : assert (!trk_live || mem_q[trk_ptr_q[AddrWidth-1:0]] == trk_data_q);
    f_trk_order :
    assert (!trk_live || !rd_valid_o || rd_ptr_q != trk_ptr_q || rd_data_o == trk_data_q);
  end

  // Reachability (mode cover only; the proof ignores them): DEPTH entries in the FIFO, the
  // tracked word read out, a write while the read side is still leaving reset.
  always_comb begin
    c_full : cover (32'(ptr_t'(wr_ptr_q - rd_ptr_q)) == DEPTH);
    c_trk_delivered : cover (trk_live && rd_pop && rd_ptr_q == trk_ptr_q);
    c_write_in_rd_reset : cover (wr_push && !rd_side_rst_n);
  end

  // Edge properties, kept inductive with free clocks: each side samples its Gray pointer and
  // its read output at its own edges, and the step since its last edge is checked at every step
  // while no reset came since that edge (live_q).
  logic             wr_live_q;
  ptr_t             wr_gray_last_q;
  logic             rd_live_q;
  ptr_t             rd_gray_last_q;
  logic             rd_hold_q;
  logic [WIDTH-1:0] rd_data_last_q;
  logic             wr_live;
  logic             rd_live;

  always_ff @(posedge wr_clk_i or negedge wr_side_rst_n) begin
    if (!wr_side_rst_n) wr_live_q <= 1'b0;
    else wr_live_q <= 1'b1;
  end

  always_ff @(posedge rd_clk_i or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) rd_live_q <= 1'b0;
    else rd_live_q <= 1'b1;
  end

  always_ff @(posedge wr_clk_i) wr_gray_last_q <= wr_gray_q;

  always_ff @(posedge rd_clk_i) begin
    rd_gray_last_q <= rd_gray_q;
    rd_hold_q      <= rd_valid_o & ~rd_ready_i;
    rd_data_last_q <= rd_data_o;
  end

  assign wr_live = wr_side_rst_n & wr_live_q;
  assign rd_live = rd_side_rst_n & rd_live_q;

  always_comb begin
    f_wr_ptr_step : assert (!wr_live || ptr_t'(wr_ptr_q - gray_to_bin(wr_gray_last_q)) <= 1);
    f_rd_ptr_step : assert (!rd_live || ptr_t'(rd_ptr_q - gray_to_bin(rd_gray_last_q)) <= 1);
    f_wr_gray_one_bit : assert (!wr_live || ones(wr_gray_q ^ wr_gray_last_q) <= 1);
    f_rd_gray_one_bit : assert (!rd_live || ones(rd_gray_q ^ rd_gray_last_q) <= 1);
    f_rd_held : assert (!rd_live || !rd_hold_q || (rd_valid_o && rd_data_o == rd_data_last_q));
  end

endmodule
