// wk_freelist: free list of one physical register file, as a circular FIFO of register numbers.
// Rename (R1) takes up to ALLOC_W registers per cycle: slot k gets the entry at the head plus the
// number of older requesting slots, combinationally from the head; alloc_fire_i advances the
// head at the edge. Commit frees up to FREE_W old registers per cycle at the tail. The FIFO holds
// NUM_PREGS-32 entries; the committed head advances with every committing writer, and the tail
// is always the committed head plus the FIFO size (the free and in-flight registers fill the
// ring exactly), so a freed register is written over the entry of the committed op's own pdst.
// Recovery, at the edge: a mispredict restores the head from checkpoint restore_tag_i (stored
// when ckpt_we_i with alloc_fire_i: the head after that slot); a flush sets the head to the
// committed head including this cycle's commits, which frees every register not in the
// committed map. Reset: entries hold 32 .. NUM_PREGS-1, the list is full.
module wk_freelist #(
    parameter  int unsigned NUM_PREGS = wk_cfg_pkg::INT_PREGS,           // registers of the file
    parameter  int unsigned ALLOC_W   = wk_cfg_pkg::DECODE_W,            // allocations per cycle
    parameter  int unsigned FREE_W    = wk_cfg_pkg::COMMIT_W,            // frees per cycle
    parameter  int unsigned CKPTS     = wk_cfg_pkg::BR_CHECKPOINTS,      // checkpoints
    localparam int unsigned ArchRegs  = 32,
    localparam int unsigned Cap       = NUM_PREGS - ArchRegs,            // FIFO entries
    localparam int unsigned PregW     = $clog2(NUM_PREGS),
    localparam int unsigned CntW      = $clog2(Cap + 1),
    localparam int unsigned TagW      = (CKPTS > 1) ? $clog2(CKPTS) : 1
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Allocation (R1)
    input  logic [ALLOC_W-1:0]            alloc_req_i,    // slot needs a register
    input  logic                          alloc_fire_i,   // the group is renamed at this edge
    output logic [ALLOC_W-1:0][PregW-1:0] alloc_preg_o,   // register for each requesting slot
    output logic                          alloc_ok_o,     // enough free for every request
    output logic [   CntW-1:0]            free_count_o,   // free registers
    // Checkpoints
    input  logic [ALLOC_W-1:0]            ckpt_we_i,      // slot takes a checkpoint
    input  logic [ALLOC_W-1:0][ TagW-1:0] ckpt_tag_i,     // the checkpoint it takes
    input  logic                          restore_i,      // mispredict: head from checkpoint
    input  logic [   TagW-1:0]            restore_tag_i,
    input  logic                          flush_i,        // head from the committed head
    // Commit
    input  logic [ FREE_W-1:0]            commit_we_i,    // committing writer of this file
    input  logic [ FREE_W-1:0][PregW-1:0] commit_old_i    // its old register, now free
);

  // ---- Parameter checks
  if (NUM_PREGS <= ArchRegs + ALLOC_W) begin : g_bad_pregs
    $error("wk_freelist: NUM_PREGS must exceed 32 + ALLOC_W");
  end
  if (ALLOC_W < 1 || FREE_W < 1 || FREE_W > Cap) begin : g_bad_width
    $error("wk_freelist: need ALLOC_W >= 1 and 1 <= FREE_W <= NUM_PREGS - 32");
  end
  if (CKPTS < 1) begin : g_bad_ckpts
    $error("wk_freelist: CKPTS must be at least 1");
  end

  localparam int unsigned IdxW = (Cap > 1) ? $clog2(Cap) : 1;
  localparam int unsigned SumW = IdxW + 1;  // index plus an offset below Cap, before the wrap

  typedef struct packed {
    logic            wrap;
    logic [IdxW-1:0] idx;
  } ptr_t;

  // idx + n for n <= Cap, wrapping at Cap by comparison (Cap need not be a power of two)
  function automatic logic [IdxW-1:0] idx_add(logic [IdxW-1:0] idx, logic [CntW-1:0] n);
    logic [SumW-1:0] sum;
    sum = SumW'(idx) + SumW'(n);
    if (sum >= SumW'(Cap)) return IdxW'(sum - SumW'(Cap));
    return IdxW'(sum);
  endfunction

  // The same for a pointer, whose wrap bit flips when the index wraps
  function automatic ptr_t ptr_add(ptr_t p, logic [CntW-1:0] n);
    logic [SumW-1:0] sum;
    ptr_t            r;
    sum = SumW'(p.idx) + SumW'(n);
    if (sum >= SumW'(Cap)) begin
      r.idx  = IdxW'(sum - SumW'(Cap));
      r.wrap = ~p.wrap;
    end else begin
      r.idx  = IdxW'(sum);
      r.wrap = p.wrap;
    end
    return r;
  endfunction

  // ---- State
  logic [PregW-1:0] fifo_q[Cap];  // register numbers; [head, tail) are free
  ptr_t head_q;  // next register to allocate
  ptr_t cmt_head_q;  // first register allocated by an uncommitted op
  ptr_t ckpt_head_q[CKPTS];  // head after the checkpointed op

  ptr_t tail;  // one past the last free register
  assign tail = '{wrap: ~cmt_head_q.wrap, idx: cmt_head_q.idx};

  // ---- Free count: ring distance from head to tail
  logic [SumW-1:0] count_sum;
  always_comb begin
    if (head_q.wrap == tail.wrap) begin
      count_sum = SumW'(tail.idx) - SumW'(head_q.idx);
    end else begin
      count_sum = SumW'(tail.idx) + SumW'(Cap) - SumW'(head_q.idx);
    end
  end
  assign free_count_o = CntW'(count_sum);

  // ---- Allocation: slot k takes the entry at head + (older requesting slots)
  logic [ALLOC_W:0][CntW-1:0] req_before;  // requesting slots older than slot k
  logic [ALLOC_W-1:0][PregW-1:0] cand;  // entries at head, head+1, ...
  ptr_t head_after[ALLOC_W];  // head after slot k's allocation

  always_comb begin
    for (int unsigned k = 0; k <= ALLOC_W; k++) begin
      req_before[k] = '0;
      for (int unsigned j = 0; j < k; j++) req_before[k] = req_before[k] + CntW'(alloc_req_i[j]);
    end
  end

  for (genvar j = 0; j < ALLOC_W; j++) begin : g_cand
    assign cand[j] = fifo_q[idx_add(head_q.idx, CntW'(j))];
  end

  always_comb begin
    for (int unsigned k = 0; k < ALLOC_W; k++) begin
      alloc_preg_o[k] = cand[0];
      for (int unsigned j = 1; j < ALLOC_W; j++) begin
        if (req_before[k] == CntW'(j)) alloc_preg_o[k] = cand[j];
      end
    end
  end

  for (genvar k = 0; k < ALLOC_W; k++) begin : g_slot
    assign head_after[k] = ptr_add(head_q, req_before[k+1]);
  end

  assign alloc_ok_o = (req_before[ALLOC_W] <= free_count_o);

  // ---- Commit: the k-th freed register goes to committed head + k
  logic [FREE_W:0][CntW-1:0] free_before;
  always_comb begin
    for (int unsigned c = 0; c <= FREE_W; c++) begin
      free_before[c] = '0;
      for (int unsigned j = 0; j < c; j++) free_before[c] = free_before[c] + CntW'(commit_we_i[j]);
    end
  end

  logic [FREE_W-1:0][IdxW-1:0] push_idx;
  for (genvar c = 0; c < FREE_W; c++) begin : g_push
    assign push_idx[c] = idx_add(cmt_head_q.idx, free_before[c]);
  end

  logic [  Cap-1:0] fifo_we;
  logic [PregW-1:0] fifo_wdata[Cap];
  always_comb begin
    for (int unsigned e = 0; e < Cap; e++) begin
      fifo_we[e]    = 1'b0;
      fifo_wdata[e] = fifo_q[e];
      for (int unsigned c = 0; c < FREE_W; c++) begin
        if (commit_we_i[c] && (push_idx[c] == IdxW'(e))) begin
          fifo_we[e]    = 1'b1;
          fifo_wdata[e] = commit_old_i[c];
        end
      end
    end
  end

  // ---- Pointers
  ptr_t cmt_head_d;
  ptr_t head_d;
  ptr_t restore_head;  // head stored in the checkpoint being restored
  assign restore_head = ckpt_head_q[restore_tag_i];
  assign cmt_head_d   = ptr_add(cmt_head_q, free_before[FREE_W]);

  always_comb begin
    if (flush_i) begin
      head_d = cmt_head_d;
    end else if (restore_i) begin
      head_d = restore_head;
    end else if (alloc_fire_i) begin
      head_d = ptr_add(head_q, req_before[ALLOC_W]);
    end else begin
      head_d = head_q;
    end
  end

  // ---- Checkpoint heads: written when an op of a renamed group takes the checkpoint
  logic [CKPTS-1:0] ckpt_we;
  ptr_t ckpt_wdata[CKPTS];
  always_comb begin
    for (int unsigned t = 0; t < CKPTS; t++) begin
      ckpt_we[t]    = 1'b0;
      ckpt_wdata[t] = head_after[0];
      for (int unsigned k = 0; k < ALLOC_W; k++) begin
        if (ckpt_we_i[k] && (ckpt_tag_i[k] == TagW'(t))) begin
          ckpt_we[t]    = alloc_fire_i;
          ckpt_wdata[t] = head_after[k];
        end
      end
    end
  end

  // ---- Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q     <= '0;
      cmt_head_q <= '0;
    end else begin
      head_q     <= head_d;
      cmt_head_q <= cmt_head_d;
    end
  end

  // The FIFO is control state: its reset contents are the initial free list.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned e = 0; e < Cap; e++) fifo_q[e] <= PregW'(ArchRegs + e);
    end else begin
      for (int unsigned e = 0; e < Cap; e++) begin
        if (fifo_we[e]) fifo_q[e] <= fifo_wdata[e];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < CKPTS; t++) begin
      if (ckpt_we[t]) ckpt_head_q[t] <= ckpt_wdata[t];
    end
  end

endmodule
