# Port budgets of the units timed or laid out as their own tops (syn/wk_core.sdc, unit part), in
# picoseconds. Each is the delay outside the unit on a port whose neighbour in wk_core was
# itself timed alone (make synth-unit on edge-application, uniform 1,000 ps ports, slow corner):
# an input gets the neighbour's clock-to-port arrival, an output the neighbour's port-to-register
# need (or, for a port that passes on combinationally, that plus the next port's budget), each
# plus 150 ps for the wire between the units and rounded up to 50 ps. A port driven by a register
# of the neighbour with no gate after it gets 250 ps, one that enters a register of the neighbour
# (at most a 2:1 mux in front) 200 ps. Every other port keeps the 1,000 ps default. The same
# budgets serve sensor-gateway, whose neighbours are the same logic with fewer entries or ports,
# so no slower; those of wk_biu and wk_axi_cdc were measured on sensor-gateway, whose bus
# interface and crossing differ from edge-application's only in their ID counts.
# doc/synthesis.rst lists the figures these come from. A budget is a maximum delay (setup); the
# SDC applies the minimum delay of every port (hold, syn/wk_port_min.tcl) after the budgets. A
# budget on a field of a packed-struct port names the field (wk_field_budget), whose bits are
# computed for the configuration being built.
# wk_budget <in|out> <delay> <port patterns>
proc wk_budget {dir delay patterns} {
  set ports [get_ports -quiet $patterns]
  if {[llength $ports] == 0} {
    error "wk_unit_budget.tcl: no port matches $patterns"
  }
  if {$dir eq "in"} {
    set_input_delay -max $delay -clock clk_core $ports
  } else {
    set_output_delay -max $delay -clock clk_core $ports
  }
}

# Bits of a bus, lsb to msb: wk_bits name lsb msb.
proc wk_bits {name lsb msb} {
  set l {}
  for {set i $lsb} {$i <= $msb} {incr i} {
    lappend l "${name}\[$i\]"
  }
  return $l
}

# Budget of one field of a packed-struct port: wk_field_budget <in|out> <delay> <port> <field>
# (dotted for a nested field, "p3.br"). The field's bits are those of this configuration, from
# the elaborated design: syn/wk_port_fields.py elaborates the flow's sources (VERILOG_FILES)
# with the unit as top and gives every field's range, read once. A field that the port's type
# does not have, a port whose bit count in the netlist is not its type's width, or a field
# whose bits are not all ports stops the constraints.
proc wk_field_budget {dir delay port field} {
  if {![info exists ::wk_port_fields]} {
    set ::wk_port_fields [dict create]
    set out [exec python3 $::env(WK_PORT_FIELDS) --top $::env(DESIGN_NAME) \
      {*}$::env(VERILOG_FILES)]
    foreach line [split $out "\n"] {
      lassign $line p f msb lsb
      dict set ::wk_port_fields $p $f [list $msb $lsb]
    }
  }
  if {![dict exists $::wk_port_fields $port $field]} {
    error "wk_unit_budget.tcl: port $port has no field $field"
  }
  set width [expr {[lindex [dict get $::wk_port_fields $port -] 0] + 1}]
  set bits 0
  foreach p [get_ports -quiet ${port}*] {
    if {[regexp {^\[[0-9]+\]$} [string range [get_full_name $p] [string length $port] end]]} {
      incr bits
    }
  }
  if {$bits != $width} {
    error "wk_unit_budget.tcl: port $port has $bits bits in the netlist, its type $width"
  }
  lassign [dict get $::wk_port_fields $port $field] msb lsb
  set ports [get_ports -quiet [wk_bits $port $lsb $msb]]
  if {[llength $ports] != $msb - $lsb + 1} {
    error "wk_unit_budget.tcl: $port.$field: bits $msb to $lsb are not all ports"
  }
  if {$dir eq "in"} {
    set_input_delay -max $delay -clock clk_core $ports
  } else {
    set_output_delay -max $delay -clock clk_core $ports
  }
}

# Every unit's reset comes from one of wk_core's reset cells: its last flop and the scan-mode
# bypass mux (one gate), so 300 ps; the AXI crossing's core-side reset (rst_biu_ni, the bus
# reset) likewise. (The crossing's AXI-side reset, from the AXI reset synchronizer, has the
# AXI clock's budget, set in the SDC.)
set rst_ports [get_ports -quiet {rst_ni rst_biu_ni}]
if {[llength $rst_ports] > 0} {
  set_input_delay -max 300 -clock clk_core $rst_ports
}

switch -- $::env(WK_UNIT) {
  wk_ftq {
    # Registers of their units: the branch resolution (wk_exu), flush and commit (wk_rob), the
    # branch unit's RR index (wk_isu), the resteer (wk_ifu, 157 ps and 99 ps measured).
    wk_budget in 250 {exu_br_update_i* rob_flush_i* rob_ftq_commit_i* exu_ftq_rd_idx_i*}
    wk_budget in 350 {ifu_ftq_resteer_i*}
    wk_budget in 250 {ifu_ftq_resteer_rvc_i}
    # Fetch unit: the request ready (476 ps, from its registers and the redirects), probe
    # ready (245 ps).
    wk_budget in 650 {ifu_ftq_fetch_ready_i}
    wk_budget in 400 {ifu_ftq_pf_ready_i}
    # Prediction unit: the P1 enqueue (1,237 ps, the P1 path), and the fields of the P4
    # correction and P3 write (wk_bpu_ovr_t): valid 764, squash 1,103, index 765, branch
    # 1,071, P3 valid 1,115, P3 override 919, P3 index 126, P3 branch 705, metadata 589 ps.
    wk_budget in 950 {bpu_ftq_enq_valid_i}
    wk_budget in 1400 {bpu_ftq_enq_i*}
    wk_field_budget in 950 bpu_ftq_ovr_i valid
    wk_field_budget in 1300 bpu_ftq_ovr_i squash
    wk_field_budget in 950 bpu_ftq_ovr_i ftq_idx
    wk_field_budget in 1250 bpu_ftq_ovr_i br
    wk_field_budget in 1300 bpu_ftq_ovr_i p3.valid
    wk_field_budget in 1100 bpu_ftq_ovr_i p3.ovr
    wk_field_budget in 300 bpu_ftq_ovr_i p3.ftq_idx
    wk_field_budget in 900 bpu_ftq_ovr_i p3.br
    wk_field_budget in 750 bpu_ftq_ovr_i p3.meta
    # Into the prediction unit: the redirect (1,013 ps to the return stack), the resteer's
    # BTB correction (413 ps), ready and index (483 ps, 57 ps), training (at most 400 ps).
    wk_budget out 1200 {ftq_bpu_redirect_o*}
    wk_budget out 600 {ftq_bpu_fix_o*}
    wk_budget out 650 {ftq_bpu_enq_ready_o}
    wk_budget out 250 {ftq_bpu_enq_idx_o*}
    wk_budget out 550 {ftq_bpu_train_valid_o ftq_bpu_train_o*}
    # Into the fetch unit: request valid (396 ps) and payload (1,527 ps: the line-end
    # increment), probe valid (248 ps) and PC (580 ps), squash (879 ps to its registers) and
    # squash index (1,230 ps).
    wk_budget out 550 {ftq_ifu_fetch_valid_o}
    wk_budget out 1700 {ftq_ifu_fetch_o*}
    wk_budget out 400 {ftq_ifu_pf_valid_o}
    wk_budget out 750 {ftq_ifu_pf_o*}
    wk_budget out 1050 {ftq_ifu_squash_o}
    wk_budget out 1400 {ftq_ifu_squash_idx_o*}
    # The branch unit registers the RR read.
    wk_budget out 200 {ftq_exu_rd_start_pc_o* ftq_exu_rd_pred_target_o* ftq_exu_rd_pred_taken_o}
    wk_budget out 200 {ftq_exu_rd_br_off_o*}
  }
  wk_ifu {
    # FTQ: request valid (282 ps) and payload (591 ps, the 16:1 entry mux), squash (133 ps
    # from its register, or 48 ps after the resteer it passes on), squash index (99 ps), probe
    # valid and PC (655 ps, 675 ps); resolution and flush registers.
    wk_budget in 450 {ftq_ifu_req_valid_i}
    wk_budget in 750 {ftq_ifu_req_i*}
    wk_budget in 550 {ftq_ifu_squash_valid_i}
    wk_budget in 250 {ftq_ifu_squash_idx_i*}
    wk_budget in 850 {ftq_ifu_pf_valid_i ftq_ifu_pf_i*}
    wk_budget in 250 {exu_br_update_i* rob_flush_i*}
    # Into the FTQ: request ready (1,375 ps to its pointers), probe ready (872 ps), resteer
    # (1,399 ps to its registers, 602 ps to its redirect output, whose budget is 1,200 ps).
    wk_budget out 1550 {ifu_ftq_req_ready_o}
    wk_budget out 1050 {ifu_ftq_pf_ready_o}
    wk_budget out 2000 {ifu_ftq_resteer_o*}
    # Into decode: the group valid bits reach the D1 load enable and valid registers (242 ps
    # in wk_decode alone), the instructions the decoders and the D1 register (616 ps).
    wk_budget out 450 {ifu_dec_valid_o*}
    wk_budget out 800 {ifu_dec_insn_o*}
  }
  wk_rob {
    # ALU0's CSR request (wk_csr_req_t): valid, op, address, read and write come from the
    # issue unit's EX1 register (valid also through the kill check there); the operand comes
    # after the EX1 bypass and keeps the default. The response enters ALU0's result register
    # through one 2:1 mux.
    wk_field_budget in 500 exu_csr_req_i valid
    foreach field {op addr read write} {
      wk_field_budget in 250 exu_csr_req_i $field
    }
    wk_budget out 250 {csr_exu_rsp_o*}
  }
  wk_issue_queue {
    # Inside wk_isu (the same settings serve the integer, memory and FP queues, synthesized
    # with UNIT_PARAMS). Wakeup buses: the RR-stage valid and uop registers of the issue ports,
    # the multiplier and load trackers, and the registered wakeup outputs of the divider, the
    # LSU and the FPU, with at most three gates after them (port 1 ORs three gated tags):
    # 250 ps for the register and the wire, plus 150 ps for the gates. Port blocks: the EX1
    # registers' class compare and the divider's registered request and busy, likewise.
    # Resolution (wk_exu register), flush and ROB head (wk_rob registers) 250 ps. The load
    # cancel keeps the default (it depends on the LSU's M3 answer, not timed with budgets).
    wk_budget in 400 {wakeup_i*}
    wk_budget in 400 {port_block_i*}
    wk_budget in 250 {br_update_i* flush_i rob_head_i*}
    # The issue outputs enter the RR registers of wk_isu_pipe (valid, tags; the payload through
    # its enable and the one-gate mask clear; spec through one AND).
    wk_budget out 200 {iss_valid_o* iss_tag_o* std_valid_o std_tag_o*}
    wk_budget out 250 {iss_uop_o* iss_spec_o* std_uop_o* std_spec_o}
  }
  wk_isu_pipe {
    # Issue from the integer queue (wk_issue_queue alone, budgets above): the payload and tags
    # leave it at 1,328 ps (after the wakeup compare and select), the valid at 1,354 ps (after
    # the load cancel at its default). Result buses: wk_exu's registers (204 ps measured).
    # Resolution 167 ps (wk_exu), flush from wk_rob's register. The register-file data and the
    # load cancel keep the default.
    wk_budget in 1500 {iss_uop_i* iss_tag_i* iss_spec_i}
    wk_budget in 1550 {iss_valid_i}
    wk_budget in 400 {wb_i*}
    wk_budget in 350 {br_update_i*}
    wk_budget in 250 {flush_i}
    # The request enters the execution unit: 889 ps from its operands to the result registers
    # in wk_exu alone.
    wk_budget out 1050 {req_o*}
  }
  wk_fpu {
    # The FP request (wk_exec_req_t: valid, uop, rs1 to rs3): valid and uop come from the EX1
    # register of wk_isu_pipe (valid also through the kill check there, as for the CSR request
    # above); the operands come after the EX1 bypass and keep the default. The RR valid is the
    # pipe's RR register.
    wk_field_budget in 500 isu_fpu_req_i valid
    wk_field_budget in 250 isu_fpu_req_i uop
    wk_budget in 250 {isu_fpu_rr_valid_i}
    # Resolution: wk_exu's register (167 ps measured in wk_exu alone); flush (wk_rob register)
    # and the CSR file's frm and FS registers.
    wk_budget in 350 {exu_br_update_i*}
    wk_budget in 250 {rob_flush_i* csr_fpu_frm_i* csr_fpu_fs_on_i}
    # The wakeup enters the issue queues' wakeup compare: 928 ps from wakeup_i to the issue
    # outputs in the integer queue alone, which meet the RR registers (250 ps budget there).
    wk_budget out 1350 {fpu_isu_wakeup_o*}
  }
  wk_lsu {
    # Registers of their units, as for the FTQ and the fetch unit: the branch resolution
    # (wk_exu) and the flush (wk_rob). The MMU's wake-up is a register of wk_mmu. Every other
    # neighbour of the LSU (the issue unit's memory port and store data, the D-cache's M3
    # response, the DTLB's combinational lookup, the ROB's commit counts and head) has no
    # measured figure and keeps the default.
    wk_budget in 250 {exu_br_update_i* rob_flush_i* mmu_lsu_dtlb_wake_i}
  }
  wk_dcache {
    # The bus interface as laid out (make pnr PNR_UNITS=wk_biu, sensor-gateway, slow corner
    # after routing, with its budgets above): the read response leaves it combinationally from
    # the crossing's R payload (400 ps there), its beat index at 876 ps (the ID decode and the
    # per-ID beat counter multiplexer), its valid at 648 ps, the other beat fields at 535 ps at
    # most. The M2 preemption flag enters the LSU's M3 register (wk_lsu_m3) with no gate in
    # front. The other neighbours keep the default.
    wk_budget in 700 {biu_dc_rd_beat_i*}
    wk_field_budget in 1050 biu_dc_rd_beat_i beat
    wk_budget in 800 {biu_dc_rd_valid_i}
    wk_budget out 200 {dc_lsu_preempt_m2_o}
  }
  wk_biu {
    # The AXI crossing's core side (wk_axi_cdc alone, sensor-gateway, uniform ports): its ready
    # and valid outputs leave registers at 176 to 225 ps, the B and R payloads the FIFO read mux
    # at 200 and 234 ps; its inputs enter the FIFO write side within 306 ps (AR valid), 289 (AW
    # valid), 283 (W valid), 142 (B ready), 245 (R ready), 64 (AR), 81 (AW), 41 (W). The other
    # neighbours (the caches' MSHRs, the write-back buffer, the walkers) are not measured.
    wk_budget in 350 {axi_biu_ar_ready_i axi_biu_aw_ready_i axi_biu_w_ready_i axi_biu_r_valid_i}
    wk_budget in 400 {axi_biu_b_valid_i axi_biu_r_i*}
    wk_budget in 350 {axi_biu_b_i*}
    wk_budget out 500 {biu_axi_ar_valid_o}
    wk_budget out 450 {biu_axi_aw_valid_o biu_axi_w_valid_o}
    wk_budget out 300 {biu_axi_b_ready_o}
    wk_budget out 400 {biu_axi_r_ready_o}
    wk_budget out 250 {biu_axi_ar_o* biu_axi_aw_o*}
    wk_budget out 200 {biu_axi_w_o*}
  }
  wk_axi_cdc {
    # The bus interface (wk_biu alone, sensor-gateway, uniform ports): AW valid and payload, W
    # valid and payload leave its registers at 117, 163, 103 and 99 ps; B and R ready are
    # constants. Its AR valid and payload pass on the requesters' (not measured) and keep the
    # default. Into the bus interface: the AW, W and AR ready enter its registers within 401,
    # 375 and 286 ps, but W and AR ready also pass on combinationally (244 and 58 ps) to the
    # requesters' ready, whose need is not measured (default 1,000 ps); B and R valid and
    # payloads enter registers within 65 to 261 ps.
    wk_budget in 300 {biu_axi_aw_valid_i biu_axi_w_valid_i}
    wk_budget in 350 {biu_axi_aw_i*}
    wk_budget in 250 {biu_axi_w_i* biu_axi_b_ready_i biu_axi_r_ready_i}
    wk_budget out 600 {axi_biu_aw_ready_o}
    wk_budget out 1400 {axi_biu_w_ready_o}
    wk_budget out 1250 {axi_biu_ar_ready_o}
    wk_budget out 250 {axi_biu_b_valid_o axi_biu_b_o* axi_biu_r_o*}
    wk_budget out 450 {axi_biu_r_valid_o}
  }
  default {}
}
