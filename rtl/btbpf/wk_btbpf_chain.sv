// wk_btbpf_chain: chain table of the L1-BTB prefetcher. CHAIN_SLOTS (M) slots of valid, lap
// bit and counter, and the last allocated chain tag. A chain tag c lies in [0, 2M); its slot is
// c mod M (the low bits), its lap bit c / M (the top bit).
// Allocation (alloc_i): the new tag alloc_tag_o = (last + 1) mod 2M, combinational; at the
// edge its slot gets valid, the lap bit and counter CHAIN_DEPTH, and last becomes the new tag.
// Chain check (chk_valid_i, chk_tag_i): alive_o (combinational, from the registers) when the
// slot is valid with the same lap bit and a non-zero counter; an alive check decrements the
// counter at the edge. An allocation of the same slot in the same cycle wins.
// flush_i (fence.i) clears every slot and the last tag at the edge, over everything else.
module wk_btbpf_chain #(
    parameter int unsigned CHAIN_SLOTS = wk_cfg_pkg::CHAIN_SLOTS,
    parameter int unsigned CHAIN_DEPTH = wk_cfg_pkg::CHAIN_DEPTH,
    localparam int unsigned TagW = $clog2(2 * CHAIN_SLOTS)
) (
    input  logic            clk_i,        // clock
    input  logic            rst_ni,       // asynchronous reset, active low
    input  logic            flush_i,      // fence.i
    // Allocation of a new chain
    input  logic            alloc_i,
    output logic [TagW-1:0] alloc_tag_o,
    // Check of a chain trigger
    input  logic            chk_valid_i,
    input  logic [TagW-1:0] chk_tag_i,
    output logic            alive_o
);

  localparam int unsigned SlotW = TagW - 1;
  localparam int unsigned CntW = 3;

  if ((CHAIN_SLOTS < 2) || ((CHAIN_SLOTS & (CHAIN_SLOTS - 1)) != 0)) begin : g_bad_slots
    $error("wk_btbpf_chain: CHAIN_SLOTS must be a power of two, at least 2");
  end
  if ((CHAIN_DEPTH < 1) || (CHAIN_DEPTH >= (1 << CntW))) begin : g_bad_depth
    $error("wk_btbpf_chain: CHAIN_DEPTH must be from 1 to 7");
  end

  logic [CHAIN_SLOTS-1:0] valid_q;
  logic [CHAIN_SLOTS-1:0] lap_q;
  logic [       CntW-1:0] cnt_q      [CHAIN_SLOTS];
  logic [       TagW-1:0] last_q;

  logic [      SlotW-1:0] chk_slot;
  logic [      SlotW-1:0] alloc_slot;

  assign alloc_tag_o = last_q + TagW'(1);
  assign alloc_slot = alloc_tag_o[SlotW-1:0];
  assign chk_slot = chk_tag_i[SlotW-1:0];
  assign alive_o     = chk_valid_i && valid_q[chk_slot] && (lap_q[chk_slot] == chk_tag_i[TagW-1]) &&
      (cnt_q[chk_slot] != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) last_q <= '1;
    else if (flush_i) last_q <= '1;
    else if (alloc_i) last_q <= alloc_tag_o;
  end

  for (genvar s = 0; s < CHAIN_SLOTS; s++) begin : g_slot
    logic sel_alloc;
    logic sel_dec;

    assign sel_alloc = alloc_i && (alloc_slot == SlotW'(s));
    assign sel_dec   = alive_o && (chk_slot == SlotW'(s));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[s] <= 1'b0;
        lap_q[s]   <= 1'b0;
        cnt_q[s]   <= '0;
      end else if (flush_i) begin
        valid_q[s] <= 1'b0;
      end else if (sel_alloc) begin
        valid_q[s] <= 1'b1;
        lap_q[s]   <= alloc_tag_o[TagW-1];
        cnt_q[s]   <= CntW'(CHAIN_DEPTH);
      end else if (sel_dec) begin
        cnt_q[s] <= cnt_q[s] - CntW'(1);
      end
    end
  end

endmodule
