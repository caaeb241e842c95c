// wk_mmu_ptw: one Sv39 page-table walker (doc/mmu.rst, Walks). IDLE takes a request (valid,
// ready = idle) with its start level and table pointer (satp.PPN, or the walk cache's pointer
// to the last-level table), requester mask and generation. REQ checks the PTE address against
// PMP (S privilege, 8-byte read) and offers the read on the walk port (valid/ready); RSP waits
// for the PTE; a pointer goes down one level (back to REQ), a leaf or a fault goes to ANS, where
// the answer is valid for one cycle unless the walk is stale (its generation is not the
// current one). A level-1 pointer is offered to the walk cache in the RSP cycle. Requests that
// merge add their requester bit to the mask while the walker is in REQ or RSP.
module wk_mmu_ptw
  import wk_pkg::*;
  import wk_mmu_pkg::*;
#(
    parameter int unsigned PMP_REGIONS = wk_cfg_pkg::PMP_REGIONS
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Request
    input  logic                             req_valid_i,
    input  wk_walk_req_t                     req_i,
    input  logic           [      N_REQ-1:0] req_dest_i,
    input  logic           [            1:0] req_level_i,    // 2, or 0 on a walk-cache hit
    input  wk_ppn_t                          req_ptr_i,      // table of the start level
    output logic                             req_ready_o,
    input  logic           [      N_REQ-1:0] merge_i,        // requesters merging this cycle
    // Status for merging
    output logic                             mergeable_o,
    output wk_walk_req_t                     cur_o,
    // Generation
    input  wk_gen_t                          gen_i,
    input  logic                             gen_adv_i,
    // PMP regions
    input  wk_pmp_region_t [PMP_REGIONS-1:0] pmp_i,
    // PTE read port
    output logic                             rd_valid_o,
    output wk_paddr_t                        rd_paddr_o,
    input  logic                             rd_ready_i,
    input  logic                             rsp_valid_i,
    input  wk_dev_rsp_t                      rsp_i,
    // Walk cache fill (level-1 pointer)
    output logic                             wc_fill_o,
    output wk_ppn_t                          wc_fill_ptr_o,
    // Answer
    output logic                             ans_valid_o,
    output wk_walk_ans_t                     ans_o,
    output logic                             busy_o
);

  typedef enum logic [1:0] {
    ST_IDLE = 2'd0,
    ST_REQ  = 2'd1,
    ST_RSP  = 2'd2,
    ST_ANS  = 2'd3
  } state_e;

  // PTE fields
  localparam int unsigned PteV = 0;
  localparam int unsigned PteR = 1;
  localparam int unsigned PteW = 2;
  localparam int unsigned PteX = 3;
  localparam int unsigned PteU = 4;
  localparam int unsigned PteG = 5;
  localparam int unsigned PteA = 6;
  localparam int unsigned PteD = 7;
  localparam int unsigned PtePpnLsb = 10;

  state_e                        state_q;
  wk_walk_req_t                  cur_q;
  logic         [     N_REQ-1:0] dest_q;
  wk_gen_t                       gen_q;
  logic         [           1:0] level_q;
  wk_ppn_t                       ptr_q;
  logic                          g_q;  // a pointer on the path was global
  wk_walk_ans_t                  ans_q;

  // ---------------------------------------------------------------------------------------
  // PTE address and its PMP check
  // ---------------------------------------------------------------------------------------
  logic         [VPN_PART_W-1:0] vpn_part;
  wk_paddr_t                     pte_addr;
  logic                          pmp_ok;

  always_comb begin
    case (level_q)
      2'd2:    vpn_part = cur_q.vpn[26:18];
      2'd1:    vpn_part = cur_q.vpn[17:9];
      default: vpn_part = cur_q.vpn[8:0];
    endcase
  end
  assign pte_addr = {ptr_q, vpn_part, 3'b000};

  wk_pmp_check #(
      .REGIONS(PMP_REGIONS)
  ) u_pmp (
      .region_i(pmp_i),
      .paddr_i (pte_addr),
      .size_i  (2'd3),
      .kind_i  (ACC_LOAD),
      .priv_i  (PRIV_S),
      .ok_o    (pmp_ok)
  );

  // ---------------------------------------------------------------------------------------
  // PTE checks (privileged specification, virtual address translation process)
  // ---------------------------------------------------------------------------------------
  wk_xlen_t pte;
  logic     pte_invalid;
  logic     pte_leaf;
  logic     pte_misaligned;
  logic     ptr_bad;
  wk_ppn_t  pte_ppn;

  assign pte = rsp_i.rdata;
  assign pte_ppn = pte[PtePpnLsb+:PPN_W];
  assign pte_invalid = !pte[PteV] || (!pte[PteR] && pte[PteW]) || (pte[63:54] != '0);
  assign pte_leaf = pte[PteR] || pte[PteX];
  assign pte_misaligned = ((level_q == 2'd2) && (pte_ppn[17:0] != '0))
      || ((level_q == 2'd1) && (pte_ppn[8:0] != '0));
  // D, A and U are reserved in a pointer; a pointer at level 0 is a fault.
  assign ptr_bad = (level_q == 2'd0) || pte[PteD] || pte[PteA] || pte[PteU];

  logic         rsp_take;
  logic         rsp_down;  // a valid pointer: go down one level
  wk_walk_ans_t ans_d;

  assign rsp_take = (state_q == ST_RSP) && rsp_valid_i;
  assign rsp_down = !rsp_i.err && !pte_invalid && !pte_leaf && !ptr_bad;

  always_comb begin
    ans_d = '0;
    ans_d.entry.vpn = cur_q.vpn;
    ans_d.entry.asid = cur_q.asid;
    if (state_q == ST_REQ) begin
      ans_d.fault  = 1'b1;  // PMP refused the PTE read
      ans_d.access = 1'b1;
    end else if (rsp_i.err) begin
      ans_d.fault  = 1'b1;
      ans_d.access = 1'b1;
    end else if (pte_invalid || !pte_leaf || pte_misaligned) begin
      ans_d.fault = 1'b1;
    end
    ans_d.entry.g = g_q || pte[PteG];
    ans_d.entry.size = wk_pg_size_e'(level_q);
    ans_d.entry.ppn = pte_ppn;
    ans_d.entry.r = pte[PteR];
    ans_d.entry.w = pte[PteW];
    ans_d.entry.x = pte[PteX];
    ans_d.entry.u = pte[PteU];
    ans_d.entry.a = pte[PteA];
    ans_d.entry.d = pte[PteD];
  end

  // ---------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------
  logic req_take;
  logic pmp_fail;
  logic stale;

  assign req_ready_o = (state_q == ST_IDLE);
  assign req_take = req_valid_i && req_ready_o;
  assign pmp_fail = (state_q == ST_REQ) && !pmp_ok;
  assign stale = (gen_q != gen_i) || gen_adv_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
    end else begin
      case (state_q)
        ST_IDLE: if (req_take) state_q <= ST_REQ;
        ST_REQ: begin
          if (pmp_fail) state_q <= ST_ANS;
          else if (rd_ready_i) state_q <= ST_RSP;
        end
        ST_RSP:  if (rsp_take) state_q <= (rsp_down && !stale) ? ST_REQ : ST_ANS;
        ST_ANS:  state_q <= ST_IDLE;
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_take) begin
      cur_q   <= req_i;
      gen_q   <= gen_i;
      level_q <= req_level_i;
      ptr_q   <= req_ptr_i;
      g_q     <= 1'b0;
    end else if (rsp_take && rsp_down) begin
      level_q <= level_q - 2'd1;
      ptr_q   <= pte_ppn;
      g_q     <= g_q || pte[PteG];
    end
    if (pmp_fail || (rsp_take && !rsp_down)) ans_q <= ans_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dest_q <= '0;
    end else if (req_take) begin
      dest_q <= req_dest_i;
    end else if (state_q == ST_IDLE) begin
      dest_q <= '0;
    end else begin
      dest_q <= dest_q | merge_i;
    end
  end

  assign rd_valid_o = (state_q == ST_REQ) && pmp_ok;
  assign rd_paddr_o = pte_addr;

  assign wc_fill_o = rsp_take && rsp_down && (level_q == 2'd1) && !stale;
  assign wc_fill_ptr_o = pte_ppn;

  assign mergeable_o = ((state_q == ST_REQ) || (state_q == ST_RSP)) && !stale;
  assign cur_o = cur_q;

  always_comb begin
    ans_o = ans_q;
    ans_o.dest = dest_q;
  end
  assign ans_valid_o = (state_q == ST_ANS) && !stale;
  assign busy_o = (state_q != ST_IDLE);

  logic unused_pte;
  assign unused_pte = ^pte[9:8];

endmodule
