// wk_lsu_sq_search: store-queue search of a load in M2 (combinational).
// Older stores are the SQ entries in [SQ head, the load's sq_ptr). If the load is predicted to
// wait and one of them has no address yet, the load waits for the youngest such store.
// Otherwise stores without an address are passed over (the store-address search catches a
// later conflict) and the youngest older store with a
// valid, matching address (same double word, overlapping bytes) decides: it covers the load:
// forward when its data is valid, else wait for the data; it overlaps partly: wait until it
// leaves the SQ. No match: the value comes from the cache. "Youngest older" is the highest index
// below sq_ptr, else (when the window wraps) the highest index at or above the head.
module wk_lsu_sq_search
  import wk_pkg::*;
  import wk_lsu_pkg::*;
#(
    parameter int unsigned ENTRIES = wk_cfg_pkg::SQ_ENTRIES
) (
    // The load
    input  logic       [PADDR_W-1:3]              ld_dw_i,       // double-word address
    input  logic       [        7:0]              ld_mask_i,     // byte mask in the double word
    input  wk_sq_ptr_t                            ld_sq_ptr_i,   // first younger SQ entry
    input  logic                                  ld_wait_i,     // load-wait prediction
    input  wk_sq_ptr_t                            sq_head_i,
    // Store entries
    input  logic       [ENTRIES-1:0]              addr_valid_i,
    input  logic       [ENTRIES-1:0]              nomatch_i,     // never forwards or blocks
    input  logic       [ENTRIES-1:0]              data_valid_i,
    input  logic       [ENTRIES-1:0][PADDR_W-1:3] dw_i,
    input  logic       [ENTRIES-1:0][        7:0] mask_i,
    output wk_srch_t                              result_o
);

  logic [ENTRIES-1:0] older;
  logic [ENTRIES-1:0] unknown;
  logic [ENTRIES-1:0] match;
  logic [ENTRIES-1:0] below;  // index below the load's sq_ptr index

  always_comb begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      older[i] = sq_idx_in(i, sq_head_i, ld_sq_ptr_i);
      below[i] = (i < int'(ld_sq_ptr_i.idx));
      unknown[i] = older[i] && !addr_valid_i[i];
      match[i] = older[i] && addr_valid_i[i] && !nomatch_i[i] && (dw_i[i] == ld_dw_i)
          && ((mask_i[i] & ld_mask_i) != 8'h00);
    end
  end

  // Highest set index of v
  function automatic logic [SQ_IDX_W-1:0] last_set(logic [ENTRIES-1:0] v);
    logic [SQ_IDX_W-1:0] r;
    r = '0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      if (v[i]) r = SQ_IDX_W'(i);
    end
    return r;
  endfunction

  function automatic logic [SQ_IDX_W-1:0] youngest(logic [ENTRIES-1:0] v, logic [ENTRIES-1:0] lo);
    return |(v & lo) ? last_set(v & lo) : last_set(v & ~lo);
  endfunction

  logic [SQ_IDX_W-1:0] unk_idx;
  logic [SQ_IDX_W-1:0] m_idx;
  logic                covers;

  assign unk_idx = youngest(unknown, below);
  assign m_idx   = youngest(match, below);
  assign covers  = ((mask_i[m_idx] & ld_mask_i) == ld_mask_i);

  // The wrap bit of an older entry: the load's when the index is below its sq_ptr, else the
  // other one.
  function automatic wk_sq_ptr_t full_ptr(logic [SQ_IDX_W-1:0] idx);
    wk_sq_ptr_t p;
    p.idx  = idx;
    p.wrap = (idx < ld_sq_ptr_i.idx) ? ld_sq_ptr_i.wrap : ~ld_sq_ptr_i.wrap;
    return p;
  endfunction

  always_comb begin
    result_o.kind = SRCH_NONE;
    result_o.wait_kind = WAIT_ADDR;
    result_o.ptr = full_ptr(m_idx);
    if (ld_wait_i && |unknown) begin
      result_o.kind = SRCH_WAIT;
      result_o.wait_kind = WAIT_ADDR;
      result_o.ptr = full_ptr(unk_idx);
    end else if (|match) begin
      if (!covers) begin
        result_o.kind = SRCH_WAIT;
        result_o.wait_kind = WAIT_LEAVE;
      end else if (!data_valid_i[m_idx]) begin
        result_o.kind = SRCH_WAIT;
        result_o.wait_kind = WAIT_DATA;
      end else begin
        result_o.kind = SRCH_FWD;
      end
    end
  end

endmodule
