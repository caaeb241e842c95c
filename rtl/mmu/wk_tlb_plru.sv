// wk_tlb_plru: tree pseudo-LRU of a fully associative TLB. ENTRIES-1 node bits in heap order
// (node 1 the root, node n has children 2n and 2n+1); a bit points to the half to replace next.
// A touch (hit or fill, the fill wins when both come in one cycle) turns every node on the
// entry's path away from it at the end of the cycle. victim_o is one-hot: the first invalid
// entry if there is one, else the entry the node bits lead to.
module wk_tlb_plru #(
    parameter int unsigned ENTRIES = 32,
    localparam int unsigned IdxW = $clog2(ENTRIES)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic [ENTRIES-1:0] valid_i,     // entry valid bits
    input  logic               hit_i,       // touch by a lookup hit
    input  logic [   IdxW-1:0] hit_idx_i,
    input  logic               fill_i,      // touch by a fill
    input  logic [   IdxW-1:0] fill_idx_i,
    output logic [ENTRIES-1:0] victim_o     // one-hot
);

  if (ENTRIES < 4 || ENTRIES > 64 || (1 << IdxW) != ENTRIES) begin : g_bad_entries
    $error("wk_tlb_plru: ENTRIES must be a power of two from 4 to 64");
  end

  logic [ENTRIES-1:1] node_q;
  logic [ENTRIES-1:1] node_d;
  logic               touch;
  logic [   IdxW-1:0] touch_idx;

  assign touch = hit_i || fill_i;
  assign touch_idx = fill_i ? fill_idx_i : hit_idx_i;

  // Path of the touched entry: at depth k the node is 1 followed by the top k index bits; its
  // bit is set to the opposite of index bit IdxW-1-k.
  always_comb begin
    int unsigned n;
    node_d = node_q;
    n = 1;
    for (int unsigned k = 0; k < IdxW; k++) begin
      node_d[n] = !touch_idx[IdxW-1-k];
      n = 2 * n + int'(touch_idx[IdxW-1-k]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_q <= '0;
    end else if (touch) begin
      node_q <= node_d;
    end
  end

  // Victim: the first invalid entry, else the tree walk
  logic [ENTRIES-1:0] tree_victim;
  logic [ENTRIES-1:0] invalid;

  always_comb begin
    int unsigned n;
    n = 1;
    for (int unsigned k = 0; k < IdxW; k++) n = 2 * n + int'(node_q[n]);
    tree_victim = '0;
    tree_victim[n-ENTRIES] = 1'b1;
  end

  assign invalid  = ~valid_i;
  assign victim_o = (invalid != '0) ? (invalid & ~(invalid - ENTRIES'(1))) : tree_victim;

endmodule
