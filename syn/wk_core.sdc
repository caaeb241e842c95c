# Timing constraints of wk_core and of each of its units for the OpenROAD flow on ASAP7, one file
# for every run (syn/config.mk): the top that the flow builds (DESIGN_NAME) selects the part
# below, wk_core (make synth) or one first-level unit as its own top (make synth-unit, make pnr).
# Times are in picoseconds, the unit of the platform's standard-cell libraries.

set core_period 2500
set axi_period 5000
# JTAG test clock: 20 MHz at most (the debugger may run it slower or stop it).
set tck_period 50000

# I/O budget of the core: the logic outside the core uses 40% of the period on each side of a
# port; the core keeps 60% for its path to or from its port register.
set io_fraction 0.4
set core_io_delay [expr {$io_fraction * $core_period}]
set axi_io_delay [expr {$io_fraction * $axi_period}]
set tck_io_delay [expr {$io_fraction * $tck_period}]

set wk_top wk_core
if {[info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) ne ""} {
  set wk_top $::env(DESIGN_NAME)
}

# ------------------------------------------------------------------------------------------
# Helpers
# ------------------------------------------------------------------------------------------
# Cells of a list of patterns, each written with "." between the levels of the RTL's hierarchy.
# Hierarchical synthesis keeps some levels as modules and flattens others into their parent,
# whose cells are then named "u_parent.u_child.reg"; the flattened netlist that the timing tools
# link names a kept level "u_parent/u_child/reg". So each "." matches either separator ("?").
# An exception whose cells are missing would silently time nothing, so a pattern that matches
# none stops the constraints.
proc wk_cells {patterns} {
  set cells {}
  foreach pattern $patterns {
    set found [get_cells [string map {. ?} $pattern]]
    if {[llength $found] == 0} {
      error "wk_core.sdc: no cell matches $pattern"
    }
    lappend cells {*}$found
  }
  return $cells
}

# AXI4 master ports (wk_core's, and wk_axi_cdc's AXI side): synchronous to the AXI clock.
proc wk_axi_ports {} {
  set inputs [get_ports {
    m_axi_awready m_axi_wready m_axi_bid* m_axi_bresp* m_axi_bvalid m_axi_arready
    m_axi_rid* m_axi_rdata* m_axi_rresp* m_axi_rlast m_axi_rvalid
  }]
  set outputs [get_ports {
    m_axi_awid* m_axi_awaddr* m_axi_awlen* m_axi_awsize* m_axi_awburst* m_axi_awlock
    m_axi_awcache* m_axi_awprot* m_axi_awqos* m_axi_awvalid
    m_axi_wdata* m_axi_wstrb* m_axi_wlast m_axi_wvalid m_axi_bready
    m_axi_arid* m_axi_araddr* m_axi_arlen* m_axi_arsize* m_axi_arburst* m_axi_arlock
    m_axi_arcache* m_axi_arprot* m_axi_arqos* m_axi_arvalid m_axi_rready
  }]
  return [list $inputs $outputs]
}

# ------------------------------------------------------------------------------------------
# Clock-domain crossings of wk_axi_cdc (cdc: its instance path with "." after it, empty when
# the crossing is the top)
# ------------------------------------------------------------------------------------------
# The two clocks come from unrelated sources, and no path between them may be timed as a
# synchronous one. Instead of asynchronous clock groups (which would leave the crossings
# unconstrained), each crossing has its own exception below; a path between the clocks that
# none covers is reported by make synth. Every crossing is an exception of
#   set_max_delay <bound> -ignore_clock_latency,
# OpenSTA's form of a datapath-only maximum delay (it has no -datapath_only and no
# set_bus_skew): the bound is measured from the launching flop's clock pin, whatever the two
# clocks' edges, and never includes clock insertion delay. A bound B on a group of bits is also a
# bound on their skew (no bit can arrive before it was launched), so a Gray pointer bounded by
# the core period changes at most one bit per capture window of either side. Hold is not
# checked across unrelated clocks: the first synchronizer flop may sample either value.
proc wk_cdc_fifo_exceptions {cdc core_period axi_period} {
  set cdc_fifos {aw_fifo clk_axi w_fifo clk_axi ar_fifo clk_axi b_fifo clk_core r_fifo clk_core}
  foreach {fifo rd_clk} $cdc_fifos {
    set f ${cdc}u_$fifo
    set wr_clk [expr {$rd_clk eq "clk_axi" ? "clk_core" : "clk_axi"}]
    set rd_period [expr {$rd_clk eq "clk_axi" ? $axi_period : $core_period}]
    set storage [wk_cells $f.mem_q*]
    # The stages of each pointer synchronizer (only the first takes the other clock's data).
    # Their inputs are the other side's Gray pointer register, which synthesis may share with a
    # bit of the binary pointer, hence "from the other clock".
    set wr_ptr_sync [wk_cells $f.u_wr_ptr_sync.sync_q*]
    set rd_ptr_sync [wk_cells $f.u_rd_ptr_sync.sync_q*]
    # The reset handshake (RST_HANDSHAKE): each side's request and acknowledge flops into the
    # other side's two-flop synchronizer.
    set wr_hs_sync [wk_cells $f.g_rst_hs.u_wr_hs_sync.sync_q*]
    set rd_hs_sync [wk_cells $f.g_rst_hs.u_rd_hs_sync.sync_q*]

    # Gray write pointer into the read side's synchronizer, and the read pointer back: within
    # the core period, which is one period of the faster side (so within one destination
    # period) and keeps the skew between pointer bits below one period of the launching side.
    set_max_delay $core_period -ignore_clock_latency -from [get_clocks $wr_clk] -to $wr_ptr_sync
    set_max_delay $core_period -ignore_clock_latency -from [get_clocks $rd_clk] -to $rd_ptr_sync
    set_false_path -hold -from [get_clocks $wr_clk] -to $wr_ptr_sync
    set_false_path -hold -from [get_clocks $rd_clk] -to $rd_ptr_sync

    # Handshake levels into the other side: within the core period, like the pointers. Each is
    # one bit held until acknowledged; with the same bound as the pointers, the request (two
    # stages) is seen no later than a pointer bit that its reset cleared (three stages).
    set_max_delay $core_period -ignore_clock_latency -from [get_clocks $rd_clk] -to $wr_hs_sync
    set_max_delay $core_period -ignore_clock_latency -from [get_clocks $wr_clk] -to $rd_hs_sync
    set_false_path -hold -from [get_clocks $rd_clk] -to $wr_hs_sync
    set_false_path -hold -from [get_clocks $wr_clk] -to $rd_hs_sync

    # Storage (written in the write clock) read combinationally at the read pointer into the
    # read side: an entry is written at the edge that advances the write pointer, which then
    # needs two read edges in the synchronizer before the read side may use the entry; bounding
    # the data by one read period makes it settle before then.
    set_max_delay $rd_period -ignore_clock_latency -from $storage -to [get_clocks $rd_clk]
    set_false_path -hold -from $storage -to [get_clocks $rd_clk]
  }
}

# Reset of the FIFOs: no exception. Each side of every FIFO is reset by its own domain only
# (RST_HANDSHAKE): the core side by the bus reset (wk_core's rst_biu_n, core clock), the AXI
# side by the AXI side's reset (the AXI reset synchronizer, AXI clock), each timed in its own
# clock; the crossing of a reset is the handshake above.

# ------------------------------------------------------------------------------------------
# JTAG clock and the debug transport's DMI crossing (doc/debug.rst, doc/integration.rst)
# ------------------------------------------------------------------------------------------
# TCK is unrelated to both other clocks. It shares no path with the AXI clock: an asynchronous
# clock group says so and cuts anything that would be timed between them. Between TCK and the
# core clock the only paths are the DMI crossing of wk_dbg_dtm (two wk_cdc_fifo: the requests
# from TCK to the core clock, the responses back) and the resets into its synchronizers (nothing
# else crosses). A clock group would cut those too (a false path outranks a maximum delay), so,
# as for the AXI crossing, they are bounded instead, here from clock to clock without naming the
# FIFO's cells: the Gray pointers into the other side's synchronizer and the storage read into
# the core clock within the core period (the AXI crossing's bounds); the storage read into the
# TCK side needs only one TCK period and gets the core period, which a FIFO read multiplexer
# meets by far. A bound on a group of bits is also a bound on their skew. Hold is not checked
# across the unrelated clocks.
proc wk_tck_exceptions {core_period} {
  set_clock_groups -asynchronous -group [get_clocks tck] -group [get_clocks clk_axi]
  set_max_delay $core_period -ignore_clock_latency -from [get_clocks tck] \
    -to [get_clocks clk_core]
  set_max_delay $core_period -ignore_clock_latency -from [get_clocks clk_core] \
    -to [get_clocks tck]
  set_false_path -hold -from [get_clocks tck] -to [get_clocks clk_core]
  set_false_path -hold -from [get_clocks clk_core] -to [get_clocks tck]
}

# JTAG ports: TMS and TDI are captured on the rising TCK edge, TDO and its enable launched on
# the falling edge for the debugger's next rising edge: the board and the debugger get 40 % of
# the TCK period on each side (with TDO from the falling edge the core keeps half a period less
# the budget). TRST is asynchronous: bounded into the TAP within one TCK period, hold not
# checked (its release is synchronous to TCK only through the debugger's TMS sequence).
proc wk_jtag_ports {tck_period tck_io_delay} {
  set_input_delay $tck_io_delay -clock tck [get_ports {tms_i tdi_i}]
  set_output_delay $tck_io_delay -clock tck [get_ports {tdo_o tdo_en_o}]
  set_input_delay $tck_io_delay -clock tck [get_ports trst_ni]
  set_max_delay $tck_period -ignore_clock_latency -from [get_ports trst_ni]
  set_false_path -hold -from [get_ports trst_ni]
}

if {$wk_top eq "wk_core"} {
  # ==========================================================================================
  # wk_core
  # ==========================================================================================
  # The core clock runs every unit; the AXI clock only the AXI side of the bus crossing.
  create_clock -name clk_core -period $core_period [get_ports clk_core_i]
  create_clock -name clk_axi -period $axi_period [get_ports clk_axi_i]
  create_clock -name tck -period $tck_period [get_ports tck_i]
  wk_tck_exceptions $core_period
  wk_jtag_ports $tck_period $tck_io_delay

  lassign [wk_axi_ports] axi_inputs axi_outputs
  set_input_delay $axi_io_delay -clock clk_axi $axi_inputs
  set_output_delay $axi_io_delay -clock clk_axi $axi_outputs

  # The AXI reset asserts the AXI side's reset asynchronously, released through wk_rst_sync in
  # the AXI clock; the core clock's reset cells sample it as data (below).
  set_input_delay $axi_io_delay -clock clk_axi [get_ports rst_axi_ni]

  # Core-clock inputs: time_i is synchronous to the core clock; hart_id_i and boot_addr_i are
  # static while out of reset but are timed like any other input. The interrupt lines, the
  # Q-Channel request, the core reset and the test mode are asynchronous; they reach only the
  # first flop of a wk_sync or wk_rst_sync (or, for test_en_i, the clock gates and reset
  # bypasses), and are given the same budget so that their wires stay short.
  set core_inputs [get_ports {
    rst_core_ni test_en_i hart_id_i* boot_addr_i* irq_m_ext_i irq_s_ext_i irq_m_timer_i
    irq_m_soft_i time_i* qreq_ni rst_dm_ni
  }]
  set_input_delay $core_io_delay -clock clk_core $core_inputs

  # Core-clock outputs: the bus-error interrupt and the Q-Channel responses come from core-clock
  # registers; the Q-Channel receiver synchronizes them, the budget bounds their delay.
  set core_outputs [get_ports {bus_error_irq_o qaccept_no qdeny_o qactive_o}]
  # The Debug Module's outputs to the SoC come from core-clock registers as well.
  set_output_delay $core_io_delay -clock clk_core [get_ports {ndmreset_o dmactive_o stoptime_o}]
  set_output_delay $core_io_delay -clock clk_core $core_outputs

  # Functional timing only: scan mode is not run at speed.
  set_case_analysis 0 [get_ports test_en_i]

  wk_cdc_fifo_exceptions u_axi_cdc. $core_period $axi_period

  # Reset ports into the reset cells: the three core-clock reset generators (wk_rst_gen)
  # sample each port as data through two flops and take the ports' combinations as their
  # asynchronous reset, the hart's reset state for the Debug Module samples rst_core_ni and
  # rst_axi_ni through two flops, and the AXI side's wk_rst_sync takes rst_axi_ni
  # (asynchronous assertion, release re-timed by two flops). The first flop may go
  # metastable, so a port only needs a bounded wire: one period of the capturing domain.
  set rst_ports [get_ports {rst_core_ni rst_axi_ni rst_dm_ni}]
  set rst_core_cells [wk_cells {
    u_core_rst_gen.u_req_sync.sync_q* u_core_rst_gen.u_rst_sync.sync_q*
    u_biu_rst_gen.u_req_sync.sync_q* u_biu_rst_gen.u_rst_sync.sync_q*
    u_dm_rst_gen.u_req_sync.sync_q* u_dm_rst_gen.u_rst_sync.sync_q*
    u_in_reset_sync.sync_q*
  }]
  set_max_delay $core_period -ignore_clock_latency -from $rst_ports -to $rst_core_cells
  set_max_delay $axi_period -ignore_clock_latency -from [get_ports rst_axi_ni] \
    -to [wk_cells u_axi_rst_sync.sync_q*]
  set_false_path -hold -from $rst_ports

  # Interrupt lines into the two-flop wk_sync of the CSR file (asynchronous level inputs):
  # within one core period, so that a change is seen at the next or second core edge.
  set irq_ports [get_ports {irq_m_ext_i irq_s_ext_i irq_m_timer_i irq_m_soft_i}]
  set_max_delay $core_period -ignore_clock_latency -from $irq_ports \
    -to [wk_cells u_rob.u_csr.u_irq.u_sync.sync_q*]
  set_false_path -hold -from $irq_ports

  # The minimum delay of every port (hold), after every maximum delay (syn/wk_port_min.tcl).
  source $::env(WK_PORT_MIN)
  wk_port_min_delays
} else {
  # ==========================================================================================
  # One unit of wk_core as its own top
  # ==========================================================================================
  # The unit's clock ports run at the core period: the unit clock (clk_i, in wk_core the
  # power controller's gated clock of the unit, or the core clock), the ROB's free-running
  # interrupt clock (clk_irq_i) and the core side of the AXI crossing (clk_core_i). The AXI
  # crossing's clk_axi_i is the AXI clock. The gated clocks that the power controller drives
  # (clk_*_o) are clocks, not data: their delay is the clock tree's, so they get no output
  # delay.
  set clk_core_ports [get_ports -quiet {clk_i clk_irq_i clk_core_i}]
  create_clock -name clk_core -period $core_period $clk_core_ports
  set clk_axi_port [get_ports -quiet clk_axi_i]
  if {[llength $clk_axi_port] > 0} {
    create_clock -name clk_axi -period $axi_period $clk_axi_port
  }
  # The debug transport as its own top: TCK and its crossing as in wk_core (no AXI clock).
  set tck_port [get_ports -quiet tck_i]
  if {[llength $tck_port] > 0} {
    create_clock -name tck -period $tck_period $tck_port
    set_max_delay $core_period -ignore_clock_latency -from [get_clocks tck] \
      -to [get_clocks clk_core]
    set_max_delay $core_period -ignore_clock_latency -from [get_clocks clk_core] \
      -to [get_clocks tck]
    set_false_path -hold -from [get_clocks tck] -to [get_clocks clk_core]
    set_false_path -hold -from [get_clocks clk_core] -to [get_clocks tck]
  }

  # Every other port gets a delay outside the unit: first the default WK_UNIT_IO_PS (1,000 ps,
  # 40 % of the period, as the core's ports get), then the budgets of syn/wk_unit_budget.tcl
  # for the ports whose neighbour in wk_core is known to use less or more of the cycle (unless
  # WK_UNIT_UNIFORM=1 asks for the default alone). doc/synthesis.rst lists the budgets and the
  # figures they come from.
  set io_ps 1000
  if {[info exists ::env(WK_UNIT_IO_PS)] && $::env(WK_UNIT_IO_PS) ne ""} {
    set io_ps $::env(WK_UNIT_IO_PS)
  }
  set unit_inputs [all_inputs -no_clocks]
  set unit_outputs {}
  foreach p [all_outputs] {
    if {![string match clk_*_o [get_full_name $p]]} {
      lappend unit_outputs $p
    }
  }
  set_input_delay $io_ps -clock clk_core $unit_inputs
  set_output_delay $io_ps -clock clk_core $unit_outputs
  # The JTAG ports of the debug transport against TCK (replacing the default above).
  if {[llength $tck_port] > 0} {
    wk_jtag_ports $tck_period $tck_io_delay
  }

  # Scan mode is not timed at speed (units with a test-mode input).
  set test_ports [get_ports -quiet test_en_i]
  if {[llength $test_ports] > 0} {
    set_case_analysis 0 $test_ports
  }

  if {$wk_top eq "wk_axi_cdc"} {
    # The AXI side: the core's own AXI ports and the AXI side's reset (from wk_core's AXI
    # reset synchronizer), with the core's AXI budget; then the crossings. The core side's
    # reset (rst_biu_ni, the bus reset) is a core-clock input (syn/wk_unit_budget.tcl).
    lassign [wk_axi_ports] axi_inputs axi_outputs
    set axi_rst [get_ports rst_axi_ni]
    set_input_delay $axi_io_delay -clock clk_axi [concat $axi_inputs $axi_rst]
    set_output_delay $axi_io_delay -clock clk_axi $axi_outputs
    wk_cdc_fifo_exceptions "" $core_period $axi_period
  }

  if {!([info exists ::env(WK_UNIT_UNIFORM)] && $::env(WK_UNIT_UNIFORM) eq "1")} {
    source $::env(WK_UNIT_BUDGET)
  }

  # The minimum delay of every port (hold), after every maximum delay (syn/wk_port_min.tcl).
  source $::env(WK_PORT_MIN)
  wk_port_min_delays
}
