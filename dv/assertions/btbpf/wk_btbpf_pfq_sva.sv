// wk_btbpf_pfq_sva: checker for wk_btbpf_pfq, bound to every instance by wk_btbpf_bind.sv.
// The count stays within the queue, writes never exceed the free entries, a pop only of a
// valid head, and no two valid entries hold the same compressed tag (duplicate suppression).
module wk_btbpf_pfq_sva #(
    parameter int unsigned PFQ_ENTRIES = 8,
    parameter int unsigned COUNT_W = 4,
    parameter int unsigned CTAG_W = 10
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   flush_i,
    input logic [    COUNT_W-1:0] count_q,
    input logic [    COUNT_W-1:0] n_write,
    input logic                   pop_i,
    input logic                   head_valid_o,
    input logic [PFQ_ENTRIES-1:0] entry_valid,
    input logic [     CTAG_W-1:0] ctag_q      [PFQ_ENTRIES]
);

  logic live_q;
  logic off;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  assign off = !rst_ni || !live_q;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (off); a_count_bound :
  assert property (count_q <= COUNT_W'(PFQ_ENTRIES));

  a_no_overflow :
  assert property ((count_q + n_write) <= COUNT_W'(PFQ_ENTRIES));

  a_pop_valid :
  assert property (pop_i |-> head_valid_o);

  a_valid_count :
  assert property ($countones(entry_valid) == int'(count_q));

  logic dup;
  always_comb begin
    dup = 1'b0;
    for (int unsigned i = 0; i < PFQ_ENTRIES; i++) begin
      for (int unsigned j = i + 1; j < PFQ_ENTRIES; j++) begin
        if (entry_valid[i] && entry_valid[j] && (ctag_q[i] == ctag_q[j])) dup = 1'b1;
      end
    end
  end

  a_no_duplicate :
  assert property (!dup);

  logic unused_flush;
  assign unused_flush = flush_i;

endmodule
