# Timing constraints of wk_core for the OpenROAD flow on ASAP7. Times are in picoseconds, the
# unit of the platform's standard-cell libraries.

set core_period 2500
set axi_period 5000

# The core clock runs every unit; the AXI clock only the AXI side of the bus crossing.
create_clock -name clk_core -period $core_period [get_ports clk_core_i]
create_clock -name clk_axi -period $axi_period [get_ports clk_axi_i]

# The two clocks come from unrelated sources. Every signal between them passes a wk_cdc_fifo
# (Gray pointers through two-flop synchronizers, storage read one or more destination cycles
# after it was written) or a wk_rst_sync, so no path between the domains is timed.
set_clock_groups -asynchronous -group {clk_core} -group {clk_axi}

# I/O budget: the logic outside the core uses 40% of the period on each side of a port; the core
# keeps 60% for its path to or from its port register.
set io_fraction 0.4
set core_io_delay [expr {$io_fraction * $core_period}]
set axi_io_delay [expr {$io_fraction * $axi_period}]

# AXI4 master: synchronous to the AXI clock.
set axi_inputs [get_ports {
  m_axi_awready m_axi_wready m_axi_bid* m_axi_bresp* m_axi_bvalid m_axi_arready
  m_axi_rid* m_axi_rdata* m_axi_rresp* m_axi_rlast m_axi_rvalid
}]
set axi_outputs [get_ports {
  m_axi_awid* m_axi_awaddr* m_axi_awlen* m_axi_awsize* m_axi_awburst* m_axi_awlock
  m_axi_awcache* m_axi_awprot* m_axi_awqos* m_axi_awvalid
  m_axi_wdata* m_axi_wstrb* m_axi_wlast m_axi_wvalid m_axi_bready
  m_axi_arid* m_axi_araddr* m_axi_arlen* m_axi_arsize* m_axi_arburst* m_axi_arlock
  m_axi_arcache* m_axi_arprot* m_axi_arqos* m_axi_arvalid m_axi_rready
}]
set_input_delay $axi_io_delay -clock clk_axi $axi_inputs
set_output_delay $axi_io_delay -clock clk_axi $axi_outputs

# The AXI reset is asserted asynchronously and released through wk_rst_sync in the AXI clock.
set_input_delay $axi_io_delay -clock clk_axi [get_ports rst_axi_ni]

# Core-clock inputs: time_i is synchronous to the core clock; hart_id_i and boot_addr_i are
# static while out of reset but are timed like any other input. The interrupt lines, the
# Q-Channel request, the core reset and the test mode are asynchronous; they reach only the first
# flop of a wk_sync or wk_rst_sync (or, for test_en_i, the clock gates and reset bypasses), and
# are given the same budget so that their wires stay short.
set core_inputs [get_ports {
  rst_core_ni test_en_i hart_id_i* boot_addr_i* irq_m_ext_i irq_s_ext_i irq_m_timer_i
  irq_m_soft_i time_i* qreq_ni
}]
set_input_delay $core_io_delay -clock clk_core $core_inputs

# Core-clock outputs: the bus-error interrupt and the Q-Channel responses come from core-clock
# registers; the Q-Channel receiver synchronizes them, the budget bounds their delay.
set core_outputs [get_ports {bus_error_irq_o qaccept_no qdeny_o qactive_o}]
set_output_delay $core_io_delay -clock clk_core $core_outputs

# Functional timing only: scan mode is not run at speed.
set_case_analysis 0 [get_ports test_en_i]

# Reset release is timed from the reset synchronizers' outputs; the path from a reset port to a
# synchronizer's own flops is asynchronous by design (its first flop may go metastable).
set_false_path -from [get_ports {rst_core_ni rst_axi_ni}]
