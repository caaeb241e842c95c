// tb_common_cdc_fifo: unit test of wk_cdc_fifo, DEPTH 4 and 8, each with its own two clocks.
// Clocks: each half period sweeps up and down between 300 ps and 1,200 ps by a few picoseconds
// per cycle (rates differ per clock and change at each turn), so the write:read ratio drifts
// slowly across 1:4 to 4:1. All clock edges fall on even picoseconds, all reset changes on odd
// ones, so that no reset change coincides with an edge.
// Traffic: the producer holds wr_valid_i and its data until accepted; valid and ready rates
// change in phases (idle, bursts, back-pressure, streaming). Resets of the write side, the read
// side or both, of random length (down to a fraction of a cycle), at random times under traffic.
// Checks (doc/common.rst, the FIFO's reset protocol): every entry accepted at a write edge is
// delivered once, in order, unless a reset is asserted between its acceptance and its delivery
// (the scoreboard queue is emptied when a reset input falls); wr_ready_o and rd_valid_o are low
// at every edge while a reset input is low; wr_ready_o is back within six write edges after both
// are high; everything written after the last reset drains at the end.
module tb_common_cdc_fifo;

  localparam int unsigned Width = 32;
  localparam int unsigned NumFifos = 2;
  localparam int unsigned Depths[NumFifos] = '{4, 8};
  localparam realtime RunTime = 1.2ms;
  localparam realtime PhaseTime = 15us;
  localparam int unsigned HalfMinPs = 300;
  localparam int unsigned HalfMaxPs = 1200;
  localparam int unsigned ReadyEdges = 6;

  int unsigned errors[NumFifos];
  bit done[NumFifos];

  for (genvar f = 0; f < NumFifos; f++) begin : g_fifo
    localparam int unsigned Depth = Depths[f];

    logic                    wr_clk = 1'b0;
    logic                    wr_rst_n = 1'b1;
    logic                    wr_valid = 1'b0;
    logic                    wr_ready;
    logic        [Width-1:0] wr_data = '0;
    logic                    rd_clk = 1'b0;
    logic                    rd_rst_n = 1'b1;
    logic                    rd_valid;
    logic                    rd_ready = 1'b0;
    logic        [Width-1:0] rd_data;

    logic        [Width-1:0] expected                                    [$];
    bit                      running = 1'b1;
    bit                      started = 1'b0;  // after the power-on reset
    int unsigned             wr_pct = 50;
    int unsigned             rd_pct = 50;
    int unsigned             wr_half_ps;
    int unsigned             rd_half_ps;
    real                     ratio_min = 100.0;
    real                     ratio_max = 0.0;
    int unsigned             writes = 0;
    int unsigned             wr_edges = 0;
    int unsigned             rd_edges = 0;
    real                     throughput = 0.0;
    int unsigned             reads = 0;
    int unsigned             dropped = 0;
    int unsigned             resets = 0;
    int unsigned             edges_since_reset = 0;
    bit                      ready_seen = 1'b1;
    logic        [     23:0] sequence_number = '0;

    wk_cdc_fifo #(
        .WIDTH(Width),
        .DEPTH(Depth)
    ) u_dut (
        .test_mode_i(1'b0),
        .wr_clk_i   (wr_clk),
        .wr_rst_ni  (wr_rst_n),
        .wr_valid_i (wr_valid),
        .wr_ready_o (wr_ready),
        .wr_data_i  (wr_data),
        .rd_clk_i   (rd_clk),
        .rd_rst_ni  (rd_rst_n),
        .rd_valid_o (rd_valid),
        .rd_ready_i (rd_ready),
        .rd_data_o  (rd_data)
    );

    task automatic error(string what);
      errors[f]++;
      if (errors[f] <= 10) $display("%0t ERROR fifo depth %0d: %s", $time, Depth, what);
    endtask

    // A half period in picoseconds that sweeps between the limits; even, so edges stay even.
    task automatic sweep(ref int unsigned half_ps, ref int step_ps);
      if ((step_ps > 0 && half_ps + step_ps > HalfMaxPs) ||
          (step_ps < 0 && half_ps < HalfMinPs - step_ps)) begin
        step_ps = (step_ps > 0) ? -2 * $urandom_range(1, 3) : 2 * $urandom_range(1, 3);
      end
      half_ps = half_ps + step_ps;
    endtask

    initial begin
      int step_ps;
      wr_half_ps = 2 * $urandom_range(HalfMinPs / 2, HalfMaxPs / 2);
      step_ps = 2 * $urandom_range(1, 3);
      #(2 * $urandom_range(1, 500) * 1ps);
      forever begin
        #(wr_half_ps * 1ps) wr_clk = 1'b1;
        #(wr_half_ps * 1ps) wr_clk = 1'b0;
        sweep(wr_half_ps, step_ps);
      end
    end

    initial begin
      int step_ps;
      rd_half_ps = 2 * $urandom_range(HalfMinPs / 2, HalfMaxPs / 2);
      step_ps = -2 * $urandom_range(1, 3);
      #(2 * $urandom_range(1, 500) * 1ps);
      forever begin
        #(rd_half_ps * 1ps) rd_clk = 1'b1;
        #(rd_half_ps * 1ps) rd_clk = 1'b0;
        sweep(rd_half_ps, step_ps);
      end
    end

    // Write side: record the accepted entry, then drive the next request after the edge.
    always @(posedge wr_clk) begin
      automatic real ratio = real'(wr_half_ps) / real'(rd_half_ps);
      if (ratio < ratio_min) ratio_min = ratio;
      if (ratio > ratio_max) ratio_max = ratio;
      wr_edges++;
      if (!started) begin
        // Power-on: flops leave their random initial state at their first edge in reset.
      end else if (!wr_rst_n || !rd_rst_n) begin
        if (wr_ready) error("wr_ready_o high during a reset");
      end else begin
        if (edges_since_reset < ReadyEdges) begin
          edges_since_reset++;
          if (wr_ready) ready_seen = 1'b1;
          if (edges_since_reset == ReadyEdges && !ready_seen) error("wr_ready_o late after reset");
        end
      end
      if (wr_valid && wr_ready) begin
        expected.push_back(wr_data);
        writes++;
      end
      if (!wr_valid || wr_ready) begin
        wr_valid <= running && ($urandom_range(99) < wr_pct);
        sequence_number <= sequence_number + 1'b1;
        wr_data <= {8'($urandom), sequence_number};
      end
    end

    // Read side: check the delivered entry against the scoreboard, then drive ready.
    always @(posedge rd_clk) begin
      rd_edges++;
      if (!started) begin
      end else if (!wr_rst_n || !rd_rst_n) begin
        if (rd_valid) error("rd_valid_o high during a reset");
      end else if (rd_valid && rd_ready) begin
        reads++;
        if (expected.size() == 0) begin
          error($sformatf("read %0h with nothing expected", rd_data));
        end else begin
          if (rd_data != expected[0]) begin
            error($sformatf("read %0h, expected %0h", rd_data, expected[0]));
          end
          void'(expected.pop_front());
        end
      end
      rd_ready <= !running || ($urandom_range(99) < rd_pct);
    end

    // A reset input falling empties the FIFO: what it held is never delivered.
    task automatic reset_fell();
      dropped += expected.size();
      expected.delete();
      resets++;
      edges_since_reset = 0;
      ready_seen = 1'b0;
    endtask

    always @(negedge wr_rst_n) reset_fell();
    always @(negedge rd_rst_n) reset_fell();

    // Resets and traffic phases. Delays here are whole nanoseconds from an odd picosecond.
    initial begin
      realtime next_phase;
      next_phase = 0;
      // Power-on reset of both sides.
      #1ps;
      wr_rst_n = 1'b0;
      rd_rst_n = 1'b0;
      #10ns;
      wr_rst_n = 1'b1;
      rd_rst_n = 1'b1;
      started  = 1'b1;
      while ($realtime < RunTime) begin
        if ($realtime >= next_phase) begin
          automatic int unsigned rates[4] = '{10, 50, 90, 100};
          wr_pct = rates[$urandom_range(3)];
          rd_pct = rates[$urandom_range(3)];
          next_phase = $realtime + PhaseTime;
        end
        #($urandom_range(2000, 30000) * 1ns);
        case ($urandom_range(
            2
        ))
          0: begin
            wr_rst_n = 1'b0;
            #($urandom_range(1, 30) * 1ns) wr_rst_n = 1'b1;
          end
          1: begin
            rd_rst_n = 1'b0;
            #($urandom_range(1, 30) * 1ns) rd_rst_n = 1'b1;
          end
          default: begin
            wr_rst_n = 1'b0;
            #($urandom_range(0, 5) * 1ns) rd_rst_n = 1'b0;
            #($urandom_range(1, 30) * 1ns) wr_rst_n = 1'b1;
            #($urandom_range(0, 5) * 1ns) rd_rst_n = 1'b1;
          end
        endcase
      end
      // Streaming: no reset, both sides always ready. Transfers per cycle of the slower clock,
      // summed over windows short enough for the drifting ratio to stay nearly constant.
      begin
        int unsigned wr_start, rd_start, reads_start, slow_cycles, transfers;
        wr_pct = 100;
        rd_pct = 100;
        slow_cycles = 0;
        transfers = 0;
        #1us;
        repeat (400) begin
          wr_start = wr_edges;
          rd_start = rd_edges;
          reads_start = reads;
          #50ns;
          slow_cycles += (wr_edges - wr_start < rd_edges - rd_start) ?
                         wr_edges - wr_start : rd_edges - rd_start;
          transfers += reads - reads_start;
        end
        throughput = real'(transfers) / real'(slow_cycles);
      end
      // Drain: no more writes, the reader always ready.
      running = 1'b0;
      #(20 * HalfMaxPs * 1ps + 200ns);
      if (expected.size() != 0) error($sformatf("%0d entries never delivered", expected.size()));
      if (rd_valid) error("rd_valid_o high after the drain");
      $display("fifo depth %0d: %0d writes, %0d reads, %0d dropped by %0d resets,", Depth, writes,
               reads, dropped, resets);
      $display("  write:read period ratio from %0.2f to %0.2f, streaming %0.3f transfers per cycle",
               ratio_min, ratio_max, throughput);
      $display("  of the slower clock, %0d errors", errors[f]);
      if (Depth >= 8 && throughput < 0.95) error("streaming below one transfer per slow cycle");
      if (reads < 100000 || resets < 40 || ratio_min > 0.3 || ratio_max < 3.3) begin
        error("too little traffic, too few resets or too narrow a ratio range");
      end
      done[f] = 1'b1;
    end
  end

  initial begin
    int unsigned total_errors;
    wait (done.and());
    total_errors = errors.sum();
    if (total_errors != 0) $fatal(1, "common_cdc_fifo: FAILED, %0d errors", total_errors);
    $display("common_cdc_fifo: PASSED");
    $finish;
  end

endmodule
