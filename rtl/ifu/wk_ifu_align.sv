// wk_ifu_align: stage F3 of the fetch unit (doc/ifu.rst, alignment and pre-decode).
// The F3 register takes an access with its window from F2 (load_i when free_o). In the
// cycle it holds a valid access, the aligner finds the instruction boundaries (continuing a
// pending half or skipping a parcel used by the previous block), expands 16-bit instructions,
// pre-decodes branches, picks the first resteer candidate and writes the instructions, in
// order, into the instruction buffer when it has room for the access's bound; otherwise the
// access waits. The candidate goes to F4 with the write. A PMP refusal of a later word of the
// window (pmp_i) faults the first instruction that has a parcel in it, after the instructions
// before it (exact fetch PMP). After a fetch fault nothing more is
// written until a redirect (halt_o). Kills: kill_all_i (everything, the skip records too) and
// the squash by age (the F3 access, the pending half, the halt).
module wk_ifu_align
  import wk_pkg::*;
  import wk_ifu_pkg::*;
#(
    parameter int unsigned IBUF_ENTRIES = wk_cfg_pkg::IBUF_ENTRIES,
    localparam int unsigned FreeW = $clog2(IBUF_ENTRIES + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    // F2 to F3
    input logic load_i,
    input wk_ifu_acc_t acc_i,
    input wk_fetch_req_t blk_i,
    input logic fault_i,
    input wk_exc_cause_e fault_cause_i,
    input wk_mmu_pkg::wk_fetch_pmp_t pmp_i,  // first refused parcel
    input logic [WIN_PARCELS-1:0][15:0] parcels_i,
    output logic free_o,  // F3 takes an access now
    // Instruction buffer write
    input logic [FreeW-1:0] ibuf_free_i,  // free entries (registered)
    output logic wr_valid_o,
    output wk_ifu_cnt_t wr_count_o,
    output wk_fetch_insn_t [MAX_SLOTS-1:0] wr_slot_o,  // slot 0 oldest
    // Resteer candidate to F4 (with the write)
    output logic cand_valid_o,
    output wk_ifu_cand_t cand_o,
    // Control
    input logic kill_all_i,
    input logic squash_valid_i,
    input logic [FTQ_IDX_W:0] squash_dist_i,
    input wk_ftq_idx_t ftq_next_i,
    output logic halt_o,
    output logic busy_o
);

  localparam int unsigned Items = MAX_SLOTS;  // item 0: pending half; 1 + i: position i

  // ---------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------
  logic f3_valid_q;
  wk_ifu_win_t f3_q;
  logic pend_valid_q;
  logic [15:0] pend_half_q;
  wk_fetch_off_t pend_off_q;
  wk_vaddr_t pend_pc_q;
  wk_ftq_idx_t pend_ftq_q;
  logic [wk_cfg_pkg::FTQ_ENTRIES-1:0] skip_q;  // block consumed the next block's first parcel
  logic halt_q;
  wk_ftq_idx_t halt_ftq_q;
  wk_mmu_pkg::wk_fetch_pmp_t f3_pmp_q;  // the window's first parcel that PMP refuses

  function automatic logic dropped(wk_ftq_idx_t idx);
    return squash_valid_i && (ftq_dist(ftq_next_i, idx) <= squash_dist_i);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Window and block fields
  // ---------------------------------------------------------------------------------------
  wk_ifu_acc_t acc;
  wk_fetch_req_t blk;
  logic [WIN_PARCELS-1:0][15:0] q;
  wk_fetch_off_t s;  // block's first parcel
  wk_fetch_off_t a_off;  // region parcel of window parcel 0
  logic pt;  // the block ends with a predicted taken branch at br_off
  logic pnt;  // the block holds a conditional branch predicted not taken at br_off
  logic skip;
  logic pv;  // a pending half is completed by parcel 0
  logic pcross;  // ... and it belongs to the previous block (this is a first access)
  logic st;  // first free position (0 or 1)

  assign acc = f3_q.acc;
  assign blk = f3_q.blk;
  assign q = f3_q.parcels;
  assign s = blk.start_pc[4:1];
  assign a_off = acc.addr[4:1];
  assign pt = blk.br_valid && blk.pred_taken && (blk.br_off >= s);
  assign pnt = blk.br_valid && !blk.pred_taken && (blk.br_type == BR_COND) && (blk.br_off >= s);
  assign skip = (acc.kind == ACC_FIRST) && skip_q[acc.ftq_idx-1'b1];
  // A pending half is completed by its block's next access (second or line end) or, when the
  // block falls through at the end of a line, by the next block's first access, which then
  // also skips parcel 0 (the skip record of the block is set).
  assign pv = pend_valid_q;
  assign pcross = pend_valid_q && (acc.kind == ACC_FIRST);
  assign st = skip || pv;

  // ---------------------------------------------------------------------------------------
  // Boundaries: start[i] = !start[i-1] | is16[i-1] from the first free position
  // ---------------------------------------------------------------------------------------
  logic [WIN_STARTS-1:0] is16;
  logic [WIN_STARTS-1:0] chain;
  logic [WIN_STARTS-1:0] start;
  logic [WIN_STARTS-1:0] complete;
  logic [WIN_STARTS-1:0] incomplete;

  always_comb begin
    logic prev_start;  // the chain as a variable: the start of the previous position
    prev_start = 1'b0;
    for (int i = 0; i < WIN_STARTS; i++) begin
      is16[i] = (q[i][1:0] != 2'b11);
      if (i == int'(st)) chain[i] = 1'b1;
      else if (i > int'(st)) chain[i] = !prev_start || is16[i-1];
      else chain[i] = 1'b0;
      prev_start = chain[i];
      start[i] = chain[i] && (i < int'(acc.n_start));
      complete[i] = start[i] && (is16[i] || ((i + 1) < int'(acc.n_valid)));
      incomplete[i] = start[i] && !complete[i];
    end
  end

  // Exact fetch PMP: the instruction at position i has a parcel at or after the refused one.
  // The first such instruction faults (upper half only when it starts before the refused
  // parcel), after the instructions before it; a complete window parcel list ends there.
  logic [WIN_STARTS-1:0] pmp_bad;
  always_comb begin
    for (int i = 0; i < WIN_STARTS; i++) begin
      pmp_bad[i] = f3_pmp_q.valid && (int'(f3_pmp_q.parcel) < int'(acc.n_valid)) && start[i]
          && ((i >= int'(f3_pmp_q.parcel)) || (!is16[i] && ((i + 1) >= int'(f3_pmp_q.parcel))));
    end
  end

  // ---------------------------------------------------------------------------------------
  // Items: expansion and pre-decode
  // ---------------------------------------------------------------------------------------
  logic [WIN_STARTS-1:0][31:0] expanded;
  for (genvar i = 0; i < WIN_STARTS; i++) begin : g_rvc
    wk_rvc_expand u_rvc (
        .insn_i(q[i]),
        .insn_o(expanded[i])
    );
  end

  logic [Items-1:0] present;
  logic [Items-1:0][31:0] item_insn;
  logic [Items-1:0][31:0] item_raw;
  logic [Items-1:0] item_rvc;
  logic [Items-1:0][FETCH_OFF_W:0] item_off;  // one more bit for the upper-half compare

  always_comb begin
    present[0]   = pv;
    item_insn[0] = {q[0], pend_half_q};
    item_raw[0]  = {q[0], pend_half_q};
    item_rvc[0]  = 1'b0;
    item_off[0]  = {1'b0, pend_off_q};
    for (int i = 0; i < WIN_STARTS; i++) begin
      present[1+i]   = complete[i];
      item_insn[1+i] = is16[i] ? expanded[i] : {q[i+1], q[i]};
      item_raw[1+i]  = is16[i] ? {16'b0, q[i]} : {q[i+1], q[i]};
      item_rvc[1+i]  = is16[i];
      item_off[1+i]  = {1'b0, a_off} + (FETCH_OFF_W + 1)'(i);
    end
  end

  logic [Items-1:0] is_jal;
  logic [Items-1:0] is_br;
  logic [Items-1:0] is_jalr;
  wk_br_type_e [Items-1:0] found_type;
  logic [Items-1:0][20:0] item_imm;

  always_comb begin
    for (int j = 0; j < Items; j++) begin
      logic [31:0] x;
      x = item_insn[j];
      is_jal[j] = (x[6:0] == {OPC_JAL, 2'b11});
      is_jalr[j] = (x[6:0] == {OPC_JALR, 2'b11}) && (x[14:12] == 3'b000);
      is_br[j] = (x[6:0] == {OPC_BRANCH, 2'b11}) && (x[14:13] != 2'b01);
      if (is_jal[j]) found_type[j] = jump_br_type(1'b0, x[11:7], x[19:15]);
      else if (is_br[j]) found_type[j] = BR_COND;
      else if (is_jalr[j]) found_type[j] = jump_br_type(1'b1, x[11:7], x[19:15]);
      else found_type[j] = BR_NONE;
      if (is_jal[j]) item_imm[j] = {x[31], x[19:12], x[20], x[30:21], 1'b0};
      else item_imm[j] = {{8{x[31]}}, x[31], x[7], x[30:25], x[11:8], 1'b0};
    end
  end

  // ---------------------------------------------------------------------------------------
  // Resteer candidates (table of doc/ifu.rst)
  // ---------------------------------------------------------------------------------------

  logic [Items-1:0] event_j;
  logic [Items-1:0] static_j;  // always resteers: truncates the access after it
  wk_ifu_cand_e [Items-1:0] kind_j;
  logic [Items-1:0] ptflag_j;  // pred_taken flag of the instruction

  always_comb begin
    for (int j = 0; j < Items; j++) begin
      logic at_br;
      logic cov_br;
      logic at_nt;  // at the parcel of a branch predicted not taken
      logic cov_nt;
      logic own;  // the item belongs to the block of this access (not a carried pending half)
      own = (j != 0) || !pcross;
      at_br = own && pt && (item_off[j] == {1'b0, blk.br_off});
      cov_br = own && pt && !item_rvc[j] && ((item_off[j] + 1'b1) == {1'b0, blk.br_off});
      at_nt = own && pnt && (item_off[j] == {1'b0, blk.br_off});
      cov_nt = own && pnt && !item_rvc[j] && ((item_off[j] + 1'b1) == {1'b0, blk.br_off});
      event_j[j] = 1'b0;
      kind_j[j] = CAND_ALIAS;
      ptflag_j[j] = 1'b0;
      if (is_jal[j] && !at_br) begin
        event_j[j]  = 1'b1;
        kind_j[j]   = CAND_JAL;
        ptflag_j[j] = 1'b1;
      end else if (cov_br) begin
        event_j[j] = 1'b1;
        kind_j[j]  = CAND_ALIAS;
      end else if (at_br) begin
        event_j[j] = 1'b1;
        if (is_jal[j]) begin
          kind_j[j]   = (blk.br_type == found_type[j]) ? CAND_CHECK : CAND_JAL;
          ptflag_j[j] = 1'b1;
        end else if (is_br[j]) begin
          kind_j[j]   = (blk.br_type == BR_COND) ? CAND_CHECK : CAND_COND;
          ptflag_j[j] = (blk.br_type == BR_COND);
        end else if (is_jalr[j]) begin
          // A jalr predicted with another type, direct or indirect (a return predicted as an
          // indirect jump or the reverse), is rewritten with its own class.
          event_j[j]  = blk.br_type != found_type[j];
          kind_j[j]   = CAND_JALR;
          ptflag_j[j] = 1'b1;
        end else begin
          kind_j[j] = CAND_ALIAS;
        end
      end else if (cov_nt || (at_nt && !is_br[j] && !is_jalr[j])) begin
        // A conditional predicted not taken where no branch starts: the entry is an alias.
        // A jal there is an unpredicted jal (above); a jalr is left to the branch unit.
        event_j[j] = 1'b1;
        kind_j[j]  = CAND_ALIAS;
      end
      event_j[j]  = event_j[j] && present[j] && !f3_q.fault && ((j == 0) || !pmp_bad[j-1]);
      static_j[j] = event_j[j] && (kind_j[j] != CAND_CHECK);
    end
  end

  // Empty-block alias: the predicted branch is the parcel taken by the previous block.
  logic empty_alias;
  assign empty_alias = skip && (pt || pnt) && (blk.br_off == s) && !f3_q.fault;

  // ---------------------------------------------------------------------------------------
  // Fault, truncation, emitted items
  // ---------------------------------------------------------------------------------------
  logic [Items-1:0] fault_item;  // the one item delivered for a faulting access
  always_comb begin
    fault_item = '0;
    if (f3_q.fault) begin
      if (pv) fault_item[0] = 1'b1;
      else if (int'(st) < int'(acc.n_start)) fault_item[1+int'(st)] = 1'b1;
    end
  end

  logic [Items-1:0] first_event;  // one-hot: the first item with an event
  logic [Items-1:0] emit;
  logic truncated;  // the access ends early (static candidate, fault, empty alias)
  logic alias_taken;  // the empty-block alias is the candidate
  logic any_event;
  logic new_pend;
  int unsigned pend_pos;

  always_comb begin
    logic seen;
    logic stop;
    seen = 1'b0;
    stop = 1'b0;
    truncated = f3_q.fault;
    alias_taken = 1'b0;
    first_event = '0;
    emit = '0;
    for (int j = 0; j < Items; j++) begin
      // The empty-block alias acts after a carried pending half (item 0, the older block).
      if ((j == 1) && empty_alias && !stop) begin
        stop = 1'b1;
        truncated = 1'b1;
        alias_taken = 1'b1;
      end
      if (f3_q.fault) begin
        emit[j] = fault_item[j];
      end else if ((j > 0) && pmp_bad[j-1]) begin
        // the first instruction PMP refuses: emitted as a fault, nothing after it
        emit[j] = !stop;
        stop = 1'b1;
        truncated = 1'b1;
      end else begin
        emit[j] = present[j] && !stop;
        if (event_j[j] && !seen && !stop) begin
          first_event[j] = 1'b1;
          seen = 1'b1;
          if (static_j[j]) begin
            stop = 1'b1;
            truncated = 1'b1;
          end
        end
      end
    end
    any_event = seen || alias_taken;
    new_pend  = 1'b0;
    pend_pos  = 0;
    for (int i = 0; i < WIN_STARTS; i++) begin
      if (incomplete[i]) begin
        new_pend = !truncated;
        pend_pos = i;
      end
    end
  end

  // The last emitted item ends the block when the access ends it.
  logic ends_block;
  logic [Items-1:0] last_item;
  assign ends_block = truncated || (acc.reaches_end && !new_pend) || (acc.kind == ACC_LINE_END);
  always_comb begin
    last_item = '0;
    for (int j = 0; j < Items; j++) begin
      if (emit[j]) last_item = '0;
      if (emit[j]) last_item[j] = ends_block;
    end
    // A carried pending half is the last instruction of the previous block.
    if (pcross && emit[0]) last_item[0] = 1'b1;
  end

  // Skip record of this block, written when the access ends it.
  logic consumed_next;
  always_comb begin
    consumed_next = 1'b0;
    if (acc.kind == ACC_LINE_END) begin
      consumed_next = pv;
    end else if (acc.n_start != '0) begin
      for (int i = 0; i < WIN_STARTS; i++) begin
        if ((i + 1) == int'(acc.n_start)) consumed_next = complete[i] && !is16[i];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Compaction into slots and the write
  // ---------------------------------------------------------------------------------------
  wk_fetch_insn_t [Items-1:0] item;
  always_comb begin
    for (int j = 0; j < Items; j++) begin
      item[j] = '0;
      item[j].insn = item_insn[j];
      item[j].raw = item_raw[j];
      item[j].is_rvc = item_rvc[j];
      item[j].pc = {blk.start_pc[VADDR_W-1:5], item_off[j][FETCH_OFF_W-1:0], 1'b0};
      item[j].ftq_idx = acc.ftq_idx;
      if (j == 0) begin
        item[j].pc = pend_pc_q;
        item[j].ftq_idx = pend_ftq_q;
      end
      item[j].pc_off = item_off[j][FETCH_OFF_W-1:0];
      item[j].ftq_last = last_item[j];
      item[j].pred_taken = ptflag_j[j] && !f3_q.fault;
      if (f3_q.fault) begin
        item[j].insn = '0;
        item[j].raw = '0;
        item[j].is_rvc = 1'b0;
        item[j].exc_valid = 1'b1;
        item[j].exc_cause = f3_q.fault_cause;
        item[j].exc_upper = (j == 0);
      end else if ((j > 0) && pmp_bad[j-1]) begin
        item[j].insn = '0;
        item[j].raw = '0;
        item[j].is_rvc = 1'b0;
        item[j].pred_taken = 1'b0;
        item[j].exc_valid = 1'b1;
        item[j].exc_cause = EXC_INSN_ACCESS;
        item[j].exc_upper = ((j - 1) < int'(f3_pmp_q.parcel));
      end
    end
  end

  // Slot r takes the emitted item with r emitted items before it. The ranks are prefix counts
  // of emit, and each slot takes at most one item, so the slots are an AND-OR of the items:
  // the late emit bits select, and the item data does not pass a chain of muxes.
  wk_ifu_cnt_t [Items-1:0] rank;  // emitted items before item j
  logic [MAX_SLOTS-1:0][Items-1:0] slot_take;  // slot r takes item j
  always_comb begin
    wk_ifu_cnt_t emitted;
    emitted = '0;
    for (int j = 0; j < Items; j++) begin
      rank[j] = emitted;
      emitted = emitted + wk_ifu_cnt_t'(emit[j]);
    end
    wr_count_o = emitted;
  end

  always_comb begin
    for (int r = 0; r < MAX_SLOTS; r++) begin
      for (int j = 0; j < Items; j++) begin
        // an item never has a slot below its position
        slot_take[r][j] = (j >= r) && emit[j] && (rank[j] == wk_ifu_cnt_t'(r));
      end
    end
  end

  always_comb begin
    wr_slot_o = '0;
    for (int r = 0; r < MAX_SLOTS; r++) begin
      for (int j = 0; j < Items; j++) begin
        if (slot_take[r][j]) wr_slot_o[r] = wr_slot_o[r] | item[j];
      end
    end
  end

  logic f3_adv;  // the F3 access is done (written, or discarded after a fault)
  logic f3_drop;
  logic processed;  // written this cycle
  wk_ifu_cnt_t bound;
  assign bound = acc.n_start + wk_ifu_cnt_t'(pv);
  assign f3_adv = f3_valid_q && (halt_q || (ibuf_free_i >= FreeW'(bound)));
  assign f3_drop = dropped(acc.ftq_idx);
  assign processed = f3_adv && !halt_q && !kill_all_i && !f3_drop;
  assign free_o = !f3_valid_q || f3_adv;
  assign wr_valid_o = processed;

  // Candidate of the access
  always_comb begin
    cand_o = '0;
    cand_o.ftq_idx = acc.ftq_idx;  // the empty-block alias: this access's block
    cand_o.pred_target = blk.pred_target;
    cand_o.kind = CAND_ALIAS;
    cand_o.pc = blk.start_pc;
    cand_o.rvc = 1'b1;
    cand_o.br_off = s;
    cand_o.br_type = BR_NONE;
    if (!alias_taken) begin
      for (int j = 0; j < Items; j++) begin
        if (first_event[j]) begin
          cand_o.kind = kind_j[j];
          cand_o.ftq_idx = item[j].ftq_idx;
          cand_o.pc = item[j].pc;
          cand_o.rvc = item_rvc[j];
          cand_o.imm = item_imm[j];
          cand_o.br_type = found_type[j];
          cand_o.br_off = item_off[j][FETCH_OFF_W-1:0];
        end
      end
    end
  end
  assign cand_valid_o = processed && any_event;

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  logic load_f3;
  assign load_f3 = load_i && !kill_all_i && !dropped(acc_i.ftq_idx);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f3_valid_q <= 1'b0;
    end else if (kill_all_i || (f3_valid_q && f3_drop && !load_f3)) begin
      f3_valid_q <= 1'b0;
    end else if (load_f3) begin
      f3_valid_q <= 1'b1;
    end else if (f3_adv) begin
      f3_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      f3_q.acc <= acc_i;
      f3_q.blk <= blk_i;
      f3_q.fault <= fault_i;
      f3_q.fault_cause <= fault_cause_i;
      f3_pmp_q <= pmp_i;
      f3_q.parcels <= parcels_i;
    end
    if (processed && new_pend) begin
      pend_half_q <= q[pend_pos];
      pend_off_q  <= a_off + FETCH_OFF_W'(pend_pos);
      pend_pc_q   <= {blk.start_pc[VADDR_W-1:5], a_off + FETCH_OFF_W'(pend_pos), 1'b0};
      pend_ftq_q  <= acc.ftq_idx;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= 1'b0;
      skip_q <= '0;
      halt_q <= 1'b0;
      halt_ftq_q <= '0;
    end else if (kill_all_i) begin
      pend_valid_q <= 1'b0;
      skip_q <= '0;
      halt_q <= 1'b0;
    end else begin
      if (processed) begin
        pend_valid_q <= new_pend;
        // A pending half left by the block's last access is carried into the next block,
        // whose first parcel it is.
        if (ends_block || (new_pend && acc.last)) begin
          skip_q[acc.ftq_idx] <= (consumed_next || new_pend) && !pt && !truncated;
        end
        if (f3_q.fault && (|emit)) begin
          halt_q <= 1'b1;
          halt_ftq_q <= pv ? pend_ftq_q : acc.ftq_idx;
        end else if (|(pmp_bad & emit[Items-1:1])) begin
          halt_q <= 1'b1;
          halt_ftq_q <= acc.ftq_idx;
        end
      end else if (pend_valid_q && dropped(pend_ftq_q)) begin
        pend_valid_q <= 1'b0;
      end
      if (halt_q && dropped(halt_ftq_q)) halt_q <= 1'b0;
    end
  end

  logic unused_fields;
  assign unused_fields = ^{acc, blk.ftq_idx};

  assign halt_o = halt_q;
  assign busy_o = f3_valid_q || pend_valid_q;

endmodule
