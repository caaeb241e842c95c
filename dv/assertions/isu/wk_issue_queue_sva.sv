// wk_issue_queue_sva: checker bound into every wk_issue_queue.
// Grants one-hot or zero per port, subsets of the requests, disjoint across ports, non-zero
// when any entry requests, and always the oldest request by an independent allocation-order
// count; allocation only into invalid entries and never beyond the free count; the registered
// free count equals the invalid entries; half states consistent with the entry; spec lasts one
// cycle; no issue of an op that this cycle's resolution or flush kills.
module wk_issue_queue_sva
  import wk_pkg::*;
  import wk_isu_pkg::*;
#(
    parameter int unsigned ENTRIES = 8,
    parameter int unsigned PORTS = 1,
    parameter int unsigned DIS_W = 3,
    parameter bit HAS_STD = 1'b0,
    localparam int unsigned REQS = PORTS + (HAS_STD ? 1 : 0),
    localparam int unsigned FREE_W = $clog2(ENTRIES + 1)
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic          [  DIS_W-1:0]              dis_valid_i,
    input logic          [  DIS_W-1:0][ENTRIES-1:0] slot_entry,
    input logic          [ENTRIES-1:0]              valid_q,
    input logic          [ENTRIES-1:0]              main_pend_q,
    input logic          [ENTRIES-1:0]              main_spec_q,
    input logic          [ENTRIES-1:0]              std_pend_q,
    input logic          [ENTRIES-1:0]              std_spec_q,
    input logic          [ENTRIES-1:0]              split_q,
    input logic          [   REQS-1:0][ENTRIES-1:0] req,
    input logic          [   REQS-1:0][ENTRIES-1:0] gnt,
    input logic          [ FREE_W-1:0]              free_q,
    input logic                                     empty_q,
    input logic          [  PORTS-1:0]              iss_valid_o,
    input wk_exec_uop_t  [  PORTS-1:0]              iss_uop_o,
    input logic                                     std_valid_o,
    input wk_exec_uop_t                             std_uop_o,
    input wk_br_update_t                            br_update_i,
    input logic                                     flush_i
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

  default disable iff (off);

  // Allocation order: a sequence number per entry, from the checker's own counter.
  longint unsigned seq_q[ENTRIES];
  longint unsigned next_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_seq_q <= 0;
      for (int unsigned e = 0; e < ENTRIES; e++) seq_q[e] <= 0;
    end else begin
      longint unsigned n;
      n = next_seq_q;
      for (int unsigned k = 0; k < DIS_W; k++) begin
        for (int unsigned e = 0; e < ENTRIES; e++) begin
          if (slot_entry[k][e]) seq_q[e] <= n;
        end
        if (|slot_entry[k]) n++;
      end
      next_seq_q <= n;
    end
  end

  function automatic logic oldest(logic [ENTRIES-1:0] r, logic [ENTRIES-1:0] g,
                                  longint unsigned s[ENTRIES]);
    logic ok;
    ok = 1'b1;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      for (int unsigned j = 0; j < ENTRIES; j++) begin
        if (g[e] && r[j] && (j != e) && (s[j] < s[e])) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  for (genvar r = 0; r < REQS; r++) begin : g_port
    a_gnt_onehot :
    assert property ($onehot0(gnt[r]));
    a_gnt_subset :
    assert property ((gnt[r] & ~req[r]) == '0);
    a_gnt_any :
    assert property ((req[r] != '0) |-> (gnt[r] != '0));
    a_gnt_valid :
    assert property ((gnt[r] & ~valid_q) == '0);
    a_gnt_oldest :
    assert property (oldest(req[r], gnt[r], seq_q));
    for (genvar q = r + 1; q < PORTS; q++) begin : g_other
      a_gnt_disjoint :
      assert property ((gnt[r] & gnt[q]) == '0);
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_issue
    a_no_killed_issue :
    assert property (iss_valid_o[p] |-> !op_kill(iss_uop_o[p].br_mask, br_update_i, flush_i));
  end

  a_no_killed_std :
  assert property (std_valid_o |-> !op_kill(std_uop_o.br_mask, br_update_i, flush_i));

  logic        [ENTRIES-1:0] alloc_any;
  int unsigned               slots;
  always_comb begin
    alloc_any = '0;
    slots = 0;
    for (int unsigned k = 0; k < DIS_W; k++) begin
      alloc_any = alloc_any | slot_entry[k];
      slots += 32'(dis_valid_i[k]);
    end
  end

  a_alloc_free :
  assert property ((alloc_any & valid_q) == '0);
  a_alloc_within_count :
  assert property (slots <= 32'(free_q));
  a_alloc_every_slot :
  assert property ($countones(alloc_any) == slots);
  a_free_count :
  assert property (32'(free_q) == ENTRIES - $countones(valid_q));
  a_empty :
  assert property (empty_q == (valid_q == '0));

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    a_valid_pending :
    assert property (valid_q[e] |-> (main_pend_q[e] || std_pend_q[e]));
    a_invalid_idle :
    assert property (!valid_q[e] |->
                     !(main_pend_q[e] || std_pend_q[e] || main_spec_q[e] || std_spec_q[e]));
    a_spec_pending :
    assert property ((main_spec_q[e] |-> main_pend_q[e]) and(std_spec_q[e] |-> std_pend_q[e]));
    a_spec_one_cycle :
    assert property ((main_spec_q[e] |=> !main_spec_q[e]) and(std_spec_q[e] |=> !std_spec_q[e]));
    if (HAS_STD) begin : g_std
      a_std_split :
      assert property (std_pend_q[e] |-> split_q[e]);
    end else begin : g_no_std
      a_no_std :
      assert property (!std_pend_q[e]);
    end
  end

endmodule
