// wk_qchannel_agent: AMBA LPI Q-Channel controller of the testbench (core clock domain).
// A quiesce is requested by a program (device registers QREQ: 1 requests, 0 releases; QREQ_IRQ:
// a request after the device's IRQ_DELAY, in the same cycle as an interrupt line), at core
// cycle +qch_req_at, or every +qch_period cycles after the previous quiesce ended; an accepted
// request is released +qch_hold cycles after acceptance (or when the program releases it).
// The agent walks
// Q_RUN, Q_REQUEST, then Q_STOPPED and Q_EXIT on acceptance or Q_DENIED and Q_CONTINUE on a
// denial; a device that answers neither within +qch_timeout cycles fails the test. Protocol
// rules are checked by wk_qchannel_sva, bound to this module.
module wk_qchannel_agent
  import wk_tb_pkg::*;
(
    // Clock and reset (core domain)
    input  logic clk_i,
    input  logic rst_ni,
    // Q-Channel, controller side
    output logic qreq_no,
    input  logic qaccept_ni,
    input  logic qdeny_i,
    input  logic qactive_i
);

  typedef enum int {
    QRun,
    QRequest,
    QStopped,
    QExit,
    QDenied,
    QContinue
  } q_state_e;

  q_state_e state;
  longint unsigned cycle = 0;
  longint unsigned req_at;
  longint unsigned hold;
  longint unsigned timeout;
  longint unsigned since = 0;
  bit want = 0;
  int unsigned n_accept = 0;
  int unsigned n_deny = 0;
  longint unsigned period;
  longint unsigned next_req = 0;  // core cycle of the next periodic request (0: none)
  typedef struct {
    longint unsigned due;
    bit want;
  } pending_t;
  pending_t pending_q[$];

  initial begin
    if (!$value$plusargs("qch_req_at=%d", req_at)) req_at = 0;
    if (!$value$plusargs("qch_hold=%d", hold)) hold = 200;
    if (!$value$plusargs("qch_timeout=%d", timeout)) timeout = 200000;
    if (!$value$plusargs("qch_period=%d", period)) period = 0;
    if (period != 0) next_req = period;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state = QRun;
      want  = 0;
      since = 0;
      qreq_no <= 1'b1;
      qreq_cmd_q.delete();
      pending_q.delete();
      if (period != 0) next_req = cycle + period;
    end else begin
      pending_t p;
      cycle++;
      since++;
      while (qreq_cmd_q.size() > 0) begin
        p.due  = cycle + qreq_cmd_q[0].delay;
        p.want = qreq_cmd_q[0].want;
        void'(qreq_cmd_q.pop_front());
        pending_q.push_back(p);
      end
      while (pending_q.size() > 0 && pending_q[0].due <= cycle) begin
        want = pending_q[0].want;
        void'(pending_q.pop_front());
      end
      if (req_at != 0 && cycle == req_at) want = 1;
      if (next_req != 0 && cycle == next_req) want = 1;
      case (state)
        QRun: begin
          if (want && qaccept_ni && !qdeny_i) begin
            qreq_no <= 1'b0;
            state = QRequest;
            since = 0;
          end
        end
        QRequest: begin
          if (!qaccept_ni) begin
            state = QStopped;
            since = 0;
            n_accept++;
            q_accepts++;
            $display("[qchannel] accepted at core cycle %0d", core_cycle);
          end else if (qdeny_i) begin
            state = QDenied;
            n_deny++;
            q_denies++;
            $display("[qchannel] denied at core cycle %0d", core_cycle);
          end else if (since > timeout) begin
            $error("[qchannel] no QACCEPTn or QDENY within %0d cycles of QREQn", timeout);
          end
        end
        QStopped: begin
          if (!want || since >= hold) begin
            want = 0;
            qreq_no <= 1'b1;
            state = QExit;
            since = 0;
          end
        end
        QExit: begin
          if (qaccept_ni) begin
            state = QRun;
            if (period != 0) next_req = cycle + period;
          end else if (since > timeout) $error("[qchannel] QACCEPTn stays low after QREQn rose");
        end
        QDenied: begin
          want = 0;
          qreq_no <= 1'b1;
          state = QContinue;
          since = 0;
        end
        QContinue: begin
          if (!qdeny_i) begin
            state = QRun;
            if (period != 0) next_req = cycle + period;
          end else if (since > timeout) $error("[qchannel] QDENY stays high after QREQn rose");
        end
        default: state = QRun;
      endcase
    end
    q_status = {qactive_i, qdeny_i, !qaccept_ni, !qreq_no};
  end

endmodule
