// Q-Channel agent self-test: the agent (with its bound protocol checker) requests quiesces
// at +qch_req_at from a behavioural device that accepts or denies (+dev_deny) after a random
// delay and leaves Q_STOPPED when QREQn rises. Passes when every request is answered and no
// assertion fires; +dev_fault=accept_deny|early_exit plants a device-side protocol fault that
// the checker must report.
module wk_qchannel_selftest_tb;
  import wk_tb_pkg::*;
  timeunit 1ns; timeprecision 1ps;

  logic clk;
  logic rst_n;
  logic qreq_n;
  logic qaccept_n;
  logic qdeny;
  logic qactive;
  string fault;
  bit deny;
  wk_rng rng;

  wk_qchannel_agent u_qchannel (
      .clk_i(clk),
      .rst_ni(rst_n),
      .qreq_no(qreq_n),
      .qaccept_ni(qaccept_n),
      .qdeny_i(qdeny),
      .qactive_i(qactive)
  );

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  // Behavioural Q-Channel device.
  initial begin
    if (!$value$plusargs("dev_fault=%s", fault)) fault = "none";
    deny = $test$plusargs("dev_deny");
    rng = new(3, 5);
    qaccept_n = 1'b1;
    qdeny = 1'b0;
    qactive = 1'b1;
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    forever begin
      @(posedge clk);
      if (!qreq_n && qaccept_n && !qdeny) begin
        repeat (rng.range(1, 20)) @(posedge clk);
        if (deny) qdeny <= 1'b1;
        else qaccept_n <= 1'b0;
        if (fault == "accept_deny") begin
          qdeny <= 1'b1;
          qaccept_n <= 1'b0;
        end
        if (fault == "early_exit" && !deny) begin
          @(posedge clk);
          qaccept_n <= 1'b1;
        end
        wait (qreq_n);
        repeat (rng.range(1, 10)) @(posedge clk);
        qaccept_n <= 1'b1;
        qdeny <= 1'b0;
      end
    end
  end

  initial begin
    repeat (3000) @(posedge clk);
    $display("[qchannel selftest] state %s, accepted %0d, denied %0d", u_qchannel.state.name(),
             u_qchannel.n_accept, u_qchannel.n_deny);
    if (u_qchannel.n_accept + u_qchannel.n_deny == 0)
      $fatal(1, "[qchannel selftest] FAIL no answer");
    if (u_qchannel.state != u_qchannel.QRun)
      $fatal(1, "[qchannel selftest] FAIL not back in Q_RUN");
    $display("[qchannel selftest] PASS");
    $finish;
  end
endmodule
