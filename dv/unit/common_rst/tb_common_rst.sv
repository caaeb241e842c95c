// tb_common_rst: unit test of the edge-asserted reset cell wk_rst_gen (doc/common.rst).
// Clock of 10 ns, rising edges at 5 ns + k * 10 ns. rst_ni and rcv_rst_ni change at random
// offsets of 3 ps to 9,997 ps after a rising edge (never at an edge); clr_i and test_mode_i
// change just after a rising edge, as a flop of the domain drives them.
// Checks, from the specification: the reference model (common_rst_model_pkg) after every edge
// and every asynchronous change; rst_no changes only in the time step of a rising clk_i edge,
// except when rst_ni and rcv_rst_ni are both low (it falls at once) and in test mode (it is
// rst_ni); directed cases count the edges themselves: rst_ni pulses of 1 to 6 cycles (rst_no
// falls at the 3rd or 4th edge after rst_ni falls, rises at the 4th or 5th after it rises, a
// pulse of at least 3 cycles always taken), clr_i pulses (low from the edge that samples clr_i
// high, high at the 2nd edge after it is sampled low), rcv_rst_ni low alone (no effect), both
// low in either order and released in either order (low at once, high at the 4th or 5th edge
// after rst_ni rises), power-on with the clock stopped, test mode; then random overlapping
// activity checked by the model alone. The simulator has no metastability: an input that
// changes between edges is sampled at the next edge, so only the 3rd-edge fall and the
// 4th-edge rise occur; the counts are printed and the other alternatives are not exercised.
module tb_common_rst;
  timeunit 1ns; timeprecision 1ps;

  import common_rst_model_pkg::*;

  localparam int unsigned PeriodPs = 10000;
  localparam int unsigned FirstEdgePs = 5000;
  localparam int unsigned GuardPs = 3;  // no asynchronous change this close to an edge
  localparam int unsigned ShortCycles = 3;  // a shorter pulse may be lost
  localparam int unsigned RandomCycles = 40000;

  logic clk = 1'b0;
  bit   clk_run = 1'b1;
  logic rst_n = 1'b0;  // power-on: both low at time 0, before the first edge
  logic rcv_n = 1'b0;
  logic clr = 1'b0;
  logic test_mode = 1'b0;
  logic rst_no;

  wk_rst_gen u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .rcv_rst_ni  (rcv_n),
      .clr_i       (clr),
      .test_mode_i (test_mode),
      .rst_no      (rst_no),
      .rst_state_no()
  );

  rst_gen_model model;
  int unsigned errors = 0;
  longint unsigned edges = 0;  // rising edges so far
  realtime edge_time = -1.0;  // time of the last rising edge
  realtime test_change_time = -1.0;  // time of the last change of test_mode_i
  bit changed = 1'b0;  // rst_ni changed or the clear ended since the last edge
  realtime fall_time = 0.0;  // time of the last fall of rst_ni
  bit pulse_short = 1'b0;
  // edges at which rst_no fell and rose last (0: not since the count was taken)
  longint unsigned out_fall_edge = 0;
  longint unsigned out_rise_edge = 0;
  int unsigned out_changes = 0;
  // observed edge counts of the directed cases
  int unsigned fall_at[8];
  int unsigned rise_at[8];
  int unsigned pulses_taken[7];
  int unsigned pulses_lost[7];
  int unsigned clr_pulses = 0;
  int unsigned rcv_alone = 0;
  int unsigned both_low[2][2];  // [rcv fell first][rcv released first]
  int unsigned at_once = 0;
  int unsigned test_pulses = 0;
  int unsigned stopped_por = 0;

  initial model = new();

  always begin
    #(FirstEdgePs * 1ps);
    forever begin
      if (clk_run) clk = 1'b1;
      #(PeriodPs / 2 * 1ps);
      clk = 1'b0;
      #(PeriodPs / 2 * 1ps);
    end
  end

  function automatic void error(string what);
    errors++;
    if (errors <= 20) $display("%0t ERROR %s", $time, what);
  endfunction

  function automatic bit clear_now();
    return test_mode ? !rst_n : (!rst_n && !rcv_n);
  endfunction

  // The output against the model (and rst_ni in test mode), just after a change.
  function automatic void check_out(string when);
    if (test_mode) begin
      if (rst_no !== rst_n)
        error($sformatf("test mode: rst_no %b, rst_ni %b (%s)", rst_no, rst_n, when));
      return;
    end
    if (!model.allows(rst_no)) begin
      error($sformatf(
            "rst_no %b %s, the model allows %s",
            rst_no,
            when,
            model.predicted() == 1 ? "only 1" : "only 0"
            ));
    end
    void'(model.observe(rst_no));
  endfunction

  always @(posedge clk) begin
    edges++;
    edge_time = $realtime;
    model.edge_step(!rst_n, changed, clr, clear_now());
    changed = 1'b0;
    #(1ps);
    check_out($sformatf("after edge %0d", edges));
  end

  // Asynchronous inputs: the clear at once, the pulse bookkeeping for the model. The first
  // stage may keep its value at the next edge after rst_ni changed or the clear ended.
  bit clear_q = 1'b1;

  task automatic async_update();
    if (clear_now()) model.reset();
    else if (clear_q) changed = 1'b1;
    clear_q = clear_now();
    fork
      begin
        #(1ps);
        check_out("after an asynchronous input changed");
      end
    join_none
  endtask

  always @(rst_n or rcv_n) begin
    if ($realtime > 0 && edge_time == $realtime) begin
      error("an asynchronous input changed at a clock edge");
    end
    async_update();
  end

  always @(test_mode) begin
    test_change_time = $realtime;
    async_update();
  end

  always @(rst_n) changed = 1'b1;

  always @(negedge rst_n) begin
    fall_time = $realtime;
    model.pulse_start();
  end

  always @(posedge rst_n) begin
    pulse_short = ($realtime - fall_time) < ShortCycles * PeriodPs * 1ps;
    model.pulse_end(pulse_short);
  end


  // rst_no changes only at a rising edge, but at once while the clear is active (falling) and
  // in test mode. Time zero is the flops' random power-up value, judged by the power-on check.
  always @(rst_no) begin
    if ($realtime != 0 && $realtime != edge_time && !test_mode &&
        $realtime != test_change_time) begin
      if (!(clear_now() && rst_no === 1'b0)) begin
        error($sformatf("rst_no changed to %b between edges", rst_no));
      end
    end
    out_changes++;
    if (rst_no === 1'b0) out_fall_edge = edges;
    if (rst_no === 1'b1) out_rise_edge = edges;
  end

  // ---- Stimulus helpers
  function automatic longint unsigned now_ps();
    return longint'($realtime * 1000.0 + 0.5);
  endfunction

  // Waits until a random offset of GuardPs to PeriodPs - GuardPs after the next rising edge.
  task automatic off_edge();
    @(posedge clk);
    #($urandom_range(GuardPs, PeriodPs - GuardPs) * 1ps);
  endtask

  // Waits about the given number of cycles (plus up to half a cycle either way), landing off
  // the edges; the clock runs.
  task automatic wait_cycles_off(int unsigned cycles);
    longint unsigned t;
    longint unsigned phase;
    t = now_ps() + 64'(cycles * PeriodPs + $urandom_range(0, PeriodPs)) - 64'(PeriodPs / 2);
    if (t <= now_ps()) t = now_ps() + 64'(PeriodPs / 2);
    phase = (t + 64'(PeriodPs - FirstEdgePs)) % 64'(PeriodPs);
    if (phase < 64'(GuardPs)) t = t + 64'(GuardPs);
    else if (phase > 64'(PeriodPs - GuardPs)) t = t - 64'(GuardPs);
    #((t - now_ps()) * 1ps);
  endtask

  // A delay of about d_ps that does not end within GuardPs of a rising edge.
  function automatic longint unsigned off_edge_ps(int unsigned d_ps);
    longint unsigned phase;
    phase = (now_ps() + 64'(d_ps) + 64'(PeriodPs - FirstEdgePs)) % 64'(PeriodPs);
    if (phase < 64'(GuardPs)) return 64'(d_ps) + 64'(GuardPs);
    if (phase > 64'(PeriodPs - GuardPs)) return 64'(d_ps) + 64'(GuardPs) + 64'd1;
    return 64'(d_ps);
  endfunction

  task automatic settle();
    repeat (8) @(posedge clk);
    #(2ps);
  endtask

  function automatic void expect_high(string what);
    if (rst_no !== 1'b1) error($sformatf("%s: rst_no %b, expected 1", what, rst_no));
  endfunction

  // ---- Directed cases (each starts and ends with every input released, rst_no high)

  // rst_ni low for about `cycles` cycles with rcv_rst_ni high and clr_i low.
  task automatic t_pulse(int unsigned cycles);
    longint unsigned n_fall;
    longint unsigned n_rise;
    realtime t0;
    bit long_pulse;
    off_edge();
    n_fall = edges;
    out_fall_edge = 0;
    out_rise_edge = 0;
    t0 = $realtime;
    rst_n = 1'b0;
    wait_cycles_off(cycles);
    long_pulse = ($realtime - t0) >= ShortCycles * PeriodPs * 1ps;
    n_rise = edges;
    rst_n = 1'b1;
    repeat (8) @(posedge clk);
    #(2ps);
    expect_high("after an rst_ni pulse");
    if (out_fall_edge == 0) begin
      pulses_lost[cycles]++;
      if (long_pulse) error($sformatf("rst_ni low for %0.3f ns not taken", $realtime - t0));
      return;
    end
    pulses_taken[cycles]++;
    if (out_fall_edge - n_fall < 3 || out_fall_edge - n_fall > 4)
      error($sformatf("rst_no fell at edge %0d after rst_ni fell", out_fall_edge - n_fall));
    if (out_rise_edge <= n_rise || out_rise_edge - n_rise < 4 || out_rise_edge - n_rise > 5)
      error($sformatf("rst_no rose at edge %0d after rst_ni rose", out_rise_edge - n_rise));
    if (out_fall_edge - n_fall < 8) fall_at[3'(out_fall_edge-n_fall)]++;
    if (out_rise_edge > n_rise && out_rise_edge - n_rise < 8) rise_at[3'(out_rise_edge-n_rise)]++;
  endtask

  // clr_i high at `cycles` edges: low from the first, high at the 2nd edge sampling it low.
  task automatic t_clr(int unsigned cycles);
    longint unsigned n_first;
    @(posedge clk);
    clr <= 1'b1;
    #(2ps);
    n_first = edges + 1;
    out_fall_edge = 0;
    out_rise_edge = 0;
    repeat (cycles) @(posedge clk);
    clr <= 1'b0;
    settle();
    if (out_fall_edge != n_first)
      error($sformatf("clr_i: rst_no fell at edge %0d, not %0d", out_fall_edge, n_first));
    if (out_rise_edge != n_first + 64'(cycles) + 64'd1) begin
      error($sformatf(
            "clr_i high at %0d edges: rst_no rose %0d edges after the first, not %0d",
            cycles,
            out_rise_edge - n_first,
            cycles + 1
            ));
    end
    clr_pulses++;
  endtask

  // rcv_rst_ni low alone: nothing happens.
  task automatic t_rcv_alone();
    int unsigned c0;
    c0 = out_changes;
    off_edge();
    rcv_n = 1'b0;
    wait_cycles_off($urandom_range(1, 10));
    rcv_n = 1'b1;
    settle();
    if (out_changes != c0) error("rcv_rst_ni low alone changed rst_no");
    rcv_alone++;
  endtask

  // Both low, the falls in either order, released in either order.
  task automatic t_both(bit rcv_first, bit rcv_released_first);
    longint unsigned n_rise;
    off_edge();
    if (rcv_first) begin
      rcv_n = 1'b0;
      wait_cycles_off($urandom_range(0, 4));
      expect_high("rcv_rst_ni low alone");
      rst_n = 1'b0;
      #(1ps);
      if (rst_no !== 1'b0) error("rst_ni and rcv_rst_ni low: rst_no not low at once");
      at_once++;
    end else begin
      bit was_high;
      rst_n = 1'b0;
      wait_cycles_off($urandom_range(0, 4));
      was_high = rst_no;
      rcv_n = 1'b0;
      #(1ps);
      if (rst_no !== 1'b0) error("rcv_rst_ni low after rst_ni: rst_no not low at once");
      if (was_high) at_once++;
    end
    wait_cycles_off($urandom_range(1, 8));
    out_rise_edge = 0;
    if (rcv_released_first) begin
      rcv_n = 1'b1;
      wait_cycles_off($urandom_range(0, 5));
      n_rise = edges;
      rst_n  = 1'b1;
    end else begin
      n_rise = edges;
      rst_n  = 1'b1;
      wait_cycles_off($urandom_range(0, 5));
      rcv_n = 1'b1;
    end
    settle();
    expect_high("after both resets");
    if (out_rise_edge <= n_rise || out_rise_edge - n_rise < 4 || out_rise_edge - n_rise > 5) begin
      error($sformatf("both low: rst_no rose at edge %0d after rst_ni rose", out_rise_edge - n_rise
            ));
    end else rise_at[3'(out_rise_edge-n_rise)]++;
    both_low[rcv_first][rcv_released_first]++;
  endtask

  // Power-on with the clock stopped: both low at once, without an edge.
  task automatic t_stopped_por();
    longint unsigned n_rise;
    @(negedge clk);
    clk_run = 1'b0;
    #($urandom_range(1, 20) * 1ns + 500ps);
    if ($urandom_range(1) != 0) rcv_n = 1'b0;
    else rst_n = 1'b0;
    #($urandom_range(1, 20) * 1ns);
    expect_high("one reset input low with the clock stopped");
    rst_n = 1'b0;
    rcv_n = 1'b0;
    #(1ps);
    if (rst_no !== 1'b0) error("power-on with the clock stopped: rst_no not low at once");
    #($urandom_range(1, 20) * 1ns);
    // restart aligned to the generator: the next rising edge comes at its usual place
    clk_run = 1'b1;
    wait_cycles_off($urandom_range(2, 6));
    out_rise_edge = 0;
    if ($urandom_range(1) != 0) rcv_n = 1'b1;
    wait_cycles_off($urandom_range(0, 3));
    n_rise = edges;
    rst_n  = 1'b1;
    wait_cycles_off($urandom_range(0, 3));
    rcv_n = 1'b1;
    settle();
    expect_high("after power-on with the clock stopped");
    if (out_rise_edge <= n_rise || out_rise_edge - n_rise < 4 || out_rise_edge - n_rise > 5)
      error($sformatf("power-on: rst_no rose at edge %0d after rst_ni rose", out_rise_edge - n_rise
            ));
    stopped_por++;
  endtask

  // Test mode: rst_no is rst_ni; clr_i and rcv_rst_ni change it not.
  task automatic t_test_mode();
    @(posedge clk);
    test_mode <= 1'b1;
    repeat (2) @(posedge clk);
    for (int i = 0; i < 6; i++) begin
      off_edge();
      case ($urandom_range(
          2
      ))
        0: begin
          rst_n = 1'b0;
          #(off_edge_ps($urandom_range(2, 30000)) * 1ps);
          rst_n = 1'b1;
          test_pulses++;
        end
        1: begin
          rcv_n = 1'b0;
          #(off_edge_ps($urandom_range(2, 30000)) * 1ps);
          rcv_n = 1'b1;
        end
        default: begin
          @(posedge clk);
          clr <= 1'b1;
          repeat ($urandom_range(1, 3)) @(posedge clk);
          clr <= 1'b0;
        end
      endcase
      #(1ps);
      expect_high("test mode, every input released");
    end
    repeat (8) @(posedge clk);
    test_mode <= 1'b0;
    settle();
    expect_high("after test mode");
  endtask

  // Random overlapping activity, checked by the model alone.
  task automatic t_random(int unsigned cycles);
    for (int unsigned i = 0; i < cycles; i++) begin
      int unsigned k;
      @(posedge clk);
      k = $urandom_range(0, 99);
      if (k < 3) clr <= 1'b1;
      else if (k < 30) clr <= 1'b0;
      #($urandom_range(GuardPs, PeriodPs - GuardPs) * 1ps);
      k = $urandom_range(0, 99);
      if (k < 4) rst_n = !rst_n;
      else if (k < 6) rcv_n = !rcv_n;
      else if (k < 7) begin
        rst_n = 1'b0;
        #(off_edge_ps($urandom_range(2, 2000)) * 1ps);
        rst_n = 1'b1;
      end
    end
    clr <= 1'b0;
    rst_n = 1'b1;
    rcv_n = 1'b1;
    settle();
    expect_high("after the random activity");
  endtask

  initial begin
    // Power-on: both low from time 0, rst_no low before any edge.
    #(1ps);
    if (rst_no !== 1'b0) error("power-on: rst_no not low before the first edge");
    #(($urandom_range(2, 5) * PeriodPs + $urandom_range(GuardPs, PeriodPs - GuardPs)) * 1ps);
    rcv_n = 1'b1;
    wait_cycles_off(2);
    rst_n = 1'b1;
    settle();
    expect_high("after power-on");
    for (int unsigned round = 0; round < 40; round++) begin
      for (int unsigned c = 1; c <= 6; c++) t_pulse(c);
      t_clr($urandom_range(1, 4));
      t_rcv_alone();
      t_both(round[0], round[1]);
      if (round % 4 == 0) t_test_mode();
      if (round % 8 == 0) t_stopped_por();
    end
    t_random(RandomCycles);
    $display("rst_ni pulses (cycles: taken/lost): 1: %0d/%0d, 2: %0d/%0d, 3: %0d/%0d,",
             pulses_taken[1], pulses_lost[1], pulses_taken[2], pulses_lost[2], pulses_taken[3],
             pulses_lost[3]);
    $display("  4: %0d/%0d, 5: %0d/%0d, 6: %0d/%0d", pulses_taken[4], pulses_lost[4],
             pulses_taken[5], pulses_lost[5], pulses_taken[6], pulses_lost[6]);
    $display("rst_no fell at edge 3 after rst_ni fell: %0d, at edge 4: %0d", fall_at[3],
             fall_at[4]);
    $display("rst_no rose at edge 4 after rst_ni rose: %0d, at edge 5: %0d", rise_at[4],
             rise_at[5]);
    $display("(zero-delay simulation: the 4th-edge fall and the 5th-edge rise are not exercised)");
    $display("clr_i pulses %0d, rcv_rst_ni alone %0d, both low (rcv first/rst first, released",
             clr_pulses, rcv_alone);
    $display("  rcv first/rst first) %0d %0d %0d %0d, at once %0d, test-mode pulses %0d,",
             both_low[1][1], both_low[1][0], both_low[0][1], both_low[0][0], at_once, test_pulses);
    $display("  power-on with the clock stopped %0d; model: at most %0d states", stopped_por,
             model.max_states);
    if (fall_at[3] + fall_at[4] < 100 || clr_pulses < 40 || at_once < 20 || test_pulses < 5 ||
        both_low[0][0] == 0 || both_low[0][1] == 0 || both_low[1][0] == 0 || both_low[1][1] == 0)
      error("too few directed cases");
    if (errors != 0) $fatal(1, "common_rst: FAILED, %0d errors", errors);
    $display("common_rst: PASSED");
    $finish;
  end

  initial begin
    #(50ms);
    $fatal(1, "common_rst: time-out");
  end

endmodule
