// wk_biu_sva: checker bound into wk_biu.
// Handshake rules on the channels toward the crossing (AR: held, its payload may change while
// the FIFO is full), one transaction per ID, responses only for outstanding IDs, and the write
// engine's beat count. The Debug Module's ports: one access outstanding per window port and
// for the system bus access, responses and beats only while outstanding, four beats per
// window line, no R beat taken while a window line is outstanding, and no window address on
// AXI except from the system bus access.
// Reset: the checker is in the bus interface's reset domain (the AXI reset), so its record of
// outstanding IDs lives across a reset of the core side (core_reset_i). Then: no core
// requester's read is issued and no answer reaches a core requester while the core side is in
// reset; an ID outstanding in that time is orphaned until its last beat or its B, which is
// taken and not passed on; an orphaned ID is not issued again before that answer (a_ar_id_free).
module wk_biu_sva
  import wk_pkg::*;
  import wk_dbg_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             core_reset_i,
    // Answers toward the core's requesters
    input logic             biu_dc_rd_valid_o,
    input logic             biu_ic_rd_valid_o,
    input logic             biu_mmu_walk_any_o,
    input logic             biu_dc_dev_valid_o,
    input logic             biu_dc_wr_valid_o,
    input logic             biu_csr_buserr_valid_o,
    input logic             biu_axi_ar_valid_o,
    input logic             axi_biu_ar_ready_i,
    input wk_axi_ax_t       biu_axi_ar_o,
    input logic             biu_axi_aw_valid_o,
    input logic             axi_biu_aw_ready_i,
    input wk_axi_ax_t       biu_axi_aw_o,
    input logic             biu_axi_w_valid_o,
    input logic             axi_biu_w_ready_i,
    input wk_axi_w_t        biu_axi_w_o,
    input logic             axi_biu_r_valid_i,
    input logic             biu_axi_r_ready_o,
    input wk_axi_r_t        axi_biu_r_i,
    input logic             axi_biu_b_valid_i,
    input wk_axi_b_t        axi_biu_b_i,
    // Debug Module window and system bus access
    input logic             biu_dm_win_dev_valid_o,
    input logic             dm_biu_win_dev_ready_i,
    input logic             dm_biu_win_dev_rsp_valid_i,
    input logic             biu_dm_win_line_valid_o,
    input logic             dm_biu_win_line_ready_i,
    input logic             dm_biu_win_line_beat_valid_i,
    input wk_line_rd_beat_t dm_biu_win_line_beat_i,
    input logic             dm_biu_sba_valid_i,
    input logic             biu_dm_sba_ready_o,
    input logic             biu_dm_sba_valid_o
);

  // Outstanding IDs as seen at the crossing
  logic [15:0] rd_out_q;
  logic [15:0] wr_out_q;
  int unsigned w_pending_q;  // W beats still owed by accepted AWs
  logic r_take;

  assign r_take = axi_biu_r_valid_i && biu_axi_r_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_out_q <= '0;
      wr_out_q <= '0;
      w_pending_q <= 0;
    end else begin
      if (biu_axi_ar_valid_o && axi_biu_ar_ready_i) rd_out_q[biu_axi_ar_o.id] <= 1'b1;
      if (r_take && axi_biu_r_i.last) rd_out_q[axi_biu_r_i.id] <= 1'b0;
      if (biu_axi_aw_valid_o && axi_biu_aw_ready_i) wr_out_q[biu_axi_aw_o.id] <= 1'b1;
      if (axi_biu_b_valid_i) wr_out_q[axi_biu_b_i.id] <= 1'b0;
      w_pending_q <= w_pending_q
          + ((biu_axi_aw_valid_o && axi_biu_aw_ready_i) ? (int'(biu_axi_aw_o.len) + 1) : 0)
          - ((biu_axi_w_valid_o && axi_biu_w_ready_i) ? 1 : 0);
    end
  end

  // The AR offer goes from the arbiter straight into the crossing's FIFO: while the FIFO is
  // full a requester nearer the arbiter's pointer may take the offer over, but some request
  // stays offered (every requester holds its request until accepted).
  a_ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      biu_axi_ar_valid_o && !axi_biu_ar_ready_i |=> biu_axi_ar_valid_o);
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      biu_axi_aw_valid_o && !axi_biu_aw_ready_i |=> biu_axi_aw_valid_o && $stable(
      biu_axi_aw_o
  ));
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      biu_axi_w_valid_o && !axi_biu_w_ready_i |=> biu_axi_w_valid_o && $stable(
      biu_axi_w_o
  ));

  a_ar_id_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      biu_axi_ar_valid_o && axi_biu_ar_ready_i |-> !rd_out_q[biu_axi_ar_o.id]);
  a_aw_id_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      biu_axi_aw_valid_o && axi_biu_aw_ready_i |-> !wr_out_q[biu_axi_aw_o.id]);
  a_r_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_biu_r_valid_i |-> rd_out_q[axi_biu_r_i.id]);
  a_b_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_biu_b_valid_i |-> wr_out_q[axi_biu_b_i.id]);

  // The engine sends W beats only for accepted or same-cycle AWs and never more than owed.
  a_w_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      biu_axi_w_valid_o && axi_biu_w_ready_i |->
      (w_pending_q > 0) || (biu_axi_aw_valid_o && axi_biu_aw_ready_i));

  // ---- Reset of the core side -----------------------------------------------------------
  // Read and write IDs outstanding while the core side is in reset, but the system bus's
  logic [15:0] rd_orphan_q;
  logic [15:0] wr_orphan_q;
  logic b_orphan_q;  // the B taken at the last edge was of an orphaned write-back ID
  logic [15:0] rd_core;
  logic [15:0] wr_core;
  assign rd_core = ~(16'h1 << AXI_RID_SBA);
  assign wr_core = ~(16'h1 << AXI_WID_SBA);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_orphan_q <= '0;
      wr_orphan_q <= '0;
      b_orphan_q  <= 1'b0;
    end else begin
      if (core_reset_i) rd_orphan_q <= rd_orphan_q | (rd_out_q & rd_core);
      if (r_take && axi_biu_r_i.last) rd_orphan_q[axi_biu_r_i.id] <= 1'b0;
      if (core_reset_i) wr_orphan_q <= wr_orphan_q | (wr_out_q & wr_core);
      if (axi_biu_b_valid_i) wr_orphan_q[axi_biu_b_i.id] <= 1'b0;
      b_orphan_q <= axi_biu_b_valid_i && (axi_biu_b_i.id < AXI_WID_DEV)
          && (wr_orphan_q[axi_biu_b_i.id] || core_reset_i);
    end
  end

  a_no_core_answer_in_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      core_reset_i |-> !biu_dc_rd_valid_o && !biu_ic_rd_valid_o && !biu_mmu_walk_any_o
      && !biu_dc_dev_valid_o && !biu_dc_wr_valid_o && !biu_csr_buserr_valid_o);
  a_no_core_read_in_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      biu_axi_ar_valid_o && axi_biu_ar_ready_i && core_reset_i |-> biu_axi_ar_o.id == AXI_RID_SBA);
  // A beat of an orphaned line fill or PTE read reaches no requester.
  a_r_orphan_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_take && rd_orphan_q[axi_biu_r_i.id] && (axi_biu_r_i.id < AXI_RID_DEV)
      |-> !biu_dc_rd_valid_o && !biu_ic_rd_valid_o && !biu_mmu_walk_any_o);
  a_b_orphan_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_orphan_q |-> !biu_dc_wr_valid_o && !biu_csr_buserr_valid_o);

  // ---- Debug Module ports -----------------------------------------------------------------
  logic win_dev_out_q;
  logic win_line_out_q;
  logic [2:0] win_beats_q;  // beats of the outstanding window line so far
  logic sba_out_q;
  logic win_dev_take;
  logic win_line_take;
  logic sba_take;

  assign win_dev_take  = biu_dm_win_dev_valid_o && dm_biu_win_dev_ready_i;
  assign win_line_take = biu_dm_win_line_valid_o && dm_biu_win_line_ready_i;
  assign sba_take      = dm_biu_sba_valid_i && biu_dm_sba_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_dev_out_q <= 1'b0;
      win_line_out_q <= 1'b0;
      win_beats_q <= '0;
      sba_out_q <= 1'b0;
    end else begin
      if (win_dev_take) win_dev_out_q <= 1'b1;
      else if (dm_biu_win_dev_rsp_valid_i) win_dev_out_q <= 1'b0;
      if (win_line_take) begin
        win_line_out_q <= 1'b1;
        win_beats_q <= '0;
      end else if (dm_biu_win_line_beat_valid_i) begin
        win_beats_q <= win_beats_q + 3'd1;
        if (dm_biu_win_line_beat_i.last) win_line_out_q <= 1'b0;
      end
      if (sba_take) sba_out_q <= 1'b1;
      else if (biu_dm_sba_valid_o) sba_out_q <= 1'b0;
    end
  end

  a_win_dev_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) win_dev_take |-> !win_dev_out_q);
  a_win_dev_rsp_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dm_biu_win_dev_rsp_valid_i |-> win_dev_out_q);
  a_win_line_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) win_line_take |-> !win_line_out_q);
  a_win_beat_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dm_biu_win_line_beat_valid_i |-> win_line_out_q);
  // Four beats per line, the last one marked
  a_win_beat_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dm_biu_win_line_beat_valid_i |-> (dm_biu_win_line_beat_i.last == (win_beats_q == 3'd3)));
  // While a window line is outstanding the I-cache fill port belongs to it: no R beat is taken.
  a_r_stalled_for_win :
  assert property (@(posedge clk_i) disable iff (!rst_ni) win_line_out_q |-> !r_take);
  a_sba_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sba_take |-> !sba_out_q);
  a_sba_rsp_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) biu_dm_sba_valid_o |-> sba_out_q);

  // The window is served by the Debug Module: only a system bus access (the Debug Module's
  // own request) may carry a window address onto AXI.
  a_ar_not_win :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      biu_axi_ar_valid_o && (biu_axi_ar_o.id != AXI_RID_SBA)
      |-> !dbg_window(
      biu_axi_ar_o.addr[PADDR_W-1:DBG_WIN_OFF_W]
  ));
  a_aw_not_win :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      biu_axi_aw_valid_o && (biu_axi_aw_o.id != AXI_WID_SBA)
      |-> !dbg_window(
      biu_axi_aw_o.addr[PADDR_W-1:DBG_WIN_OFF_W]
  ));

endmodule
