// Sequence SeqHaltLoop (included in wk_dbg_seq): a halt request while the hart runs a loop of
// stores. Argument 0 only starts the debugger (the sequencer's start before every sequence),
// so that the program enters its loop with the DM active. Argument 1 writes dmcontrol.haltreq
// at once and measures, in core cycles, from the rise of the DM's halt request at the core's
// port to the rise of the CSR file's debug-mode flag; the figure must not exceed
// HaltLoopBound. The bound: the CSR file's register of the request (one cycle), the commit of
// at most one store that the LSU had been given at the ROB head (a D-cache hit: a few cycles)
// and the entry's TRAP cycle; a request held off until the loop ends would take thousands of
// cycles. Then dcsr (cause 3), dpc and the loop count (s11) are compared with Spike at the
// halt point and the hart resumes.
localparam int unsigned SeqHaltLoop = 17;  // wk_dbg.h SEQ_HALT_LOOP
localparam longint unsigned HaltLoopBound = 200;

bit halt_loop_armed = 0;
longint unsigned halt_loop_req = 0;  // core cycle of the halt request's rise
longint unsigned halt_loop_entry = 0;  // core cycle of the debug-mode flag's rise

always @(posedge clk_i) begin
  if (halt_loop_armed) begin
    if ((halt_loop_req == 0) && wk_tb_top.u_core.dm_core_haltreq) begin
      halt_loop_req = wk_tb_pkg::core_cycle;
    end
    if ((halt_loop_req != 0) && (halt_loop_entry == 0)
        && wk_tb_top.u_core.csr_state.debug_mode) begin
      halt_loop_entry = wk_tb_pkg::core_cycle;
    end
  end
end

task automatic seq_halt_loop(input logic [55:0] arg);
  logic [63:0] d;
  longint unsigned lat;
  string msg;
  if (arg[0] == 1'b0) return;
  u_lib.check(!wk_tb_top.u_core.dm_core_haltreq, "halt request high before the sequence");
  halt_loop_req   = 0;
  halt_loop_entry = 0;
  halt_loop_armed = 1;
  u_lib.halt();
  halt_loop_armed = 0;
  u_lib.check((halt_loop_req != 0) && (halt_loop_entry != 0),
              "the halt request or the debug-mode entry was not seen");
  lat = halt_loop_entry - halt_loop_req;
  msg = $sformatf("halt request to debug mode: %0d core cycles, bound %0d", lat, HaltLoopBound);
  u_lib.note(msg);
  u_lib.check(lat <= HaltLoopBound, msg);
  u_lib.dcsr_expect(CauseHaltreq, 32'h0, d);
  u_lib.reg_expect(16'(CsrDpc), Aarsize64, "dpc at the halt in the loop");
  u_lib.reg_expect(RegnoGpr + 16'd27, Aarsize64, "s11 (the loop count)");
  u_lib.resume();
endtask
