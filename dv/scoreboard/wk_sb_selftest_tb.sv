// Scoreboard self-test: records of a reference core (a second Spike hart with a model of
// the testbench device) drive the lockstep scoreboard through the same DPI-C calls as the
// retire monitor. Plusargs: +elf=<file> +fault=<mode> +fault_at=<record> +seed=<n>
// +expect=pass|mismatch|fail +isa=<string> +retire_log=<file> +spike_log=<file>.
// With +fault=none the program must pass; any other mode must be reported as a mismatch.
module wk_sb_selftest_tb;
  import wk_cosim_pkg::*;

  localparam longint unsigned BootPc = 64'h8000_0000;
  localparam int PmpRegions = 8;
  localparam int History = 16;
  localparam longint unsigned MaxRecordsDefault = 64'd5_000_000;

  string elf;
  string fault;
  string expect_outcome;
  string isa;
  string priv;
  string retire_log;
  string spike_log;
  string slverr;
  string decerr;
  string outcome;
  longint unsigned fault_at;
  longint unsigned seed;
  longint unsigned max_records;
  longint unsigned n;
  int status;

  longint unsigned cycle;
  longint unsigned pc;
  int unsigned insn;
  int unsigned priv_lvl;
  int unsigned flags;
  longint unsigned cause;
  longint unsigned tval;
  int unsigned rd;
  longint unsigned rd_value;
  longint unsigned mem_addr;
  longint unsigned mem_wdata;
  int unsigned mem_size;

  initial begin
    if (!$value$plusargs("elf=%s", elf)) $fatal(1, "[selftest] +elf=<file> missing");
    if (!$value$plusargs("fault=%s", fault)) fault = "none";
    if (!$value$plusargs("expect=%s", expect_outcome)) expect_outcome = "pass";
    if (!$value$plusargs("isa=%s", isa)) isa = "rv64imafdc_zicsr_zifencei_zicntr_zihpm_svadu";
    if (!$value$plusargs("priv=%s", priv)) priv = "MSU";
    if (!$value$plusargs("retire_log=%s", retire_log)) retire_log = "";
    if (!$value$plusargs("spike_log=%s", spike_log)) spike_log = "";
    if (!$value$plusargs("axi_slverr=%s", slverr)) slverr = "F0000000-F000FFFF";
    if (!$value$plusargs("axi_decerr=%s", decerr)) decerr = "F0010000-F001FFFF,20000000-2FFFFFFF";
    if (!$value$plusargs("fault_at=%d", fault_at)) fault_at = 100;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_records=%d", max_records)) max_records = MaxRecordsDefault;
    if (wk_map_config(slverr, decerr) != 0) $fatal(1, "[selftest] bad address map");
    if (wk_sb_init(elf, isa, priv, PmpRegions, BootPc, 0, spike_log, retire_log, History) != 0)
      $fatal(1, "[selftest] scoreboard init failed");
    if (wk_ref_init(elf, isa, priv, PmpRegions, BootPc, fault, fault_at, seed) != 0)
      $fatal(1, "[selftest] reference core init failed");
    status = SbRunning;
    n = 0;
    while (status == SbRunning && n < max_records) begin
      if (wk_ref_next(
              cycle,
              pc,
              insn,
              priv_lvl,
              flags,
              cause,
              tval,
              rd,
              rd_value,
              mem_addr,
              mem_wdata,
              mem_size
          ) == 0) begin
        break;
      end
      status = wk_sb_retire(cycle, pc, insn, priv_lvl, flags, cause, tval, rd, rd_value, mem_addr,
                            mem_wdata, mem_size);
      n++;
    end
    case (status)
      SbPass: outcome = "pass";
      SbMismatch: outcome = "mismatch";
      SbFail: outcome = "fail";
      default: outcome = "stall";
    endcase
    $display("[selftest] %s fault=%s at=%0d: %0d records, outcome %s (exit code %0d)", elf, fault,
             fault_at, n, outcome, wk_sb_exit_code());
    wk_sb_close();
    if (fault != "none" && wk_ref_fault_applied() == 0)
      $fatal(1, "[selftest] FAIL fault %s was never applied", fault);
    if (outcome != expect_outcome)
      $fatal(1, "[selftest] FAIL expected %s, got %s", expect_outcome, outcome);
    $display("[selftest] PASS");
    $finish;
  end
endmodule
