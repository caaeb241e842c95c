// wk_rst_gen_sva: checker for wk_rst_gen, bound to every instance (doc/common.rst, wk_rst_gen).
// Functional mode: rst_no changes only at a rising edge of clk_i, except that it falls at once
// while rst_ni and rcv_rst_ni are both low (a_edge_only); it is low from the fourth edge on
// which rst_ni has been low (a_assert_in_time) and high from the fifth edge with rst_ni high
// and clr_i low (a_release_in_time); an edge with clr_i high asserts it (a_clr). Once reset, it
// falls at an edge only with clr_i at that edge or rst_ni low at the second or third edge
// before (a_fall_cause), and rises only with rst_ni high at the second and third edges before
// and clr_i low at that edge and the one before (a_rise_cause); both inputs low hold it low
// (a_at_once). Test mode: rst_no is rst_ni. Outside it rst_state_no is rst_no (a_state_copy).
// The edge checks run at each change of rst_no, the others at clock edges.
module wk_rst_gen_sva (
    input logic clk_i,
    input logic rst_ni,
    input logic rcv_rst_ni,
    input logic clr_i,
    input logic test_mode_i,
    input logic rst_no,
    input logic rst_state_no
);

  localparam int unsigned CntMax = 7;

  // From the second clock edge on: random initial state is not a reset state.
  bit started = 1'b0;
  always @(posedge clk_i) started <= 1'b1;

  // Consecutive edges with rst_ni low, and with rst_ni high and clr_i low since both inputs
  // were last low together (saturating).
  logic gen_rst_n;
  assign gen_rst_n = rst_ni || rcv_rst_ni;
  int unsigned edges_low = 0;
  int unsigned edges_high = 0;
  always @(posedge clk_i) begin
    edges_low <= !rst_ni ? (edges_low < CntMax ? edges_low + 1 : CntMax) : 0;
  end
  always @(posedge clk_i or negedge gen_rst_n) begin
    if (!gen_rst_n) edges_high <= 0;
    else edges_high <= (rst_ni && !clr_i) ? (edges_high < CntMax ? edges_high + 1 : CntMax) : 0;
  end

  // The generator has been reset (four edges with rst_ni low, or both inputs low): from then
  // on its state is a reset state, not random initial state.
  bit reset_seen = 1'b0;
  always @(posedge clk_i or negedge rst_ni or negedge rcv_rst_ni) begin
    if ((!rst_ni && !rcv_rst_ni) || edges_low >= 4) reset_seen <= 1'b1;
  end

  // The inputs at the last four rising edges ([0] the last), sampled before the edge's
  // updates, and the edge's time.
  logic [3:0] rst_at_edge = '0;
  logic [1:0] clr_at_edge = '0;
  realtime edge_t = -1.0;
  always @(posedge clk_i) begin
    rst_at_edge = {rst_at_edge[2:0], rst_ni};
    clr_at_edge = {clr_at_edge[0], clr_i};
    edge_t = $realtime;
  end

  // Every change of rst_no in functional mode: at a clock edge, or a fall at once while both
  // inputs are low. At an edge the request synchronizer's output is rst_ni low at the second
  // edge before (the third if its first flop resolved late): a fall needs it or clr_i, a rise
  // neither at this edge nor the one before.
  always @(rst_no) begin
    if (started && !test_mode_i) begin
      if ($realtime != edge_t) begin
        a_edge_only :
        assert (!rst_no && !rst_ni && !rcv_rst_ni)
        else $error("wk_rst_gen: rst_no changed to %b between clock edges", rst_no);
      end else if (reset_seen && !rst_no) begin
        a_fall_cause :
        assert (clr_at_edge[0] || !rst_at_edge[2] || !rst_at_edge[3] || (!rst_ni && !rcv_rst_ni))
        else $error("wk_rst_gen: rst_no fell at an edge without a request");
      end else if (reset_seen && rst_no) begin
        a_rise_cause :
        assert (rst_at_edge[3:2] == 2'b11 && clr_at_edge == 2'b00)
        else
          $error(
              "wk_rst_gen: rst_no rose early (rst_ni %b, clr_i %b at the last edges)",
              rst_at_edge,
              clr_at_edge
          );
      end
    end
  end

  a_assert_in_time :
  assert property (@(posedge clk_i) started && !test_mode_i && edges_low >= 4 |-> !rst_no);

  a_release_in_time :
  assert property (@(posedge clk_i) started && !test_mode_i && edges_high >= 5 |-> rst_no);

  a_clr :
  assert property (@(posedge clk_i) started && !test_mode_i && clr_i |=> !rst_no);

  a_at_once :
  assert property (@(posedge clk_i) started && !test_mode_i && !rst_ni && !rcv_rst_ni |-> !rst_no);

  a_bypass :
  assert property (@(posedge clk_i) started && test_mode_i |-> rst_no == rst_ni);

  // The data copy is the reset itself outside scan mode (checked at every change of either).
  always @(rst_no or rst_state_no) begin
    if (!test_mode_i) begin
      a_state_copy :
      assert (rst_state_no === rst_no || !started)
      else $error("wk_rst_gen: rst_state_no %b differs from rst_no %b", rst_state_no, rst_no);
    end
  end

endmodule
