// wk_fifo: synchronous FIFO with valid/ready on both sides, DEPTH entries of WIDTH bits.
// Latency: an entry pushed at an edge is on out_valid_o/out_data_o from the next cycle (no
// fall-through). in_ready_o is !full_o || out_ready_i, so a push and a pop may share a cycle when
// full: out_ready_i to in_ready_o is the only combinational path. count_o, empty_o and full_o
// come from registers. out_valid_o and out_data_o hold until the entry is taken.
// flush_i empties the FIFO at the edge and wins over a push in that cycle (the entry is
// dropped); a pop in that cycle still hands the head entry to the consumer.
// Reset: asynchronous, empties the FIFO. Storage is not reset.
module wk_fifo #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input  logic                  clk_i,        // clock
    input  logic                  rst_ni,       // asynchronous reset, active low
    input  logic                  flush_i,      // empty the FIFO at this edge
    // Push side
    input  logic                  in_valid_i,   // push request
    output logic                  in_ready_o,   // push accepted at this edge if in_valid_i
    input  logic [     WIDTH-1:0] in_data_i,    // push data
    // Pop side
    output logic                  out_valid_o,  // out_data_o holds the oldest entry
    input  logic                  out_ready_i,  // entry taken at this edge if out_valid_o
    output logic [     WIDTH-1:0] out_data_o,   // oldest entry
    // Status
    output logic [CountWidth-1:0] count_o,      // number of entries
    output logic                  empty_o,      // no entry
    output logic                  full_o        // DEPTH entries
);

  if (DEPTH < 1) begin : g_bad_depth
    $error("wk_fifo: DEPTH must be at least 1");
  end
  if (WIDTH < 1) begin : g_bad_width
    $error("wk_fifo: WIDTH must be at least 1");
  end

  localparam int unsigned PtrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [CountWidth-1:0] count_t;

  ptr_t               wr_ptr_q;
  ptr_t               wr_ptr_d;
  ptr_t               rd_ptr_q;
  ptr_t               rd_ptr_d;
  count_t             count_q;
  count_t             count_d;
  logic               empty_q;
  logic               full_q;
  logic               push;
  logic               pop;
  logic   [WIDTH-1:0] mem_q    [DEPTH];

  assign in_ready_o = ~full_q | out_ready_i;
  assign out_valid_o = ~empty_q;
  assign push = in_valid_i & in_ready_o;
  assign pop = out_valid_o & out_ready_i;

  // Pointers wrap at DEPTH by comparison, so any DEPTH works without a modulo.
  function automatic ptr_t ptr_next(ptr_t ptr);
    return (ptr == ptr_t'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_comb begin
    wr_ptr_d = wr_ptr_q;
    rd_ptr_d = rd_ptr_q;
    count_d  = count_q;
    if (flush_i) begin
      wr_ptr_d = '0;
      rd_ptr_d = '0;
      count_d  = '0;
    end else begin
      if (push) wr_ptr_d = ptr_next(wr_ptr_q);
      if (pop) rd_ptr_d = ptr_next(rd_ptr_q);
      if (push && !pop) count_d = count_q + 1'b1;
      if (pop && !push) count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      empty_q  <= 1'b1;
      full_q   <= 1'b0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      count_q  <= count_d;
      empty_q  <= (count_d == '0);
      full_q   <= (count_d == count_t'(DEPTH));
    end
  end

  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    always_ff @(posedge clk_i) begin
      if (push && wr_ptr_q == ptr_t'(i)) mem_q[i] <= in_data_i;
    end
  end

  assign out_data_o = mem_q[rd_ptr_q];
  assign count_o = count_q;
  assign empty_o = empty_q;
  assign full_o = full_q;

endmodule
