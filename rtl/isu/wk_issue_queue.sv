// wk_issue_queue: one issue queue with wakeup, oldest-first select and load-shadow replay.
// Dispatch (S1) writes up to DIS_W entries per cycle; an entry can be selected from the next
// cycle. Each cycle (I1) every operand compares its tag against the wakeup buses, and each
// port grants its oldest ready entry (wk_iq_age); the grant is combinational and feeds the
// port's RR register. Each entry is bound at dispatch to one port by its fu class (a class
// that two ports take alternates between them). With HAS_STD, ops that take an SQ entry also
// issue their rs2 on the store-data port, independently of the address; the entry is freed
// when both halves are done. An op issued in a load's shadow keeps its entry for one more
// cycle and is replayed if the load resolution cancels. Kill by mask and flush at the edge.
// free_o is registered: entries not valid after the edge. doc/isu.rst gives every rule.
module wk_issue_queue
  import wk_cfg_pkg::*;
  import wk_pkg::*;
  import wk_isu_pkg::*;
#(
    parameter int unsigned ENTRIES = 8,
    parameter int unsigned PORTS = 1,
    parameter int unsigned OPERANDS = 2,
    parameter int unsigned DIS_W = DECODE_W,
    parameter bit HAS_STD = 1'b0,
    parameter wk_fu_mask_t [PORTS-1:0] PORT_FU = '0,
    parameter wk_fu_mask_t HEAD_FU = '0,  // classes issued only at the ROB head
    localparam int unsigned FREE_W = $clog2(ENTRIES + 1),
    localparam int unsigned PORT_W = (PORTS > 1) ? $clog2(PORTS) : 1
) (
    input  logic                                     clk_i,         // clock
    input  logic                                     rst_ni,        // reset, active low
    // Dispatch (S1)
    input  logic           [ DIS_W-1:0]              dis_valid_i,   // slot enters this queue
    input  wk_uop_t        [ DIS_W-1:0]              dis_uop_i,     // its micro-op
    input  wk_isu_tag_t    [ DIS_W-1:0][OPS_MAX-1:0] dis_tag_i,     // source tags
    input  logic           [ DIS_W-1:0][OPS_MAX-1:0] dis_ready_i,   // sources ready
    input  wk_shadow_t     [ DIS_W-1:0][OPS_MAX-1:0] dis_shadow_i,  // their shadows
    output logic           [FREE_W-1:0]              free_o,        // free entries (registered)
    output logic                                     empty_o,       // no valid entry
    // Wakeup and load resolution (I1)
    input  wk_isu_wakeup_t [WAKE_N-1:0]              wakeup_i,      // wakeup buses
    input  logic                                     ld_cancel_i,   // load resolution cancels
    // Recovery
    input  wk_br_update_t                            br_update_i,   // mask clear, kill
    input  logic                                     flush_i,       // kill everything
    // Issue (I1 to RR)
    input  wk_fu_mask_t    [ PORTS-1:0]              port_block_i,  // classes blocked per port
    input  wk_rob_ptr_t                              rob_head_i,    // oldest op (HEAD_FU)
    output logic           [ PORTS-1:0]              iss_valid_o,   // op issues to RR
    output wk_exec_uop_t   [ PORTS-1:0]              iss_uop_o,     // its payload
    output wk_isu_tag_t    [ PORTS-1:0][OPS_MAX-1:0] iss_tag_o,     // its source tags
    output logic           [ PORTS-1:0]              iss_spec_o,    // issued in a load shadow
    // Store data (I1 to RR), HAS_STD only
    output logic                                     std_valid_o,   // store data issues
    output wk_exec_uop_t                             std_uop_o,     // its payload
    output wk_isu_tag_t                              std_tag_o,     // rs2 tag
    output logic                                     std_spec_o     // issued in a load shadow
);

  localparam int unsigned REQS = PORTS + (HAS_STD ? 1 : 0);
  localparam int unsigned STD_OP = 1;  // the store-data half reads rs2

  // ---------------------------------------------------------------------------------------
  // Port binding table, from PORT_FU
  // ---------------------------------------------------------------------------------------
  localparam int unsigned FU_W = $clog2(FU_N);

  function automatic int unsigned class_ports(logic [FU_W-1:0] c);
    int unsigned n;
    n = 0;
    for (int unsigned p = 0; p < PORTS; p++) if (PORT_FU[p][c]) n++;
    return n;
  endfunction

  // n-th port (0 or 1) that takes class c
  function automatic int unsigned class_port(logic [FU_W-1:0] c, int unsigned n);
    int unsigned seen;
    int unsigned port;
    seen = 0;
    port = 0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      if (PORT_FU[p][c]) begin
        if (seen == n) port = p;
        seen++;
      end
    end
    return port;
  endfunction

  function automatic logic [FU_N-1:0] shared_classes();
    logic [FU_N-1:0] m;
    for (int unsigned c = 0; c < FU_N; c++) m[c] = (class_ports(FU_W'(c)) == 2);
    return m;
  endfunction

  function automatic logic [FU_N-1:0][PORT_W-1:0] class_port_table(int unsigned n);
    logic [FU_N-1:0][PORT_W-1:0] t;
    for (int unsigned c = 0; c < FU_N; c++) t[c] = PORT_W'(class_port(FU_W'(c), n));
    return t;
  endfunction

  function automatic logic classes_ok();
    logic ok;
    ok = 1'b1;
    for (int unsigned c = 0; c < FU_N; c++) if (class_ports(FU_W'(c)) > 2) ok = 1'b0;
    return ok;
  endfunction

  localparam logic [FU_N-1:0] SHARED = shared_classes();
  localparam logic [FU_N-1:0][PORT_W-1:0] FIRST_PORT = class_port_table(0);
  localparam logic [FU_N-1:0][PORT_W-1:0] SECOND_PORT = class_port_table(1);

  if (ENTRIES < 2 || ENTRIES < DIS_W || PORTS < 1 || OPERANDS < 1 || OPERANDS > OPS_MAX ||
      (HAS_STD && OPERANDS < 2) || !classes_ok()) begin : g_bad_param
    $error("wk_issue_queue: bad ENTRIES, PORTS, OPERANDS or PORT_FU (a class on over 2 ports)");
  end

  // ---------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------
  // Control (reset)
  logic [ENTRIES-1:0] valid_q, valid_d;
  logic [ENTRIES-1:0] main_pend_q, main_pend_d;  // main half not done
  logic [ENTRIES-1:0] main_spec_q, main_spec_d;  // main half issued in a load shadow
  logic [ENTRIES-1:0] std_pend_q, std_pend_d;  // data half not done
  logic [ENTRIES-1:0] std_spec_q, std_spec_d;  // data half issued in a load shadow
  logic [ENTRIES-1:0][OPERANDS-1:0] rdy_q, rdy_d;
  wk_shadow_t [ENTRIES-1:0][OPERANDS-1:0] sh_q, sh_d;
  logic [FU_N-1:0] toggle_q, toggle_d;  // next port of each two-port class
  logic [FREE_W-1:0] free_q, free_d;
  logic empty_q;
  // Datapath (written at allocation)
  wk_exec_uop_t [ENTRIES-1:0] uop_q;
  wk_br_mask_t [ENTRIES-1:0] mask_q, mask_d;
  wk_isu_tag_t [ENTRIES-1:0][OPERANDS-1:0] tag_q;
  logic [ENTRIES-1:0] split_q;  // rs2 issues on the store-data port
  logic [ENTRIES-1:0][PORT_W-1:0] port_q;

  // ---------------------------------------------------------------------------------------
  // Dispatch: allocation, binding, payload
  // ---------------------------------------------------------------------------------------
  logic [DIS_W-1:0][ENTRIES-1:0] slot_entry;
  logic [ENTRIES-1:0] alloc;
  logic [DIS_W-1:0][PORT_W-1:0] slot_port;
  logic [DIS_W-1:0] slot_split;
  wk_exec_uop_t [DIS_W-1:0] slot_uop;

  wk_iq_alloc #(
      .ENTRIES(ENTRIES),
      .DIS_W  (DIS_W)
  ) u_alloc (
      .free_i      (~valid_q),
      .slot_valid_i(dis_valid_i),
      .slot_entry_o(slot_entry),
      .alloc_o     (alloc)
  );

  // A two-port class alternates: each op takes the toggle and flips it for the next one.
  always_comb begin
    logic [FU_N-1:0] toggle;
    toggle = toggle_q;
    for (int unsigned k = 0; k < DIS_W; k++) begin
      int unsigned c;
      c = 32'(dis_uop_i[k].fu);
      slot_port[k] = FIRST_PORT[c];
      if (SHARED[c]) begin
        if (toggle[c]) slot_port[k] = SECOND_PORT[c];
        if (dis_valid_i[k]) toggle[c] = ~toggle[c];
      end
    end
    toggle_d = toggle & SHARED;
  end

  always_comb begin
    for (int unsigned k = 0; k < DIS_W; k++) begin
      slot_uop[k]   = exec_uop(dis_uop_i[k]);
      slot_split[k] = HAS_STD && is_split_op(dis_uop_i[k].op);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Wakeup: operand availability, issue shadow, next ready state
  // ---------------------------------------------------------------------------------------
  logic [WAKE_N-1:0] wake_cancel;  // the bus's shadow names the load cancelling now
  logic [ENTRIES-1:0][OPERANDS-1:0] avail;  // ready or woken in this cycle
  wk_shadow_t [ENTRIES-1:0][OPERANDS-1:0] op_ish;  // shadow the operand gives an issue now
  logic [ENTRIES-1:0][OPERANDS-1:0] op_rdy_next;
  wk_shadow_t [ENTRIES-1:0][OPERANDS-1:0] op_sh_next;

  always_comb begin
    for (int unsigned b = 0; b < WAKE_N; b++) begin
      wake_cancel[b] = wakeup_i[b].shadow[0] && ld_cancel_i;
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      for (int unsigned o = 0; o < OPERANDS; o++) begin
        logic       match_any;
        logic       wake;
        logic       wake_sh1;
        logic       keep;
        wk_shadow_t match_sh;
        match_any = 1'b0;
        match_sh = '0;
        wake = 1'b0;
        wake_sh1 = 1'b0;
        for (int unsigned b = 0; b < WAKE_N; b++) begin
          if (wakeup_i[b].valid && (wakeup_i[b].fp == tag_q[e][o].fp) &&
              (wakeup_i[b].pdst == tag_q[e][o].preg)) begin
            match_any = 1'b1;
            match_sh  = match_sh | wakeup_i[b].shadow;
            if (!wake_cancel[b]) begin
              wake = 1'b1;
              wake_sh1 = wake_sh1 | wakeup_i[b].shadow[1];
            end
          end
        end
        avail[e][o] = rdy_q[e][o] || match_any;
        op_ish[e][o] = (rdy_q[e][o] ? sh_q[e][o] : '0) | match_sh;
        keep = rdy_q[e][o] && !(sh_q[e][o][0] && ld_cancel_i);
        op_rdy_next[e][o] = keep || wake;
        op_sh_next[e][o] = {1'b0, (keep && sh_q[e][o][1]) || wake_sh1};
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Halves: availability and shadow over the operands each half needs
  // ---------------------------------------------------------------------------------------
  logic [ENTRIES-1:0] main_avail, std_avail;
  wk_shadow_t [ENTRIES-1:0] main_ish, std_ish;  // issue shadow
  logic [ENTRIES-1:0] main_sh0, std_sh0;  // a needed operand depends on the load now

  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      main_avail[e] = 1'b1;
      main_ish[e] = '0;
      main_sh0[e] = 1'b0;
      std_avail[e] = 1'b1;
      std_ish[e] = '0;
      std_sh0[e] = 1'b0;
      for (int unsigned o = 0; o < OPERANDS; o++) begin
        if (o == STD_OP && split_q[e]) begin
          std_avail[e] = avail[e][o];
          std_ish[e]   = op_ish[e][o];
          std_sh0[e]   = sh_q[e][o][0];
        end else begin
          main_avail[e] = main_avail[e] && avail[e][o];
          main_ish[e]   = main_ish[e] | op_ish[e][o];
          main_sh0[e]   = main_sh0[e] || sh_q[e][o][0];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Requests and select
  // ---------------------------------------------------------------------------------------
  logic [REQS-1:0][ENTRIES-1:0] req;
  logic [REQS-1:0][ENTRIES-1:0] gnt;

  // An op of a HEAD_FU class (CSR access) issues only once it is the oldest op in the ROB:
  // at_head_q is registered from the registered head pointer, so the compare is off the
  // select path and the op issues the cycle after it became the head.
  logic [ENTRIES-1:0] at_head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      at_head_q <= '0;
    end else begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        at_head_q[e] <= valid_q[e] && (uop_q[e].rob_ptr == rob_head_i);
      end
    end
  end
  logic [ENTRIES-1:0] kill;

  always_comb begin
    req = '0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      kill[e] = op_kill(mask_q[e], br_update_i, flush_i);
      for (int unsigned p = 0; p < PORTS; p++) begin
        req[p][e] = valid_q[e] && main_pend_q[e] && !main_spec_q[e] && main_avail[e] &&
            (32'(port_q[e]) == p) && !port_block_i[p][uop_q[e].fu] &&
            (!HEAD_FU[uop_q[e].fu] || at_head_q[e]);
      end
      if (HAS_STD) begin
        req[REQS-1][e] = valid_q[e] && split_q[e] && std_pend_q[e] && !std_spec_q[e] &&
            std_avail[e];
      end
    end
  end

  wk_iq_age #(
      .ENTRIES(ENTRIES),
      .DIS_W  (DIS_W),
      .REQS   (REQS)
  ) u_age (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .alloc_i(slot_entry),
      .req_i  (req),
      .gnt_o  (gnt)
  );

  // The store-data port yields its read port to an sfence.vma on the memory port.
  logic sfence_gnt;
  logic [ENTRIES-1:0] std_gnt;
  always_comb begin
    sfence_gnt = 1'b0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (gnt[0][e] && (uop_q[e].op == OP_SFENCE) && uop_q[e].rs2_used) sfence_gnt = 1'b1;
    end
    std_gnt = HAS_STD ? (gnt[REQS-1] & {ENTRIES{!sfence_gnt}}) : '0;
  end

  // ---------------------------------------------------------------------------------------
  // Issue outputs: AND-OR multiplexers of the granted entry (grants are one-hot)
  // ---------------------------------------------------------------------------------------
  // Per entry: issues if granted (not killed, not cancelled), and its payload with the mask.
  logic         [ENTRIES-1:0] main_ok;
  logic         [ENTRIES-1:0] std_ok;
  wk_exec_uop_t [ENTRIES-1:0] entry_uop;
  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      main_ok[e] = !kill[e] && !(main_ish[e][0] && ld_cancel_i);
      std_ok[e] = !kill[e] && !(std_ish[e][0] && ld_cancel_i);
      entry_uop[e] = uop_q[e];
      entry_uop[e].br_mask = mask_q[e];
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < PORTS; p++) begin
      iss_valid_o[p] = |(gnt[p] & main_ok);
      iss_spec_o[p]  = 1'b0;
      iss_uop_o[p]   = '0;
      iss_tag_o[p]   = '0;
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        iss_spec_o[p] = iss_spec_o[p] | (gnt[p][e] & main_ish[e][1]);
        iss_uop_o[p]  = iss_uop_o[p] | (entry_uop[e] & {$bits(wk_exec_uop_t) {gnt[p][e]}});
        for (int unsigned o = 0; o < OPERANDS; o++) begin
          iss_tag_o[p][o] = iss_tag_o[p][o] | (tag_q[e][o] & {$bits(wk_isu_tag_t) {gnt[p][e]}});
        end
      end
    end
  end

  always_comb begin
    std_valid_o = |(std_gnt & std_ok);
    std_spec_o  = 1'b0;
    std_uop_o   = '0;
    std_tag_o   = '0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      std_spec_o = std_spec_o | (std_gnt[e] & std_ish[e][1]);
      std_uop_o  = std_uop_o | (entry_uop[e] & {$bits(wk_exec_uop_t) {std_gnt[e]}});
      std_tag_o  = std_tag_o | (tag_q[e][STD_OP] & {$bits(wk_isu_tag_t) {std_gnt[e]}});
    end
  end

  // ---------------------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      logic main_issue;
      logic std_issue;
      main_issue = 1'b0;
      for (int unsigned p = 0; p < PORTS; p++) main_issue = main_issue || gnt[p][e];
      main_issue = main_issue && !(main_ish[e][0] && ld_cancel_i);
      std_issue  = std_gnt[e] && !(std_ish[e][0] && ld_cancel_i);
      // A spec half resolves in this cycle: done, or pending again (replay) on a cancel.
      if (main_spec_q[e]) begin
        main_pend_d[e] = ld_cancel_i && main_sh0[e];
        main_spec_d[e] = 1'b0;
      end else begin
        main_pend_d[e] = main_pend_q[e] && !(main_issue && !main_ish[e][1]);
        main_spec_d[e] = main_issue && main_ish[e][1];
      end
      if (std_spec_q[e]) begin
        std_pend_d[e] = ld_cancel_i && std_sh0[e];
        std_spec_d[e] = 1'b0;
      end else begin
        std_pend_d[e] = std_pend_q[e] && !(std_issue && !std_ish[e][1]);
        std_spec_d[e] = std_issue && std_ish[e][1];
      end
      valid_d[e] = valid_q[e] && !kill[e] && (main_pend_d[e] || std_pend_d[e]);
      rdy_d[e] = op_rdy_next[e];
      sh_d[e] = op_sh_next[e];
      mask_d[e] = br_mask_clear(mask_q[e], br_update_i);
      // Allocation (only into entries that are not valid)
      for (int unsigned k = 0; k < DIS_W; k++) begin
        if (slot_entry[k][e]) begin
          valid_d[e] = 1'b1;
          main_pend_d[e] = 1'b1;
          main_spec_d[e] = 1'b0;
          std_pend_d[e] = slot_split[k];
          std_spec_d[e] = 1'b0;
          rdy_d[e] = dis_ready_i[k][OPERANDS-1:0];
          sh_d[e] = dis_shadow_i[k][OPERANDS-1:0];
          mask_d[e] = br_mask_clear(dis_uop_i[k].br_mask, br_update_i);
        end
      end
      main_pend_d[e] = main_pend_d[e] && valid_d[e];
      main_spec_d[e] = main_spec_d[e] && valid_d[e];
      std_pend_d[e]  = std_pend_d[e] && valid_d[e];
      std_spec_d[e]  = std_spec_d[e] && valid_d[e];
    end
  end

  always_comb begin
    free_d = '0;
    for (int unsigned e = 0; e < ENTRIES; e++) free_d = free_d + FREE_W'(!valid_d[e]);
  end

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      main_pend_q <= '0;
      main_spec_q <= '0;
      std_pend_q <= '0;
      std_spec_q <= '0;
      rdy_q <= '0;
      sh_q <= '0;
      toggle_q <= '0;
      free_q <= FREE_W'(ENTRIES);
      empty_q <= 1'b1;
    end else begin
      valid_q <= valid_d;
      main_pend_q <= main_pend_d;
      main_spec_q <= main_spec_d;
      std_pend_q <= std_pend_d;
      std_spec_q <= std_spec_d;
      rdy_q <= rdy_d;
      sh_q <= sh_d;
      toggle_q <= toggle_d;
      free_q <= free_d;
      empty_q <= (valid_d == '0);
    end
  end

  // The mask of every entry follows each resolution; invalid entries' masks are unused.
  for (genvar e = 0; e < ENTRIES; e++) begin : g_mask
    always_ff @(posedge clk_i) begin
      if (alloc[e] || br_update_i.valid) mask_q[e] <= mask_d[e];
    end
  end

  for (genvar e = 0; e < ENTRIES; e++) begin : g_payload
    logic                        we;
    wk_exec_uop_t                uop_w;
    wk_isu_tag_t  [OPERANDS-1:0] tag_w;
    logic                        split_w;
    logic         [  PORT_W-1:0] port_w;
    always_comb begin
      we = alloc[e];
      uop_w = '0;
      tag_w = '0;
      split_w = 1'b0;
      port_w = '0;
      for (int unsigned k = 0; k < DIS_W; k++) begin
        if (slot_entry[k][e]) begin
          uop_w   = slot_uop[k];
          tag_w   = dis_tag_i[k][OPERANDS-1:0];
          split_w = slot_split[k];
          port_w  = slot_port[k];
        end
      end
    end
    always_ff @(posedge clk_i) begin
      if (we) begin
        uop_q[e]   <= uop_w;
        tag_q[e]   <= tag_w;
        split_q[e] <= split_w;
        port_q[e]  <= port_w;
      end
    end
  end

  assign free_o  = free_q;
  assign empty_o = empty_q;

endmodule
