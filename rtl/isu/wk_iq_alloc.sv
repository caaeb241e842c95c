// wk_iq_alloc: issue-queue entry allocation for up to DIS_W dispatch slots per cycle.
// Combinational. The valid slots, in slot order, take the free entries in increasing index
// order: slot_entry_o[k] is the one-hot entry of slot k (zero when slot k is not valid or no
// free entry is left for it). Dispatch never sends more ops than free entries, so in use every
// valid slot gets one. The free vector comes from registers (entries freed at an edge are
// allocated from the next cycle), so only the slot mapping depends on the dispatch inputs.
module wk_iq_alloc #(
    parameter int unsigned ENTRIES = 8,
    parameter int unsigned DIS_W   = 3
) (
    input  logic [ENTRIES-1:0]              free_i,        // entry is free
    input  logic [  DIS_W-1:0]              slot_valid_i,  // slot allocates an entry
    output logic [  DIS_W-1:0][ENTRIES-1:0] slot_entry_o,  // one-hot entry per slot
    output logic [ENTRIES-1:0]              alloc_o        // entries allocated
);

  if (ENTRIES < 2 || DIS_W < 1 || DIS_W > ENTRIES) begin : g_bad_param
    $error("wk_iq_alloc: need ENTRIES >= 2 and 1 <= DIS_W <= ENTRIES");
  end

  logic [DIS_W-1:0][ENTRIES-1:0] first_free;
  logic [DIS_W-1:0]              first_valid;

  wk_find_first_n #(
      .N(ENTRIES),
      .K(DIS_W)
  ) u_first_free (
      .req_i  (free_i),
      .gnt_o  (first_free),
      .valid_o(first_valid)
  );

  logic unused_first_valid;
  assign unused_first_valid = ^first_valid;

  // Slot k takes the n-th free entry, n being the number of valid slots before it.
  always_comb begin
    int unsigned n;
    n = 0;
    for (int unsigned k = 0; k < DIS_W; k++) begin
      slot_entry_o[k] = '0;
      for (int unsigned f = 0; f < DIS_W; f++) begin
        if (slot_valid_i[k] && (n == f)) slot_entry_o[k] = first_free[f];
      end
      if (slot_valid_i[k]) n = n + 1;
    end
  end

  always_comb begin
    alloc_o = '0;
    for (int unsigned k = 0; k < DIS_W; k++) alloc_o = alloc_o | slot_entry_o[k];
  end

endmodule
