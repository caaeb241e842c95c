// wk_tb_pkg: definitions shared by the top-level testbench and its agents: the testbench
// device register map, the interrupt line bits, the state the agents share (core cycle
// count, pending interrupt-line commands, Q-Channel commands, end-of-test status) and the
// random generator class, and the debugger sequences that programs request.
package wk_tb_pkg;

  // Testbench device: 4 KiB window of device (non-cacheable) memory.
  localparam longint unsigned TbDevBase = 64'h0000_0000_1100_0000;
  localparam longint unsigned TbDevSize = 64'h1000;
  localparam int unsigned RegConsole = 'h00;  // W: byte to the console
  localparam int unsigned RegCycle = 'h08;  // R: core-cycle counter
  localparam int unsigned RegIrqDelay = 'h10;  // W: delay for the next IRQ_SET/IRQ_CLR
  localparam int unsigned RegIrqSet = 'h18;  // W: raise lines after the delay
  localparam int unsigned RegIrqClr = 'h20;  // W: lower lines after the delay
  localparam int unsigned RegIrqLevel = 'h28;  // R: line levels
  localparam int unsigned RegScratch = 'h30;  // RW: 8-byte scratch register
  localparam int unsigned RegQreq = 'h38;  // W: 1 requests quiesce (QREQn low), 0 releases
  localparam int unsigned RegQstatus = 'h40;  // R: {qactive, qdeny, !qaccept_n, !qreq_n}
  localparam int unsigned RegBusErrIrq = 'h48;  // R: level of the core's bus-error interrupt
  localparam int unsigned RegRdErrSkip = 'h50;  // W: read bursts of the armed line served first
  localparam int unsigned RegRdErrLine = 'h58;  // W: arms one SLVERR read burst of this line
  localparam int unsigned RegQcount = 'h60;  // R: {denials[31:0], acceptances[31:0]}
  localparam int unsigned RegQreqIrq = 'h68;  // W: request a quiesce and raise the lines of
                                              // data[3:0] in the same core cycle, IRQ_DELAY
                                              // cycles after the write
  localparam int unsigned RegBhold = 'h70;  // W: hold every write response for data AXI cycles
  localparam int unsigned RegDbgSeq = 'h78;  // W: starts debugger sequence data[7:0] with the
                                             // argument data[63:8] (dv/tests/dbg)
  localparam int unsigned RegDbgDone = 'h80;  // R: debugger sequences finished
  localparam int unsigned RegRhold = 'h88;  // R: {answered[31:0], accepted[31:0]} reads that
                                            // +axi_rhold holds
  localparam int unsigned RegWcount = 'h90;  // W: counts the write (any size); R: the count
  localparam int unsigned RegDbgReqs = 'h98;  // R: debugger sequences requested (no reset
                                              // clears the count)

  // Interrupt line bits of IRQ_SET, IRQ_CLR and IRQ_LEVEL.
  localparam int unsigned IrqLines = 4;
  localparam int unsigned IrqMExt = 0;
  localparam int unsigned IrqSExt = 1;
  localparam int unsigned IrqMTimer = 2;
  localparam int unsigned IrqMSoft = 3;

  // End-of-test status written by the retire monitor.
  typedef enum int {
    TestRunning = 0,
    TestPass = 1,
    TestFail = 2,
    TestMismatch = 3,
    TestError = 4
  } wk_test_status_e;

  // An interrupt-line change requested through the device, applied by the interrupt agent
  // after delay core cycles.
  typedef struct {
    longint unsigned delay;
    logic [IrqLines-1:0] mask;
    bit set;
  } wk_irq_cmd_t;

  // Shared testbench state. Written by one agent each: core_cycle by the clock generator,
  // irq_cmd_q and qreq_cmd_q by the memory agent's device, irq_level by the interrupt agent,
  // q_status, q_accepts and q_denies by the Q-Channel agent, test_status and retired by the
  // retire monitor, bus_error_irq by the testbench top, dbg_seq_q by the device and the
  // debugger sequencer, dbg_done and dbg_fail by the sequencer.
  longint unsigned core_cycle = 0;
  longint unsigned retired = 0;
  longint unsigned last_retire_cycle = 0;
  wk_test_status_e test_status = TestRunning;
  longint unsigned exit_code = 0;
  logic [IrqLines-1:0] irq_level = '0;
  logic [3:0] q_status = '0;
  logic bus_error_irq = 1'b0;
  wk_irq_cmd_t irq_cmd_q[$];
  // A quiesce request (want 1) or release (want 0), applied by the Q-Channel agent after
  // delay core cycles.
  typedef struct {
    bit want;
    longint unsigned delay;
  } wk_qreq_cmd_t;
  wk_qreq_cmd_t qreq_cmd_q[$];
  longint unsigned q_accepts = 0;
  longint unsigned q_denies = 0;
  // Debugger sequences requested by the program (DBG_SEQ), run in order by the debugger
  // sequencer, which counts the finished ones (DBG_DONE) and reports the first failed check.
  longint unsigned dbg_seq_q[$];
  longint unsigned dbg_requests = 0;
  longint unsigned dbg_done = 0;
  string dbg_fail = "";

  `include "wk_rng.svh"

endpackage
