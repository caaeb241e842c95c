// wk_cdc_fifo: asynchronous FIFO between two clock domains, valid/ready on both sides.
// Storage is a flop array written on wr_clk_i; the read side reads it combinationally at its
// pointer (the only combinational path between the domains). Gray-coded pointers cross through
// wk_sync, one bit changing per transfer.
// Latency: an entry written at a write edge raises rd_valid_o at the second or third read edge
// after it, a freed slot raises wr_ready_o at the second or third write edge after the read
// (one edge later with RST_HANDSHAKE).
// wr_ready_o does not depend on wr_valid_i, rd_valid_o not on rd_ready_i; rd_valid_o and
// rd_data_o hold until the entry is taken.
// Reset (RST_HANDSHAKE 0): a reset of either side empties the FIFO on both. The AND of both
// reset inputs drives one wk_rst_sync per side, so each side enters reset as soon as either
// input falls and leaves it two of its own edges after both are high again, with all pointers
// at zero. wr_ready_o stays low until the first write edge after the write side's release.
// RST_HANDSHAKE 1: each reset input clears only its own side; the other side learns of it
// through a request/acknowledge handshake of synchronized levels, empties itself at its own
// clock edges and holds wr_ready_o or rd_valid_o low meanwhile, so no register of one side is
// cleared by the other side's asynchronous reset. Both pointer synchronizers have three
// stages: a request from a reset side (raised with its pointers' clear) is seen through two
// stages before a pointer bit it cleared, so a half-cleared pointer is never used. A side
// whose clock stops keeps the other side empty and refusing until it runs again.
module wk_cdc_fifo #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 8,
    parameter bit RST_HANDSHAKE = 1'b0
) (
    input  logic             test_mode_i,  // scan mode: bypass the reset synchronizers
    // Write side (wr_clk_i domain)
    input  logic             wr_clk_i,     // write clock
    input  logic             wr_rst_ni,    // write-side reset, asynchronous, active low
    input  logic             wr_valid_i,   // write request
    output logic             wr_ready_o,   // write accepted at this edge if wr_valid_i
    input  logic [WIDTH-1:0] wr_data_i,    // write data
    // Read side (rd_clk_i domain)
    input  logic             rd_clk_i,     // read clock
    input  logic             rd_rst_ni,    // read-side reset, asynchronous, active low
    output logic             rd_valid_o,   // rd_data_o holds the oldest entry
    input  logic             rd_ready_i,   // entry taken at this edge if rd_valid_o
    output logic [WIDTH-1:0] rd_data_o     // read data
);

  if (DEPTH < 4 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
    $error("wk_cdc_fifo: DEPTH must be a power of two and at least 4");
  end
  if (WIDTH < 1) begin : g_bad_width
    $error("wk_cdc_fifo: WIDTH must be at least 1");
  end

  localparam int unsigned AddrWidth = $clog2(DEPTH);
  localparam int unsigned PtrWidth = AddrWidth + 1;  // one wrap bit above the address

  typedef logic [PtrWidth-1:0] ptr_t;

  localparam int unsigned SyncStages = RST_HANDSHAKE ? 3 : 2;

  logic wr_side_rst_n;  // reset of the write side's pointers
  logic rd_side_rst_n;  // reset of the read side's pointers
  logic wr_side_rst_in_n;  // asynchronous reset into the write side's synchronizer
  logic rd_side_rst_in_n;
  logic wr_hold;  // the write side empties itself or waits: wr_ready_o low
  logic rd_hold;  // the read side empties itself or waits: rd_valid_o low

  if (!RST_HANDSHAKE) begin : g_rst_and
    // Either input resets both sides; each side releases on its own clock.
    assign wr_side_rst_in_n = wr_rst_ni & rd_rst_ni;
    assign rd_side_rst_in_n = wr_rst_ni & rd_rst_ni;
    assign wr_hold = 1'b0;
    assign rd_hold = 1'b0;
  end else begin : g_rst_hs
    // Per side: after its own reset the side raises req (a flop) and holds itself empty
    // until it has seen the other side's ack rise and fall again; a side that sees the
    // other's req holds itself empty and raises ack (a flop) until req falls. Both levels
    // cross through wk_sync. The side's pointers are cleared asynchronously by its own reset
    // input only, and synchronously (clr_i of u_*_rst_sync) while it holds.
    logic wr_own_rst_n;
    logic wr_req_q;  // write side: its own reset is not yet acknowledged
    logic wr_up_q;  // write side: acknowledged and released
    logic wr_ack_q;  // write side acknowledges the read side's request
    logic wr_peer_req;
    logic wr_peer_ack;
    logic wr_req_d;
    logic wr_up_d;
    logic rd_own_rst_n;
    logic rd_req_q;
    logic rd_up_q;
    logic rd_ack_q;
    logic rd_peer_req;
    logic rd_peer_ack;
    logic rd_req_d;
    logic rd_up_d;

    assign wr_side_rst_in_n = wr_rst_ni;
    assign rd_side_rst_in_n = rd_rst_ni;
    assign wr_hold = !wr_up_q || wr_peer_req;
    assign rd_hold = !rd_up_q || rd_peer_req;

    // ---- Write side
    wk_rst_sync u_wr_own_rst_sync (
        .clk_i      (wr_clk_i),
        .rst_ni     (wr_rst_ni),
        .clr_i      (1'b0),
        .test_mode_i(test_mode_i),
        .rst_no     (wr_own_rst_n)
    );

    wk_sync #(
        .WIDTH (2),
        .STAGES(2)
    ) u_wr_hs_sync (
        .clk_i (wr_clk_i),
        .rst_ni(wr_own_rst_n),
        .d_i   ({rd_req_q, rd_ack_q}),
        .q_o   ({wr_peer_req, wr_peer_ack})
    );

    // req falls when ack is seen; the side is up once ack is seen low again after that.
    assign wr_req_d = wr_req_q && !wr_peer_ack;
    assign wr_up_d  = wr_up_q || (!wr_req_q && !wr_peer_ack);

    always_ff @(posedge wr_clk_i or negedge wr_own_rst_n) begin
      if (!wr_own_rst_n) begin
        wr_req_q <= 1'b1;
        wr_up_q  <= 1'b0;
        wr_ack_q <= 1'b0;
      end else begin
        wr_req_q <= wr_req_d;
        wr_up_q  <= wr_up_d;
        wr_ack_q <= wr_peer_req;
      end
    end

    // ---- Read side
    wk_rst_sync u_rd_own_rst_sync (
        .clk_i      (rd_clk_i),
        .rst_ni     (rd_rst_ni),
        .clr_i      (1'b0),
        .test_mode_i(test_mode_i),
        .rst_no     (rd_own_rst_n)
    );

    wk_sync #(
        .WIDTH (2),
        .STAGES(2)
    ) u_rd_hs_sync (
        .clk_i (rd_clk_i),
        .rst_ni(rd_own_rst_n),
        .d_i   ({wr_req_q, wr_ack_q}),
        .q_o   ({rd_peer_req, rd_peer_ack})
    );

    // req falls when ack is seen; the side is up once ack is seen low again after that.
    assign rd_req_d = rd_req_q && !rd_peer_ack;
    assign rd_up_d  = rd_up_q || (!rd_req_q && !rd_peer_ack);

    always_ff @(posedge rd_clk_i or negedge rd_own_rst_n) begin
      if (!rd_own_rst_n) begin
        rd_req_q <= 1'b1;
        rd_up_q  <= 1'b0;
        rd_ack_q <= 1'b0;
      end else begin
        rd_req_q <= rd_req_d;
        rd_up_q  <= rd_up_d;
        rd_ack_q <= rd_peer_req;
      end
    end
  end

  // The reset of each side's pointers: asynchronous assertion, release two edges after the
  // input is high and the side no longer holds.
  wk_rst_sync u_wr_rst_sync (
      .clk_i      (wr_clk_i),
      .rst_ni     (wr_side_rst_in_n),
      .clr_i      (wr_hold),
      .test_mode_i(test_mode_i),
      .rst_no     (wr_side_rst_n)
  );

  wk_rst_sync u_rd_rst_sync (
      .clk_i      (rd_clk_i),
      .rst_ni     (rd_side_rst_in_n),
      .clr_i      (rd_hold),
      .test_mode_i(test_mode_i),
      .rst_no     (rd_side_rst_n)
  );

  // Write side state; wr_rd_gray is the read pointer synchronized into the write domain.
  logic             wr_active_q;
  ptr_t             wr_ptr_q;
  ptr_t             wr_ptr_d;
  ptr_t             wr_gray_q;
  ptr_t             wr_rd_gray;
  logic             wr_full;
  logic             wr_push;
  logic [WIDTH-1:0] mem_q       [DEPTH];

  // Read side state; rd_wr_gray is the write pointer synchronized into the read domain.
  ptr_t             rd_ptr_q;
  ptr_t             rd_ptr_d;
  ptr_t             rd_gray_q;
  ptr_t             rd_wr_gray;
  logic             rd_pop;

  // Write side
  wk_sync #(
      .WIDTH (PtrWidth),
      .STAGES(SyncStages)
  ) u_rd_ptr_sync (
      .clk_i (wr_clk_i),
      .rst_ni(wr_side_rst_n),
      .d_i   (rd_gray_q),
      .q_o   (wr_rd_gray)
  );

  // Full: the pointers differ by DEPTH, which in Gray code is the two upper bits inverted.
  assign wr_full = (wr_gray_q == {~wr_rd_gray[PtrWidth-1-:2], wr_rd_gray[PtrWidth-3:0]});
  assign wr_ready_o = wr_active_q & ~wr_full & ~wr_hold;
  assign wr_push = wr_valid_i & wr_ready_o;
  assign wr_ptr_d = wr_ptr_q + ptr_t'(wr_push);

  always_ff @(posedge wr_clk_i or negedge wr_side_rst_n) begin
    if (!wr_side_rst_n) begin
      wr_active_q <= 1'b0;
      wr_ptr_q    <= '0;
      wr_gray_q   <= '0;
    end else begin
      wr_active_q <= 1'b1;
      wr_ptr_q    <= wr_ptr_d;
      wr_gray_q   <= wr_ptr_d ^ (wr_ptr_d >> 1);
    end
  end

  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    always_ff @(posedge wr_clk_i) begin
      if (wr_push && wr_ptr_q[AddrWidth-1:0] == AddrWidth'(i)) mem_q[i] <= wr_data_i;
    end
  end

  // Read side
  wk_sync #(
      .WIDTH (PtrWidth),
      .STAGES(SyncStages)
  ) u_wr_ptr_sync (
      .clk_i (rd_clk_i),
      .rst_ni(rd_side_rst_n),
      .d_i   (wr_gray_q),
      .q_o   (rd_wr_gray)
  );

  assign rd_valid_o = (rd_gray_q != rd_wr_gray) & ~rd_hold;
  assign rd_pop = rd_valid_o & rd_ready_i;
  assign rd_ptr_d = rd_ptr_q + ptr_t'(rd_pop);

  always_ff @(posedge rd_clk_i or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) begin
      rd_ptr_q  <= '0;
      rd_gray_q <= '0;
    end else begin
      rd_ptr_q  <= rd_ptr_d;
      rd_gray_q <= rd_ptr_d ^ (rd_ptr_d >> 1);
    end
  end

  // The entry at rd_ptr_q was written at least two read edges ago and stays until it is freed.
  assign rd_data_o = mem_q[rd_ptr_q[AddrWidth-1:0]];

endmodule
