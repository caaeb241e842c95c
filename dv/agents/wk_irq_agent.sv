// wk_irq_agent: drives the four interrupt lines of the core and its time value (core clock
// domain). Line changes come from the testbench device (IRQ_SET / IRQ_CLR, queued in
// wk_tb_pkg::irq_cmd_q) and take effect the given number of core cycles after the write
// reached the device. time_o counts up by one every +time_div core cycles (default 1). The
// lines fall with the core reset.
module wk_irq_agent
  import wk_tb_pkg::*;
(
    // Clock and reset (core domain)
    input  logic        clk_i,
    input  logic        rst_ni,
    // Interrupt lines, level, active high
    output logic        irq_m_ext_o,
    output logic        irq_s_ext_o,
    output logic        irq_m_timer_o,
    output logic        irq_m_soft_o,
    // time CSR value
    output logic [63:0] time_o
);

  typedef struct {
    longint unsigned due;
    logic [IrqLines-1:0] mask;
    bit set;
  } pending_t;

  pending_t pending_q[$];
  logic [IrqLines-1:0] level = '0;
  longint unsigned cycle = 0;
  int unsigned time_div;
  int unsigned time_cnt = 0;

  initial begin
    if (!$value$plusargs("time_div=%d", time_div)) time_div = 1;
    if (time_div == 0) time_div = 1;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    pending_t p;
    if (!rst_ni) begin
      pending_q.delete();
      irq_cmd_q.delete();
      level = '0;
      time_cnt = 0;
      time_o <= '0;
    end else begin
      cycle++;
      while (irq_cmd_q.size() > 0) begin
        p.due  = cycle + irq_cmd_q[0].delay;
        p.mask = irq_cmd_q[0].mask;
        p.set  = irq_cmd_q[0].set;
        void'(irq_cmd_q.pop_front());
        pending_q.push_back(p);
      end
      for (int i = 0; i < pending_q.size(); i++) begin
        if (pending_q[i].due <= cycle) begin
          level = pending_q[i].set ? (level | pending_q[i].mask) : (level & ~pending_q[i].mask);
          pending_q.delete(i);
          i--;
        end
      end
      time_cnt++;
      if (time_cnt >= time_div) begin
        time_cnt = 0;
        time_o <= time_o + 64'd1;
      end
    end
    irq_level = level;
    irq_m_ext_o   <= level[IrqMExt];
    irq_s_ext_o   <= level[IrqSExt];
    irq_m_timer_o <= level[IrqMTimer];
    irq_m_soft_o  <= level[IrqMSoft];
  end

endmodule
