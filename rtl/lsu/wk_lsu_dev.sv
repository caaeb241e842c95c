// wk_lsu_dev: device (uncached) accesses of the load-store unit, one at a time. A device load
// or store becomes a candidate when it is the valid ROB head with no older store in the SQ (the
// LQ and SQ decide that); the engine takes it, presents wk_dev_req_t valid/ready (held until
// accepted, withdrawn by a flush before acceptance) and waits for the response, which it passes
// to the LQ (data in its byte lanes, or a fault) or the SQ. A response for an op flushed while
// the access was in flight is dropped.
module wk_lsu_dev
  import wk_pkg::*;
  import wk_lsu_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // Only the valid bit of the flush is used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wk_flush_t                  flush_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       priv_i,
    // Candidates
    input  logic                       ld_valid_i,
    input  logic        [LQ_IDX_W-1:0] ld_idx_i,
    input  logic        [ PADDR_W-1:0] ld_paddr_i,
    input  logic        [         1:0] ld_size_i,
    output logic                       ld_take_o,
    input  logic                       st_valid_i,
    input  logic        [ PADDR_W-1:0] st_paddr_i,
    input  logic        [         1:0] st_size_i,
    input  wk_xlen_t                   st_data_i,
    output logic                       st_take_o,
    // Results
    output logic                       ld_rsp_o,
    output logic        [LQ_IDX_W-1:0] ld_rsp_idx_o,
    output logic                       ld_rsp_err_o,
    output wk_xlen_t                   ld_rsp_data_o,       // in its byte lanes
    output logic                       st_rsp_o,
    output logic                       st_rsp_err_o,
    // Bus interface
    output logic                       dc_biu_dev_valid_o,
    input  logic                       dc_biu_dev_ready_i,
    output wk_dev_req_t                dc_biu_dev_req_o,
    input  logic                       biu_dc_dev_valid_i,
    input  wk_dev_rsp_t                biu_dc_dev_rsp_i,
    output logic                       busy_o
);

  typedef enum logic [1:0] {
    DV_IDLE = 2'd0,
    DV_REQ  = 2'd1,  // request presented
    DV_WAIT = 2'd2   // accepted, waiting for the response
  } dev_state_e;

  dev_state_e                state_q;
  logic                      we_q;
  logic                      drop_q;  // the op was flushed: drop the response
  logic       [LQ_IDX_W-1:0] idx_q;
  logic       [ PADDR_W-1:0] paddr_q;
  logic                      priv_q;
  logic       [         1:0] size_q;
  wk_xlen_t                  data_q;

  assign ld_take_o = (state_q == DV_IDLE) && ld_valid_i && !flush_i.valid;
  assign st_take_o = (state_q == DV_IDLE) && st_valid_i && !ld_valid_i && !flush_i.valid;

  // Toward the bus interface, which runs on across a core reset: the valid is a compare that
  // only falls when the state's bits fall to DV_IDLE (DV_WAIT cannot pass through DV_REQ), and
  // the payload is in flops without reset, taken with the access.
  assign dc_biu_dev_valid_o = (state_q == DV_REQ);
  assign dc_biu_dev_req_o.we = we_q;
  assign dc_biu_dev_req_o.paddr = paddr_q;
  assign dc_biu_dev_req_o.size = size_q;
  assign dc_biu_dev_req_o.wdata = data_q;
  assign dc_biu_dev_req_o.priv = priv_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DV_IDLE;
      drop_q  <= 1'b0;
    end else begin
      case (state_q)
        DV_IDLE: begin
          if (ld_take_o || st_take_o) state_q <= DV_REQ;
          drop_q <= 1'b0;
        end
        DV_REQ: begin
          if (flush_i.valid) state_q <= DV_IDLE;
          else if (dc_biu_dev_ready_i) state_q <= DV_WAIT;
        end
        default: begin
          if (flush_i.valid) drop_q <= 1'b1;
          if (biu_dc_dev_valid_i) state_q <= DV_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (ld_take_o || st_take_o) begin
      we_q <= st_take_o;
      idx_q <= ld_idx_i;
      paddr_q <= ld_take_o ? ld_paddr_i : st_paddr_i;
      priv_q <= priv_i;
      size_q <= ld_take_o ? ld_size_i : st_size_i;
      data_q <= size_mask(st_data_i, st_size_i);
    end
  end

  logic rsp;
  assign rsp = (state_q == DV_WAIT) && biu_dc_dev_valid_i && !drop_q && !flush_i.valid;

  assign ld_rsp_o = rsp && !we_q;
  assign ld_rsp_idx_o = idx_q;
  assign ld_rsp_err_o = biu_dc_dev_rsp_i.err;
  assign ld_rsp_data_o = biu_dc_dev_rsp_i.rdata << {paddr_q[2:0], 3'b000};
  assign st_rsp_o = rsp && we_q;
  assign st_rsp_err_o = biu_dc_dev_rsp_i.err;

  assign busy_o = (state_q != DV_IDLE);

endmodule
