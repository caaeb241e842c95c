// wk_dc_clean: clean engine of the L1 data cache. While clean_req_i is high it writes back every
// dirty line: the first set with a dirty way (priority encoder over the per-set dirty summary,
// so clean sets cost nothing) and its first dirty way are registered as the candidate, and a
// clean read of that line is requested through the M2 slot. One clean read is in flight at a
// time; after its M3 the candidate is recomputed before the next request. When no line is
// dirty, none is in flight and the write-back buffer is empty, clean_done_o pulses once and the
// engine waits for the request to drop.
module wk_dc_clean #(
    parameter  int unsigned SETS = wk_dc_pkg::DC_SETS,
    parameter  int unsigned WAYS = wk_cfg_pkg::DCACHE_WAYS,
    localparam int unsigned SetW = (SETS > 1) ? $clog2(SETS) : 1,
    localparam int unsigned WayW = (WAYS > 1) ? $clog2(WAYS) : 1
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            clean_req_i,
    output logic            clean_done_o,
    output logic            busy_o,
    // Dirty state
    input  logic [SETS-1:0] set_dirty_i,
    output logic [SetW-1:0] dirty_set_o,   // the set whose ways are shown on way_dirty_i
    input  logic [WAYS-1:0] way_dirty_i,
    input  logic            wbb_empty_i,
    // Clean read through the M2 slot
    output logic            op_req_o,
    output logic [SetW-1:0] op_set_o,
    output logic [WayW-1:0] op_way_o,
    input  logic            op_gnt_i,
    input  logic            op_done_i      // the clean read left M3 (done or retry)
);

  typedef enum logic [1:0] {
    CL_IDLE = 2'd0,
    CL_RUN  = 2'd1,
    CL_HOLD = 2'd2   // done given, waiting for the request to drop
  } cl_state_e;

  cl_state_e            state_q;
  cl_state_e            state_d;
  logic                 inflight_q;
  logic                 fresh_q;  // the candidate was computed after the last clean read
  logic                 cand_valid_q;
  logic      [SetW-1:0] cand_set_q;
  logic      [WayW-1:0] cand_way_q;
  logic                 any_dirty;
  logic      [SetW-1:0] first_set;
  logic      [WayW-1:0] first_way;

  wk_prio_enc #(
      .N(SETS)
  ) u_set_enc (
      .req_i  (set_dirty_i),
      .idx_o  (first_set),
      .valid_o(any_dirty)
  );

  assign dirty_set_o = first_set;

  always_comb begin
    first_way = '0;
    for (int unsigned w = WAYS; w > 0; w--) begin
      if (way_dirty_i[w-1]) first_way = WayW'(w - 1);
    end
  end

  assign op_req_o = (state_q == CL_RUN) && cand_valid_q && fresh_q && !inflight_q;
  assign op_set_o = cand_set_q;
  assign op_way_o = cand_way_q;
  assign busy_o   = (state_q != CL_IDLE);

  always_comb begin
    state_d = state_q;
    clean_done_o = 1'b0;
    case (state_q)
      CL_IDLE: if (clean_req_i) state_d = CL_RUN;
      CL_RUN: begin
        if (!any_dirty && !inflight_q && !op_gnt_i && fresh_q && wbb_empty_i) begin
          clean_done_o = 1'b1;
          state_d = CL_HOLD;
        end
      end
      default: if (!clean_req_i) state_d = CL_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CL_IDLE;
      inflight_q <= 1'b0;
      fresh_q <= 1'b0;
      cand_valid_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (op_gnt_i) inflight_q <= 1'b1;
      else if (op_done_i) inflight_q <= 1'b0;
      // the candidate register is loaded every cycle; it is fresh once loaded with no clean
      // read in flight or finishing
      fresh_q <= !inflight_q && !op_gnt_i && !op_done_i;
      cand_valid_q <= any_dirty;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == CL_RUN) begin
      cand_set_q <= first_set;
      cand_way_q <= first_way;
    end
  end

endmodule
