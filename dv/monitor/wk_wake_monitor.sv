// wk_wake_monitor: measures the WFI wake latency of the core (doc/pmu.rst), bound into wk_core.
// When an interrupt line rises at the core's port while the power controller is in light idle,
// it counts the core cycles from that edge to the I-cache read of the code the wake resumes:
// the first op that retires after the WFI (the retire trace, on the commit unit's clock) other
// than a trap record, so the trap vector when the interrupt is taken and the instruction after
// the WFI when it is not. The read counted is the first after the edge whose window (up to nine
// parcels from its address, within the line) holds that PC; for a taken interrupt, the first
// after its trap record (a read before it, of the WFI's fall-through, is flushed even where it
// holds the vector's address). An earlier read is printed and not counted. An untaken wake
// whose instruction has no read after the edge was fetched before it and counts 0 cycles.
// Prints each wake with the cycles after the edge of its steps and, at the end of the
// simulation, the number of wakes and "[tb] PERF wfi_wake_latency <worst> cycles target <= 12"
// (the requirement), which the test flow judges. A wake whose resumed code never retires, or a
// taken wake with no read of its vector, is an error.
module wk_wake_monitor
  import wk_pkg::*;
  import wk_retire_pkg::*;
#(
    parameter int unsigned CommitW = wk_cfg_pkg::COMMIT_W
) (
    input logic                     clk_i,          // free-running core clock
    input logic                     rst_ni,
    input logic       [        3:0] irq_i,          // interrupt lines at the core's port
    input logic                     idle_i,         // the power controller is in light idle
    input logic                     fetch_i,        // the fetch unit reads the I-cache arrays
    input wk_vaddr_t                fetch_vaddr_i,  // address of the read's window
    input logic                     trace_clk_i,    // the commit unit's clock
    input wk_retire_t [CommitW-1:0] trace_i,        // retire trace (wk_retire_shadow)
    // Steps of a wake, for the printed breakdown only
    input logic                     wake_i,         // the CSR file's wake to the sequencer
    input logic                     flush_i,        // the ROB's flush
    input logic                     redirect_i,     // the FTQ's redirect of the prediction unit
    input logic                     enq_i,          // the prediction unit's FTQ enqueue
    input logic                     fetch_req_i     // the FTQ's fetch request
);

  localparam longint unsigned TargetCycles = 12;  // requirement: fetch within 12 core cycles
  localparam int unsigned WindowBytes = 18;  // nine parcels
  localparam logic [31:0] WfiInsn = 32'h1050_0073;
  localparam int unsigned Reads = 64;  // I-cache reads before the edge remembered

  longint unsigned cycle = 0;
  longint unsigned t_edge = 0;
  longint unsigned worst = 0;
  int unsigned n_wake = 0;
  bit armed = 0;
  logic [3:0] irq_q = '0;
  // The wake being measured (arm_epoch) and what the retire trace found for it.
  int unsigned arm_epoch = 0;
  int unsigned res_epoch = 0;
  int unsigned trap_epoch = 0;
  longint unsigned res_pc = 0;
  // The last I-cache reads before the edge (window address, oldest overwritten), and every
  // read after it (sample cycle and window address).
  longint unsigned pre_vaddr[Reads];
  int unsigned pre_count = 0;
  longint unsigned rd_cycle[$];
  longint unsigned rd_vaddr[$];
  // First cycle after the edge of each step (0: not yet): wake, light idle left, WFI committed,
  // flush, redirect, enqueue, fetch request.
  typedef enum int unsigned {
    StWake,
    StRun,
    StCommit,
    StTrap,
    StFlush,
    StRedirect,
    StEnq,
    StFetchReq,
    StSteps
  } step_e;
  longint unsigned step_at[StSteps];

  function automatic bit holds(longint unsigned vaddr, longint unsigned pc);
    longint unsigned line_end = (vaddr | 64'(LINE_BYTES - 1)) + 1;
    longint unsigned win_end = vaddr + WindowBytes;
    return pc >= vaddr && pc < (win_end < line_end ? win_end : line_end);
  endfunction

  // Retire trace: for the wake being measured, skip the WFI's own record and note a trap
  // record (the interrupt taken); the next record is the first op of the resumed code.
  always @(posedge trace_clk_i) begin
    if (armed && res_epoch != arm_epoch) begin
      for (int s = 0; s < CommitW; s++) begin
        if (trace_i[s].valid && res_epoch != arm_epoch) begin
          if (trace_i[s].trap) trap_epoch = arm_epoch;
          else if (trace_i[s].insn != WfiInsn) begin
            res_pc = trace_i[s].pc;
            res_epoch = arm_epoch;
          end
        end
      end
    end
  end

  // The resumed op's PC is known: find its read, first after the edge.
  task automatic judge();
    bit taken = trap_epoch == arm_epoch;
    bit found = 0;
    bit fetched_early = 0;
    longint unsigned lat = 0;
    // A taken wake's vector is read after the trap's flush: a read before it (the fall-through
    // of the WFI, which may hold the vector's address too) is flushed.
    longint unsigned after = taken ? t_edge + step_at[StTrap] : t_edge;
    string what;
    if (taken) what = "trap vector";
    else what = "instruction after the WFI";
    if (taken && step_at[StTrap] == 0) begin
      $error("[wake] the interrupt was taken but its trap record was not seen");
      return;
    end
    foreach (rd_cycle[i]) begin
      if (!found && rd_cycle[i] > after && holds(rd_vaddr[i], res_pc)) begin
        found = 1;
        lat   = rd_cycle[i] - t_edge;
      end
    end
    for (int unsigned k = 0; k < Reads && k < pre_count; k++) begin
      if (holds(pre_vaddr[k], res_pc)) fetched_early = 1;
    end
    if (rd_cycle.size() != 0 && rd_cycle[0] - t_edge < lat) begin
      $display("[wake] first I-cache read after the edge at %0d core cycles, of 0x%0h: %s",
               rd_cycle[0] - t_edge, rd_vaddr[0], "not the resumed code's fetch, not counted");
    end
    // An untaken wake's instruction that retired with no read after the edge was fetched
    // before it (the remembered reads may not reach back that far: the front end can read one
    // block many times before the gates close).
    if (!found && taken) begin
      $error("[wake] the %s at 0x%0h has no I-cache read after the %s", what, res_pc,
             taken ? "trap" : "edge");
      return;
    end
    n_wake++;
    if (lat > worst) worst = lat;
    $display("[wake] steps after the edge: wake %0d, run %0d, WFI commit %0d, %s %0d, %s",
             step_at[StWake], step_at[StRun], step_at[StCommit], "trap", step_at[StTrap],
             $sformatf("flush %0d, redirect %0d, enqueue %0d, fetch request %0d (0: none)",
                       step_at[StFlush], step_at[StRedirect], step_at[StEnq], step_at[StFetchReq]));
    if (found) begin
      $display("[wake] interrupt line to the I-cache read of the %s at 0x%0h: %0d core cycles",
               what, res_pc, lat);
    end else begin
      $display("[wake] interrupt not taken; the instruction after the WFI at 0x%0h was %s%s",
               res_pc, "fetched before the edge: 0 core cycles", fetched_early ? "" : $sformatf
               (" (before the last %0d reads)", Reads));
    end
  endtask

  // The steps, sampled on the free clock (a value sampled at an edge was set in the cycle
  // before it); the WFI's commit is its retire record.
  function automatic void stamp();
    bit wfi_rec = 0;
    bit trap_rec = 0;
    longint unsigned now = cycle - t_edge;
    for (int s = 0; s < CommitW; s++) begin
      if (trace_i[s].valid && trace_i[s].trap) trap_rec = 1;
      if (trace_i[s].valid && !trace_i[s].trap && trace_i[s].insn == WfiInsn) wfi_rec = 1;
    end
    if (step_at[StWake] == 0 && wake_i) step_at[StWake] = now;
    if (step_at[StRun] == 0 && !idle_i) step_at[StRun] = now;
    if (step_at[StCommit] == 0 && wfi_rec) step_at[StCommit] = now;
    if (step_at[StTrap] == 0 && trap_rec) step_at[StTrap] = now;
    // The flush and the redirect from the WFI's commit on, then each step after the last.
    if (step_at[StCommit] != 0) begin
      if (step_at[StFlush] == 0 && flush_i) step_at[StFlush] = now;
      if (step_at[StFlush] != 0 && step_at[StRedirect] == 0 && redirect_i) begin
        step_at[StRedirect] = now;
      end
      if (step_at[StRedirect] != 0 && now > step_at[StRedirect] && step_at[StEnq] == 0 &&
          enq_i) begin
        step_at[StEnq] = now;
      end
      if (step_at[StEnq] != 0 && now > step_at[StEnq] && step_at[StFetchReq] == 0 &&
          fetch_req_i) begin
        step_at[StFetchReq] = now;
      end
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed = 0;
      irq_q <= '0;
    end else begin
      cycle++;
      if (armed && res_epoch == arm_epoch) begin
        judge();
        armed = 0;
        foreach (rd_vaddr[i]) begin
          pre_vaddr[pre_count%Reads] = rd_vaddr[i];
          pre_count++;
        end
      end
      // A line that is high at this sample and was low at the previous one changed at the
      // previous edge: the latency counts from that edge.
      if (!armed && idle_i && ((irq_i & ~irq_q) != '0)) begin
        armed = 1;
        arm_epoch++;
        t_edge = cycle - 1;
        rd_cycle.delete();
        rd_vaddr.delete();
        step_at = '{default: 0};
      end
      if (armed) stamp();
      if (fetch_i && armed) begin
        rd_cycle.push_back(cycle);
        rd_vaddr.push_back(fetch_vaddr_i);
      end else if (fetch_i) begin
        pre_vaddr[pre_count%Reads] = fetch_vaddr_i;
        pre_count++;
      end
      irq_q <= irq_i;
    end
  end

  final begin
    if (armed) $error("[wake] an interrupt woke light idle but the resumed code never retired");
    if (n_wake != 0) begin
      $display("[wake] %0d wakes from light idle measured", n_wake);
      $display("[tb] PERF wfi_wake_latency %0d cycles target <= %0d", worst, TargetCycles);
    end
  end

endmodule
