// wk_cdc_fifo_sva: checker for wk_cdc_fifo, bound to every instance.
// Per domain: the Gray pointer sent to the other side changes by at most one bit per edge, the
// occupancy seen locally stays within DEPTH, the write side is not ready and the read side not
// valid in reset, and the read side holds rd_valid_o and rd_data_o until the entry is taken.
// Both domains, once a reset has been seen: a reset input resets both sides, the Gray copies
// match the binary pointers, the occupancy stays within DEPTH, each synchronizer stage holds an
// older pointer than the one before it, each pointer moves by at most one per edge, and a
// tracked word (the first one written while no word is tracked since the last reset) stays in
// its slot and is read out in order and unchanged. These are the concurrent twins of the
// SymbiYosys harness's properties (dv/formal/cdc_fifo, same names after the prefix), which the
// proof checks at every step and this checker at the edges of the named clock. With
// RST_HANDSHAKE a reset input clears only its own side, and the cross-domain checks pause
// while either side holds itself empty or is in reset.
module wk_cdc_fifo_sva #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 8,
    parameter bit RST_HANDSHAKE = 1'b0,
    localparam int unsigned AddrWidth = $clog2(DEPTH),
    localparam int unsigned PtrWidth = AddrWidth + 1
) (
    input logic wr_clk_i,
    input logic wr_rst_ni,
    input logic wr_valid_i,
    input logic [WIDTH-1:0] wr_data_i,
    input logic wr_side_rst_n,
    input logic wr_ready_o,
    input logic [PtrWidth-1:0] wr_ptr_q,
    input logic [PtrWidth-1:0] wr_gray_q,
    input logic [PtrWidth-1:0] wr_rd_gray,
    input logic rd_clk_i,
    input logic rd_rst_ni,
    input logic rd_side_rst_n,
    input logic rd_valid_o,
    input logic rd_ready_i,
    input logic [WIDTH-1:0] rd_data_o,
    input logic [PtrWidth-1:0] rd_ptr_q,
    input logic [PtrWidth-1:0] rd_gray_q,
    input logic [PtrWidth-1:0] rd_wr_gray,
    // Storage and synchronizer stages of the instance
    input logic [WIDTH-1:0] mem_q[DEPTH],
    input logic wr_hold,
    input logic rd_hold,
    input logic [1:0][PtrWidth-1:0] wr_sync_q,  // read pointer into the write domain
    input logic [1:0][PtrWidth-1:0] rd_sync_q  // write pointer into the read domain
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

  // Low from a reset until the edge after it, so that a reset pulse between two edges also
  // disables the properties that span them.
  logic wr_live_q;
  logic rd_live_q;
  // The first edge of each clock takes the flops out of their initial state (a reset that is
  // already low at time zero has no edge to act on), so the reset checks start after it.
  bit   wr_started = 1'b0;
  bit   rd_started = 1'b0;
  logic wr_off;
  logic rd_off;
  ptr_t wr_occupancy;
  ptr_t rd_occupancy;

  always_ff @(posedge wr_clk_i or negedge wr_side_rst_n) begin
    if (!wr_side_rst_n) wr_live_q <= 1'b0;
    else wr_live_q <= 1'b1;
  end

  always_ff @(posedge rd_clk_i or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) rd_live_q <= 1'b0;
    else rd_live_q <= 1'b1;
  end

  always @(posedge wr_clk_i) wr_started <= 1'b1;
  always @(posedge rd_clk_i) rd_started <= 1'b1;

  assign wr_off = !wr_started || !wr_side_rst_n || !wr_live_q;
  assign rd_off = !rd_started || !rd_side_rst_n || !rd_live_q;
  assign wr_occupancy = wr_ptr_q - gray_to_bin(wr_rd_gray);
  assign rd_occupancy = gray_to_bin(rd_wr_gray) - rd_ptr_q;

  // Random initial state is not a FIFO state: the cross-domain checks start once each side has
  // had a clock edge in reset (a reset that shows no falling edge from its initial value takes
  // effect only at such an edge).
  logic both_rst_n;
  bit   wr_reset_edge = 1'b0;
  bit   rd_reset_edge = 1'b0;
  logic reset_seen;

  assign both_rst_n = wr_rst_ni & rd_rst_ni;
  assign reset_seen = wr_reset_edge & rd_reset_edge;

  // With the reset handshake the two sides reset at different times: the cross-domain checks
  // hold only while both sides are up.
  logic xdom_off;
  assign xdom_off = RST_HANDSHAKE && (wr_hold || rd_hold || wr_off || rd_off);

  always @(posedge wr_clk_i) if (!wr_side_rst_n) wr_reset_edge <= 1'b1;
  always @(posedge rd_clk_i) if (!rd_side_rst_n) rd_reset_edge <= 1'b1;

  ptr_t wr_rd_ptr;  // read pointer as the write side sees it
  ptr_t wr_rd_ptr_0;  // first synchronizer stage into the write domain
  ptr_t rd_wr_ptr;  // write pointer as the read side sees it
  ptr_t rd_wr_ptr_0;  // first synchronizer stage into the read domain

  assign wr_rd_ptr   = gray_to_bin(wr_sync_q[1]);
  assign wr_rd_ptr_0 = gray_to_bin(wr_sync_q[0]);
  assign rd_wr_ptr   = gray_to_bin(rd_sync_q[1]);
  assign rd_wr_ptr_0 = gray_to_bin(rd_sync_q[0]);

  // Tracked word: the first write since the last reset input while no word is tracked; done_q
  // is set when the read side takes it.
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
    end else if (!trk_q && wr_push) begin
      trk_q     <= 1'b1;
      trk_ptr_q <= wr_ptr_q;
    end
  end

  always_ff @(posedge wr_clk_i) begin
    if (!trk_q && wr_push) trk_data_q <= wr_data_i;
  end

  always_ff @(posedge rd_clk_i or negedge both_rst_n) begin
    if (!both_rst_n) done_q <= 1'b0;
    else if (trk_live && rd_pop && rd_ptr_q == trk_ptr_q) done_q <= 1'b1;
  end

  // Both domains, sampled at write edges (the trackers' order at read edges)
  a_rst_both :
  assert property (@(posedge wr_clk_i) disable iff (!reset_seen || RST_HANDSHAKE)
                   !both_rst_n |-> !wr_side_rst_n && !rd_side_rst_n);

  a_wr_gray :
  assert property (@(posedge wr_clk_i) disable iff (!reset_seen) wr_gray_q == bin_to_gray(
      wr_ptr_q
  ));

  a_rd_gray :
  assert property (@(posedge rd_clk_i) disable iff (!reset_seen) rd_gray_q == bin_to_gray(
      rd_ptr_q
  ));

  a_occupancy :
  assert property (@(posedge wr_clk_i) disable iff (!reset_seen || xdom_off)
                   32'(ptr_t'(wr_ptr_q - rd_ptr_q)) <= DEPTH);

  a_rd_sync_order :
  assert property (@(posedge rd_clk_i) disable iff (!reset_seen || xdom_off)
                   ptr_t'(rd_wr_ptr - rd_ptr_q) <= ptr_t'(rd_wr_ptr_0 - rd_ptr_q) &&
                   ptr_t'(rd_wr_ptr_0 - rd_ptr_q) <= ptr_t'(wr_ptr_q - rd_ptr_q));

  a_wr_sync_order :
  assert property (@(posedge wr_clk_i) disable iff (!reset_seen || xdom_off)
                   ptr_t'(wr_rd_ptr_0 - wr_rd_ptr) <= ptr_t'(rd_ptr_q - wr_rd_ptr) &&
                   ptr_t'(rd_ptr_q - wr_rd_ptr) <= ptr_t'(wr_ptr_q - wr_rd_ptr));

  a_trk_inside :
  assert property (@(posedge wr_clk_i) disable iff (!reset_seen || xdom_off)
                   trk_live |-> ptr_t'(trk_ptr_q - rd_ptr_q) < ptr_t'(wr_ptr_q - rd_ptr_q));

  a_trk_stored :
  assert property (@(posedge wr_clk_i) disable iff (!reset_seen || xdom_off)
                   trk_live |-> mem_q[trk_ptr_q[AddrWidth-1:0]] == trk_data_q);

  a_trk_order :
  assert property (@(posedge rd_clk_i) disable iff (!reset_seen || xdom_off)
                   trk_live && rd_valid_o && rd_ptr_q == trk_ptr_q |-> rd_data_o == trk_data_q);

  // Write domain
  a_wr_ptr_step :
  assert property (@(posedge wr_clk_i) disable iff (wr_off) ptr_t'(wr_ptr_q - $past(
      wr_ptr_q
  )) <= 1);

  a_wr_gray_one_bit :
  assert property (@(posedge wr_clk_i) disable iff (wr_off) $countones(
      wr_gray_q ^ $past(wr_gray_q)
  ) <= 1);

  a_wr_occupancy :
  assert property (@(posedge wr_clk_i) disable iff (wr_off) 32'(wr_occupancy) <= DEPTH);

  a_wr_not_ready_in_reset :
  assert property (@(posedge wr_clk_i) wr_started && !wr_side_rst_n |-> !wr_ready_o);

  // Read domain
  a_rd_ptr_step :
  assert property (@(posedge rd_clk_i) disable iff (rd_off) ptr_t'(rd_ptr_q - $past(
      rd_ptr_q
  )) <= 1);

  a_rd_gray_one_bit :
  assert property (@(posedge rd_clk_i) disable iff (rd_off) $countones(
      rd_gray_q ^ $past(rd_gray_q)
  ) <= 1);

  a_rd_occupancy :
  assert property (@(posedge rd_clk_i) disable iff (rd_off) 32'(rd_occupancy) <= DEPTH);

  a_rd_not_valid_in_reset :
  assert property (@(posedge rd_clk_i) rd_started && !rd_side_rst_n |-> !rd_valid_o);

  a_rd_held :
  assert property (@(posedge rd_clk_i) disable iff (rd_off)
                   rd_valid_o && !rd_ready_i |=> rd_valid_o && $stable(
      rd_data_o
  ));

endmodule
