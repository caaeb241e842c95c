// wk_iq_age: age matrix and oldest-first select of one issue queue.
// One flop per pair of entries (upper triangle) says which of the two is older. Entries
// allocated at an edge are younger than every entry allocated before and are ordered among
// themselves by dispatch slot (slot 0 oldest). Select is combinational: for each of REQS
// request vectors, gnt_o grants the requesting entry that no older requesting entry precedes
// (one AND per pair, one OR per entry: no priority chain, no search). A pair bit is written
// whenever either entry is allocated, so stale bits of free entries are never used.
module wk_iq_age #(
    parameter int unsigned ENTRIES = 8,
    parameter int unsigned DIS_W   = 3,
    parameter int unsigned REQS    = 1
) (
    input  logic                          clk_i,    // clock
    input  logic                          rst_ni,   // asynchronous reset, active low
    // Allocation (S1): one-hot entry per dispatch slot, zero for an unused slot
    input  logic [DIS_W-1:0][ENTRIES-1:0] alloc_i,
    // Select (I1)
    input  logic [ REQS-1:0][ENTRIES-1:0] req_i,    // requesting entries per port
    output logic [ REQS-1:0][ENTRIES-1:0] gnt_o     // oldest requesting entry per port
);

  if (ENTRIES < 2 || DIS_W < 1 || REQS < 1) begin : g_bad_param
    $error("wk_iq_age: need ENTRIES >= 2, DIS_W >= 1, REQS >= 1");
  end

  // One bit per pair i < j: entry i is older than entry j.
  localparam int unsigned PAIRS = ENTRIES * (ENTRIES - 1) / 2;

  // Position of pair (i, j), i < j, in the triangle (row i starts after rows 0 to i-1).
  function automatic int unsigned pair(int unsigned i, int unsigned j);
    return i * ENTRIES - (i * (i + 1)) / 2 + (j - i - 1);
  endfunction

  logic [  PAIRS-1:0] older_q;
  logic [  PAIRS-1:0] older_d;
  logic [ENTRIES-1:0] alloc_any;

  always_comb begin
    alloc_any = '0;
    for (int unsigned k = 0; k < DIS_W; k++) alloc_any = alloc_any | alloc_i[k];
  end

  // Pair update: only i new -> i younger; only j new -> i older; both new -> by slot.
  always_comb begin
    older_d = older_q;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      for (int unsigned j = i + 1; j < ENTRIES; j++) begin
        logic i_first;
        i_first = 1'b0;
        for (int unsigned a = 0; a < DIS_W; a++) begin
          for (int unsigned b = a + 1; b < DIS_W; b++) begin
            if (alloc_i[a][i] && alloc_i[b][j]) i_first = 1'b1;
          end
        end
        if (alloc_any[i] && alloc_any[j]) older_d[pair(i, j)] = i_first;
        else if (alloc_any[i]) older_d[pair(i, j)] = 1'b0;
        else if (alloc_any[j]) older_d[pair(i, j)] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) older_q <= '0;
    else older_q <= older_d;
  end

  // Entry e is granted when it requests and no entry older than it requests.
  always_comb begin
    for (int unsigned r = 0; r < REQS; r++) begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        logic blocked;
        blocked = 1'b0;
        for (int unsigned j = 0; j < ENTRIES; j++) begin
          if (j < e) blocked = blocked | (req_i[r][j] & older_q[pair(j, e)]);
          else if (j > e) blocked = blocked | (req_i[r][j] & ~older_q[pair(e, j)]);
        end
        gnt_o[r][e] = req_i[r][e] & ~blocked;
      end
    end
  end

endmodule
