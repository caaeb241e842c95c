// dbg_tb_cov: functional coverage of the Debug Module unit test (Verilator --coverage-user):
// every DMI register by direction at the DM's port; abstract commands by register class,
// direction, size and outcome (cmderr); system-bus accesses by size, direction and error,
// and those lost at a bus-domain reset by case and direction; the hart states that dmstatus
// reports; the DTM's busy, dmireset, dmihardreset, TRST and DM reset cases; the TCK to core
// clock ratios.
module dbg_tb_cov;

  import dbg_tb_pkg::*;

  int unsigned reg_kind;  // DMI register class
  bit          dmi_wr;
  int unsigned cmd_class;  // 0 GPR, 1 FPR, 2 CSR, 3 none (postexec only), 4 unsupported
  bit          cmd_wr;
  bit          cmd_64;
  int unsigned cmd_err;
  int unsigned sb_size;
  bit          sb_wr;
  int unsigned sb_err;  // sberror, 5: sbbusyerror
  int unsigned hart_state;  // 0 running, 1 halted, 2 unavailable, 3 nonexistent
  int unsigned dtm_case;
  int unsigned ratio;  // TCK period over core period: 0 below 4, 1 4 to 10, 2 above 10

  covergroup cg_dmi;
    cp_reg: coverpoint reg_kind {
      bins data = {0};
      bins dmcontrol = {1};
      bins dmstatus = {2};
      bins hartinfo = {3};
      bins abstractcs = {4};
      bins command = {5};
      bins abstractauto = {6};
      bins progbuf = {7};
      bins sbcs = {8};
      bins sbaddress = {9};
      bins sbdata = {10};
      bins haltsum0 = {11};
      bins other = {12};
    }
    cp_dir: coverpoint dmi_wr {bins read = {0}; bins write = {1};}
  endgroup

  covergroup cg_cmd;
    cp_class: coverpoint cmd_class {
      bins gpr = {0}; bins fpr = {1}; bins csr = {2}; bins none = {3}; bins unsupported = {4};
    }
    cp_dir: coverpoint cmd_wr {bins read = {0}; bins write = {1};}
    cp_size: coverpoint cmd_64 {bins w32 = {0}; bins w64 = {1};}
    cp_err: coverpoint cmd_err {
      bins none = {0};
      bins busy = {1};
      bins not_supported = {2};
      bins exception = {3};
      bins halt_resume = {4};
    }
  endgroup

  covergroup cg_sba;
    cp_size: coverpoint sb_size {bins b = {0}; bins h = {1}; bins w = {2}; bins d = {3};}
    cp_dir: coverpoint sb_wr {bins read = {0}; bins write = {1};}
    cp_err: coverpoint sb_err {
      bins none = {0};
      bins badaddr = {2};
      bins align = {3};
      bins size = {4};
      bins other = {7};
      bins busyerror = {5};
    }
    x_size_dir: cross cp_size, cp_dir;
  endgroup

  // System-bus access lost at a reset of the bus domain: granted, waiting for its grant,
  // started while the reset is low; by direction.
  int unsigned lost_case;
  bit lost_wr;

  covergroup cg_bus_rst;
    cp_case: coverpoint lost_case {bins granted = {0}; bins waiting = {1}; bins started = {2};}
    cp_dir: coverpoint lost_wr {bins read = {0}; bins write = {1};}
    x_case_dir: cross cp_case, cp_dir;
  endgroup

  covergroup cg_hart;
    cp_state: coverpoint hart_state {
      bins running = {0}; bins halted = {1}; bins unavailable = {2}; bins nonexistent = {3};
    }
  endgroup

  covergroup cg_dtm;
    cp_case: coverpoint dtm_case {
      bins examine = {1};
      bins busy_retry = {2};
      bins sticky_busy_dmireset = {3};
      bins dmihardreset = {4};
      bins trst = {5};
      bins dm_reset = {6};
      bins dm_reset_parked = {7};
      bins skew_trst_req = {8};
      bins skew_dm_reset_rsp = {9};
    }
  endgroup

  covergroup cg_clk;
    cp_ratio: coverpoint ratio {bins low = {0}; bins mid = {1}; bins high = {2};}
  endgroup

  cg_dmi u_cg_dmi = new;
  cg_cmd u_cg_cmd = new;
  cg_sba u_cg_sba = new;
  cg_hart u_cg_hart = new;
  cg_dtm u_cg_dtm = new;
  cg_clk u_cg_clk = new;

  cg_bus_rst u_cg_bus_rst = new;

  function automatic void sample_dmi(logic [1:0] op, logic [6:0] a, logic [31:0] wd,
                                     logic [31:0] rdata);
    case (a)
      DmData0, DmData1: reg_kind = 0;
      DmControl: reg_kind = 1;
      DmStatus: reg_kind = 2;
      DmHartinfo: reg_kind = 3;
      DmAbstractcs: reg_kind = 4;
      DmCommand: reg_kind = 5;
      DmAbstractauto: reg_kind = 6;
      DmSbcs: reg_kind = 8;
      DmSbaddress0, DmSbaddress1: reg_kind = 9;
      DmSbdata0, DmSbdata1: reg_kind = 10;
      DmHaltsum0: reg_kind = 11;
      default: reg_kind = (a >= DmProgbuf0 && a < DmProgbuf0 + 8) ? 7 : 12;
    endcase
    dmi_wr = op == 2'd2;
    u_cg_dmi.sample();
    if (op == 2'd1 && a == DmStatus) sample_status(rdata);
    if (op == 2'd2 && a == DmCommand) begin
      if (wd[31:24] != 0 || wd[19] || (wd[17] && wd[22:20] != 2 && wd[22:20] != 3)) begin
        cmd_class = 4;
        cmd_wr = 0;
        cmd_64 = 0;
        cmd_err = 2;
        u_cg_cmd.sample();
      end
    end
  endfunction

  function automatic void sample_cmd(int unsigned regno, bit w, bit w64, logic [2:0] err);
    if (regno == 'hFFFF) cmd_class = 4;
    else if (regno == 0) cmd_class = 3;
    else if (regno >= 'h1020) cmd_class = 1;
    else if (regno >= 'h1000) cmd_class = 0;
    else cmd_class = 2;
    cmd_wr  = w;
    cmd_64  = w64;
    cmd_err = err;
    u_cg_cmd.sample();
  endfunction

  function automatic void sample_sba(int unsigned size, bit w, logic [2:0] err);
    sb_size = size > 3 ? 2 : size;
    sb_wr   = w;
    sb_err  = err;
    u_cg_sba.sample();
  endfunction

  function automatic void sample_bus_rst(int unsigned c, bit w);
    lost_case = c;
    lost_wr   = w;
    u_cg_bus_rst.sample();
  endfunction

  function automatic void sample_status(logic [31:0] v);
    if (v[14]) hart_state = 3;
    else if (v[12]) hart_state = 2;
    else if (v[8]) hart_state = 1;
    else hart_state = 0;
    u_cg_hart.sample();
  endfunction

  function automatic void sample_status_of_model();
  endfunction

  function automatic void sample_tdtm(int unsigned c);
    dtm_case = c;
    u_cg_dtm.sample();
  endfunction

  function automatic void sample_ratio(real tck_ns, real clk_ns);
    real r;
    r = tck_ns / clk_ns;
    ratio = (r < 4.0) ? 0 : (r <= 10.0) ? 1 : 2;
    u_cg_clk.sample();
  endfunction

endmodule
