// wk_wake_monitor: measures the WFI wake latency of the core (doc/pmu.rst), bound into wk_core
// and sampled on the free-running core clock. When an interrupt line rises at the core's port
// while the power controller is in light idle, it counts the core cycles from that edge to
// the first I-cache read of the fetch unit after it, prints each measurement and, at the end
// of the simulation, the number of measurements and "[tb] PERF wfi_wake_latency <worst> cycles
// target <= 12" (the requirement), which the test flow judges. A wake that never leads to a
// fetch is reported as an error.
module wk_wake_monitor (
    input logic       clk_i,   // free-running core clock
    input logic       rst_ni,
    input logic [3:0] irq_i,   // interrupt lines at the core's port
    input logic       idle_i,  // the power controller is in light idle
    input logic       fetch_i  // the fetch unit reads the I-cache arrays
);

  localparam longint unsigned TargetCycles = 12;  // requirement: fetch within 12 core cycles

  longint unsigned cycle = 0;
  longint unsigned t_edge = 0;
  longint unsigned worst = 0;
  int unsigned n_wake = 0;
  bit armed = 0;
  logic [3:0] irq_q = '0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed = 0;
      irq_q <= '0;
    end else begin
      cycle++;
      if (armed && fetch_i) begin
        armed = 0;
        n_wake++;
        if (cycle - t_edge > worst) worst = cycle - t_edge;
        $display("[wake] interrupt line to fetch request: %0d core cycles", cycle - t_edge);
      end
      // A line that is high at this sample and was low at the previous one changed at the
      // previous edge: the latency counts from that edge.
      if (!armed && idle_i && ((irq_i & ~irq_q) != '0)) begin
        armed  = 1;
        t_edge = cycle - 1;
      end
      irq_q <= irq_i;
    end
  end

  final begin
    if (armed) $error("[wake] an interrupt woke light idle but no fetch request followed");
    if (n_wake != 0) begin
      $display("[wake] %0d wakes from light idle measured", n_wake);
      $display("[tb] PERF wfi_wake_latency %0d cycles target <= %0d", worst, TargetCycles);
    end
  end

endmodule
