// tb_common_fifo: unit test of wk_fifo against a queue model.
// Three FIFOs (DEPTH 1, 3 and 4) get random pushes, pops and flushes, with push and pop rates
// that change every few hundred cycles (filling, draining, balanced), and two asynchronous
// resets under traffic. Every cycle the model predicts in_ready_o, out_valid_o, out_data_o,
// count_o, empty_o and full_o; inputs change on the falling edge, checks run at the rising edge.
module tb_common_fifo;

  localparam int unsigned Width = 16;
  localparam int unsigned NumFifos = 3;
  localparam int unsigned Depths[NumFifos] = '{1, 3, 4};
  localparam int unsigned Cycles = 40000;
  localparam int unsigned PhaseCycles = 300;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;  // falls at 1 ns: asynchronous reset flops react to the edge
  int unsigned push_pct = 50;
  int unsigned pop_pct = 50;
  int unsigned errors[NumFifos];
  int unsigned full_push_pops[NumFifos];
  int unsigned transfers[NumFifos];

  always #5 clk_i = ~clk_i;

  for (genvar f = 0; f < NumFifos; f++) begin : g_fifo
    localparam int unsigned Depth = Depths[f];
    localparam int unsigned CountWidth = $clog2(Depth + 1);

    logic                  flush;
    logic                  in_valid;
    logic                  in_ready;
    logic [     Width-1:0] in_data;
    logic                  out_valid;
    logic                  out_ready;
    logic [     Width-1:0] out_data;
    logic [CountWidth-1:0] count;
    logic                  empty;
    logic                  full;
    logic [     Width-1:0] model     [$];

    wk_fifo #(
        .WIDTH(Width),
        .DEPTH(Depth)
    ) u_dut (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush),
        .in_valid_i (in_valid),
        .in_ready_o (in_ready),
        .in_data_i  (in_data),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready),
        .out_data_o (out_data),
        .count_o    (count),
        .empty_o    (empty),
        .full_o     (full)
    );

    always @(negedge clk_i) begin
      flush     <= ($urandom_range(99) < 2);
      in_valid  <= ($urandom_range(99) < push_pct);
      in_data   <= Width'($urandom);
      out_ready <= ($urandom_range(99) < pop_pct);
    end

    // A reset empties the model as it empties the FIFO.
    always @(negedge rst_ni) model.delete();

    task automatic check(string what, int unsigned got, int unsigned exp);
      if (got != exp) begin
        errors[f]++;
        if (errors[f] <= 10) begin
          $display("%0t ERROR fifo depth %0d: %s is %0h, expected %0h", $time, Depth, what, got,
                   exp);
        end
      end
    endtask

    always @(posedge clk_i) begin
      if (rst_ni) begin
        automatic int unsigned size = model.size();
        automatic bit exp_valid = (size != 0);
        automatic bit exp_ready = (size < Depth) || out_ready;
        automatic bit push = in_valid && exp_ready;
        automatic bit pop = exp_valid && out_ready;
        check("count_o", 32'(count), size);
        check("empty_o", 32'(empty), 32'(size == 0));
        check("full_o", 32'(full), 32'(size == Depth));
        check("out_valid_o", 32'(out_valid), 32'(exp_valid));
        check("in_ready_o", 32'(in_ready), 32'(exp_ready));
        if (exp_valid) check("out_data_o", 32'(out_data), 32'(model[0]));
        if (push && pop && size == Depth) full_push_pops[f]++;
        if (pop) transfers[f]++;
        if (flush) begin
          model.delete();
        end else begin
          if (pop) void'(model.pop_front());
          if (push) model.push_back(in_data);
        end
      end
    end
  end

  initial begin
    int unsigned total_errors;
    #1 rst_ni = 1'b0;
    repeat (3) @(posedge clk_i);
    #2 rst_ni = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk_i);
      if (cycle % PhaseCycles == 0) begin
        push_pct = 10 + 40 * $urandom_range(2);
        pop_pct  = 10 + 40 * $urandom_range(2);
      end
      // Asynchronous reset under traffic, away from the clock edges.
      if (cycle == Cycles / 3 || cycle == 2 * Cycles / 3) begin
        #3 rst_ni = 1'b0;
        #4 rst_ni = 1'b1;
      end
    end
    total_errors = 0;
    for (int unsigned f = 0; f < NumFifos; f++) begin
      $display("fifo depth %0d: %0d transfers, %0d push+pop when full, %0d errors", Depths[f],
               transfers[f], full_push_pops[f], errors[f]);
      total_errors += errors[f];
      if (full_push_pops[f] == 0 || transfers[f] < Cycles / 10) begin
        $display("ERROR fifo depth %0d: too little traffic", Depths[f]);
        total_errors++;
      end
    end
    if (total_errors != 0) $fatal(1, "common_fifo: FAILED, %0d errors", total_errors);
    $display("common_fifo: PASSED");
    $finish;
  end

endmodule
