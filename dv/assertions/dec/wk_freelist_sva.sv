// wk_freelist_sva: checker for wk_freelist, bound to every instance.
// The count stays within the FIFO size and covers every allocation; the registers given to the
// slots of one group are distinct; the committed head is never ahead of the head (at most Cap
// registers in flight); a restored head lies between the committed head and the current head;
// a flush leaves the list full.
module wk_freelist_sva #(
    parameter  int unsigned NUM_PREGS = wk_cfg_pkg::INT_PREGS,
    parameter  int unsigned ALLOC_W   = wk_cfg_pkg::DECODE_W,
    parameter  int unsigned FREE_W    = wk_cfg_pkg::COMMIT_W,
    parameter  int unsigned CKPTS     = wk_cfg_pkg::BR_CHECKPOINTS,
    localparam int unsigned Cap       = NUM_PREGS - 32,
    localparam int unsigned PregW     = $clog2(NUM_PREGS),
    localparam int unsigned CntW      = $clog2(Cap + 1),
    localparam int unsigned TagW      = (CKPTS > 1) ? $clog2(CKPTS) : 1,
    localparam int unsigned IdxW      = (Cap > 1) ? $clog2(Cap) : 1
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic [ALLOC_W-1:0]            alloc_req_i,
    input logic                          alloc_fire_i,
    input logic [ALLOC_W-1:0][PregW-1:0] alloc_preg_o,
    input logic                          alloc_ok_o,
    input logic [   CntW-1:0]            free_count_o,
    input logic                          restore_i,
    input logic [   TagW-1:0]            restore_tag_i,
    input logic                          flush_i,
    input logic [ FREE_W-1:0]            commit_we_i,
    // Internal pointers ({wrap, idx})
    input logic [     IdxW:0]            head_q,
    input logic [     IdxW:0]            cmt_head_q,
    input logic [     IdxW:0]            restore_head
);

  // Ring distance from a to b
  function automatic int unsigned ring_dist(logic [IdxW:0] a, logic [IdxW:0] b);
    if (a[IdxW] == b[IdxW]) return int'(b[IdxW-1:0]) - int'(a[IdxW-1:0]);
    return Cap + int'(b[IdxW-1:0]) - int'(a[IdxW-1:0]);
  endfunction

  a_count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(free_count_o) <= Cap);

  a_inflight_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_dist(
      cmt_head_q, head_q
  ) <= Cap && ring_dist(
      cmt_head_q, head_q
  ) + int'(free_count_o) == Cap);

  a_alloc_within_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_fire_i |-> alloc_ok_o && $countones(
      alloc_req_i
  ) <= int'(free_count_o));

  a_commit_within_inflight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      commit_we_i
  ) <= ring_dist(
      cmt_head_q, head_q
  ));

  a_restore_between_heads :
  assert property (@(posedge clk_i) disable iff (!rst_ni) restore_i && !flush_i |-> ring_dist(
      cmt_head_q, restore_head
  ) <= ring_dist(
      cmt_head_q, head_q
  ));

  logic flush_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) flush_q <= 1'b0;
    else flush_q <= flush_i;
  end

  a_full_after_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_q |-> int'(free_count_o) == Cap);

  for (genvar a = 0; a < ALLOC_W; a++) begin : g_a
    for (genvar b = a + 1; b < ALLOC_W; b++) begin : g_b
      a_distinct_in_group :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       alloc_fire_i && alloc_req_i[a] && alloc_req_i[b]
                       |-> alloc_preg_o[a] != alloc_preg_o[b]);
    end
  end

  logic unused_tag;
  assign unused_tag = ^restore_tag_i;

endmodule
