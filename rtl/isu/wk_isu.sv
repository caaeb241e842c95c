// wk_isu: issue unit. Integer, memory and FP issue queues, busy tables, register files, bypass.
// Dispatch (S1) writes up to DIS_W ops per cycle; free counts are registered. Select (I1) in
// t, register read (RR) in t+1, operands at the unit input (EX1/M1) in t+2 after the bypass:
// isu_exu_req_o (ports 0 ALU0/CSR, 1 ALU1/MUL/DIV, 2 BRU), isu_lsu_req_o with isu_lsu_std_o,
// isu_fpu_req_o. Single-cycle ops wake their dependents from RR (back to back); multiplies
// three cycles after select; loads speculatively from M2, with cancel and replay at M3 from
// lsu_isu_load_spec_i; the divider, the LSU and the FPU send their own wakeups. Port 1's
// result bus is shared: the isu keeps ALU1, multiply and divider results apart and grants the
// divider its slot. Kill by mask and flush in one cycle. doc/isu.rst gives the timing rules.
module wk_isu
  import wk_cfg_pkg::*;
  import wk_pkg::*;
  import wk_isu_pkg::*;
#(
    parameter  int unsigned INT_ENTRIES   = IQ_INT_ENTRIES,
    parameter  int unsigned MEM_ENTRIES   = IQ_MEM_ENTRIES,
    parameter  int unsigned FP_ENTRIES    = IQ_FP_ENTRIES,
    parameter  int unsigned DIS_W         = DECODE_W,
    parameter  int unsigned NUM_INT_PREGS = INT_PREGS,
    parameter  int unsigned NUM_FP_PREGS  = FP_PREGS,
    localparam int unsigned FREE_INT_W    = $clog2(INT_ENTRIES + 1),
    localparam int unsigned FREE_MEM_W    = $clog2(MEM_ENTRIES + 1),
    localparam int unsigned FREE_FP_W     = $clog2(FP_ENTRIES + 1)
) (
    input  logic                           clk_i,                     // clock
    input  logic                           rst_ni,                    // reset, active low
    // Dispatch (S1)
    input  logic          [     DIS_W-1:0] dis_isu_valid_i,           // slot enters its queue
    input  wk_uop_t       [     DIS_W-1:0] dis_isu_uop_i,             // micro-op per slot
    output logic          [FREE_INT_W-1:0] isu_dis_free_int_o,        // free integer entries
    output logic          [FREE_MEM_W-1:0] isu_dis_free_mem_o,        // free memory entries
    output logic          [ FREE_FP_W-1:0] isu_dis_free_fp_o,         // free FP entries
    // Recovery
    input  wk_br_update_t                  exu_br_update_i,           // mask clear, kill
    input  wk_flush_t                      rob_flush_i,               // kill everything
    input  wk_rob_ptr_t                    rob_isu_head_i,            // oldest op in the ROB
    // Integer issue ports (EX1)
    output wk_exec_req_t  [           2:0] isu_exu_req_o,             // ports 0 to 2
    output logic                           isu_exu_bru_rr_valid_o,    // port 2 op in RR
    output wk_ftq_idx_t                    isu_exu_bru_rr_ftq_idx_o,  // its FTQ index
    // Divider
    input  logic                           exu_isu_div_busy_i,        // divider holds an op
    input  logic                           exu_isu_div_req_i,         // asks for a bus-1 slot
    output logic                           isu_exu_div_gnt_o,         // slot in three cycles
    input  wk_wakeup_t                     exu_isu_div_wakeup_i,      // divider wakeup
    // Memory port (M1) and store data
    output wk_exec_req_t                   isu_lsu_req_o,             // memory op
    output wk_std_t                        isu_lsu_std_o,             // store data
    input  wk_load_spec_t                  lsu_isu_load_spec_i,       // load hit or miss, M3
    input  wk_wakeup_t                     lsu_isu_wakeup_i,          // late load, LR, SC, AMO
    // FP port (F1)
    output wk_exec_req_t                   isu_fpu_req_o,             // FP op
    output logic                           isu_fpu_rr_valid_o,        // FP op in RR
    input  logic                           fpu_isu_fmisc_block_i,     // no short FP op now
    input  logic                           fpu_isu_fdiv_wait_i,       // no FMA or short op
    input  logic                           fpu_isu_fdiv_busy_i,       // FP divider busy
    input  wk_wakeup_t                     fpu_isu_wakeup_i,          // FPU wakeup
    // Result buses (W)
    input  wk_wb_t        [           2:0] exu_isu_wb_i,              // buses 0 to 2
    input  wk_wb_t                         lsu_isu_wb_i,              // bus 3
    input  wk_wb_t                         fpu_isu_wb_i,              // bus 4
    // Status
    output logic                           isu_evt_load_replay_o,     // a load cancel
    output logic                           isu_pmu_idle_o             // no op in the isu
);

  if (DIS_W != DECODE_W || INT_ENTRIES < 2 || INT_ENTRIES < DIS_W || MEM_ENTRIES < 2 ||
      MEM_ENTRIES < DIS_W || FP_ENTRIES < 2 || FP_ENTRIES < DIS_W ||
      NUM_INT_PREGS < 33 || NUM_INT_PREGS > (1 << PREG_W) ||
      NUM_FP_PREGS < 33 || NUM_FP_PREGS > (1 << PREG_W)) begin : g_bad_param
    $error(
        "wk_isu: DIS_W must be DECODE_W, queues at least DIS_W and 2, registers 33 to 2**PREG_W"
    );
  end

  function automatic wk_fu_mask_t fu_bit(wk_fu_e fu);
    return wk_fu_mask_t'(1) << fu;
  endfunction

  // Port classes: integer port 0 ALU0 and CSR, port 1 ALU1, MUL, DIV, port 2 branch unit.
  localparam wk_fu_mask_t [2:0] INT_PORT_FU = {
    fu_bit(FU_BRU),
    fu_bit(FU_ALU) | fu_bit(FU_MUL) | fu_bit(FU_DIV),
    fu_bit(FU_ALU) | fu_bit(FU_CSR)
  };
  localparam wk_fu_mask_t [0:0] MEM_PORT_FU = {fu_bit(FU_LSU)};
  localparam wk_fu_mask_t FP_FU = fu_bit(FU_FPU) | fu_bit(FU_FMISC) | fu_bit(FU_FDIV);
  localparam wk_fu_mask_t [0:0] FP_PORT_FU = {FP_FU};

  logic flush;
  logic drop;
  assign flush = rob_flush_i.valid;
  assign drop  = flush || (exu_br_update_i.valid && exu_br_update_i.mispredict);

  wk_wb_t [BUS_N-1:0] wb;
  always_comb begin
    wb[2:0] = exu_isu_wb_i;
    wb[BUS_LSU] = lsu_isu_wb_i;
    wb[BUS_FPU] = fpu_isu_wb_i;
  end

  // ---------------------------------------------------------------------------------------
  // Dispatch and busy tables
  // ---------------------------------------------------------------------------------------
  logic           [ DIS_W-1:0]              accept;
  logic           [ DIS_W-1:0]              int_slot;
  logic           [ DIS_W-1:0]              mem_slot;
  logic           [ DIS_W-1:0]              fp_slot;
  wk_isu_tag_t    [ DIS_W-1:0][OPS_MAX-1:0] dis_tag;
  logic           [ DIS_W-1:0][OPS_MAX-1:0] dis_ready;
  wk_shadow_t     [ DIS_W-1:0][OPS_MAX-1:0] dis_shadow;
  wk_isu_wakeup_t [WAKE_N-1:0]              wakeup;
  logic                                     ld_cancel;
  wk_isu_tag_t                              ld_cancel_tag;

  always_comb begin
    for (int unsigned k = 0; k < DIS_W; k++) begin
      accept[k]   = dis_isu_valid_i[k] && !drop && (dis_isu_uop_i[k].iq != IQ_NONE);
      int_slot[k] = accept[k] && (dis_isu_uop_i[k].iq == IQ_INT);
      mem_slot[k] = accept[k] && (dis_isu_uop_i[k].iq == IQ_MEM);
      fp_slot[k]  = accept[k] && (dis_isu_uop_i[k].iq == IQ_FP);
    end
  end

  wk_isu_busy #(
      .DIS_W        (DIS_W),
      .NUM_INT_PREGS(NUM_INT_PREGS),
      .NUM_FP_PREGS (NUM_FP_PREGS)
  ) u_busy (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dis_accept_i   (accept),
      .dis_uop_i      (dis_isu_uop_i),
      .dis_tag_o      (dis_tag),
      .dis_ready_o    (dis_ready),
      .dis_shadow_o   (dis_shadow),
      .wakeup_i       (wakeup),
      .ld_cancel_i    (ld_cancel),
      .ld_cancel_tag_i(ld_cancel_tag)
  );

  // ---------------------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------------------
  wk_fu_mask_t  [        2:0]              int_block;
  logic         [        2:0]              int_iss_valid;
  wk_exec_uop_t [        2:0]              int_iss_uop;
  wk_isu_tag_t  [        2:0][OPS_MAX-1:0] int_iss_tag;
  logic         [        2:0]              int_iss_spec;
  logic                                    int_empty;

  logic                                    mem_iss_valid;
  wk_exec_uop_t                            mem_iss_uop;
  wk_isu_tag_t  [OPS_MAX-1:0]              mem_iss_tag;
  logic                                    mem_iss_spec;
  logic                                    std_iss_valid;
  wk_exec_uop_t                            std_iss_uop;
  wk_isu_tag_t                             std_iss_tag;
  logic                                    std_iss_spec;
  logic                                    mem_empty;

  // The integer and FP queues have no store-data port (outputs constant zero).
  logic                                    int_std_valid;
  wk_exec_uop_t                            int_std_uop;
  wk_isu_tag_t                             int_std_tag;
  logic                                    int_std_spec;
  logic                                    fp_std_valid;
  wk_exec_uop_t                            fp_std_uop;
  wk_isu_tag_t                             fp_std_tag;
  logic                                    fp_std_spec;

  wk_fu_mask_t                             fp_block;
  logic                                    fp_iss_valid;
  wk_exec_uop_t                            fp_iss_uop;
  wk_isu_tag_t  [OPS_MAX-1:0]              fp_iss_tag;
  logic                                    fp_iss_spec;
  logic                                    fp_empty;

  wk_issue_queue #(
      .ENTRIES (INT_ENTRIES),
      .PORTS   (3),
      .OPERANDS(2),
      .DIS_W   (DIS_W),
      .HAS_STD (1'b0),
      .PORT_FU (INT_PORT_FU),
      .HEAD_FU (fu_bit(FU_CSR))
  ) u_int_iq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .dis_valid_i (int_slot),
      .dis_uop_i   (dis_isu_uop_i),
      .dis_tag_i   (dis_tag),
      .dis_ready_i (dis_ready),
      .dis_shadow_i(dis_shadow),
      .free_o      (isu_dis_free_int_o),
      .empty_o     (int_empty),
      .wakeup_i    (wakeup),
      .ld_cancel_i (ld_cancel),
      .br_update_i (exu_br_update_i),
      .flush_i     (flush),
      .port_block_i(int_block),
      .rob_head_i  (rob_isu_head_i),
      .iss_valid_o (int_iss_valid),
      .iss_uop_o   (int_iss_uop),
      .iss_tag_o   (int_iss_tag),
      .iss_spec_o  (int_iss_spec),
      .std_valid_o (int_std_valid),
      .std_uop_o   (int_std_uop),
      .std_tag_o   (int_std_tag),
      .std_spec_o  (int_std_spec)
  );

  wk_issue_queue #(
      .ENTRIES (MEM_ENTRIES),
      .PORTS   (1),
      .OPERANDS(2),
      .DIS_W   (DIS_W),
      .HAS_STD (1'b1),
      .PORT_FU (MEM_PORT_FU)
  ) u_mem_iq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .dis_valid_i (mem_slot),
      .dis_uop_i   (dis_isu_uop_i),
      .dis_tag_i   (dis_tag),
      .dis_ready_i (dis_ready),
      .dis_shadow_i(dis_shadow),
      .free_o      (isu_dis_free_mem_o),
      .empty_o     (mem_empty),
      .wakeup_i    (wakeup),
      .ld_cancel_i (ld_cancel),
      .br_update_i (exu_br_update_i),
      .flush_i     (flush),
      .port_block_i('0),
      .rob_head_i  ('0),
      .iss_valid_o (mem_iss_valid),
      .iss_uop_o   (mem_iss_uop),
      .iss_tag_o   (mem_iss_tag),
      .iss_spec_o  (mem_iss_spec),
      .std_valid_o (std_iss_valid),
      .std_uop_o   (std_iss_uop),
      .std_tag_o   (std_iss_tag),
      .std_spec_o  (std_iss_spec)
  );

  wk_issue_queue #(
      .ENTRIES (FP_ENTRIES),
      .PORTS   (1),
      .OPERANDS(3),
      .DIS_W   (DIS_W),
      .HAS_STD (1'b0),
      .PORT_FU (FP_PORT_FU)
  ) u_fp_iq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .dis_valid_i (fp_slot),
      .dis_uop_i   (dis_isu_uop_i),
      .dis_tag_i   (dis_tag),
      .dis_ready_i (dis_ready),
      .dis_shadow_i(dis_shadow),
      .free_o      (isu_dis_free_fp_o),
      .empty_o     (fp_empty),
      .wakeup_i    (wakeup),
      .ld_cancel_i (ld_cancel),
      .br_update_i (exu_br_update_i),
      .flush_i     (flush),
      .port_block_i(fp_block),
      .rob_head_i  ('0),
      .iss_valid_o (fp_iss_valid),
      .iss_uop_o   (fp_iss_uop),
      .iss_tag_o   (fp_iss_tag),
      .iss_spec_o  (fp_iss_spec),
      .std_valid_o (fp_std_valid),
      .std_uop_o   (fp_std_uop),
      .std_tag_o   (fp_std_tag),
      .std_spec_o  (fp_std_spec)
  );

  // ---------------------------------------------------------------------------------------
  // Issue ports: RR and EX1 stages
  // ---------------------------------------------------------------------------------------
  wk_isu_tag_t  [2:0][1:0] int_rr_tag;
  wk_xlen_t     [2:0][1:0] int_rr_data;
  logic         [2:0]      int_rr_valid;
  wk_exec_uop_t [2:0]      int_rr_uop;
  logic         [2:0]      int_rr_spec;
  logic         [2:0]      int_x1_valid;
  wk_exec_uop_t [2:0]      int_x1_uop;
  wk_exec_req_t [2:0]      int_req;

  for (genvar p = 0; p < 3; p++) begin : g_int_pipe
    wk_isu_pipe #(
        .OPERANDS(2)
    ) u_pipe (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .iss_valid_i(int_iss_valid[p]),
        .iss_uop_i  (int_iss_uop[p]),
        .iss_tag_i  (int_iss_tag[p][1:0]),
        .iss_spec_i (int_iss_spec[p]),
        .br_update_i(exu_br_update_i),
        .flush_i    (flush),
        .ld_cancel_i(ld_cancel),
        .rr_valid_o (int_rr_valid[p]),
        .rr_uop_o   (int_rr_uop[p]),
        .rr_tag_o   (int_rr_tag[p]),
        .rr_spec_o  (int_rr_spec[p]),
        .rr_data_i  (int_rr_data[p]),
        .wb_i       (wb),
        .x1_valid_o (int_x1_valid[p]),
        .x1_uop_o   (int_x1_uop[p]),
        .req_o      (int_req[p])
    );
  end

  wk_isu_tag_t  [1:0] mem_rr_tag;
  wk_xlen_t     [1:0] mem_rr_data;
  logic               mem_rr_valid;
  wk_exec_uop_t       mem_rr_uop;
  logic               mem_rr_spec;
  logic               mem_x1_valid;
  wk_exec_uop_t       mem_x1_uop;
  wk_exec_req_t       mem_req;

  wk_isu_pipe #(
      .OPERANDS(2)
  ) u_mem_pipe (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .iss_valid_i(mem_iss_valid),
      .iss_uop_i  (mem_iss_uop),
      .iss_tag_i  (mem_iss_tag[1:0]),
      .iss_spec_i (mem_iss_spec),
      .br_update_i(exu_br_update_i),
      .flush_i    (flush),
      .ld_cancel_i(ld_cancel),
      .rr_valid_o (mem_rr_valid),
      .rr_uop_o   (mem_rr_uop),
      .rr_tag_o   (mem_rr_tag),
      .rr_spec_o  (mem_rr_spec),
      .rr_data_i  (mem_rr_data),
      .wb_i       (wb),
      .x1_valid_o (mem_x1_valid),
      .x1_uop_o   (mem_x1_uop),
      .req_o      (mem_req)
  );

  wk_isu_tag_t  [0:0] std_rr_tag;
  wk_xlen_t     [0:0] std_rr_data;
  logic               std_rr_valid;
  wk_exec_uop_t       std_rr_uop;
  logic               std_rr_spec;
  logic               std_x1_valid;
  wk_exec_uop_t       std_x1_uop;
  wk_exec_req_t       std_req;

  wk_isu_pipe #(
      .OPERANDS(1)
  ) u_std_pipe (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .iss_valid_i(std_iss_valid),
      .iss_uop_i  (std_iss_uop),
      .iss_tag_i  (std_iss_tag),
      .iss_spec_i (std_iss_spec),
      .br_update_i(exu_br_update_i),
      .flush_i    (flush),
      .ld_cancel_i(ld_cancel),
      .rr_valid_o (std_rr_valid),
      .rr_uop_o   (std_rr_uop),
      .rr_tag_o   (std_rr_tag),
      .rr_spec_o  (std_rr_spec),
      .rr_data_i  (std_rr_data),
      .wb_i       (wb),
      .x1_valid_o (std_x1_valid),
      .x1_uop_o   (std_x1_uop),
      .req_o      (std_req)
  );

  wk_isu_tag_t  [2:0] fp_rr_tag;
  wk_xlen_t     [2:0] fp_rr_data;
  logic               fp_rr_valid;
  wk_exec_uop_t       fp_rr_uop;
  logic               fp_rr_spec;
  logic               fp_x1_valid;
  wk_exec_uop_t       fp_x1_uop;
  wk_exec_req_t       fp_req;

  wk_isu_pipe #(
      .OPERANDS(3)
  ) u_fp_pipe (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .iss_valid_i(fp_iss_valid),
      .iss_uop_i  (fp_iss_uop),
      .iss_tag_i  (fp_iss_tag),
      .iss_spec_i (fp_iss_spec),
      .br_update_i(exu_br_update_i),
      .flush_i    (flush),
      .ld_cancel_i(ld_cancel),
      .rr_valid_o (fp_rr_valid),
      .rr_uop_o   (fp_rr_uop),
      .rr_tag_o   (fp_rr_tag),
      .rr_spec_o  (fp_rr_spec),
      .rr_data_i  (fp_rr_data),
      .wb_i       (wb),
      .x1_valid_o (fp_x1_valid),
      .x1_uop_o   (fp_x1_uop),
      .req_o      (fp_req)
  );

  // ---------------------------------------------------------------------------------------
  // Register files
  // ---------------------------------------------------------------------------------------
  logic mem_rr_sfence;  // the memory RR op reads rs2 on the data port

  assign mem_rr_sfence = mem_rr_valid && (mem_rr_uop.op == OP_SFENCE) && mem_rr_uop.rs2_used;

  wk_isu_rf #(
      .NUM_INT_PREGS(NUM_INT_PREGS),
      .NUM_FP_PREGS (NUM_FP_PREGS)
  ) u_rf (
      .clk_i          (clk_i),
      .int_rr_tag_i   (int_rr_tag),
      .mem_rr_tag_i   (mem_rr_tag),
      .mem_rr_sfence_i(mem_rr_sfence),
      .std_rr_tag_i   (std_rr_tag),
      .fp_rr_tag_i    (fp_rr_tag),
      .int_rr_data_o  (int_rr_data),
      .mem_rr_data_o  (mem_rr_data),
      .std_rr_data_o  (std_rr_data),
      .fp_rr_data_o   (fp_rr_data),
      .wb_i           (wb)
  );

  // ---------------------------------------------------------------------------------------
  // Load tracker and multiplier tracker
  // ---------------------------------------------------------------------------------------
  wk_isu_wakeup_t ld_wakeup;
  logic           ld_m2_valid;
  logic           ld_m3_valid;
  wk_isu_tag_t    ld_m3_tag;

  wk_isu_ldtrack u_ldtrack (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .m1_req_i       (mem_req),
      .br_update_i    (exu_br_update_i),
      .flush_i        (flush),
      .load_spec_i    (lsu_isu_load_spec_i),
      .wakeup_o       (ld_wakeup),
      .ld_cancel_o    (ld_cancel),
      .ld_cancel_tag_o(ld_cancel_tag),
      .m2_valid_o     (ld_m2_valid),
      .m3_valid_o     (ld_m3_valid),
      .m3_tag_o       (ld_m3_tag)
  );

  // A multiply in EX1 in cycle t+2 wakes its consumers in t+3; its result is on bus 1 in t+5.
  logic     mul_wake_q;
  wk_preg_t mul_pdst_q;
  logic     mul_wake_d;

  assign mul_wake_d = int_req[1].valid && (int_req[1].uop.fu == FU_MUL) && int_req[1].uop.rd_we;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) mul_wake_q <= 1'b0;
    else mul_wake_q <= mul_wake_d;
  end

  always_ff @(posedge clk_i) begin
    if (mul_wake_d) mul_pdst_q <= int_req[1].uop.pdst;
  end

  // ---------------------------------------------------------------------------------------
  // Wakeup buses
  // ---------------------------------------------------------------------------------------
  function automatic wk_isu_wakeup_t rr_wakeup(logic valid, logic rd_we, wk_preg_t pdst,
                                               logic spec);
    wk_isu_wakeup_t w;
    w.valid = valid && rd_we;
    w.fp = 1'b0;
    w.pdst = pdst;
    w.shadow = {1'b0, spec};
    return w;
  endfunction

  function automatic wk_isu_wakeup_t ext_wakeup(wk_wakeup_t in);
    wk_isu_wakeup_t w;
    w.valid = in.valid;
    w.fp = in.fp;
    w.pdst = in.pdst;
    w.shadow = '0;
    return w;
  endfunction

  logic alu1_wake;
  assign alu1_wake = int_rr_valid[1] && (int_rr_uop[1].fu == FU_ALU) && int_rr_uop[1].rd_we;

  always_comb begin
    wakeup[WAKE_P0] =
        rr_wakeup(int_rr_valid[0], int_rr_uop[0].rd_we, int_rr_uop[0].pdst, int_rr_spec[0]);
    wakeup[WAKE_P2] =
        rr_wakeup(int_rr_valid[2], int_rr_uop[2].rd_we, int_rr_uop[2].pdst, int_rr_spec[2]);
    wakeup[WAKE_LD] = ld_wakeup;
    wakeup[WAKE_LSU] = ext_wakeup(lsu_isu_wakeup_i);
    wakeup[WAKE_FPU] = ext_wakeup(fpu_isu_wakeup_i);
    // Port 1: ALU1 from RR, the multiplier tracker, the divider; never two in a cycle.
    wakeup[WAKE_P1].valid = alu1_wake || mul_wake_q || exu_isu_div_wakeup_i.valid;
    wakeup[WAKE_P1].fp = 1'b0;
    wakeup[WAKE_P1].pdst = (alu1_wake ? int_rr_uop[1].pdst : '0) |
        (mul_wake_q ? mul_pdst_q : '0) |
        (exu_isu_div_wakeup_i.valid ? exu_isu_div_wakeup_i.pdst : '0);
    wakeup[WAKE_P1].shadow = {1'b0, alu1_wake && int_rr_spec[1]};
  end

  // ---------------------------------------------------------------------------------------
  // Port blocks and the divider's bus-1 slot
  // ---------------------------------------------------------------------------------------
  logic x1_mul;  // a multiply in port 1 EX1 owns the bus-1 slot of an ALU selected now
  logic div_in_flight;
  logic fdiv_in_flight;

  assign x1_mul = int_x1_valid[1] && (int_x1_uop[1].fu == FU_MUL);
  assign div_in_flight = (int_rr_valid[1] && (int_rr_uop[1].fu == FU_DIV)) ||
      (int_x1_valid[1] && (int_x1_uop[1].fu == FU_DIV));
  assign fdiv_in_flight = (fp_rr_valid && (fp_rr_uop.fu == FU_FDIV)) ||
      (fp_x1_valid && (fp_x1_uop.fu == FU_FDIV));
  assign isu_exu_div_gnt_o = exu_isu_div_req_i && !x1_mul;

  always_comb begin
    int_block = '0;
    if (x1_mul || isu_exu_div_gnt_o) int_block[1] = int_block[1] | fu_bit(FU_ALU);
    if (exu_isu_div_req_i) int_block[1] = int_block[1] | fu_bit(FU_MUL);
    if (exu_isu_div_busy_i || div_in_flight) int_block[1] = int_block[1] | fu_bit(FU_DIV);
    // FP result-bus slots (doc/fpu.rst): a short op selected now would meet the FMA op in F3
    // on bus 4; a divider result waiting for its slot holds back the pipelined classes.
    fp_block = '0;
    if (fpu_isu_fdiv_busy_i || fdiv_in_flight) fp_block = fp_block | fu_bit(FU_FDIV);
    if (fpu_isu_fmisc_block_i) fp_block = fp_block | fu_bit(FU_FMISC);
    if (fpu_isu_fdiv_wait_i) fp_block = fp_block | fu_bit(FU_FPU) | fu_bit(FU_FMISC);
  end

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  assign isu_exu_req_o = int_req;
  assign isu_exu_bru_rr_valid_o = int_rr_valid[2];
  assign isu_exu_bru_rr_ftq_idx_o = int_rr_uop[2].ftq_idx;
  assign isu_lsu_req_o = mem_req;
  assign isu_fpu_req_o = fp_req;
  assign isu_fpu_rr_valid_o = fp_rr_valid;

  always_comb begin
    isu_lsu_std_o.valid = std_req.valid;
    isu_lsu_std_o.sq_ptr = std_req.uop.sq_ptr;
    isu_lsu_std_o.br_mask = std_req.uop.br_mask;
    isu_lsu_std_o.data = std_req.rs1;
  end

  assign isu_evt_load_replay_o = ld_cancel;
  assign isu_pmu_idle_o = int_empty && mem_empty && fp_empty && !(|int_rr_valid) &&
      !(|int_x1_valid) && !mem_rr_valid && !mem_x1_valid && !std_rr_valid && !std_x1_valid &&
      !fp_rr_valid && !fp_x1_valid && !mul_wake_q && !ld_m2_valid && !ld_m3_valid;

  // Fields of the stage payloads that the isu itself does not read (the units do), and
  // signals the bound checker observes.
  logic unused_observe;
  assign unused_observe = ^{rob_flush_i, exu_isu_div_wakeup_i.fp, mem_iss_tag[2], int_x1_uop,
                            int_rr_uop, mem_rr_uop, std_rr_uop, fp_rr_uop, fp_x1_uop,
                            int_std_valid, int_std_uop, int_std_tag, int_std_spec, fp_std_valid,
                            fp_std_uop, fp_std_tag, fp_std_spec, mem_rr_spec, std_rr_spec,
                            fp_rr_spec, std_x1_uop, mem_x1_uop, ld_m3_tag, std_req.rs2,
                            std_req.rs3};

endmodule
