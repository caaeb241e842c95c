// wk_btbpf_engine: prefetch engine of the L1-BTB prefetcher.
// E1: the queue head is taken (pop_o) when E2 is empty or granted in this cycle; it is
// cancelled when the L1-BTB shadow, the prefetch-buffer shadow or E2 holds its compressed tag,
// else it is loaded into E2. E2 requests the L2-BTB port (l2_req_o, from the register, held
// until l2_gnt_i); in the grant cycle the buffer's victim entry is reserved (rsv_o). R1 and R2
// carry the read's entry, chain tag, block PC and generation; the answer (l2_rsp_i) arrives in
// R2, two cycles after the grant: with the current generation, a hit fills the entry and is a
// chain trigger (fill_o, chain_*_o), a miss frees it; with an older generation (a fence.i in
// between) it is dropped. flush_i (fence.i) empties E1/E2 and advances the generation.
module wk_btbpf_engine
  import wk_pkg::*;
  import wk_bpu_pkg::*;
  import wk_btbpf_pkg::*;
#(
    parameter int unsigned CHAIN_W = 3
) (
    input  logic                           clk_i,          // clock
    input  logic                           rst_ni,         // asynchronous reset, active low
    input  logic                           flush_i,        // fence.i
    // Queue head
    input  logic                           head_valid_i,
    input  wk_vaddr_t                      head_pc_i,
    input  wk_btbpf_ctag_t                 head_ctag_i,
    input  logic             [CHAIN_W-1:0] head_chain_i,
    output logic                           pop_o,
    // Filter answers for the head
    input  logic                           l1_sh_hit_i,    // L1-BTB shadow
    input  logic                           pb_sh_hit_i,    // prefetch-buffer shadow
    // E2, for duplicate suppression
    output logic                           e2_valid_o,
    output wk_btbpf_ctag_t                 e2_ctag_o,
    // L2-BTB port
    output wk_bpu_pf_l2req_t               l2_req_o,
    input  logic                           l2_gnt_i,
    input  wk_bpu_pf_l2rsp_t               l2_rsp_i,
    // Prefetch-buffer reservation and fill
    input  wk_bpu_pf_idx_t                 rsv_idx_i,      // victim of the buffer
    output logic                           rsv_o,
    output wk_vaddr_t                      rsv_pc_o,
    output wk_btbpf_ctag_t                 rsv_ctag_o,
    output logic                           fill_o,         // fill (hit) or free (miss)
    output wk_bpu_pf_idx_t                 fill_idx_o,
    output logic                           fill_hit_o,
    output wk_bpu_btb_data_t               fill_data_o,
    output wk_bpu_l2_way_t                 fill_way_o,
    // Chain trigger
    output logic                           chain_valid_o,
    output wk_vaddr_t                      chain_pc_o,
    output logic             [CHAIN_W-1:0] chain_tag_o,
    // Status
    output logic                           busy_o,         // E2, R1 or R2 holds a read
    output logic                           issue_o         // a prefetch read was granted
);

  typedef logic [1:0] gen_t;

  typedef struct packed {
    wk_bpu_pf_idx_t     idx;
    logic [CHAIN_W-1:0] chain;
    wk_vaddr_t          pc;
    gen_t               gen;
  } rd_t;

  gen_t                         gen_q;

  // ---- E1 and E2
  logic                         e2_valid_q;
  wk_vaddr_t                    e2_pc_q;
  wk_btbpf_ctag_t               e2_ctag_q;
  logic           [CHAIN_W-1:0] e2_chain_q;
  logic                         grant;
  logic                         cancel;
  logic                         load_e2;

  assign grant   = e2_valid_q && l2_gnt_i;
  assign pop_o   = head_valid_i && (!e2_valid_q || grant);
  assign cancel  = l1_sh_hit_i || pb_sh_hit_i || (e2_valid_q && (e2_ctag_q == head_ctag_i));
  assign load_e2 = pop_o && !cancel && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) e2_valid_q <= 1'b0;
    else if (flush_i) e2_valid_q <= 1'b0;
    else if (load_e2) e2_valid_q <= 1'b1;
    else if (grant) e2_valid_q <= 1'b0;
  end

  always_ff @(posedge clk_i) begin
    if (load_e2) begin
      e2_pc_q    <= head_pc_i;
      e2_ctag_q  <= head_ctag_i;
      e2_chain_q <= head_chain_i;
    end
  end

  assign e2_valid_o = e2_valid_q;
  assign e2_ctag_o  = e2_ctag_q;
  assign l2_req_o   = '{valid: e2_valid_q, pc: e2_pc_q};

  // The reservation is written at the end of the grant cycle, before the RAM is read.
  assign rsv_o      = grant && !flush_i;
  assign rsv_pc_o   = e2_pc_q;
  assign rsv_ctag_o = e2_ctag_q;
  assign issue_o    = grant;

  // ---- R1, R2
  logic r1_valid_q;
  logic r2_valid_q;
  rd_t  r1_q;
  rd_t  r2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_valid_q <= 1'b0;
      r2_valid_q <= 1'b0;
    end else begin
      r1_valid_q <= grant;
      r2_valid_q <= r1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant) r1_q <= '{idx: rsv_idx_i, chain: e2_chain_q, pc: e2_pc_q, gen: gen_q};
    if (r1_valid_q) r2_q <= r1_q;
  end

  // ---- Generation: advanced by fence.i
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) gen_q <= '0;
    else if (flush_i) gen_q <= gen_q + gen_t'(1);
  end

  // ---- R2: answer
  logic current;

  assign current       = r2_valid_q && (r2_q.gen == gen_q) && !flush_i;
  assign fill_o        = current;
  assign fill_idx_o    = r2_q.idx;
  assign fill_hit_o    = l2_rsp_i.hit;
  assign fill_data_o   = l2_rsp_i.data;
  assign fill_way_o    = l2_rsp_i.way;
  assign chain_valid_o = current && l2_rsp_i.hit;
  assign chain_pc_o    = r2_q.pc;
  assign chain_tag_o   = r2_q.chain;

  assign busy_o        = e2_valid_q || r1_valid_q || r2_valid_q;

  // The answer's valid bit equals r2_valid_q (one read per grant); the checker compares them.
  logic unused_rsp;
  assign unused_rsp = l2_rsp_i.valid;

endmodule
