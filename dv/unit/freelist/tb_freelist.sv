// tb_freelist: directed unit test of the free list wk_freelist's recovery against the rename
// section ("Mispredict", "Flush") and the module's rules: after reset the list is full and
// hands out 32, 33, ... in order; a mispredict restores the head stored with its checkpoint
// (the head after the checkpointed slot); a flush sets the head to the committed head (with
// no commit yet: the head after reset), and a flush wins over a mispredict in the same cycle.
// Each of the three trials starts from reset: two slots allocate with a checkpoint on the
// second, two more allocate, then the recovery; the test checks the free count and the next
// register handed out. Parameters of the integer file of the configuration.
module tb_freelist
  import wk_pkg::*;
;

  localparam int unsigned NumPregs = wk_cfg_pkg::INT_PREGS;
  localparam int unsigned AllocW = wk_cfg_pkg::DECODE_W;
  localparam int unsigned FreeW = wk_cfg_pkg::COMMIT_W;
  localparam int unsigned Ckpts = wk_cfg_pkg::BR_CHECKPOINTS;
  localparam int unsigned PregW = $clog2(NumPregs);
  localparam int unsigned TagW = (Ckpts > 1) ? $clog2(Ckpts) : 1;
  localparam int unsigned Cap = NumPregs - 32;
  localparam int unsigned CntW = $clog2(Cap + 1);

  typedef enum int unsigned {
    TRIAL_RESTORE,
    TRIAL_FLUSH,
    TRIAL_BOTH
  } trial_e;

  logic                                clk_i = 1'b0;
  logic                                rst_ni = 1'b1;
  logic        [AllocW-1:0]            alloc_req;
  logic                                alloc_fire;
  logic        [AllocW-1:0][PregW-1:0] alloc_preg;
  logic                                alloc_ok;
  logic        [  CntW-1:0]            free_count;
  logic        [AllocW-1:0]            ckpt_we;
  logic        [AllocW-1:0][ TagW-1:0] ckpt_tag;
  logic                                restore;
  logic        [  TagW-1:0]            restore_tag;
  logic                                flush;
  logic        [ FreeW-1:0]            commit_we;
  logic        [ FreeW-1:0][PregW-1:0] commit_old;
  int unsigned                         errors = 0;

  always #1.25 clk_i = ~clk_i;

  wk_freelist #(
      .NUM_PREGS(NumPregs),
      .ALLOC_W  (AllocW),
      .FREE_W   (FreeW),
      .CKPTS    (Ckpts)
  ) u_dut (
      // Clock and reset
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      // Allocation
      .alloc_req_i  (alloc_req),
      .alloc_fire_i (alloc_fire),
      .alloc_preg_o (alloc_preg),
      .alloc_ok_o   (alloc_ok),
      .free_count_o (free_count),
      // Checkpoints
      .ckpt_we_i    (ckpt_we),
      .ckpt_tag_i   (ckpt_tag),
      .restore_i    (restore),
      .restore_tag_i(restore_tag),
      .flush_i      (flush),
      // Commit
      .commit_we_i  (commit_we),
      .commit_old_i (commit_old)
  );

  task automatic idle_inputs();
    alloc_req   = '0;
    alloc_fire  = 1'b0;
    ckpt_we     = '0;
    ckpt_tag    = '0;
    restore     = 1'b0;
    restore_tag = '0;
    flush       = 1'b0;
    commit_we   = '0;
    commit_old  = '0;
  endtask

  // Two slots allocate at the next edge; the checks see the registers handed out.
  task automatic allocate_two(input logic ckpt, input int unsigned first);
    @(negedge clk_i);
    alloc_req  = 2'b11;
    alloc_fire = 1'b1;
    ckpt_we    = {ckpt, 1'b0};
    ckpt_tag   = '0;
    #0.1;
    if (!alloc_ok || alloc_preg[0] != PregW'(first) || alloc_preg[1] != PregW'(first + 1)) begin
      $display("ERROR: allocation got %0d %0d (ok %0d), expected %0d %0d", alloc_preg[0],
               alloc_preg[1], alloc_ok, first, first + 1);
      errors++;
    end
    @(negedge clk_i);
    idle_inputs();
  endtask

  task automatic run_trial(input trial_e trial);
    int unsigned want_next;
    int unsigned want_count;
    idle_inputs();
    rst_ni = 1'b0;
    #5 rst_ni = 1'b1;
    repeat (2) @(posedge clk_i);
    allocate_two(1'b1, 32);
    allocate_two(1'b0, 34);
    @(negedge clk_i);
    restore = (trial != TRIAL_FLUSH);
    flush   = (trial != TRIAL_RESTORE);
    @(negedge clk_i);
    idle_inputs();
    // A restore hands out 34 next (the head after the checkpointed slot); a flush, alone or
    // with a restore, returns every register: the next is 32 and the list is full.
    want_next  = (trial == TRIAL_RESTORE) ? 34 : 32;
    want_count = (trial == TRIAL_RESTORE) ? Cap - 2 : Cap;
    alloc_req  = 2'b01;
    #0.1;
    if (alloc_preg[0] != PregW'(want_next) || free_count != CntW'(want_count)) begin
      $display("ERROR: %s: next register %0d, free %0d; expected %0d, free %0d", trial.name(),
               alloc_preg[0], free_count, want_next, want_count);
      errors++;
    end
    alloc_req = '0;
  endtask

  initial begin
    run_trial(TRIAL_RESTORE);
    run_trial(TRIAL_FLUSH);
    run_trial(TRIAL_BOTH);
    if (errors == 0) $display("PASS tb_freelist: 3 trials");
    else $fatal(1, "FAIL tb_freelist: %0d errors", errors);
    $finish;
  end

endmodule
